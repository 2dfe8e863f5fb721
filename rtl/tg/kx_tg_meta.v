// ============================================================================
// kx_tg_meta.v : Metadata record file wrapper
// ============================================================================

`include "kx_tg_params.vh"

module kx_tg_meta #(
    parameter FTQ_DEPTH = `KX_TG_FTQ_DEPTH,
    parameter REC_W     = 98
) (
    input wire clk,
    input wire rst_n,

    // Response write
    input wire                        wr_en,
    input wire                        wr_thread,
    input wire [`KX_TG_FTQ_IDX_W-1:0] wr_index,
    input wire [           REC_W-1:0] wr_data,

    // Commit read, record in the next cycle
    input  wire                        rd_en,
    input  wire                        rd_thread,
    input  wire [`KX_TG_FTQ_IDX_W-1:0] rd_index,
    output wire                        rd_valid,
    output wire [           REC_W-1:0] rd_data
);

endmodule
