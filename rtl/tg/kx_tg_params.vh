// ============================================================================
// kx_tg_params.vh : Kalix-TG shared sizes, widths and codes
// ============================================================================

`ifndef KX_TG_PARAMS_VH
`define KX_TG_PARAMS_VH

// The values are kept in columns, which the formatter would undo.
// verilog_format: off

// ----------------------------------------------------------------------------
// Default sizes (parameters of kx_tg_top for formal and layout)
// ----------------------------------------------------------------------------
`define KX_TG_FTQ_DEPTH     48
`define KX_TG_BASE_W        11
`define KX_TG_IDX_W         8
`define KX_TG_HIST_W        8
`define KX_TG_LEN1          8
`define KX_TG_LEN2          20
`define KX_TG_LEN3          48
`define KX_TG_LEN4          120

// ----------------------------------------------------------------------------
// Fixed sizes
// ----------------------------------------------------------------------------
`define KX_TG_THREADS       2
`define KX_TG_SLOTS         2
`define KX_TG_TABLES        4
`define KX_TG_TAG_W         12
`define KX_TG_CTR_W         3
`define KX_TG_BASE_CTR_W    2
`define KX_TG_GEN_W         2
`define KX_TG_USE_ALT_W     4
`define KX_TG_CONF_W        2
`define KX_TG_PROV_W        3

// ----------------------------------------------------------------------------
// Port fields
// ----------------------------------------------------------------------------
// A block address is PC bits 38:5 and a slot offset PC bits 4:1. The FTQ
// pointer is a wrap bit above a 6-bit index.
`define KX_TG_BLOCK_W       34
`define KX_TG_OFF_W         4
`define KX_TG_PC_W          38
`define KX_TG_FTQ_W         7
`define KX_TG_FTQ_IDX_W     6
`define KX_TG_HCOUNT_W      2

// ----------------------------------------------------------------------------
// Counter values
// ----------------------------------------------------------------------------
`define KX_TG_CTR_WEAK_NT   3'd3
`define KX_TG_CTR_WEAK_T    3'd4
`define KX_TG_BASE_RESET    2'd1
`define KX_TG_USE_ALT_RESET 4'd8
`define KX_TG_USE_ALT_MIN   4'd8

// ----------------------------------------------------------------------------
// Provider codes
// ----------------------------------------------------------------------------
`define KX_TG_PROV_BASE     3'd0

// ----------------------------------------------------------------------------
// Metadata record
// ----------------------------------------------------------------------------
// Slot s fields at [s*9 +: 9], then the index and combined tag folds of
// table i (0 for T1) at REC_FOLD_LSB + i*(IDX_W+TAG_W), index fold low.
`define KX_TG_REC_SLOT_W    9
`define KX_TG_REC_PROV_LSB  0
`define KX_TG_REC_GEN_LSB   3
`define KX_TG_REC_NEW       5
`define KX_TG_REC_ALT       6
`define KX_TG_REC_PDIR      7
`define KX_TG_REC_ADIR      8
`define KX_TG_REC_FOLD_LSB  18

// ----------------------------------------------------------------------------
// Bank numbering
// ----------------------------------------------------------------------------
// Bank b holds table b/2 + 1 for slot b%2.
`define KX_TG_BANKS         8

// ----------------------------------------------------------------------------
// Registers
// ----------------------------------------------------------------------------
`define KX_TG_APB_ADDR_W    12
`define KX_TG_APB_DATA_W    32
`define KX_TG_CNT_W         32
`define KX_TG_ID_VALUE      32'h4B54_0100

`define KX_TG_REG_ID        12'h000
`define KX_TG_REG_CTRL      12'h004
`define KX_TG_REG_STATUS    12'h008
`define KX_TG_REG_USE_ALT   12'h00C
`define KX_TG_REG_PROV      12'h010
`define KX_TG_REG_THREAD    12'h040
`define KX_TG_REG_THREAD_SP 12'h040

`define KX_TG_CTRL_EN       0
`define KX_TG_CTRL_CLR      1
`define KX_TG_CTRL_RESET    32'h0000_0001

// Per-thread counter offsets
`define KX_TG_CNT_PRED      12'h000
`define KX_TG_CNT_ALT       12'h004
`define KX_TG_CNT_TRAIN     12'h008
`define KX_TG_CNT_MISP      12'h00C
`define KX_TG_CNT_ALLOC     12'h010
`define KX_TG_CNT_FAIL      12'h014
`define KX_TG_CNT_RDR       12'h018
`define KX_TG_THREAD_CNTS   7

// verilog_format: on

`endif
