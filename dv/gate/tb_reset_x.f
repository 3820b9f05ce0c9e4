-f rtl/macros.f
dv/gate/erh_top_netlist_shell.sv
dv/gate/tb_reset_x.sv
