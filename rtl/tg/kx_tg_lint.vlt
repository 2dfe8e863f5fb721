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

// ----------------------------------------------------------------------------
// kx_tg_hash
// ----------------------------------------------------------------------------
// The hashes read PC bits 32:1 at the default sizes, so the top bits of the
// branch address are not used.
lint_off -rule UNUSEDSIGNAL -file "*/kx_tg_hash.v" -match "*'branch_pc'*"

// ----------------------------------------------------------------------------
// kx_tg_ram and kx_tg_meta
// ----------------------------------------------------------------------------
// The macro words are wider than a tag or a record, so their spare read bits
// are not used.
lint_off -rule UNUSEDSIGNAL -file "*/kx_tg_ram.v" -match "*'macro_rdata'*"
lint_off -rule UNUSEDSIGNAL -file "*/kx_tg_meta.v" -match "*'macro_rdata'*"

// ----------------------------------------------------------------------------
// kx_tg_top
// ----------------------------------------------------------------------------
// The wrap bits of the redirect pointers are read only by the protocol
// checker, because checkpoints are kept per index.
lint_off -rule UNUSEDSIGNAL -file "*/kx_tg_top.v" -match "*'s_rdr_ftq'*"
