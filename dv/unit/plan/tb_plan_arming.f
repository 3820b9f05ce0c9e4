+incdir+rtl/include
+incdir+dv/unit/plan
rtl/common/erh_ram_flops.v
rtl/common/erh_ram_1r1w.v
rtl/macros/fakeregfile_128x64.v
rtl/units/erh_plan_axil.v
rtl/units/erh_plan_entries.v
rtl/units/erh_plan_ring.v
rtl/units/erh_plan.v
dv/checkers/erh_axil_checker.sv
dv/checkers/erh_plan_checker.sv
dv/checkers/erh_ram_1r1w_checker.sv
dv/unit/plan/tb_plan_arming.sv
