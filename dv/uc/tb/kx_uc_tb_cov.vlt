// ============================================================================
// kx_uc_tb_cov.vlt : Line and branch points of the design alone
// ============================================================================
`verilator_config

// Testbench, checkers and the simulator library. Their cover properties
// keep their points, because coverage_off removes line and branch points only.
coverage_off -file "*dv/*"
coverage_off -file "*rtl/uc/chk/*"
coverage_off -file "*verilated_std.sv"
