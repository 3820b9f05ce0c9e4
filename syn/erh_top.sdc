# 360 MHz, times in picoseconds as the ASAP7 libraries use
set clock_period 2777
set io_max_delay 800
set io_min_delay 50

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# every port but the clock
set_input_delay -max $io_max_delay -clock clk [all_inputs -no_clocks]
set_input_delay -min $io_min_delay -clock clk [all_inputs -no_clocks]
set_output_delay -max $io_max_delay -clock clk [all_outputs]
set_output_delay -min $io_min_delay -clock clk [all_outputs]

# test_mode is static during operation
set static_inputs [get_ports -quiet test_mode]
if {[llength $static_inputs] > 0} {
  set_false_path -from $static_inputs
}

# Reset pins are left out of timing until placement, because the reset net
# is one unbuffered net until then. The layout hook that runs after the
# floorplan removes this exception again.
set_false_path -to [all_registers -async_pins]
