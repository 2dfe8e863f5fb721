// ============================================================================
// kx_uc_lint.vlt : Kalix-UC Verilator lint waivers
// ============================================================================

`verilator_config

// ----------------------------------------------------------------------------
// kx_uc_regs
// ----------------------------------------------------------------------------
// Word-aligned decode, and the specification ignores PSTRB and PPROT.
lint_off -rule UNUSEDSIGNAL -file "*/kx_uc_regs.v" -match "*'s_apb_paddr'*"
lint_off -rule UNUSEDSIGNAL -file "*/kx_uc_regs.v" -match "*'s_apb_pstrb'*"
lint_off -rule UNUSEDSIGNAL -file "*/kx_uc_regs.v" -match "*'s_apb_pprot'*"

// ----------------------------------------------------------------------------
// kx_uc_ram
// ----------------------------------------------------------------------------
// The macro pair is wider than a word, so its top read bits are not used.
lint_off -rule UNUSEDSIGNAL -file "*/kx_uc_ram.v" -match "*'macro_rdata'*"

// The platform's macro models are empty black boxes.
lint_off -rule UNDRIVEN -file "*/fakeram7_*"
lint_off -rule UNUSEDSIGNAL -file "*/fakeram7_*"

// ----------------------------------------------------------------------------
// kx_uc_top
// ----------------------------------------------------------------------------
// The observation nets are read only by the testbench and bound checkers.
lint_off -rule UNUSEDSIGNAL -file "*/kx_uc_top.v" -match "*'obs_*"
