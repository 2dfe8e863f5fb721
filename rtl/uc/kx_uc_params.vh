// ============================================================================
// kx_uc_params.vh : Kalix-UC shared sizes, widths and field codes
// ============================================================================

`ifndef KX_UC_PARAMS_VH
`define KX_UC_PARAMS_VH

// ----------------------------------------------------------------------------
// Default sizes (overridden as parameters of kx_uc_top for formal and layout)
// ----------------------------------------------------------------------------
`define KX_UC_SETS          32
`define KX_UC_FILL_LINES    8
`define KX_UC_FILL_RUNS     4
`define KX_UC_RSP_DEPTH     4

// ----------------------------------------------------------------------------
// Fixed sizes
// ----------------------------------------------------------------------------
`define KX_UC_THREADS       2
`define KX_UC_WAYS          8
`define KX_UC_WAY_W         3
`define KX_UC_HALF_WAYS     4
`define KX_UC_PARTS         3
`define KX_UC_PART_W        2
`define KX_UC_IQ_DEPTH      2
`define KX_UC_LRU_W         7

// ----------------------------------------------------------------------------
// Address fields
// ----------------------------------------------------------------------------
// A window address is physical address bits 43:5 and a line address bits
// 43:6. The set index is the low window bits, the tag the rest.
`define KX_UC_PA_W          44
`define KX_UC_WIN_W         39
`define KX_UC_LINE_W        38
`define KX_UC_OFF_W         5
`define KX_UC_END_W         6
`define KX_UC_FTQ_W         6
`define KX_UC_EPOCH_W       8

// ----------------------------------------------------------------------------
// Micro-ops and lines
// ----------------------------------------------------------------------------
`define KX_UC_UOPS          6
`define KX_UC_UOP_W         64
`define KX_UC_CNT_W         3
`define KX_UC_SLOT_W        69
`define KX_UC_DATA_W        414
`define KX_UC_WORD_W        417

// Word layout: slot i at [i*69 +: 69] as {offset[4:0], payload[63:0]},
// micro-op count at [416:414]
`define KX_UC_SLOT_PAY_LSB  0
`define KX_UC_SLOT_OFF_LSB  64
`define KX_UC_WORD_CNT_LSB  414

// ----------------------------------------------------------------------------
// Flush kinds
// ----------------------------------------------------------------------------
`define KX_UC_FLUSH_THREAD  1'b0
`define KX_UC_FLUSH_ALL     1'b1

// ----------------------------------------------------------------------------
// Fill drop causes (counter order)
// ----------------------------------------------------------------------------
`define KX_UC_CAUSES        8
`define KX_UC_CAUSE_W       3
`define KX_UC_DROP_OFF      3'd0
`define KX_UC_DROP_ORPHAN   3'd1
`define KX_UC_DROP_MALFORM  3'd2
`define KX_UC_DROP_LENGTH   3'd3
`define KX_UC_DROP_SPACE    3'd4
`define KX_UC_DROP_RESTART  3'd5
`define KX_UC_DROP_CROSS    3'd6
`define KX_UC_DROP_STALE    3'd7

// ----------------------------------------------------------------------------
// Registers
// ----------------------------------------------------------------------------
`define KX_UC_APB_AW        12
`define KX_UC_APB_DW        32
`define KX_UC_COUNT_W       32
`define KX_UC_ID_VALUE      32'h4B550100
`define KX_UC_FILL_WAIT_W   4
`define KX_UC_FILL_WAIT_RST 4'd4

`endif
