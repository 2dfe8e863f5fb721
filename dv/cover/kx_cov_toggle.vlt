// ============================================================================
// kx_cov_toggle.vlt : Toggle and expression points of the design alone
// ============================================================================
`verilator_config

// Testbench, checkers and the simulator library
coverage_off -file "*dv/*"
coverage_off -file "*rtl/chk/*"
coverage_off -file "*verilated_std.sv"
