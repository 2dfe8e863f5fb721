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

    input wire [       `KX_TG_TABLES*IDX_W-1:0] fold_index,
    input wire [`KX_TG_TABLES*`KX_TG_TAG_W-1:0] fold_tag,

    output wire [                    BASE_W-1:0] base_index,
    output wire [       `KX_TG_TABLES*IDX_W-1:0] index,
    output wire [`KX_TG_TABLES*`KX_TG_TAG_W-1:0] tag
);

  localparam TABLES = `KX_TG_TABLES;
  localparam TAG_W = `KX_TG_TAG_W;

  // PC bits 38:1 of the branch
  wire [`KX_TG_PC_W-1:0] branch_pc = {pc, off};

  // --------------------------------------------------------------------------
  // Base index
  // --------------------------------------------------------------------------
  assign base_index = branch_pc[0+:BASE_W] ^ branch_pc[BASE_W+:BASE_W] ^
      {thread, {(BASE_W - 1) {1'b0}}};

  // --------------------------------------------------------------------------
  // Tagged tables
  // --------------------------------------------------------------------------
  // Table number i + 1 sets the offset of the second address term.
  genvar i;
  generate
    for (i = 0; i < TABLES; i = i + 1) begin : g_table
      assign index[i*IDX_W+:IDX_W] = branch_pc[0+:IDX_W] ^ branch_pc[IDX_W+i+1+:IDX_W] ^
          fold_index[i*IDX_W+:IDX_W] ^ {thread, {(IDX_W - 1) {1'b0}}};

      assign tag[i*TAG_W+:TAG_W] = branch_pc[0+:TAG_W] ^ branch_pc[TAG_W+2*(i+1)+:TAG_W] ^
          fold_tag[i*TAG_W+:TAG_W] ^ {thread, {(TAG_W - 1) {1'b0}}};
    end
  endgenerate

endmodule
