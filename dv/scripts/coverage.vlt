`verilator_config

// Count no lines in the testbenches, the macro models or the simulator's own
// library, which only makes the builds larger. Cover points there still count.
coverage_off -file "dv/*"
coverage_off -file "rtl/macros/*"
coverage_off -file "*/verilated_std.sv"
