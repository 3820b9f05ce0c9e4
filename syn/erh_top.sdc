# 360 MHz, times in picoseconds as the ASAP7 libraries use
set clock_period 2780
set io_max_delay 800
set io_min_delay 50

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [get_ports {s_axis_sample_* s_axil_* m_axis_out_tready}]
set_input_delay -max $io_max_delay -clock clk $data_inputs
set_input_delay -min $io_min_delay -clock clk $data_inputs
set_output_delay -max $io_max_delay -clock clk [all_outputs]
set_output_delay -min $io_min_delay -clock clk [all_outputs]

# the reset is synchronized inside and test_mode is static during operation
set_false_path -from [get_ports {rst_n test_mode}]
