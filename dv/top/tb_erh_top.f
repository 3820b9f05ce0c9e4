+incdir+rtl/include
+incdir+dv/top
+incdir+dv/common
-f rtl/erh_top.f
-f rtl/macros.f
dv/common/erh_tb_if.sv
dv/common/erh_tb_pkg.sv
dv/common/erh_bfm_pkg.sv
dv/common/erh_traffic_pkg.sv
dv/common/erh_axis_sink.sv
dv/checkers/erh_top_checker.sv
dv/checkers/erh_ingest_checker.sv
dv/checkers/erh_out_checker.sv
dv/checkers/erh_sync_checker.sv
dv/checkers/erh_cover.sv
dv/top/erh_llr_probe.sv
dv/top/erh_snr_probe.sv
dv/top/tb_erh_top.sv
