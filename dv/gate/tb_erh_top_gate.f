+incdir+rtl/include
+incdir+dv/top
+incdir+dv/common
-f rtl/macros.f
dv/gate/erh_top_netlist_shell.sv
dv/common/erh_tb_if.sv
dv/common/erh_tb_pkg.sv
dv/common/erh_bfm_pkg.sv
dv/common/erh_traffic_pkg.sv
dv/common/erh_axis_sink.sv
dv/checkers/erh_top_checker.sv
dv/top/erh_snr_probe.sv
dv/top/tb_erh_top.sv
