+incdir+rtl/include
rtl/units/erh_detect_mf.v
rtl/units/erh_detect_corr.v
rtl/units/erh_detect_floor.v
rtl/units/erh_detect_cordic.v
rtl/units/erh_detect_search.v
rtl/units/erh_detect.v
dv/checkers/erh_detect_checker.sv
dv/unit/detect/tb_detect_noise_rise.sv
