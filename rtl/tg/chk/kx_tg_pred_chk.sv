// ============================================================================
// kx_tg_pred_chk.sv : Prediction pipeline checker
// ============================================================================

`include "kx_tg_params.vh"

module kx_tg_pred_chk #(
    parameter FTQ_DEPTH = `KX_TG_FTQ_DEPTH,
    parameter IDX_W     = `KX_TG_IDX_W,
    parameter REC_W     = 98
) (
    input logic clk,
    input logic rst_n,

    // Request
    input logic                      s_req_valid,
    input logic [`KX_TG_THREADS-1:0] s_req_ready,
    input logic                      s_req_thread,
    input logic [  `KX_TG_FTQ_W-1:0] s_req_ftq,
    input logic [  `KX_TG_SLOTS-1:0] s_req_slot_valid,

    // Response
    input logic                                  m_rsp_valid,
    input logic                                  m_rsp_thread,
    input logic [              `KX_TG_FTQ_W-1:0] m_rsp_ftq,
    input logic [              `KX_TG_SLOTS-1:0] m_rsp_dir,
    input logic [`KX_TG_SLOTS*`KX_TG_CONF_W-1:0] m_rsp_conf,
    input logic [`KX_TG_SLOTS*`KX_TG_PROV_W-1:0] m_rsp_provider,
    input logic [              `KX_TG_SLOTS-1:0] m_rsp_alt,
    input logic [              `KX_TG_SLOTS-1:0] rsp_slot_valid,

    // Qualification, acceptance and folds
    input logic [            `KX_TG_THREADS-1:0] s_rdr_valid,
    input logic                                  s_cmt_valid,
    input logic [            `KX_TG_THREADS-1:0] rdr_take,
    input logic                                  cmt_take,
    input logic                                  req_accept,
    input logic [       `KX_TG_TABLES*IDX_W-1:0] fold_index,
    input logic [`KX_TG_TABLES*`KX_TG_TAG_W-1:0] fold_tag,
    input logic [ `KX_TG_BANKS*`KX_TG_TAG_W-1:0] p0_bank_tag,

    // Stall and control
    input logic                                       stall_set,
    input logic                                       stall,
    input logic                                       ctrl_en,
    input logic [`KX_TG_THREADS*`KX_TG_USE_ALT_W-1:0] use_alt,

    // Lookups
    input logic                                      bank_lk_en,
    input logic [     `KX_TG_BANKS*`KX_TG_TAG_W-1:0] bank_lk_tag,
    input logic [                  `KX_TG_BANKS-1:0] bank_lk_valid,
    input logic [     `KX_TG_BANKS*`KX_TG_CTR_W-1:0] bank_lk_ctr,
    input logic [                  `KX_TG_BANKS-1:0] bank_lk_useful,
    input logic [     `KX_TG_BANKS*`KX_TG_GEN_W-1:0] bank_lk_gen,
    input logic                                      base_lk_en,
    input logic [`KX_TG_SLOTS*`KX_TG_BASE_CTR_W-1:0] base_lk_ctr,

    // Record write
    input logic                        meta_wr_en,
    input logic                        meta_wr_thread,
    input logic [`KX_TG_FTQ_IDX_W-1:0] meta_wr_index,
    input logic [           REC_W-1:0] meta_wr_data
);

  localparam THREADS = `KX_TG_THREADS;
  localparam SLOTS = `KX_TG_SLOTS;
  localparam TABLES = `KX_TG_TABLES;
  localparam BANKS = `KX_TG_BANKS;
  localparam TAG_W = `KX_TG_TAG_W;
  localparam CTR_W = `KX_TG_CTR_W;
  localparam GEN_W = `KX_TG_GEN_W;
  localparam BCTR_W = `KX_TG_BASE_CTR_W;
  localparam UA_W = `KX_TG_USE_ALT_W;
  localparam CONF_W = `KX_TG_CONF_W;
  localparam PROV_W = `KX_TG_PROV_W;
  localparam FTQ_W = `KX_TG_FTQ_W;
  localparam IDXF_W = `KX_TG_FTQ_IDX_W;
  localparam SLOT_W = `KX_TG_REC_SLOT_W;
  localparam FOLD_W = IDX_W + TAG_W;
  localparam FOLD_BITS = TABLES * FOLD_W;

  initial begin
    a_record_width : assert (REC_W == `KX_TG_REC_FOLD_LSB + FOLD_BITS);
  end

  // --------------------------------------------------------------------------
  // Port history
  // --------------------------------------------------------------------------
  logic               live;
  logic               stall_set_1;
  logic               stall_set_2;
  logic [THREADS-1:0] rdr_1;
  logic [THREADS-1:0] rdr_2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live        <= 1'b0;
      stall_set_1 <= 1'b0;
      stall_set_2 <= 1'b0;
      rdr_1       <= '0;
      rdr_2       <= '0;
    end else begin
      live        <= 1'b1;
      stall_set_1 <= stall_set;
      stall_set_2 <= stall_set_1;
      rdr_1       <= rdr_take;
      rdr_2       <= rdr_1;
    end
  end

  // --------------------------------------------------------------------------
  // Qualification and ready
  // --------------------------------------------------------------------------
  wire port_live = live;
  wire [THREADS-1:0] ready_expected = ~(rdr_1 | rdr_2 | {THREADS{stall_set_1}}) &
      {THREADS{port_live}};

  a_ready :
  assert property (@(posedge clk) disable iff (!rst_n) s_req_ready == ready_expected);

  a_accept :
  assert property (@(posedge clk) disable iff (!rst_n) req_accept == (s_req_valid && s_req_ready[s_req_thread]));

  a_rdr_take :
  assert property (@(posedge clk) disable iff (!rst_n) rdr_take == (s_rdr_valid & {THREADS{port_live}}));

  a_cmt_take :
  assert property (@(posedge clk) disable iff (!rst_n) cmt_take == (s_cmt_valid && port_live));

  a_stall :
  assert property (@(posedge clk) disable iff (!rst_n) stall == stall_set_1);

  // --------------------------------------------------------------------------
  // Requests in flight
  // --------------------------------------------------------------------------
  logic                   p1_valid;
  logic                   p1_squash;
  logic                   p1_thread;
  logic [      FTQ_W-1:0] p1_ftq;
  logic [      SLOTS-1:0] p1_slot_valid;
  logic [BANKS*TAG_W-1:0] p1_tag;
  logic [  FOLD_BITS-1:0] p1_folds;

  logic                   p2_valid;
  logic                   p2_squash;
  logic                   p2_thread;
  logic [      FTQ_W-1:0] p2_ftq;
  logic [      SLOTS-1:0] p2_slot_valid;
  logic [BANKS*TAG_W-1:0] p2_tag;
  logic [  FOLD_BITS-1:0] p2_folds;
  logic                   p2_en;
  logic                   p2_use_alt;

  logic [  FOLD_BITS-1:0] p0_folds;

  genvar table_index;
  generate
    for (table_index = 0; table_index < TABLES; table_index = table_index + 1) begin : g_fold
      assign p0_folds[table_index*FOLD_W+:FOLD_W] = {
        fold_tag[table_index*TAG_W+:TAG_W], fold_index[table_index*IDX_W+:IDX_W]
      };
    end
  endgenerate

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_valid  <= 1'b0;
      p1_squash <= 1'b0;
      p2_valid  <= 1'b0;
      p2_squash <= 1'b0;
    end else begin
      p1_valid  <= req_accept;
      p1_squash <= req_accept && rdr_take[s_req_thread];
      p2_valid  <= p1_valid;
      p2_squash <= p1_squash || (p1_valid && rdr_take[p1_thread]);
    end
  end

  always_ff @(posedge clk) begin
    p1_thread     <= s_req_thread;
    p1_ftq        <= s_req_ftq;
    p1_slot_valid <= s_req_slot_valid;
    p1_tag        <= p0_bank_tag;
    p1_folds      <= p0_folds;
    p2_thread     <= p1_thread;
    p2_ftq        <= p1_ftq;
    p2_slot_valid <= p1_slot_valid;
    p2_tag        <= p1_tag;
    p2_folds      <= p1_folds;
    p2_en         <= ctrl_en;
    p2_use_alt    <= use_alt[p1_thread*UA_W+:UA_W] >= `KX_TG_USE_ALT_MIN;
  end

  wire p1_live = p1_valid && !p1_squash;
  wire p2_live = p2_valid && !p2_squash;

  // --------------------------------------------------------------------------
  // Lookup
  // --------------------------------------------------------------------------
  a_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) bank_lk_en == p1_live);

  a_base_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) base_lk_en == bank_lk_en);

  // The allocation writes the tag RAM in the cycle after the stall.
  a_lookup_after_stall :
  assert property (@(posedge clk) disable iff (!rst_n) stall_set_2 |-> !bank_lk_en);

  // --------------------------------------------------------------------------
  // Response timing and squash
  // --------------------------------------------------------------------------
  a_response_reset :
  assert property (@(posedge clk) !rst_n |=> !m_rsp_valid);

  a_response_given :
  assert property (@(posedge clk) disable iff (!rst_n)
      p2_live |-> (m_rsp_valid && (m_rsp_thread == p2_thread) && (m_rsp_ftq == p2_ftq) &&
                   (rsp_slot_valid == p2_slot_valid)));

  a_response_origin :
  assert property (@(posedge clk) disable iff (!rst_n) m_rsp_valid |-> p2_live);

  a_squash :
  assert property (@(posedge clk) disable iff (!rst_n)
      (p2_valid && p2_squash) |-> (!m_rsp_valid && !meta_wr_en));

  a_response_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_rsp_valid |-> (!m_rsp_thread && (m_rsp_ftq == '0) && (m_rsp_dir == '0) &&
                        (m_rsp_conf == '0) && (m_rsp_provider == '0) && (m_rsp_alt == '0) &&
                        (rsp_slot_valid == '0)));

  // --------------------------------------------------------------------------
  // Record write
  // --------------------------------------------------------------------------
  wire recorded = 32'(m_rsp_ftq[IDXF_W-1:0]) < FTQ_DEPTH;

  a_record_index :
  assert property (@(posedge clk) disable iff (!rst_n) meta_wr_en |-> (32'(meta_wr_index) < FTQ_DEPTH));

  a_record_write :
  assert property (@(posedge clk) disable iff (!rst_n) meta_wr_en == (m_rsp_valid && recorded));

  a_record_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      meta_wr_en |-> ((meta_wr_thread == m_rsp_thread) &&
                      (meta_wr_index == m_rsp_ftq[IDXF_W-1:0]) &&
                      (meta_wr_data[`KX_TG_REC_FOLD_LSB+:FOLD_BITS] == p2_folds)));

  // --------------------------------------------------------------------------
  // Slot selection
  // --------------------------------------------------------------------------
  genvar slot;
  genvar level;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire [           SLOT_W-1:0] fields = meta_wr_data[slot*SLOT_W+:SLOT_W];
      wire [           PROV_W-1:0] rec_prov = fields[`KX_TG_REC_PROV_LSB+:PROV_W];
      wire [            GEN_W-1:0] rec_gen = fields[`KX_TG_REC_GEN_LSB+:GEN_W];
      wire                         rec_new = fields[`KX_TG_REC_NEW];
      wire                         rec_alt = fields[`KX_TG_REC_ALT];
      wire                         rec_pdir = fields[`KX_TG_REC_PDIR];
      wire                         rec_adir = fields[`KX_TG_REC_ADIR];

      // Longest and second longest hit, each hit level taking over from the
      // shorter ones below it
      wire [(TABLES+1)*PROV_W-1:0] longest;
      wire [ (TABLES+1)*CTR_W-1:0] longest_ctr;
      wire [ (TABLES+1)*GEN_W-1:0] longest_gen;
      wire [             TABLES:0] longest_useful;
      wire [             TABLES:0] second_hit;
      wire [ (TABLES+1)*CTR_W-1:0] second_ctr;

      assign longest[0+:PROV_W]    = `KX_TG_PROV_BASE;
      assign longest_ctr[0+:CTR_W] = '0;
      assign longest_gen[0+:GEN_W] = '0;
      assign longest_useful[0]     = 1'b0;
      assign second_hit[0]         = 1'b0;
      assign second_ctr[0+:CTR_W]  = '0;

      for (level = 0; level < TABLES; level = level + 1) begin : g_level
        localparam BANK = level * SLOTS + slot;
        localparam [PROV_W-1:0] CODE = level + 1;

        wire hit = p2_en && bank_lk_valid[BANK] &&
            (bank_lk_tag[BANK*TAG_W+:TAG_W] == p2_tag[BANK*TAG_W+:TAG_W]);

        assign longest[(level+1)*PROV_W+:PROV_W] = hit ? CODE : longest[level*PROV_W+:PROV_W];
        assign longest_ctr[(level+1)*CTR_W+:CTR_W] =
            hit ? bank_lk_ctr[BANK*CTR_W+:CTR_W] : longest_ctr[level*CTR_W+:CTR_W];
        assign longest_gen[(level+1)*GEN_W+:GEN_W] =
            hit ? bank_lk_gen[BANK*GEN_W+:GEN_W] : longest_gen[level*GEN_W+:GEN_W];
        assign longest_useful[level+1] = hit ? bank_lk_useful[BANK] : longest_useful[level];
        assign second_hit[level+1] =
            hit ? (longest[level*PROV_W+:PROV_W] != `KX_TG_PROV_BASE) : second_hit[level];
        assign second_ctr[(level+1)*CTR_W+:CTR_W] =
            hit ? longest_ctr[level*CTR_W+:CTR_W] : second_ctr[level*CTR_W+:CTR_W];
      end

      wire [PROV_W-1:0] provider = longest[TABLES*PROV_W+:PROV_W];
      wire [CTR_W-1:0] ctr = longest_ctr[TABLES*CTR_W+:CTR_W];
      wire from_table = provider != `KX_TG_PROV_BASE;
      wire [BCTR_W-1:0] base_ctr = base_lk_ctr[slot*BCTR_W+:BCTR_W];
      wire              fresh = from_table && !longest_useful[TABLES] &&
          ((ctr == `KX_TG_CTR_WEAK_NT) || (ctr == `KX_TG_CTR_WEAK_T));
      wire prov_dir = from_table ? ctr[CTR_W-1] : base_ctr[BCTR_W-1];
      wire [CTR_W-1:0] alt_ctr = second_ctr[TABLES*CTR_W+:CTR_W];
      wire alt_dir = second_hit[TABLES] ? alt_ctr[CTR_W-1] : base_ctr[BCTR_W-1];
      wire on = rsp_slot_valid[slot];

      a_provider_longest :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_rsp_valid |-> ((rec_prov == provider) && (rec_gen == longest_gen[TABLES*GEN_W+:GEN_W])));

      a_provider_port :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_rsp_valid |-> (m_rsp_provider[slot*PROV_W+:PROV_W] == (on ? provider : '0)));

      a_provider_dir :
      assert property (@(posedge clk) disable iff (!rst_n) m_rsp_valid |-> (rec_pdir == prov_dir));

      a_alternate_dir :
      assert property (@(posedge clk) disable iff (!rst_n) m_rsp_valid |-> (rec_adir == alt_dir));

      a_alternate_rule :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_rsp_valid |-> ((rec_new == fresh) && (rec_alt == (fresh && p2_use_alt))));

      a_slot_dir :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_rsp_valid |-> ((m_rsp_dir[slot] == (on && (rec_alt ? rec_adir : rec_pdir))) &&
                           (m_rsp_alt[slot] == (on && rec_alt))));

      a_slot_idle :
      assert property (@(posedge clk) disable iff (!rst_n)
          !on |-> (!m_rsp_dir[slot] && (m_rsp_conf[slot*CONF_W+:CONF_W] == '0) &&
                   (m_rsp_provider[slot*PROV_W+:PROV_W] == '0) && !m_rsp_alt[slot]));
    end
  endgenerate

endmodule

bind kx_tg_pred kx_tg_pred_chk #(
    .FTQ_DEPTH(FTQ_DEPTH),
    .IDX_W    (IDX_W),
    .REC_W    (REC_W)
) u_pred_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_req_valid     (s_req_valid),
    .s_req_ready     (s_req_ready),
    .s_req_thread    (s_req_thread),
    .s_req_ftq       (s_req_ftq),
    .s_req_slot_valid(s_req_slot_valid),
    .m_rsp_valid     (m_rsp_valid),
    .m_rsp_thread    (m_rsp_thread),
    .m_rsp_ftq       (m_rsp_ftq),
    .m_rsp_dir       (m_rsp_dir),
    .m_rsp_conf      (m_rsp_conf),
    .m_rsp_provider  (m_rsp_provider),
    .m_rsp_alt       (m_rsp_alt),
    .rsp_slot_valid  (rsp_slot_valid),
    .s_rdr_valid     (s_rdr_valid),
    .s_cmt_valid     (s_cmt_valid),
    .rdr_take        (rdr_take),
    .cmt_take        (cmt_take),
    .req_accept      (req_accept),
    .fold_index      (fold_index),
    .fold_tag        (fold_tag),
    .p0_bank_tag     (p0_bank_tag),
    .stall_set       (stall_set),
    .stall           (stall),
    .ctrl_en         (ctrl_en),
    .use_alt         (use_alt),
    .bank_lk_en      (bank_lk_en),
    .bank_lk_tag     (bank_lk_tag),
    .bank_lk_valid   (bank_lk_valid),
    .bank_lk_ctr     (bank_lk_ctr),
    .bank_lk_useful  (bank_lk_useful),
    .bank_lk_gen     (bank_lk_gen),
    .base_lk_en      (base_lk_en),
    .base_lk_ctr     (base_lk_ctr),
    .meta_wr_en      (meta_wr_en),
    .meta_wr_thread  (meta_wr_thread),
    .meta_wr_index   (meta_wr_index),
    .meta_wr_data    (meta_wr_data)
);
