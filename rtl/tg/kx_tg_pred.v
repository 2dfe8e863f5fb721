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
    input  wire                                 s_req_valid,
    output wire [           `KX_TG_THREADS-1:0] s_req_ready,
    input  wire                                 s_req_thread,
    input  wire [             `KX_TG_FTQ_W-1:0] s_req_ftq,
    input  wire [           `KX_TG_BLOCK_W-1:0] s_req_pc,
    input  wire [             `KX_TG_SLOTS-1:0] s_req_slot_valid,
    input  wire [`KX_TG_SLOTS*`KX_TG_OFF_W-1:0] s_req_slot_off,

    // Prediction response
    output wire                                  m_rsp_valid,
    output wire                                  m_rsp_thread,
    output wire [              `KX_TG_FTQ_W-1:0] m_rsp_ftq,
    output wire [              `KX_TG_SLOTS-1:0] m_rsp_dir,
    output wire [`KX_TG_SLOTS*`KX_TG_CONF_W-1:0] m_rsp_conf,
    output wire [`KX_TG_SLOTS*`KX_TG_PROV_W-1:0] m_rsp_provider,
    output wire [              `KX_TG_SLOTS-1:0] m_rsp_alt,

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
    output wire                                 bank_lk_en,
    output wire [       `KX_TG_BANKS*IDX_W-1:0] bank_lk_index,
    input  wire [`KX_TG_BANKS*`KX_TG_TAG_W-1:0] bank_lk_tag,
    input  wire [             `KX_TG_BANKS-1:0] bank_lk_valid,
    input  wire [`KX_TG_BANKS*`KX_TG_CTR_W-1:0] bank_lk_ctr,
    input  wire [             `KX_TG_BANKS-1:0] bank_lk_useful,
    input  wire [`KX_TG_BANKS*`KX_TG_GEN_W-1:0] bank_lk_gen,

    // Base table lookup
    output wire                                      base_lk_en,
    output wire [           `KX_TG_SLOTS*BASE_W-1:0] base_lk_index,
    input  wire [`KX_TG_SLOTS*`KX_TG_BASE_CTR_W-1:0] base_lk_ctr,

    // Metadata record write
    output wire                        meta_wr_en,
    output wire                        meta_wr_thread,
    output wire [`KX_TG_FTQ_IDX_W-1:0] meta_wr_index,
    output wire [           REC_W-1:0] meta_wr_data,

    // Valid slots of the response, for the counters
    output wire [`KX_TG_SLOTS-1:0] rsp_slot_valid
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
  localparam OFF_W = `KX_TG_OFF_W;
  localparam FTQ_W = `KX_TG_FTQ_W;
  localparam IDXF_W = `KX_TG_FTQ_IDX_W;
  localparam SLOT_W = `KX_TG_REC_SLOT_W;
  localparam FOLD_W = IDX_W + TAG_W;
  localparam [IDXF_W:0] RECORDS = FTQ_DEPTH[IDXF_W:0];

  // --------------------------------------------------------------------------
  // Pipeline state
  // --------------------------------------------------------------------------
  reg                     live_reg;
  reg  [     THREADS-1:0] ready_reg;
  reg  [     THREADS-1:0] rdr_prev_reg;
  reg                     stall_reg;

  reg                     p1_valid_reg;
  reg                     p1_thread_reg;
  reg  [       FTQ_W-1:0] p1_ftq_reg;
  reg  [       SLOTS-1:0] p1_slot_valid_reg;
  reg  [SLOTS*BASE_W-1:0] p1_base_index_reg;
  reg  [ BANKS*IDX_W-1:0] p1_bank_index_reg;
  reg  [ BANKS*TAG_W-1:0] p1_bank_tag_reg;
  reg  [TABLES*IDX_W-1:0] p1_fold_index_reg;
  reg  [TABLES*TAG_W-1:0] p1_fold_tag_reg;

  reg                     p2_valid_reg;
  reg                     p2_thread_reg;
  reg  [       FTQ_W-1:0] p2_ftq_reg;
  reg  [       SLOTS-1:0] p2_slot_valid_reg;
  reg  [ BANKS*TAG_W-1:0] p2_bank_tag_reg;
  reg  [TABLES*IDX_W-1:0] p2_fold_index_reg;
  reg  [TABLES*TAG_W-1:0] p2_fold_tag_reg;
  reg                     p2_en_reg;
  reg                     p2_alt_allow_reg;
  reg                     p2_record_reg;

  // --------------------------------------------------------------------------
  // Input qualification and ready
  // --------------------------------------------------------------------------
  wire [     THREADS-1:0] stall_both = {THREADS{stall_set}};

  assign rdr_take    = s_rdr_valid & {THREADS{live_reg}};
  assign cmt_take    = s_cmt_valid && live_reg;
  assign s_req_ready = ready_reg;
  assign req_accept  = s_req_valid && s_req_ready[s_req_thread];
  assign stall       = stall_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg     <= 1'b0;
      ready_reg    <= {THREADS{1'b0}};
      rdr_prev_reg <= {THREADS{1'b0}};
      stall_reg    <= 1'b0;
    end else begin
      live_reg     <= 1'b1;
      ready_reg    <= ~(rdr_take | rdr_prev_reg | stall_both);
      rdr_prev_reg <= rdr_take;
      stall_reg    <= stall_set;
    end
  end

  // --------------------------------------------------------------------------
  // P0 hash
  // --------------------------------------------------------------------------
  wire [      SLOTS*BASE_W-1:0] p0_base_index;
  wire [SLOTS*TABLES*IDX_W-1:0] p0_index;
  wire [SLOTS*TABLES*TAG_W-1:0] p0_tag;
  wire [       BANKS*IDX_W-1:0] p0_bank_index;
  wire [       BANKS*TAG_W-1:0] p0_bank_tag;

  genvar slot;
  genvar bank;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_hash
      kx_tg_hash #(
          .BASE_W(BASE_W),
          .IDX_W (IDX_W)
      ) u_hash (
          .pc        (s_req_pc),
          .off       (s_req_slot_off[slot*OFF_W+:OFF_W]),
          .thread    (s_req_thread),
          .fold_index(fold_index),
          .fold_tag  (fold_tag),
          .base_index(p0_base_index[slot*BASE_W+:BASE_W]),
          .index     (p0_index[slot*TABLES*IDX_W+:TABLES*IDX_W]),
          .tag       (p0_tag[slot*TABLES*TAG_W+:TABLES*TAG_W])
      );
    end

    // Bank b holds table b/2 of slot b%2
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank_order
      localparam FIELD = (bank % SLOTS) * TABLES + bank / SLOTS;

      assign p0_bank_index[bank*IDX_W+:IDX_W] = p0_index[FIELD*IDX_W+:IDX_W];
      assign p0_bank_tag[bank*TAG_W+:TAG_W]   = p0_tag[FIELD*TAG_W+:TAG_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= req_accept && !rdr_take[s_req_thread];
    end
  end

  always @(posedge clk) begin
    if (req_accept) begin
      p1_thread_reg     <= s_req_thread;
      p1_ftq_reg        <= s_req_ftq;
      p1_slot_valid_reg <= s_req_slot_valid;
      p1_base_index_reg <= p0_base_index;
      p1_bank_index_reg <= p0_bank_index;
      p1_bank_tag_reg   <= p0_bank_tag;
      p1_fold_index_reg <= fold_index;
      p1_fold_tag_reg   <= fold_tag;
    end
  end

  // --------------------------------------------------------------------------
  // P1 lookup
  // --------------------------------------------------------------------------
  assign bank_lk_en    = p1_valid_reg;
  assign bank_lk_index = p1_bank_index_reg;
  assign base_lk_en    = p1_valid_reg;
  assign base_lk_index = p1_base_index_reg;

  wire [UA_W-1:0] p1_use_alt = use_alt[p1_thread_reg*UA_W+:UA_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      p2_valid_reg <= 1'b0;
    end else begin
      p2_valid_reg <= p1_valid_reg && !rdr_take[p1_thread_reg];
    end
  end

  always @(posedge clk) begin
    if (p1_valid_reg) begin
      p2_thread_reg     <= p1_thread_reg;
      p2_ftq_reg        <= p1_ftq_reg;
      p2_slot_valid_reg <= p1_slot_valid_reg;
      p2_bank_tag_reg   <= p1_bank_tag_reg;
      p2_fold_index_reg <= p1_fold_index_reg;
      p2_fold_tag_reg   <= p1_fold_tag_reg;
      p2_en_reg         <= ctrl_en;
      p2_alt_allow_reg  <= p1_use_alt >= `KX_TG_USE_ALT_MIN;
      p2_record_reg     <= {1'b0, p1_ftq_reg[IDXF_W-1:0]} < RECORDS;
    end
  end

  // --------------------------------------------------------------------------
  // P2 select
  // --------------------------------------------------------------------------
  wire [SLOTS*PROV_W-1:0] provider;
  wire [ SLOTS*GEN_W-1:0] prov_gen;
  wire [       SLOTS-1:0] prov_new;
  wire [       SLOTS-1:0] prov_dir;
  wire [       SLOTS-1:0] alt_dir;
  wire [       SLOTS-1:0] alt_decided;
  wire [       SLOTS-1:0] dir;
  wire [SLOTS*CONF_W-1:0] conf;
  wire [       SLOTS-1:0] slot_on = p2_slot_valid_reg & {SLOTS{p2_valid_reg}};
  wire [SLOTS*SLOT_W-1:0] record_slots;

  genvar table_index;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire [TABLES*TAG_W-1:0] tag;
      wire [TABLES*TAG_W-1:0] entry_tag;
      wire [      TABLES-1:0] entry_valid;
      wire [TABLES*CTR_W-1:0] entry_ctr;
      wire [      TABLES-1:0] entry_useful;
      wire [TABLES*GEN_W-1:0] entry_gen;

      for (table_index = 0; table_index < TABLES; table_index = table_index + 1) begin : g_table
        localparam BANK = table_index * SLOTS + slot;

        assign tag[table_index*TAG_W+:TAG_W]       = p2_bank_tag_reg[BANK*TAG_W+:TAG_W];
        assign entry_tag[table_index*TAG_W+:TAG_W] = bank_lk_tag[BANK*TAG_W+:TAG_W];
        assign entry_valid[table_index]            = bank_lk_valid[BANK];
        assign entry_ctr[table_index*CTR_W+:CTR_W] = bank_lk_ctr[BANK*CTR_W+:CTR_W];
        assign entry_useful[table_index]           = bank_lk_useful[BANK];
        assign entry_gen[table_index*GEN_W+:GEN_W] = bank_lk_gen[BANK*GEN_W+:GEN_W];
      end

      kx_tg_pred_slot u_select (
          .en          (p2_en_reg),
          .alt_allow   (p2_alt_allow_reg),
          .tag         (tag),
          .entry_tag   (entry_tag),
          .entry_valid (entry_valid),
          .entry_ctr   (entry_ctr),
          .entry_useful(entry_useful),
          .entry_gen   (entry_gen),
          .base_ctr    (base_lk_ctr[slot*BCTR_W+:BCTR_W]),
          .provider    (provider[slot*PROV_W+:PROV_W]),
          .prov_gen    (prov_gen[slot*GEN_W+:GEN_W]),
          .prov_new    (prov_new[slot]),
          .prov_dir    (prov_dir[slot]),
          .alt_dir     (alt_dir[slot]),
          .alt_decided (alt_decided[slot]),
          .dir         (dir[slot]),
          .conf        (conf[slot*CONF_W+:CONF_W])
      );

      // Record fields of the slot
      wire [SLOT_W-1:0] fields;

      assign fields[`KX_TG_REC_PROV_LSB+:PROV_W] = provider[slot*PROV_W+:PROV_W];
      assign fields[`KX_TG_REC_GEN_LSB+:GEN_W] = prov_gen[slot*GEN_W+:GEN_W];
      assign fields[`KX_TG_REC_NEW] = prov_new[slot];
      assign fields[`KX_TG_REC_ALT] = alt_decided[slot];
      assign fields[`KX_TG_REC_PDIR] = prov_dir[slot];
      assign fields[`KX_TG_REC_ADIR] = alt_dir[slot];
      assign record_slots[slot*SLOT_W+:SLOT_W] = fields;

      // Response fields of the slot
      assign m_rsp_dir[slot] = slot_on[slot] && dir[slot];
      assign m_rsp_conf[slot*CONF_W+:CONF_W] = {CONF_W{slot_on[slot]}} & conf[slot*CONF_W+:CONF_W];
      assign m_rsp_provider[slot*PROV_W+:PROV_W] =
          {PROV_W{slot_on[slot]}} & provider[slot*PROV_W+:PROV_W];
      assign m_rsp_alt[slot] = slot_on[slot] && alt_decided[slot];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Response
  // --------------------------------------------------------------------------
  assign m_rsp_valid    = p2_valid_reg;
  assign m_rsp_thread   = p2_valid_reg && p2_thread_reg;
  assign m_rsp_ftq      = p2_ftq_reg & {FTQ_W{p2_valid_reg}};
  assign rsp_slot_valid = slot_on;

  // --------------------------------------------------------------------------
  // Metadata record
  // --------------------------------------------------------------------------
  wire [TABLES*FOLD_W-1:0] record_folds;

  generate
    for (table_index = 0; table_index < TABLES; table_index = table_index + 1) begin : g_fold
      assign record_folds[table_index*FOLD_W+:IDX_W] = p2_fold_index_reg[table_index*IDX_W+:IDX_W];
      assign record_folds[table_index*FOLD_W+IDX_W+:TAG_W] =
          p2_fold_tag_reg[table_index*TAG_W+:TAG_W];
    end
  endgenerate

  assign meta_wr_en     = p2_valid_reg && p2_record_reg;
  assign meta_wr_thread = p2_thread_reg;
  assign meta_wr_index  = p2_ftq_reg[IDXF_W-1:0];

  // Both slots whatever their valid bits, then the lookup folds
  wire [REC_W-1:0] record;

  assign record[0+:SLOTS*SLOT_W] = record_slots;
  assign record[`KX_TG_REC_FOLD_LSB+:TABLES*FOLD_W] = record_folds;
  assign meta_wr_data = record;

endmodule
