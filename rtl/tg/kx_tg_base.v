// ============================================================================
// kx_tg_base.v : Base table of two-bit counters
// ============================================================================

`include "kx_tg_params.vh"

module kx_tg_base #(
    parameter BASE_W = `KX_TG_BASE_W
) (
    input wire clk,
    input wire rst_n,

    // Lookup of both slots, index in P1 and counter in P2
    input  wire                                         lk_en,
    input  wire [              `KX_TG_SLOTS*BASE_W-1:0] lk_index,
    output wire [`KX_TG_SLOTS*`KX_TG_BASE_CTR_W-1:0] lk_ctr,

    // Commit read of both slots, same cycle
    input  wire [              `KX_TG_SLOTS*BASE_W-1:0] cr_index,
    output wire [`KX_TG_SLOTS*`KX_TG_BASE_CTR_W-1:0] cr_ctr,

    // Commit writes, slot 1 last
    input wire [                     `KX_TG_SLOTS-1:0] wr_en,
    input wire [              `KX_TG_SLOTS*BASE_W-1:0] wr_index,
    input wire [`KX_TG_SLOTS*`KX_TG_BASE_CTR_W-1:0] wr_ctr
);

endmodule
