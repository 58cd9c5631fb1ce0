`verilator_config
// Testbench code is not counted, only its cover points
coverage_off -file "*dv/*"
coverage_off -file "*verilated_std.sv"
