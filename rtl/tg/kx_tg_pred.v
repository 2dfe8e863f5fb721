// ============================================================================
// kx_tg_pred.v : Prediction pipeline P0 to P2
// ============================================================================

`include "kx_tg_params.vh"

module kx_tg_pred #(
    parameter FTQ_DEPTH = `KX_TG_FTQ_DEPTH,
    parameter BASE_W    = `KX_TG_BASE_W,
    parameter IDX_W     = `KX_TG_IDX_W,
    parameter REC_W     = 98
) (
    input wire clk,
    input wire rst_n,

    // Prediction request
    input  wire                                   s_req_valid,
    output wire [             `KX_TG_THREADS-1:0] s_req_ready,
    input  wire                                   s_req_thread,
    input  wire [                `KX_TG_FTQ_W-1:0] s_req_ftq,
    input  wire [              `KX_TG_BLOCK_W-1:0] s_req_pc,
    input  wire [               `KX_TG_SLOTS-1:0] s_req_slot_valid,
    input  wire [  `KX_TG_SLOTS*`KX_TG_OFF_W-1:0] s_req_slot_off,

    // Prediction response
    output wire                                   m_rsp_valid,
    output wire                                   m_rsp_thread,
    output wire [                `KX_TG_FTQ_W-1:0] m_rsp_ftq,
    output wire [               `KX_TG_SLOTS-1:0] m_rsp_dir,
    output wire [ `KX_TG_SLOTS*`KX_TG_CONF_W-1:0] m_rsp_conf,
    output wire [ `KX_TG_SLOTS*`KX_TG_PROV_W-1:0] m_rsp_provider,
    output wire [               `KX_TG_SLOTS-1:0] m_rsp_alt,

    // Input qualification after reset
    input  wire [`KX_TG_THREADS-1:0] s_rdr_valid,
    input  wire                      s_cmt_valid,
    output wire [`KX_TG_THREADS-1:0] rdr_take,
    output wire                      cmt_take,

    // Acceptance and the folds of the accepted request
    output wire                                  req_accept,
    input  wire [       `KX_TG_TABLES*IDX_W-1:0] fold_index,
    input  wire [`KX_TG_TABLES*`KX_TG_TAG_W-1:0] fold_tag,

    // Allocation stall, set in the cycle before it
    input  wire stall_set,
    output wire stall,

    // Control
    input wire                                       ctrl_en,
    input wire [`KX_TG_THREADS*`KX_TG_USE_ALT_W-1:0] use_alt,

    // Tagged bank lookup
    output wire                                    bank_lk_en,
    output wire [      `KX_TG_BANKS*IDX_W-1:0]     bank_lk_index,
    input  wire [`KX_TG_BANKS*`KX_TG_TAG_W-1:0]    bank_lk_tag,
    input  wire [               `KX_TG_BANKS-1:0]  bank_lk_valid,
    input  wire [`KX_TG_BANKS*`KX_TG_CTR_W-1:0]    bank_lk_ctr,
    input  wire [               `KX_TG_BANKS-1:0]  bank_lk_useful,
    input  wire [`KX_TG_BANKS*`KX_TG_GEN_W-1:0]    bank_lk_gen,

    // Base table lookup
    output wire                                         base_lk_en,
    output wire [              `KX_TG_SLOTS*BASE_W-1:0] base_lk_index,
    input  wire [`KX_TG_SLOTS*`KX_TG_BASE_CTR_W-1:0]    base_lk_ctr,

    // Metadata record write
    output wire                        meta_wr_en,
    output wire                        meta_wr_thread,
    output wire [`KX_TG_FTQ_IDX_W-1:0] meta_wr_index,
    output wire [           REC_W-1:0] meta_wr_data,

    // Valid slots of the response, for the counters
    output wire [`KX_TG_SLOTS-1:0] rsp_slot_valid
);

endmodule
