[tasks]
order
reach

[options]
order: mode prove
order: depth 1
reach: mode cover
reach: depth 18

[engines]
order: smtbmc bitwuzla
reach: smtbmc yices

[script]
read_slang -I include fakeregfile_128x64.v erh_ram_flops.v erh_ram_1r1w.v erh_plan_entries.v erh_plan_ring.v erh_plan_formal.sv --top erh_plan_formal
prep -top erh_plan_formal
flatten
order: cutpoint w:u_dut.u_entries.ram_rd_data w:u_dut.val_modcod_bad_s2 w:u_dut.val_size_unlisted_s2 w:u_dut.val_size_above_s2 w:u_dut.val_aplen_zero_s2 w:u_dut.val_aplen_long_s2 w:u_dut.val_order_bad_s2 w:u_dut.arm_passed w:u_dut.bound_open_s1 w:u_dut.queue_over w:u_dut.arm_over w:u_dut.place_shadows w:u_dut.armed_shadows
reach: cutpoint w:u_dut.u_entries.ram_rd_data
opt_clean
memory_map -formal
techmap
opt -fast
setundef -anyseq

[files]
include ../rtl/include
../rtl/macros/fakeregfile_128x64.v
../rtl/common/erh_ram_flops.v
../rtl/common/erh_ram_1r1w.v
../rtl/units/erh_plan_entries.v
../rtl/units/erh_plan_ring.v
erh_plan_formal.sv
