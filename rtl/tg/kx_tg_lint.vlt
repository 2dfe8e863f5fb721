// ============================================================================
// kx_tg_lint.vlt : Kalix-TG Verilator lint waivers
// ============================================================================

`verilator_config

// ----------------------------------------------------------------------------
// kx_tg_regs
// ----------------------------------------------------------------------------
// Word-aligned decode, and the specification ignores PSTRB and PPROT.
lint_off -rule UNUSEDSIGNAL -file "*/kx_tg_regs.v" -match "*'s_apb_paddr'*"
lint_off -rule UNUSEDSIGNAL -file "*/kx_tg_regs.v" -match "*'s_apb_pstrb'*"
lint_off -rule UNUSEDSIGNAL -file "*/kx_tg_regs.v" -match "*'s_apb_pprot'*"

// ----------------------------------------------------------------------------
// kx_tg_top_chk
// ----------------------------------------------------------------------------
// The arming flag starts at 0 by its declaration so that the cycles before
// the first reset edge, whose state is random, are never judged.
lint_off -rule PROCASSINIT -file "*/kx_tg_top_chk.sv" -match "*'armed_q'*"

// The commit's block is copied whole, and its committed bit is clear by the
// way the block is chosen.
lint_off -rule UNUSEDSIGNAL -file "*/kx_tg_top_chk.sv" -match "*'cmt_block'*"

// ----------------------------------------------------------------------------
// kx_tg_update
// ----------------------------------------------------------------------------
// A record is read by its index alone, without the wrap bit of the FTQ pointer.
lint_off -rule UNUSEDSIGNAL -file "*/kx_tg_update.v" -match "*'s_cmt_ftq'*"
