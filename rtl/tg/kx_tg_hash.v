// ============================================================================
// kx_tg_hash.v : Table indices and tags of one slot
// ============================================================================

`include "kx_tg_params.vh"

module kx_tg_hash #(
    parameter BASE_W = `KX_TG_BASE_W,
    parameter IDX_W  = `KX_TG_IDX_W
) (
    input wire [`KX_TG_BLOCK_W-1:0] pc,
    input wire [  `KX_TG_OFF_W-1:0] off,
    input wire                      thread,

    input wire [`KX_TG_TABLES*IDX_W-1:0]        fold_index,
    input wire [`KX_TG_TABLES*`KX_TG_TAG_W-1:0] fold_tag,

    output wire [                     BASE_W-1:0] base_index,
    output wire [       `KX_TG_TABLES*IDX_W-1:0] index,
    output wire [`KX_TG_TABLES*`KX_TG_TAG_W-1:0] tag
);

endmodule
