// ============================================================================
// kx_tg_top.v : Kalix-TG direction predictor top level
// ============================================================================

`include "kx_tg_params.vh"

module kx_tg_top #(
    parameter FTQ_DEPTH = `KX_TG_FTQ_DEPTH,
    parameter BASE_W    = `KX_TG_BASE_W,
    parameter IDX_W     = `KX_TG_IDX_W,
    parameter HIST_W    = `KX_TG_HIST_W,
    parameter LEN1      = `KX_TG_LEN1,
    parameter LEN2      = `KX_TG_LEN2,
    parameter LEN3      = `KX_TG_LEN3,
    parameter LEN4      = `KX_TG_LEN4
) (
    input wire clk,
    input wire rst_n,

    // Prediction request
    input  wire                                 s_req_valid,
    output wire [           `KX_TG_THREADS-1:0] s_req_ready,
    input  wire                                 s_req_thread,
    input  wire [             `KX_TG_FTQ_W-1:0] s_req_ftq,
    input  wire [           `KX_TG_BLOCK_W-1:0] s_req_pc,
    input  wire [             `KX_TG_SLOTS-1:0] s_req_slot_valid,
    input  wire [`KX_TG_SLOTS*`KX_TG_OFF_W-1:0] s_req_slot_off,
    input  wire [          `KX_TG_HCOUNT_W-1:0] s_req_hist_count,
    input  wire                                 s_req_hist_dir,

    // Prediction response
    output wire                                  m_rsp_valid,
    output wire                                  m_rsp_thread,
    output wire [              `KX_TG_FTQ_W-1:0] m_rsp_ftq,
    output wire [              `KX_TG_SLOTS-1:0] m_rsp_dir,
    output wire [`KX_TG_SLOTS*`KX_TG_CONF_W-1:0] m_rsp_conf,
    output wire [`KX_TG_SLOTS*`KX_TG_PROV_W-1:0] m_rsp_provider,
    output wire [              `KX_TG_SLOTS-1:0] m_rsp_alt,

    // Commit
    input wire                                 s_cmt_valid,
    input wire                                 s_cmt_thread,
    input wire [             `KX_TG_FTQ_W-1:0] s_cmt_ftq,
    input wire [           `KX_TG_BLOCK_W-1:0] s_cmt_pc,
    input wire [             `KX_TG_SLOTS-1:0] s_cmt_slot_valid,
    input wire [`KX_TG_SLOTS*`KX_TG_OFF_W-1:0] s_cmt_slot_off,
    input wire [             `KX_TG_SLOTS-1:0] s_cmt_taken,

    // Redirect, one lane per thread
    input wire [             `KX_TG_THREADS-1:0] s_rdr_valid,
    input wire [`KX_TG_THREADS*`KX_TG_FTQ_W-1:0] s_rdr_ftq,

    // APB4 slave
    input  wire                           s_apb_psel,
    input  wire                           s_apb_penable,
    input  wire                           s_apb_pwrite,
    input  wire [  `KX_TG_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [  `KX_TG_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [`KX_TG_APB_DATA_W/8-1:0] s_apb_pstrb,
    input  wire [                    2:0] s_apb_pprot,
    output wire                           s_apb_pready,
    output wire [  `KX_TG_APB_DATA_W-1:0] s_apb_prdata,
    output wire                           s_apb_pslverr
);

  // --------------------------------------------------------------------------
  // Derived sizes
  // --------------------------------------------------------------------------
  localparam TABLES = `KX_TG_TABLES;
  localparam SLOTS = `KX_TG_SLOTS;
  localparam BANKS = `KX_TG_BANKS;
  localparam TAG_W = `KX_TG_TAG_W;
  localparam CTR_W = `KX_TG_CTR_W;
  localparam GEN_W = `KX_TG_GEN_W;
  localparam BCTR_W = `KX_TG_BASE_CTR_W;
  localparam IDXF_W = `KX_TG_FTQ_IDX_W;
  localparam REC_W = `KX_TG_REC_FOLD_LSB + TABLES * (IDX_W + TAG_W);

  // --------------------------------------------------------------------------
  // Nets between units
  // --------------------------------------------------------------------------
  wire req_accept;
  wire [TABLES*IDX_W-1:0] fold_index;
  wire [TABLES*TAG_W-1:0] fold_tag;
  wire [`KX_TG_THREADS-1:0] rdr_take;
  wire cmt_take;
  wire [`KX_TG_THREADS-1:0] repair;
  wire stall_set;
  wire stall;
  wire ctrl_en;
  wire [`KX_TG_THREADS*`KX_TG_USE_ALT_W-1:0] use_alt;
  wire [SLOTS-1:0] rsp_slot_valid;

  wire bank_lk_en;
  wire [BANKS*IDX_W-1:0] bank_lk_index;
  wire [BANKS*TAG_W-1:0] bank_lk_tag;
  wire [BANKS-1:0] bank_lk_valid;
  wire [BANKS*CTR_W-1:0] bank_lk_ctr;
  wire [BANKS-1:0] bank_lk_useful;
  wire [BANKS*GEN_W-1:0] bank_lk_gen;

  wire [BANKS*IDX_W-1:0] bank_cr_index;
  wire [BANKS-1:0] bank_cr_valid;
  wire [BANKS*CTR_W-1:0] bank_cr_ctr;
  wire [BANKS-1:0] bank_cr_useful;
  wire [BANKS*GEN_W-1:0] bank_cr_gen;

  wire [BANKS-1:0] bank_wr_en;
  wire [BANKS*IDX_W-1:0] bank_wr_index;
  wire [BANKS-1:0] bank_wr_valid;
  wire [BANKS*CTR_W-1:0] bank_wr_ctr;
  wire [BANKS-1:0] bank_wr_useful;
  wire [BANKS*GEN_W-1:0] bank_wr_gen;
  wire [BANKS-1:0] bank_wr_tag_en;
  wire [BANKS*TAG_W-1:0] bank_wr_tag;

  wire base_lk_en;
  wire [SLOTS*BASE_W-1:0] base_lk_index;
  wire [SLOTS*BCTR_W-1:0] base_lk_ctr;
  wire [SLOTS*BASE_W-1:0] base_cr_index;
  wire [SLOTS*BCTR_W-1:0] base_cr_ctr;
  wire [SLOTS-1:0] base_wr_en;
  wire [SLOTS*BASE_W-1:0] base_wr_index;
  wire [SLOTS*BCTR_W-1:0] base_wr_ctr;

  wire meta_wr_en;
  wire meta_wr_thread;
  wire [IDXF_W-1:0] meta_wr_index;
  wire [REC_W-1:0] meta_wr_data;
  wire meta_rd_en;
  wire meta_rd_thread;
  wire [IDXF_W-1:0] meta_rd_index;
  wire meta_rd_valid;
  wire [REC_W-1:0] meta_rd_data;

  wire ev_valid;
  wire ev_thread;
  wire [SLOTS-1:0] ev_train;
  wire [SLOTS-1:0] ev_misp;
  wire [SLOTS-1:0] ev_alloc;
  wire [SLOTS-1:0] ev_fail;

  // Redirect indices without the wrap bits
  wire [`KX_TG_THREADS*IDXF_W-1:0] rdr_index = {
    s_rdr_ftq[`KX_TG_FTQ_W+:IDXF_W], s_rdr_ftq[0+:IDXF_W]
  };

  // --------------------------------------------------------------------------
  // History
  // --------------------------------------------------------------------------
  kx_tg_hist #(
      .FTQ_DEPTH(FTQ_DEPTH),
      .IDX_W    (IDX_W),
      .HIST_W   (HIST_W),
      .LEN1     (LEN1),
      .LEN2     (LEN2),
      .LEN3     (LEN3),
      .LEN4     (LEN4)
  ) u_hist (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_accept(req_accept),
      .req_thread(s_req_thread),
      .req_index (s_req_ftq[IDXF_W-1:0]),
      .req_count (s_req_hist_count),
      .req_dir   (s_req_hist_dir),
      .fold_index(fold_index),
      .fold_tag  (fold_tag),
      .rdr_take  (rdr_take),
      .rdr_index (rdr_index),
      .repair    (repair)
  );

  // --------------------------------------------------------------------------
  // Prediction pipeline
  // --------------------------------------------------------------------------
  kx_tg_pred #(
      .FTQ_DEPTH(FTQ_DEPTH),
      .BASE_W   (BASE_W),
      .IDX_W    (IDX_W),
      .REC_W    (REC_W)
  ) u_pred (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_req_valid     (s_req_valid),
      .s_req_ready     (s_req_ready),
      .s_req_thread    (s_req_thread),
      .s_req_ftq       (s_req_ftq),
      .s_req_pc        (s_req_pc),
      .s_req_slot_valid(s_req_slot_valid),
      .s_req_slot_off  (s_req_slot_off),
      .m_rsp_valid     (m_rsp_valid),
      .m_rsp_thread    (m_rsp_thread),
      .m_rsp_ftq       (m_rsp_ftq),
      .m_rsp_dir       (m_rsp_dir),
      .m_rsp_conf      (m_rsp_conf),
      .m_rsp_provider  (m_rsp_provider),
      .m_rsp_alt       (m_rsp_alt),
      .s_rdr_valid     (s_rdr_valid),
      .s_cmt_valid     (s_cmt_valid),
      .rdr_take        (rdr_take),
      .cmt_take        (cmt_take),
      .req_accept      (req_accept),
      .fold_index      (fold_index),
      .fold_tag        (fold_tag),
      .stall_set       (stall_set),
      .stall           (stall),
      .ctrl_en         (ctrl_en),
      .use_alt         (use_alt),
      .bank_lk_en      (bank_lk_en),
      .bank_lk_index   (bank_lk_index),
      .bank_lk_tag     (bank_lk_tag),
      .bank_lk_valid   (bank_lk_valid),
      .bank_lk_ctr     (bank_lk_ctr),
      .bank_lk_useful  (bank_lk_useful),
      .bank_lk_gen     (bank_lk_gen),
      .base_lk_en      (base_lk_en),
      .base_lk_index   (base_lk_index),
      .base_lk_ctr     (base_lk_ctr),
      .meta_wr_en      (meta_wr_en),
      .meta_wr_thread  (meta_wr_thread),
      .meta_wr_index   (meta_wr_index),
      .meta_wr_data    (meta_wr_data),
      .rsp_slot_valid  (rsp_slot_valid)
  );

  // --------------------------------------------------------------------------
  // Tagged banks
  // --------------------------------------------------------------------------
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      kx_tg_bank #(
          .IDX_W(IDX_W)
      ) u_bank (
          .clk      (clk),
          .rst_n    (rst_n),
          .lk_en    (bank_lk_en),
          .lk_index (bank_lk_index[bank*IDX_W+:IDX_W]),
          .lk_tag   (bank_lk_tag[bank*TAG_W+:TAG_W]),
          .lk_valid (bank_lk_valid[bank]),
          .lk_ctr   (bank_lk_ctr[bank*CTR_W+:CTR_W]),
          .lk_useful(bank_lk_useful[bank]),
          .lk_gen   (bank_lk_gen[bank*GEN_W+:GEN_W]),
          .cr_index (bank_cr_index[bank*IDX_W+:IDX_W]),
          .cr_valid (bank_cr_valid[bank]),
          .cr_ctr   (bank_cr_ctr[bank*CTR_W+:CTR_W]),
          .cr_useful(bank_cr_useful[bank]),
          .cr_gen   (bank_cr_gen[bank*GEN_W+:GEN_W]),
          .wr_en    (bank_wr_en[bank]),
          .wr_index (bank_wr_index[bank*IDX_W+:IDX_W]),
          .wr_valid (bank_wr_valid[bank]),
          .wr_ctr   (bank_wr_ctr[bank*CTR_W+:CTR_W]),
          .wr_useful(bank_wr_useful[bank]),
          .wr_gen   (bank_wr_gen[bank*GEN_W+:GEN_W]),
          .wr_tag_en(bank_wr_tag_en[bank]),
          .wr_tag   (bank_wr_tag[bank*TAG_W+:TAG_W])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Base table
  // --------------------------------------------------------------------------
  kx_tg_base #(
      .BASE_W(BASE_W)
  ) u_base (
      .clk     (clk),
      .rst_n   (rst_n),
      .lk_en   (base_lk_en),
      .lk_index(base_lk_index),
      .lk_ctr  (base_lk_ctr),
      .cr_index(base_cr_index),
      .cr_ctr  (base_cr_ctr),
      .wr_en   (base_wr_en),
      .wr_index(base_wr_index),
      .wr_ctr  (base_wr_ctr)
  );

  // --------------------------------------------------------------------------
  // Metadata records
  // --------------------------------------------------------------------------
  kx_tg_meta #(
      .FTQ_DEPTH(FTQ_DEPTH),
      .REC_W    (REC_W)
  ) u_meta (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_en    (meta_wr_en),
      .wr_thread(meta_wr_thread),
      .wr_index (meta_wr_index),
      .wr_data  (meta_wr_data),
      .rd_en    (meta_rd_en),
      .rd_thread(meta_rd_thread),
      .rd_index (meta_rd_index),
      .rd_valid (meta_rd_valid),
      .rd_data  (meta_rd_data)
  );

  // --------------------------------------------------------------------------
  // Training
  // --------------------------------------------------------------------------
  kx_tg_update #(
      .BASE_W(BASE_W),
      .IDX_W (IDX_W),
      .REC_W (REC_W)
  ) u_update (
      .clk             (clk),
      .rst_n           (rst_n),
      .cmt_take        (cmt_take),
      .s_cmt_thread    (s_cmt_thread),
      .s_cmt_ftq       (s_cmt_ftq),
      .s_cmt_pc        (s_cmt_pc),
      .s_cmt_slot_valid(s_cmt_slot_valid),
      .s_cmt_slot_off  (s_cmt_slot_off),
      .s_cmt_taken     (s_cmt_taken),
      .meta_rd_en      (meta_rd_en),
      .meta_rd_thread  (meta_rd_thread),
      .meta_rd_index   (meta_rd_index),
      .meta_rd_valid   (meta_rd_valid),
      .meta_rd_data    (meta_rd_data),
      .ctrl_en         (ctrl_en),
      .stall_set       (stall_set),
      .bank_cr_index   (bank_cr_index),
      .bank_cr_valid   (bank_cr_valid),
      .bank_cr_ctr     (bank_cr_ctr),
      .bank_cr_useful  (bank_cr_useful),
      .bank_cr_gen     (bank_cr_gen),
      .bank_wr_en      (bank_wr_en),
      .bank_wr_index   (bank_wr_index),
      .bank_wr_valid   (bank_wr_valid),
      .bank_wr_ctr     (bank_wr_ctr),
      .bank_wr_useful  (bank_wr_useful),
      .bank_wr_gen     (bank_wr_gen),
      .bank_wr_tag_en  (bank_wr_tag_en),
      .bank_wr_tag     (bank_wr_tag),
      .base_cr_index   (base_cr_index),
      .base_cr_ctr     (base_cr_ctr),
      .base_wr_en      (base_wr_en),
      .base_wr_index   (base_wr_index),
      .base_wr_ctr     (base_wr_ctr),
      .use_alt         (use_alt),
      .ev_valid        (ev_valid),
      .ev_thread       (ev_thread),
      .ev_train        (ev_train),
      .ev_misp         (ev_misp),
      .ev_alloc        (ev_alloc),
      .ev_fail         (ev_fail)
  );

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  kx_tg_regs u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_apb_psel    (s_apb_psel),
      .s_apb_penable (s_apb_penable),
      .s_apb_pwrite  (s_apb_pwrite),
      .s_apb_paddr   (s_apb_paddr),
      .s_apb_pwdata  (s_apb_pwdata),
      .s_apb_pstrb   (s_apb_pstrb),
      .s_apb_pprot   (s_apb_pprot),
      .s_apb_pready  (s_apb_pready),
      .s_apb_prdata  (s_apb_prdata),
      .s_apb_pslverr (s_apb_pslverr),
      .ctrl_en       (ctrl_en),
      .repair        (repair),
      .stall         (stall),
      .use_alt       (use_alt),
      .rsp_valid     (m_rsp_valid),
      .rsp_thread    (m_rsp_thread),
      .rsp_slot_valid(rsp_slot_valid),
      .rsp_provider  (m_rsp_provider),
      .rsp_alt       (m_rsp_alt),
      .ev_valid      (ev_valid),
      .ev_thread     (ev_thread),
      .ev_train      (ev_train),
      .ev_misp       (ev_misp),
      .ev_alloc      (ev_alloc),
      .ev_fail       (ev_fail),
      .rdr_take      (rdr_take)
  );

endmodule
