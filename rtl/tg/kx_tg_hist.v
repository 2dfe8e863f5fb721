// ============================================================================
// kx_tg_hist.v : Per-thread speculative global history
// ============================================================================

`include "kx_tg_params.vh"

module kx_tg_hist #(
    parameter FTQ_DEPTH = `KX_TG_FTQ_DEPTH,
    parameter IDX_W     = `KX_TG_IDX_W,
    parameter HIST_W    = `KX_TG_HIST_W,
    parameter LEN1      = `KX_TG_LEN1,
    parameter LEN2      = `KX_TG_LEN2,
    parameter LEN3      = `KX_TG_LEN3,
    parameter LEN4      = `KX_TG_LEN4
) (
    input wire clk,
    input wire rst_n,

    // Accepted request (P0)
    input wire                        req_accept,
    input wire                        req_thread,
    input wire [`KX_TG_FTQ_IDX_W-1:0] req_index,
    input wire [ `KX_TG_HCOUNT_W-1:0] req_count,
    input wire                        req_dir,

    // Folds of the accepted request after its insertion
    output wire [       `KX_TG_TABLES*IDX_W-1:0] fold_index,
    output wire [`KX_TG_TABLES*`KX_TG_TAG_W-1:0] fold_tag,

    // Redirects, one lane per thread
    input wire [                  `KX_TG_THREADS-1:0] rdr_take,
    input wire [`KX_TG_THREADS*`KX_TG_FTQ_IDX_W-1:0] rdr_index,

    // Thread in its repair window (ready low for the repair)
    output wire [`KX_TG_THREADS-1:0] repair
);

endmodule
