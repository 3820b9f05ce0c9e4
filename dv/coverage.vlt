`verilator_config

// only the design is measured, the cover points of the checkers are kept
coverage_off -file "dv/*"
coverage_off -file "formal/*"
coverage_off -file "rtl/macros/*"
coverage_off -file "*/verilated_std.sv"
