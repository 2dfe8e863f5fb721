// ============================================================================
// kx_tg_cover.sv : Cover points of the Kalix-TG top level
// ============================================================================

`include "kx_tg_params.vh"

module kx_tg_cover #(
    parameter IDX_W  = `KX_TG_IDX_W,
    parameter HIST_W = `KX_TG_HIST_W
) (
    input logic clk,
    input logic rst_n,

    // Request and history
    input logic                             req_accept,
    input logic                             req_thread,
    input logic [      `KX_TG_HCOUNT_W-1:0] req_count,
    input logic [`KX_TG_THREADS*HIST_W-1:0] head,
    input logic [`KX_TG_THREADS*HIST_W-1:0] head_next,

    // Response
    input logic                                  rsp_valid,
    input logic [              `KX_TG_SLOTS-1:0] rsp_slot_valid,
    input logic [`KX_TG_SLOTS*`KX_TG_CONF_W-1:0] rsp_conf,
    input logic [`KX_TG_SLOTS*`KX_TG_PROV_W-1:0] rsp_provider,
    input logic [              `KX_TG_SLOTS-1:0] rsp_alt,
    input logic                                  meta_wr_en,
    input logic                                  meta_wr_thread,
    input logic [          `KX_TG_FTQ_IDX_W-1:0] meta_wr_index,

    // Commit pipeline
    input logic                                  meta_rd_en,
    input logic                                  meta_rd_thread,
    input logic [          `KX_TG_FTQ_IDX_W-1:0] meta_rd_index,
    input logic [              `KX_TG_SLOTS-1:0] c3_train,
    input logic [`KX_TG_SLOTS*`KX_TG_TABLES-1:0] c3_prov_table,
    input logic [ `KX_TG_SLOTS*`KX_TG_GEN_W-1:0] c3_gen,
    input logic [        `KX_TG_BANKS*IDX_W-1:0] c3_index,
    input logic [ `KX_TG_BANKS*`KX_TG_GEN_W-1:0] view_gen,
    input logic [              `KX_TG_BANKS-1:0] bank_wr_tag_en,
    input logic [        `KX_TG_BANKS*IDX_W-1:0] bank_wr_index,
    input logic                                  ev_valid,
    input logic [              `KX_TG_SLOTS-1:0] ev_train,
    input logic [              `KX_TG_SLOTS-1:0] ev_fail,

    // Ready, repair and redirect
    input logic [`KX_TG_THREADS-1:0] rdr_take,
    input logic [`KX_TG_THREADS-1:0] repair,
    input logic                      stall,

    // Registers and counters
    input logic                                       ctrl_clear,
    input logic [`KX_TG_THREADS*`KX_TG_USE_ALT_W-1:0] use_alt,

    // Protocol checker
    input logic [6:0] proto_flag
);

  localparam THREADS = `KX_TG_THREADS;
  localparam SLOTS = `KX_TG_SLOTS;
  localparam TABLES = `KX_TG_TABLES;
  localparam BANKS = `KX_TG_BANKS;
  localparam GEN_W = `KX_TG_GEN_W;
  localparam CONF_W = `KX_TG_CONF_W;
  localparam PROV_W = `KX_TG_PROV_W;
  localparam UA_W = `KX_TG_USE_ALT_W;
  localparam ENTRIES = 1 << IDX_W;
  localparam RECORDS = 1 << `KX_TG_FTQ_IDX_W;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // --------------------------------------------------------------------------
  // Lookup cycle of each record and last allocation of each entry
  // --------------------------------------------------------------------------
  // The generation alias needs to know that the provider entry was allocated
  // after the lookup that recorded it, which no design state tells. The cycle
  // of the P1 read is kept per record and the cycle of the last allocation
  // per entry, and C3 compares them.
  longint now;
  longint lookup_cycle[THREADS][RECORDS];
  longint alloc_cycle [  BANKS][ENTRIES];
  longint c1_lookup;
  longint c2_lookup;
  longint c3_lookup;

  initial begin
    now = 0;
    foreach (lookup_cycle[t, r]) lookup_cycle[t][r] = 0;
    foreach (alloc_cycle[b, e]) alloc_cycle[b][e] = -1;
  end

  always @(posedge clk) begin
    c1_lookup <= meta_rd_en ? lookup_cycle[meta_rd_thread][meta_rd_index] : 0;
    c2_lookup <= c1_lookup;
    c3_lookup <= c2_lookup;
    if (meta_wr_en) lookup_cycle[meta_wr_thread][meta_wr_index] <= now - 1;
    for (int b = 0; b < BANKS; b++) begin
      if (bank_wr_tag_en[b]) alloc_cycle[b][bank_wr_index[b*IDX_W+:IDX_W]] <= now;
    end
    now <= now + 1;
  end

  // --------------------------------------------------------------------------
  // Provider, alternate and confidence per slot
  // --------------------------------------------------------------------------
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    wire              on = rsp_valid && rsp_slot_valid[s];
    wire [PROV_W-1:0] provider = rsp_provider[s*PROV_W+:PROV_W];
    wire [CONF_W-1:0] conf = rsp_conf[s*CONF_W+:CONF_W];

    c_provider_base :
    cover property (on && provider == 3'd0);
    c_provider_t1 :
    cover property (on && provider == 3'd1);
    c_provider_t2 :
    cover property (on && provider == 3'd2);
    c_provider_t3 :
    cover property (on && provider == 3'd3);
    c_provider_t4 :
    cover property (on && provider == 3'd4);
    c_alt_decides :
    cover property (on && rsp_alt[s]);
    c_conf_0 :
    cover property (on && conf == 2'd0);
    c_conf_1 :
    cover property (on && conf == 2'd1);
    c_conf_2 :
    cover property (on && conf == 2'd2);
    c_conf_3 :
    cover property (on && conf == 2'd3);
  end

  // --------------------------------------------------------------------------
  // Allocation and generations
  // --------------------------------------------------------------------------
  // Bank b holds table b/2 + 1 of slot b%2
  wire [TABLES-1:0] alloc_table;
  wire [ SLOTS-1:0] alloc_slot;

  for (genvar i = 0; i < TABLES; i++) begin : g_alloc_table
    assign alloc_table[i] = |bank_wr_tag_en[i*SLOTS+:SLOTS];
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_alloc_slot
    wire [TABLES-1:0] banks;
    for (genvar i = 0; i < TABLES; i++) begin : g_bank
      assign banks[i] = bank_wr_tag_en[i*SLOTS+s];
    end
    assign alloc_slot[s] = |banks;
  end

  c_alloc_t1 :
  cover property (alloc_table[0]);
  c_alloc_t2 :
  cover property (alloc_table[1]);
  c_alloc_t3 :
  cover property (alloc_table[2]);
  c_alloc_t4 :
  cover property (alloc_table[3]);
  c_alloc_both_banks :
  cover property (&alloc_slot);
  c_alloc_fail :
  cover property (ev_valid && |ev_fail);

  // Rule 1 of a tagged provider against the entry's generation
  for (genvar s = 0; s < SLOTS; s++) begin : g_gen
    logic mismatch;
    logic aliased;

    always_comb begin
      mismatch = 1'b0;
      aliased  = 1'b0;
      for (int i = 0; i < TABLES; i++) begin
        automatic int   b = i * SLOTS + s;
        automatic logic same = view_gen[b*GEN_W+:GEN_W] == c3_gen[s*GEN_W+:GEN_W];
        if (c3_train[s] && c3_prov_table[s*TABLES+i]) begin
          mismatch |= !same;
          aliased |= same && alloc_cycle[b][c3_index[b*IDX_W+:IDX_W]] >= c3_lookup;
        end
      end
    end

    c_gen_mismatch :
    cover property (mismatch);
    c_gen_alias :
    cover property (aliased);
  end

  // An allocation into an entry of generation 3 takes it back to 0
  wire [BANKS-1:0] gen_wrap;

  for (genvar b = 0; b < BANKS; b++) begin : g_wrap
    assign gen_wrap[b] = bank_wr_tag_en[b] && view_gen[b*GEN_W+:GEN_W] == {GEN_W{1'b1}};
  end

  c_gen_wrap :
  cover property (|gen_wrap);

  // --------------------------------------------------------------------------
  // Ready, stall and repair
  // --------------------------------------------------------------------------
  c_stall :
  cover property (stall);
  c_stall_beside_repair :
  cover property (stall && |repair);
  c_rdr_both_threads :
  cover property (&rdr_take);

  for (genvar t = 0; t < THREADS; t++) begin : g_thread
    wire [HIST_W-1:0] thread_head = head[t*HIST_W+:HIST_W];
    wire [HIST_W-1:0] thread_next = head_next[t*HIST_W+:HIST_W];
    wire [UA_W-1:0] counter = use_alt[t*UA_W+:UA_W];
    wire take = req_accept && req_thread == t;

    c_rdr_in_repair :
    cover property (rdr_take[t] && repair[t]);

    // History buffer wrap on insertion and a restore across the wrap
    c_hist_wrap :
    cover property (take && !rdr_take[t] && thread_next < thread_head);
    c_hist_restore_wrap :
    cover property (rdr_take[t] && thread_next > thread_head);

    c_use_alt_0 :
    cover property (counter == 4'd0);
    c_use_alt_7 :
    cover property (counter == 4'd7);
    c_use_alt_8 :
    cover property (counter == 4'd8);
    c_use_alt_15 :
    cover property (counter == 4'd15);
  end

  // --------------------------------------------------------------------------
  // History counts
  // --------------------------------------------------------------------------
  c_hist_count_0 :
  cover property (req_accept && req_count == 2'd0);
  c_hist_count_1 :
  cover property (req_accept && req_count == 2'd1);
  c_hist_count_2 :
  cover property (req_accept && req_count == 2'd2);

  // --------------------------------------------------------------------------
  // Protocol errors, in the order of the checker's flags
  // --------------------------------------------------------------------------
  c_proto_hist_count :
  cover property (proto_flag[0]);
  c_proto_req_index :
  cover property (proto_flag[1]);
  c_proto_req_live :
  cover property (proto_flag[2]);
  c_proto_rdr_point :
  cover property (proto_flag[3]);
  c_proto_cmt_record :
  cover property (proto_flag[4]);
  c_proto_cmt_fields :
  cover property (proto_flag[5]);
  c_proto_slot_off :
  cover property (proto_flag[6]);

  // --------------------------------------------------------------------------
  // Counter clear against events of its cycle
  // --------------------------------------------------------------------------
  wire event_now = (rsp_valid && |rsp_slot_valid) || (ev_valid && |ev_train) || |rdr_take;

  c_clr_collision :
  cover property (ctrl_clear && event_now);

endmodule

bind kx_tg_top kx_tg_cover #(
    .IDX_W (IDX_W),
    .HIST_W(HIST_W)
) u_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .req_accept    (req_accept),
    .req_thread    (s_req_thread),
    .req_count     (s_req_hist_count),
    .head          (u_hist.head_reg),
    .head_next     (u_hist.head_next),
    .rsp_valid     (m_rsp_valid),
    .rsp_slot_valid(rsp_slot_valid),
    .rsp_conf      (m_rsp_conf),
    .rsp_provider  (m_rsp_provider),
    .rsp_alt       (m_rsp_alt),
    .meta_wr_en    (meta_wr_en),
    .meta_wr_thread(meta_wr_thread),
    .meta_wr_index (meta_wr_index),
    .meta_rd_en    (meta_rd_en),
    .meta_rd_thread(meta_rd_thread),
    .meta_rd_index (meta_rd_index),
    .c3_train      (u_update.c3_train_reg),
    .c3_prov_table (u_update.c3_prov_table_reg),
    .c3_gen        (u_update.c3_gen_reg),
    .c3_index      (u_update.c3_index_reg),
    .view_gen      (u_update.view_gen),
    .bank_wr_tag_en(bank_wr_tag_en),
    .bank_wr_index (bank_wr_index),
    .ev_valid      (ev_valid),
    .ev_train      (ev_train),
    .ev_fail       (ev_fail),
    .rdr_take      (rdr_take),
    .repair        (repair),
    .stall         (stall),
    .ctrl_clear    (u_regs.clear),
    .use_alt       (use_alt),
    .proto_flag    (u_top_chk.proto_flag)
);
