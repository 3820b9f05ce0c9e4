+incdir+rtl/include
+incdir+dv/checkers
rtl/units/erh_qpp.v
rtl/units/erh_qpp_net.v
dv/checkers/erh_qpp_checker.sv
dv/unit/qpp/tb_qpp.sv
