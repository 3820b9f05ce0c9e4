+incdir+rtl/include
rtl/common/erh_ram_flops.v
rtl/common/erh_ram_1r1w.v
rtl/units/erh_siso_maxstar_corr.v
rtl/units/erh_siso_acs.v
rtl/units/erh_siso_terms.v
rtl/units/erh_siso_ext.v
rtl/units/erh_siso.v
dv/unit/siso/tb_siso.sv
