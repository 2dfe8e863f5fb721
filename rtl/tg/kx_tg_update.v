// ============================================================================
// kx_tg_update.v : Commit-time training and allocation
// ============================================================================

`include "kx_tg_params.vh"

module kx_tg_update #(
    parameter FTQ_DEPTH = `KX_TG_FTQ_DEPTH,
    parameter BASE_W    = `KX_TG_BASE_W,
    parameter IDX_W     = `KX_TG_IDX_W,
    parameter REC_W     = 98
) (
    input wire clk,
    input wire rst_n,

    // Commit (C0)
    input wire                                 cmt_take,
    input wire                                 s_cmt_thread,
    input wire [              `KX_TG_FTQ_W-1:0] s_cmt_ftq,
    input wire [            `KX_TG_BLOCK_W-1:0] s_cmt_pc,
    input wire [             `KX_TG_SLOTS-1:0] s_cmt_slot_valid,
    input wire [`KX_TG_SLOTS*`KX_TG_OFF_W-1:0] s_cmt_slot_off,
    input wire [             `KX_TG_SLOTS-1:0] s_cmt_taken,

    // Metadata record read, record in C1
    output wire                        meta_rd_en,
    output wire                        meta_rd_thread,
    output wire [`KX_TG_FTQ_IDX_W-1:0] meta_rd_index,
    input  wire                        meta_rd_valid,
    input  wire [           REC_W-1:0] meta_rd_data,

    // Control
    input wire ctrl_en,

    // Allocation stall of the cycle after next
    output wire stall_set,

    // Tagged bank commit read (C2)
    output wire [      `KX_TG_BANKS*IDX_W-1:0]    bank_cr_index,
    input  wire [               `KX_TG_BANKS-1:0] bank_cr_valid,
    input  wire [`KX_TG_BANKS*`KX_TG_CTR_W-1:0]   bank_cr_ctr,
    input  wire [               `KX_TG_BANKS-1:0] bank_cr_useful,
    input  wire [`KX_TG_BANKS*`KX_TG_GEN_W-1:0]   bank_cr_gen,

    // Tagged bank write (C3)
    output wire [               `KX_TG_BANKS-1:0] bank_wr_en,
    output wire [      `KX_TG_BANKS*IDX_W-1:0]    bank_wr_index,
    output wire [               `KX_TG_BANKS-1:0] bank_wr_valid,
    output wire [`KX_TG_BANKS*`KX_TG_CTR_W-1:0]   bank_wr_ctr,
    output wire [               `KX_TG_BANKS-1:0] bank_wr_useful,
    output wire [`KX_TG_BANKS*`KX_TG_GEN_W-1:0]   bank_wr_gen,
    output wire [               `KX_TG_BANKS-1:0] bank_wr_tag_en,
    output wire [`KX_TG_BANKS*`KX_TG_TAG_W-1:0]   bank_wr_tag,

    // Base table read (C2) and write (C3)
    output wire [              `KX_TG_SLOTS*BASE_W-1:0] base_cr_index,
    input  wire [`KX_TG_SLOTS*`KX_TG_BASE_CTR_W-1:0]    base_cr_ctr,
    output wire [                     `KX_TG_SLOTS-1:0] base_wr_en,
    output wire [              `KX_TG_SLOTS*BASE_W-1:0] base_wr_index,
    output wire [`KX_TG_SLOTS*`KX_TG_BASE_CTR_W-1:0]    base_wr_ctr,

    // Use-alternate counters
    output wire [`KX_TG_THREADS*`KX_TG_USE_ALT_W-1:0] use_alt,

    // Training events (C3)
    output wire                    ev_valid,
    output wire                    ev_thread,
    output wire [`KX_TG_SLOTS-1:0] ev_train,
    output wire [`KX_TG_SLOTS-1:0] ev_misp,
    output wire [`KX_TG_SLOTS-1:0] ev_alloc,
    output wire [`KX_TG_SLOTS-1:0] ev_fail
);

endmodule
