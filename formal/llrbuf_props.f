+incdir+rtl/include
rtl/macros/fakeram7_256x32.v
rtl/macros/fakeram7_2048x39.v
rtl/macros/fakeram_256x64.v
rtl/common/erh_ram_flops.v
rtl/common/erh_ram_1rw.v
rtl/units/erh_llrbuf_depunct.v
rtl/units/erh_llrbuf.v
rtl/units/erh_plan_ring.v
dv/checkers/erh_llrbuf_checker.sv
dv/checkers/erh_formal_props.sv
dv/unit/llrbuf/tb_llrbuf.sv
