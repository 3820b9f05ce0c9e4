+incdir+rtl/include
+incdir+dv/top
+incdir+dv/common
+incdir+dv/checkers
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
dv/checkers/erh_detect_checker.sv
dv/checkers/erh_demap_checker.sv
dv/checkers/erh_llrbuf_checker.sv
dv/checkers/erh_qpp_checker.sv
dv/checkers/erh_iter_checker.sv
dv/checkers/erh_ram_1r1w_checker.sv
dv/checkers/erh_plan_checker.sv
dv/checkers/erh_axil_checker.sv
dv/checkers/erh_plan_bind.sv
dv/checkers/erh_formal_props.sv
dv/top/erh_llr_probe.sv
dv/top/erh_snr_probe.sv
dv/top/tb_erh_top.sv
