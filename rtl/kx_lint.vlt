// ============================================================================
// kx_lint.vlt : Verilator lint waivers
// ============================================================================

`verilator_config

// ----------------------------------------------------------------------------
// kx_iso
// ----------------------------------------------------------------------------
// Block domains are indexed by FTQ index alone, so the wrap bit is not read.
lint_off -rule UNUSEDSIGNAL -file "*/kx_iso.v" -match "*'p0_ftq'*"
lint_off -rule UNUSEDSIGNAL -file "*/kx_iso.v" -match "*'cmt_ftq'*"

// ----------------------------------------------------------------------------
// kx_regs
// ----------------------------------------------------------------------------
// Word-aligned decode, no register field above bit 15 is writable, and PPROT
// is ignored by the specification.
lint_off -rule UNUSEDSIGNAL -file "*/kx_regs.v" -match "*'s_apb_paddr'*"
lint_off -rule UNUSEDSIGNAL -file "*/kx_regs.v" -match "*'s_apb_pwdata'*"
lint_off -rule UNUSEDSIGNAL -file "*/kx_regs.v" -match "*'s_apb_pprot'*"
// The debug read borrows lane 1 and slot 1 only, so the lane 0 and slot 0
// halves of these buses are not read.
lint_off -rule UNUSEDSIGNAL -file "*/kx_regs.v" -match "*'tr_*"
lint_off -rule UNUSEDSIGNAL -file "*/kx_regs.v" -match "*'t1_commit_count'*"
lint_off -rule UNUSEDSIGNAL -file "*/kx_regs.v" -match "*'cr_spec'*"

// ----------------------------------------------------------------------------
// kx_top
// ----------------------------------------------------------------------------
// The observation nets and the bucket levels are read only by bound checkers
// and testbench monitors.
lint_off -rule UNUSEDSIGNAL -file "*/kx_top.v" -match "*'obs_*"
lint_off -rule UNUSEDSIGNAL -file "*/kx_top.v" -match "*'tokens'*"
// Readers of the written rows register their own set match, so the
// registered write sets are read by the bound table checker only.
lint_off -rule UNUSEDSIGNAL -file "*/kx_top.v" -match "*'wq_set'*"

// ----------------------------------------------------------------------------
// kx_record.vh
// ----------------------------------------------------------------------------
// Every includer gets the whole layout, and kx_spec_rewind reads the FTQ
// pointer and slot through the bank keys of kx_spec_log, not by offset.
lint_off -rule UNUSEDPARAM -file "*/kx_record.vh" -match "*'R_FTQ'*"
