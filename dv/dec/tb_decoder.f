+incdir+rtl/include
+incdir+dv/checkers
rtl/macros/fakeram7_256x32.v
rtl/macros/fakeram7_2048x39.v
rtl/macros/fakeram_256x64.v
rtl/macros/fakeregfile_128x64.v
rtl/common/erh_ram_flops.v
rtl/common/erh_ram_1rw.v
rtl/common/erh_ram_1r1w.v
rtl/common/erh_clkgate.v
rtl/units/erh_llrbuf_depunct.v
rtl/units/erh_llrbuf.v
rtl/units/erh_qpp.v
rtl/units/erh_qpp_net.v
rtl/units/erh_siso_maxstar_corr.v
rtl/units/erh_siso_acs.v
rtl/units/erh_siso_terms.v
rtl/units/erh_siso_ext.v
rtl/units/erh_siso.v
rtl/units/erh_iter_cap.v
rtl/units/erh_iter_engines.v
rtl/units/erh_iter_stop.v
rtl/units/erh_iter.v
dv/checkers/erh_llrbuf_checker.sv
dv/checkers/erh_qpp_checker.sv
dv/checkers/erh_iter_checker.sv
dv/dec/tb_decoder.sv
