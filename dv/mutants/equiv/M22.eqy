# compared at erh_plan_ring, the only reader of val_aplen_long_s2, with the entry memory as a black box
# val_failed_s2 reads the mutated register and is used only with val_s2, so it is left out of the partitions too
# Both designs start from their reset state (sim -w), because the register differs only there.
[gold]
read_slang --best-effort-hierarchy -I rtl/include -G MAX_K=256 rtl/units/erh_plan_ring.v rtl/units/erh_plan_entries.v rtl/common/erh_ram_flops.v rtl/common/erh_ram_1r1w.v rtl/macros/fakeregfile_128x64.v --top erh_plan_ring
hierarchy -top erh_plan_ring
setattr -mod -set keep_hierarchy 1 erh_ram_1r1w*
flatten
prep -top erh_plan_ring
memory_map erh_plan_ring
opt_clean
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w erh_plan_ring
blackbox erh_ram_1r1w*

[gate]
read_slang --best-effort-hierarchy -I rtl/include -G MAX_K=256 build/equiv/M22/rtl/units/erh_plan_ring.v rtl/units/erh_plan_entries.v rtl/common/erh_ram_flops.v rtl/common/erh_ram_1r1w.v rtl/macros/fakeregfile_128x64.v --top erh_plan_ring
hierarchy -top erh_plan_ring
setattr -mod -set keep_hierarchy 1 erh_ram_1r1w*
flatten
prep -top erh_plan_ring
memory_map erh_plan_ring
opt_clean
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w erh_plan_ring
blackbox erh_ram_1r1w*

[match erh_plan_ring]
gold-nomatch *val_aplen_long_s2
gold-nomatch *val_s2
gold-nomatch *val_failed_s2
gate-nomatch *val_aplen_long_s2
gate-nomatch *val_s2
gate-nomatch *val_failed_s2

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 10
engine smtbmc yices
