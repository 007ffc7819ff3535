`verilator_config
// Testbench code is left uninstrumented, covergroups keep counting
coverage_off -file "*dv/*"
coverage_off -file "*verilated_std.sv"
