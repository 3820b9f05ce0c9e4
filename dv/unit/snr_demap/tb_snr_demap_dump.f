+incdir+rtl/include
rtl/units/erh_demap_ring.v
rtl/units/erh_snr_math.v
rtl/units/erh_snr_tap.v
rtl/units/erh_snr_calc.v
rtl/units/erh_snr_erase.v
rtl/units/erh_snr.v
rtl/units/erh_snr_known.v
rtl/units/erh_snr_flag.v
rtl/units/erh_demap.v
dv/checkers/erh_demap_checker.sv
dv/unit/snr_demap/tb_snr_demap_dump.sv
