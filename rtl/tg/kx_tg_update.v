// ============================================================================
// kx_tg_update.v : Commit-time training and allocation
// ============================================================================

`include "kx_tg_params.vh"

module kx_tg_update #(
    parameter BASE_W = `KX_TG_BASE_W,
    parameter IDX_W  = `KX_TG_IDX_W,
    parameter REC_W  = 98
) (
    input wire clk,
    input wire rst_n,

    // Commit (C0)
    input wire                                 cmt_take,
    input wire                                 s_cmt_thread,
    input wire [             `KX_TG_FTQ_W-1:0] s_cmt_ftq,
    input wire [           `KX_TG_BLOCK_W-1:0] s_cmt_pc,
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
    output wire [       `KX_TG_BANKS*IDX_W-1:0] bank_cr_index,
    input  wire [             `KX_TG_BANKS-1:0] bank_cr_valid,
    input  wire [`KX_TG_BANKS*`KX_TG_CTR_W-1:0] bank_cr_ctr,
    input  wire [             `KX_TG_BANKS-1:0] bank_cr_useful,
    input  wire [`KX_TG_BANKS*`KX_TG_GEN_W-1:0] bank_cr_gen,

    // Tagged bank write (C3)
    output wire [             `KX_TG_BANKS-1:0] bank_wr_en,
    output wire [       `KX_TG_BANKS*IDX_W-1:0] bank_wr_index,
    output wire [             `KX_TG_BANKS-1:0] bank_wr_valid,
    output wire [`KX_TG_BANKS*`KX_TG_CTR_W-1:0] bank_wr_ctr,
    output wire [             `KX_TG_BANKS-1:0] bank_wr_useful,
    output wire [`KX_TG_BANKS*`KX_TG_GEN_W-1:0] bank_wr_gen,
    output wire [             `KX_TG_BANKS-1:0] bank_wr_tag_en,
    output wire [`KX_TG_BANKS*`KX_TG_TAG_W-1:0] bank_wr_tag,

    // Base table read (C2) and write (C3)
    output wire [           `KX_TG_SLOTS*BASE_W-1:0] base_cr_index,
    input  wire [`KX_TG_SLOTS*`KX_TG_BASE_CTR_W-1:0] base_cr_ctr,
    output wire [                  `KX_TG_SLOTS-1:0] base_wr_en,
    output wire [           `KX_TG_SLOTS*BASE_W-1:0] base_wr_index,
    output wire [`KX_TG_SLOTS*`KX_TG_BASE_CTR_W-1:0] base_wr_ctr,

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

  // --------------------------------------------------------------------------
  // Sizes and record fields
  // --------------------------------------------------------------------------
  localparam TABLES = `KX_TG_TABLES;
  localparam SLOTS = `KX_TG_SLOTS;
  localparam THREADS = `KX_TG_THREADS;
  localparam BANKS = `KX_TG_BANKS;
  localparam TAG_W = `KX_TG_TAG_W;
  localparam CTR_W = `KX_TG_CTR_W;
  localparam GEN_W = `KX_TG_GEN_W;
  localparam BCTR_W = `KX_TG_BASE_CTR_W;
  localparam UA_W = `KX_TG_USE_ALT_W;
  localparam PROV_W = `KX_TG_PROV_W;
  localparam OFF_W = `KX_TG_OFF_W;
  localparam PC_W = `KX_TG_BLOCK_W;
  localparam SLOT_W = `KX_TG_REC_SLOT_W;
  localparam FOLD_W = IDX_W + TAG_W;
  localparam [PROV_W-1:0] PROV_LAST = TABLES;
  localparam [UA_W-1:0] UA_MAX = {UA_W{1'b1}};
  localparam [UA_W-1:0] UA_TWO = 2;

  // Use-alternate step cases of one commit
  localparam ALT_UP_1 = 0;
  localparam ALT_DOWN_1 = 1;
  localparam ALT_UP_2 = 2;
  localparam ALT_DOWN_2 = 3;
  localparam ALT_UP_DOWN = 4;
  localparam ALT_DOWN_UP = 5;
  localparam ALT_CASES = 6;

  // --------------------------------------------------------------------------
  // C0: record read and commit fields
  // --------------------------------------------------------------------------
  assign meta_rd_en     = cmt_take;
  assign meta_rd_thread = s_cmt_thread;
  assign meta_rd_index  = s_cmt_ftq[`KX_TG_FTQ_IDX_W-1:0];

  reg                   c1_valid_reg;
  reg                   c1_thread_reg;
  reg [       PC_W-1:0] c1_pc_reg;
  reg [      SLOTS-1:0] c1_slot_valid_reg;
  reg [SLOTS*OFF_W-1:0] c1_off_reg;
  reg [      SLOTS-1:0] c1_taken_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      c1_valid_reg <= 1'b0;
    end else begin
      c1_valid_reg <= cmt_take;
    end
  end

  always @(posedge clk) begin
    c1_thread_reg     <= s_cmt_thread;
    c1_pc_reg         <= s_cmt_pc;
    c1_slot_valid_reg <= s_cmt_slot_valid;
    c1_off_reg        <= s_cmt_slot_off;
    c1_taken_reg      <= s_cmt_taken;
  end

  // --------------------------------------------------------------------------
  // C1: training slots
  // --------------------------------------------------------------------------
  wire             record_ok = c1_valid_reg && meta_rd_valid && ctrl_en;
  wire [SLOTS-1:0] live;

  assign live[0] = c1_slot_valid_reg[0];
  assign live[1] = c1_slot_valid_reg[1] && !(c1_slot_valid_reg[0] && c1_taken_reg[0]);

  wire [       SLOTS-1:0] train_next;
  wire [       SLOTS-1:0] misp_next;
  wire [       SLOTS-1:0] need_next;
  wire [       SLOTS-1:0] base_prov_next;
  wire [SLOTS*TABLES-1:0] prov_table_next;
  wire [SLOTS*TABLES-1:0] longer_next;
  wire [ SLOTS*GEN_W-1:0] gen_next;
  wire [       SLOTS-1:0] useful_write_next;
  wire [       SLOTS-1:0] useful_value_next;
  wire [       SLOTS-1:0] alt_up_next;
  wire [       SLOTS-1:0] alt_down_next;

  wire [TABLES*IDX_W-1:0] fold_index;
  wire [TABLES*TAG_W-1:0] fold_tag;
  wire [SLOTS*BASE_W-1:0] hash_base_index;
  wire [ BANKS*IDX_W-1:0] hash_index;
  wire [ BANKS*TAG_W-1:0] hash_tag;

  genvar slot;
  genvar table_index;
  generate
    for (table_index = 0; table_index < TABLES; table_index = table_index + 1) begin : g_fold
      assign fold_index[table_index*IDX_W+:IDX_W] =
          meta_rd_data[`KX_TG_REC_FOLD_LSB+table_index*FOLD_W+:IDX_W];
      assign fold_tag[table_index*TAG_W+:TAG_W] =
          meta_rd_data[`KX_TG_REC_FOLD_LSB+table_index*FOLD_W+IDX_W+:TAG_W];
    end

    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_c1
      wire [SLOT_W-1:0] fields = meta_rd_data[slot*SLOT_W+:SLOT_W];
      wire [PROV_W-1:0] prov = fields[`KX_TG_REC_PROV_LSB+:PROV_W];
      wire prov_new = fields[`KX_TG_REC_NEW];
      wire alt_decided = fields[`KX_TG_REC_ALT];
      wire prov_dir = fields[`KX_TG_REC_PDIR];
      wire alt_dir = fields[`KX_TG_REC_ADIR];
      wire taken = c1_taken_reg[slot];
      wire pred_dir = alt_decided ? alt_dir : prov_dir;
      wire prov_tagged = (prov != `KX_TG_PROV_BASE);
      wire alt_train = train_next[slot] && prov_tagged && prov_new && (prov_dir != alt_dir);

      assign train_next[slot] = record_ok && live[slot];
      assign misp_next[slot] = train_next[slot] && (pred_dir != taken);
      assign need_next[slot] = misp_next[slot] && (prov != PROV_LAST);
      assign base_prov_next[slot] = !prov_tagged;
      assign gen_next[slot*GEN_W+:GEN_W] = fields[`KX_TG_REC_GEN_LSB+:GEN_W];
      assign useful_write_next[slot] = (prov_dir != alt_dir);
      assign useful_value_next[slot] = (prov_dir == taken);
      assign alt_up_next[slot] = alt_train && (alt_dir == taken);
      assign alt_down_next[slot] = alt_train && (alt_dir != taken);

      for (table_index = 0; table_index < TABLES; table_index = table_index + 1) begin : g_prov
        assign prov_table_next[slot*TABLES+table_index] = (prov == table_index + 1);
        assign longer_next[slot*TABLES+table_index] = (prov <= table_index);
      end

      wire [TABLES*IDX_W-1:0] index;
      wire [TABLES*TAG_W-1:0] tag;

      kx_tg_hash #(
          .BASE_W(BASE_W),
          .IDX_W (IDX_W)
      ) u_hash (
          .pc        (c1_pc_reg),
          .off       (c1_off_reg[slot*OFF_W+:OFF_W]),
          .thread    (c1_thread_reg),
          .fold_index(fold_index),
          .fold_tag  (fold_tag),
          .base_index(hash_base_index[slot*BASE_W+:BASE_W]),
          .index     (index),
          .tag       (tag)
      );

      for (table_index = 0; table_index < TABLES; table_index = table_index + 1) begin : g_bank
        assign hash_index[(table_index*SLOTS+slot)*IDX_W+:IDX_W] = index[table_index*IDX_W+:IDX_W];
        assign hash_tag[(table_index*SLOTS+slot)*TAG_W+:TAG_W]   = tag[table_index*TAG_W+:TAG_W];
      end
    end
  endgenerate

  // The stall comes from the record decode alone, beside the hash, to keep the
  // path into the ready register of the prediction pipeline short.
  assign stall_set = |need_next;

  // --------------------------------------------------------------------------
  // C1 to C2 registers
  // --------------------------------------------------------------------------
  reg                    c2_valid_reg;
  reg                    c2_thread_reg;
  reg [       SLOTS-1:0] c2_train_reg;
  reg [       SLOTS-1:0] c2_misp_reg;
  reg [       SLOTS-1:0] c2_need_reg;
  reg [       SLOTS-1:0] c2_alt_up_reg;
  reg [       SLOTS-1:0] c2_alt_down_reg;
  reg [       SLOTS-1:0] c2_base_prov_reg;
  reg [SLOTS*TABLES-1:0] c2_prov_table_reg;
  reg [SLOTS*TABLES-1:0] c2_longer_reg;
  reg [ SLOTS*GEN_W-1:0] c2_gen_reg;
  reg [       SLOTS-1:0] c2_taken_reg;
  reg [       SLOTS-1:0] c2_useful_write_reg;
  reg [       SLOTS-1:0] c2_useful_value_reg;
  reg [ BANKS*IDX_W-1:0] c2_index_reg;
  reg [ BANKS*TAG_W-1:0] c2_tag_reg;
  reg [SLOTS*BASE_W-1:0] c2_base_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      c2_valid_reg    <= 1'b0;
      c2_train_reg    <= {SLOTS{1'b0}};
      c2_misp_reg     <= {SLOTS{1'b0}};
      c2_need_reg     <= {SLOTS{1'b0}};
      c2_alt_up_reg   <= {SLOTS{1'b0}};
      c2_alt_down_reg <= {SLOTS{1'b0}};
    end else begin
      c2_valid_reg    <= c1_valid_reg;
      c2_train_reg    <= train_next;
      c2_misp_reg     <= misp_next;
      c2_need_reg     <= need_next;
      c2_alt_up_reg   <= alt_up_next;
      c2_alt_down_reg <= alt_down_next;
    end
  end

  always @(posedge clk) begin
    c2_thread_reg       <= c1_thread_reg;
    c2_base_prov_reg    <= base_prov_next;
    c2_prov_table_reg   <= prov_table_next;
    c2_longer_reg       <= longer_next;
    c2_gen_reg          <= gen_next;
    c2_taken_reg        <= c1_taken_reg;
    c2_useful_write_reg <= useful_write_next;
    c2_useful_value_reg <= useful_value_next;
    c2_index_reg        <= hash_index;
    c2_tag_reg          <= hash_tag;
    c2_base_index_reg   <= hash_base_index;
  end

  // --------------------------------------------------------------------------
  // C2: entry read and forwarding match
  // --------------------------------------------------------------------------
  assign bank_cr_index = c2_index_reg;
  assign base_cr_index = c2_base_index_reg;

  reg [BANKS*IDX_W-1:0] c3_index_reg;
  reg [SLOTS*BASE_W-1:0] c3_base_index_reg;

  // The C3 indices are those of the commit now writing, so comparing them
  // here leaves C3 with an AND of two flops per forwarding select.
  wire [BANKS-1:0] fwd_match_next;
  wire [SLOTS*SLOTS-1:0] base_match_next;
  wire base_same_next = (c2_base_index_reg[0+:BASE_W] == c2_base_index_reg[BASE_W+:BASE_W]);

  genvar bank;
  genvar source;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_match
      assign fwd_match_next[bank] = (c2_index_reg[bank*IDX_W+:IDX_W] ==
                                     c3_index_reg[bank*IDX_W+:IDX_W]);
    end

    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_base_match
      for (source = 0; source < SLOTS; source = source + 1) begin : g_source
        assign base_match_next[slot*SLOTS+source] = (c2_base_index_reg[slot*BASE_W+:BASE_W] ==
                                                     c3_base_index_reg[source*BASE_W+:BASE_W]);
      end
    end
  endgenerate

  // Use-alternate steps of both slots, as one case per thread
  wire [THREADS*ALT_CASES-1:0] alt_case_next;

  genvar thread;
  generate
    for (thread = 0; thread < THREADS; thread = thread + 1) begin : g_alt_case
      wire own = (c2_thread_reg == thread);
      wire up_0 = own && c2_alt_up_reg[0];
      wire up_1 = own && c2_alt_up_reg[1];
      wire down_0 = own && c2_alt_down_reg[0];
      wire down_1 = own && c2_alt_down_reg[1];
      wire [ALT_CASES-1:0] cases;

      assign cases[ALT_UP_1] = (up_0 && !up_1 && !down_1) || (up_1 && !up_0 && !down_0);
      assign cases[ALT_DOWN_1] = (down_0 && !up_1 && !down_1) || (down_1 && !up_0 && !down_0);
      assign cases[ALT_UP_2] = up_0 && up_1;
      assign cases[ALT_DOWN_2] = down_0 && down_1;
      assign cases[ALT_UP_DOWN] = up_0 && down_1;
      assign cases[ALT_DOWN_UP] = down_0 && up_1;
      assign alt_case_next[thread*ALT_CASES+:ALT_CASES] = cases;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // C2 to C3 registers
  // --------------------------------------------------------------------------
  reg                         c3_valid_reg;
  reg                         c3_thread_reg;
  reg [            SLOTS-1:0] c3_train_reg;
  reg [            SLOTS-1:0] c3_misp_reg;
  reg [            SLOTS-1:0] c3_need_reg;
  reg [THREADS*ALT_CASES-1:0] c3_alt_case_reg;
  reg [            SLOTS-1:0] c3_base_prov_reg;
  reg [     SLOTS*TABLES-1:0] c3_prov_table_reg;
  reg [     SLOTS*TABLES-1:0] c3_longer_reg;
  reg [      SLOTS*GEN_W-1:0] c3_gen_reg;
  reg [            SLOTS-1:0] c3_taken_reg;
  reg [            SLOTS-1:0] c3_useful_write_reg;
  reg [            SLOTS-1:0] c3_useful_value_reg;
  reg [      BANKS*TAG_W-1:0] c3_tag_reg;
  reg [            BANKS-1:0] c3_read_valid_reg;
  reg [      BANKS*CTR_W-1:0] c3_read_ctr_reg;
  reg [            BANKS-1:0] c3_read_useful_reg;
  reg [      BANKS*GEN_W-1:0] c3_read_gen_reg;
  reg [     SLOTS*BCTR_W-1:0] c3_read_base_reg;
  reg [            BANKS-1:0] c3_fwd_match_reg;
  reg [      SLOTS*SLOTS-1:0] c3_base_match_reg;
  reg                         c3_base_same_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      c3_valid_reg    <= 1'b0;
      c3_train_reg    <= {SLOTS{1'b0}};
      c3_misp_reg     <= {SLOTS{1'b0}};
      c3_need_reg     <= {SLOTS{1'b0}};
      c3_alt_case_reg <= {THREADS * ALT_CASES{1'b0}};
    end else begin
      c3_valid_reg    <= c2_valid_reg;
      c3_train_reg    <= c2_train_reg;
      c3_misp_reg     <= c2_misp_reg;
      c3_need_reg     <= c2_need_reg;
      c3_alt_case_reg <= alt_case_next;
    end
  end

  always @(posedge clk) begin
    c3_thread_reg       <= c2_thread_reg;
    c3_base_prov_reg    <= c2_base_prov_reg;
    c3_prov_table_reg   <= c2_prov_table_reg;
    c3_longer_reg       <= c2_longer_reg;
    c3_gen_reg          <= c2_gen_reg;
    c3_taken_reg        <= c2_taken_reg;
    c3_useful_write_reg <= c2_useful_write_reg;
    c3_useful_value_reg <= c2_useful_value_reg;
    c3_index_reg        <= c2_index_reg;
    c3_tag_reg          <= c2_tag_reg;
    c3_base_index_reg   <= c2_base_index_reg;
    c3_read_valid_reg   <= bank_cr_valid;
    c3_read_ctr_reg     <= bank_cr_ctr;
    c3_read_useful_reg  <= bank_cr_useful;
    c3_read_gen_reg     <= bank_cr_gen;
    c3_read_base_reg    <= base_cr_ctr;
    c3_fwd_match_reg    <= fwd_match_next;
    c3_base_match_reg   <= base_match_next;
    c3_base_same_reg    <= base_same_next;
  end

  // --------------------------------------------------------------------------
  // C3: forwarding of the previous cycle's writes
  // --------------------------------------------------------------------------
  reg  [       BANKS-1:0] fwd_en_reg;
  reg  [       BANKS-1:0] fwd_valid_reg;
  reg  [ BANKS*CTR_W-1:0] fwd_ctr_reg;
  reg  [       BANKS-1:0] fwd_useful_reg;
  reg  [ BANKS*GEN_W-1:0] fwd_gen_reg;
  reg  [       SLOTS-1:0] fwd_base_en_reg;
  reg  [SLOTS*BCTR_W-1:0] fwd_base_ctr_reg;

  wire [       BANKS-1:0] fwd_sel = c3_fwd_match_reg & fwd_en_reg;
  wire [       BANKS-1:0] view_valid;
  wire [ BANKS*CTR_W-1:0] view_ctr;
  wire [       BANKS-1:0] view_useful;
  wire [ BANKS*GEN_W-1:0] view_gen;
  wire [SLOTS*BCTR_W-1:0] view_base;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_view
      assign view_valid[bank] = fwd_sel[bank] ? fwd_valid_reg[bank] : c3_read_valid_reg[bank];
      assign view_ctr[bank*CTR_W+:CTR_W] = fwd_sel[bank] ? fwd_ctr_reg[bank*CTR_W+:CTR_W] :
                                                           c3_read_ctr_reg[bank*CTR_W+:CTR_W];
      assign view_useful[bank] = fwd_sel[bank] ? fwd_useful_reg[bank] : c3_read_useful_reg[bank];
      assign view_gen[bank*GEN_W+:GEN_W] = fwd_sel[bank] ? fwd_gen_reg[bank*GEN_W+:GEN_W] :
                                                           c3_read_gen_reg[bank*GEN_W+:GEN_W];
    end

    // Slot 1's write of the previous cycle is the later one on a shared counter
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_base_view
      wire sel_0 = c3_base_match_reg[slot*SLOTS+0] && fwd_base_en_reg[0];
      wire sel_1 = c3_base_match_reg[slot*SLOTS+1] && fwd_base_en_reg[1];

      assign view_base[slot*BCTR_W+:BCTR_W] = sel_1 ? fwd_base_ctr_reg[BCTR_W+:BCTR_W] :
                                              sel_0 ? fwd_base_ctr_reg[0+:BCTR_W] :
                                              c3_read_base_reg[slot*BCTR_W+:BCTR_W];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // C3: training rules and allocation
  // --------------------------------------------------------------------------
  wire [SLOTS-1:0] slot_base_en;
  wire [SLOTS-1:0] slot_alloc;
  wire [SLOTS-1:0] slot_fail;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_rules
      wire [      TABLES-1:0] slot_view_valid;
      wire [TABLES*CTR_W-1:0] slot_view_ctr;
      wire [      TABLES-1:0] slot_view_useful;
      wire [TABLES*GEN_W-1:0] slot_view_gen;
      wire [      TABLES-1:0] slot_wr_en;
      wire [      TABLES-1:0] slot_wr_valid;
      wire [TABLES*CTR_W-1:0] slot_wr_ctr;
      wire [      TABLES-1:0] slot_wr_useful;
      wire [TABLES*GEN_W-1:0] slot_wr_gen;
      wire [      TABLES-1:0] slot_wr_tag_en;

      for (table_index = 0; table_index < TABLES; table_index = table_index + 1) begin : g_table
        localparam B = table_index * SLOTS + slot;

        assign slot_view_valid[table_index] = view_valid[B];
        assign slot_view_ctr[table_index*CTR_W+:CTR_W] = view_ctr[B*CTR_W+:CTR_W];
        assign slot_view_useful[table_index] = view_useful[B];
        assign slot_view_gen[table_index*GEN_W+:GEN_W] = view_gen[B*GEN_W+:GEN_W];

        assign bank_wr_en[B] = slot_wr_en[table_index];
        assign bank_wr_valid[B] = slot_wr_valid[table_index];
        assign bank_wr_ctr[B*CTR_W+:CTR_W] = slot_wr_ctr[table_index*CTR_W+:CTR_W];
        assign bank_wr_useful[B] = slot_wr_useful[table_index];
        assign bank_wr_gen[B*GEN_W+:GEN_W] = slot_wr_gen[table_index*GEN_W+:GEN_W];
        assign bank_wr_tag_en[B] = slot_wr_tag_en[table_index];
      end

      kx_tg_update_slot u_slot (
          .train       (c3_train_reg[slot]),
          .need        (c3_need_reg[slot]),
          .base_prov   (c3_base_prov_reg[slot]),
          .prov_table  (c3_prov_table_reg[slot*TABLES+:TABLES]),
          .longer      (c3_longer_reg[slot*TABLES+:TABLES]),
          .gen         (c3_gen_reg[slot*GEN_W+:GEN_W]),
          .taken       (c3_taken_reg[slot]),
          .useful_write(c3_useful_write_reg[slot]),
          .useful_value(c3_useful_value_reg[slot]),
          .view_valid  (slot_view_valid),
          .view_ctr    (slot_view_ctr),
          .view_useful (slot_view_useful),
          .view_gen    (slot_view_gen),
          .view_base   (view_base[slot*BCTR_W+:BCTR_W]),
          .wr_en       (slot_wr_en),
          .wr_valid    (slot_wr_valid),
          .wr_ctr      (slot_wr_ctr),
          .wr_useful   (slot_wr_useful),
          .wr_gen      (slot_wr_gen),
          .wr_tag_en   (slot_wr_tag_en),
          .base_wr_en  (slot_base_en[slot]),
          .base_wr_ctr (base_wr_ctr[slot*BCTR_W+:BCTR_W]),
          .alloc       (slot_alloc[slot]),
          .fail        (slot_fail[slot])
      );
    end
  endgenerate

  assign bank_wr_index = c3_index_reg;
  assign bank_wr_tag   = c3_tag_reg;
  assign base_wr_index = c3_base_index_reg;

  // Both slots on one base counter leave slot 1's result alone in the table
  assign base_wr_en[0] = slot_base_en[0] && !(slot_base_en[1] && c3_base_same_reg);
  assign base_wr_en[1] = slot_base_en[1];

  always @(posedge clk) begin
    if (!rst_n) begin
      fwd_en_reg      <= {BANKS{1'b0}};
      fwd_base_en_reg <= {SLOTS{1'b0}};
    end else begin
      fwd_en_reg      <= bank_wr_en;
      fwd_base_en_reg <= base_wr_en;
    end
  end

  always @(posedge clk) begin
    fwd_valid_reg    <= bank_wr_valid;
    fwd_ctr_reg      <= bank_wr_ctr;
    fwd_useful_reg   <= bank_wr_useful;
    fwd_gen_reg      <= bank_wr_gen;
    fwd_base_ctr_reg <= base_wr_ctr;
  end

  // --------------------------------------------------------------------------
  // C3: use-alternate counters
  // --------------------------------------------------------------------------
  // Each case is the saturating sum of the two slots' steps taken in order,
  // so 15 up then down gives 14 and 0 down then up gives 1.
  reg  [THREADS*UA_W-1:0] use_alt_reg;

  wire [THREADS*UA_W-1:0] use_alt_next;

  generate
    for (thread = 0; thread < THREADS; thread = thread + 1) begin : g_use_alt
      wire [UA_W-1:0] value = use_alt_reg[thread*UA_W+:UA_W];
      wire [ALT_CASES-1:0] cases = c3_alt_case_reg[thread*ALT_CASES+:ALT_CASES];
      wire at_max = (value == UA_MAX);
      wire at_min = (value == {UA_W{1'b0}});
      wire near_max = (value[UA_W-1:1] == UA_MAX[UA_W-1:1]);
      wire near_min = (value[UA_W-1:1] == {(UA_W - 1) {1'b0}});

      wire [UA_W-1:0] up_1 = at_max ? value : value + 1'd1;
      wire [UA_W-1:0] down_1 = at_min ? value : value - 1'd1;
      wire [UA_W-1:0] up_2 = near_max ? UA_MAX : value + UA_TWO;
      wire [UA_W-1:0] down_2 = near_min ? {UA_W{1'b0}} : value - UA_TWO;
      wire [UA_W-1:0] up_down = at_max ? UA_MAX - 1'd1 : value;
      wire [UA_W-1:0] down_up = at_min ? {{(UA_W - 1) {1'b0}}, 1'b1} : value;

      assign use_alt_next[thread*UA_W+:UA_W] =
          ({UA_W{cases[ALT_UP_1]}} & up_1) | ({UA_W{cases[ALT_DOWN_1]}} & down_1) |
          ({UA_W{cases[ALT_UP_2]}} & up_2) | ({UA_W{cases[ALT_DOWN_2]}} & down_2) |
          ({UA_W{cases[ALT_UP_DOWN]}} & up_down) | ({UA_W{cases[ALT_DOWN_UP]}} & down_up) |
          ({UA_W{cases == {ALT_CASES{1'b0}}}} & value);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      use_alt_reg <= {THREADS{`KX_TG_USE_ALT_RESET}};
    end else begin
      use_alt_reg <= use_alt_next;
    end
  end

  assign use_alt   = use_alt_reg;

  // --------------------------------------------------------------------------
  // C3: events
  // --------------------------------------------------------------------------
  assign ev_valid  = c3_valid_reg;
  assign ev_thread = c3_thread_reg;
  assign ev_train  = c3_train_reg;
  assign ev_misp   = c3_misp_reg;
  assign ev_alloc  = slot_alloc;
  assign ev_fail   = slot_fail;

endmodule
