-f dv/top/tb_erh_top.f
dv/checkers/erh_formal_props.sv
