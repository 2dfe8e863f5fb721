// ============================================================================
// kx_tg_bank.v : One tagged bank of one table and slot
// ============================================================================

`include "kx_tg_params.vh"

module kx_tg_bank #(
    parameter IDX_W = `KX_TG_IDX_W
) (
    input wire clk,
    input wire rst_n,

    // Lookup, address in P1 and entry in P2
    input  wire                     lk_en,
    input  wire [        IDX_W-1:0] lk_index,
    output wire [ `KX_TG_TAG_W-1:0] lk_tag,
    output wire                     lk_valid,
    output wire [ `KX_TG_CTR_W-1:0] lk_ctr,
    output wire                     lk_useful,
    output wire [ `KX_TG_GEN_W-1:0] lk_gen,

    // Commit read, same cycle
    input  wire [       IDX_W-1:0] cr_index,
    output wire                    cr_valid,
    output wire [`KX_TG_CTR_W-1:0] cr_ctr,
    output wire                    cr_useful,
    output wire [`KX_TG_GEN_W-1:0] cr_gen,

    // Commit write of one entry, with the tag on an allocation
    input wire                    wr_en,
    input wire [       IDX_W-1:0] wr_index,
    input wire                    wr_valid,
    input wire [`KX_TG_CTR_W-1:0] wr_ctr,
    input wire                    wr_useful,
    input wire [`KX_TG_GEN_W-1:0] wr_gen,
    input wire                    wr_tag_en,
    input wire [`KX_TG_TAG_W-1:0] wr_tag
);

endmodule
