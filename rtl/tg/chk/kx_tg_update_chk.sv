// ============================================================================
// kx_tg_update_chk.sv : Training write, stall and event checker
// ============================================================================

`include "kx_tg_params.vh"

module kx_tg_update_chk #(
    parameter BASE_W = `KX_TG_BASE_W,
    parameter IDX_W  = `KX_TG_IDX_W,
    parameter REC_W  = 98
) (
    input logic clk,
    input logic rst_n,

    // Commit and record
    input logic                    cmt_take,
    input logic                    s_cmt_thread,
    input logic [`KX_TG_SLOTS-1:0] s_cmt_slot_valid,
    input logic [`KX_TG_SLOTS-1:0] s_cmt_taken,
    input logic                    meta_rd_valid,
    input logic [       REC_W-1:0] meta_rd_data,
    input logic                    ctrl_en,
    input logic                    stall_set,

    // Hashes of C1
    input logic [`KX_TG_SLOTS*BASE_W-1:0] hash_base_index,
    input logic [`KX_TG_BANKS*IDX_W-1:0] hash_index,
    input logic [`KX_TG_BANKS*`KX_TG_TAG_W-1:0] hash_tag,

    // Bank read and write
    input logic [       `KX_TG_BANKS*IDX_W-1:0] bank_cr_index,
    input logic [             `KX_TG_BANKS-1:0] bank_cr_valid,
    input logic [`KX_TG_BANKS*`KX_TG_CTR_W-1:0] bank_cr_ctr,
    input logic [             `KX_TG_BANKS-1:0] bank_cr_useful,
    input logic [`KX_TG_BANKS*`KX_TG_GEN_W-1:0] bank_cr_gen,
    input logic [             `KX_TG_BANKS-1:0] bank_wr_en,
    input logic [       `KX_TG_BANKS*IDX_W-1:0] bank_wr_index,
    input logic [             `KX_TG_BANKS-1:0] bank_wr_valid,
    input logic [`KX_TG_BANKS*`KX_TG_CTR_W-1:0] bank_wr_ctr,
    input logic [             `KX_TG_BANKS-1:0] bank_wr_useful,
    input logic [`KX_TG_BANKS*`KX_TG_GEN_W-1:0] bank_wr_gen,
    input logic [             `KX_TG_BANKS-1:0] bank_wr_tag_en,
    input logic [`KX_TG_BANKS*`KX_TG_TAG_W-1:0] bank_wr_tag,

    // Base read and write
    input logic [           `KX_TG_SLOTS*BASE_W-1:0] base_cr_index,
    input logic [`KX_TG_SLOTS*`KX_TG_BASE_CTR_W-1:0] base_cr_ctr,
    input logic [                  `KX_TG_SLOTS-1:0] base_wr_en,
    input logic [           `KX_TG_SLOTS*BASE_W-1:0] base_wr_index,
    input logic [`KX_TG_SLOTS*`KX_TG_BASE_CTR_W-1:0] base_wr_ctr,

    // Use-alternate counters and events
    input logic [`KX_TG_THREADS*`KX_TG_USE_ALT_W-1:0] use_alt,
    input logic                                       ev_valid,
    input logic                                       ev_thread,
    input logic [                   `KX_TG_SLOTS-1:0] ev_train,
    input logic [                   `KX_TG_SLOTS-1:0] ev_misp,
    input logic [                   `KX_TG_SLOTS-1:0] ev_alloc,
    input logic [                   `KX_TG_SLOTS-1:0] ev_fail
);

  localparam TABLES = `KX_TG_TABLES;
  localparam SLOTS = `KX_TG_SLOTS;
  localparam BANKS = `KX_TG_BANKS;
  localparam THREADS = `KX_TG_THREADS;
  localparam TAG_W = `KX_TG_TAG_W;
  localparam CTR_W = `KX_TG_CTR_W;
  localparam GEN_W = `KX_TG_GEN_W;
  localparam BCTR_W = `KX_TG_BASE_CTR_W;
  localparam UA_W = `KX_TG_USE_ALT_W;
  localparam PROV_W = `KX_TG_PROV_W;
  localparam SLOT_W = `KX_TG_REC_SLOT_W;

  // --------------------------------------------------------------------------
  // Known controls
  // --------------------------------------------------------------------------
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        stall_set,
        bank_wr_en,
        bank_wr_tag_en,
        base_wr_en,
        ev_valid,
        ev_train,
        ev_misp,
        ev_alloc,
        ev_fail,
        use_alt
      }
  ));

  // --------------------------------------------------------------------------
  // Commit shadow, C0 to C3
  // --------------------------------------------------------------------------
  logic             q1_valid;
  logic             q1_thread;
  logic [SLOTS-1:0] q1_slot_valid;
  logic [SLOTS-1:0] q1_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q1_valid <= 1'b0;
    end else begin
      q1_valid <= cmt_take;
    end
    q1_thread     <= s_cmt_thread;
    q1_slot_valid <= s_cmt_slot_valid;
    q1_taken      <= s_cmt_taken;
  end

  // Training slots and rule 3 from the record
  logic [SLOTS-1:0] c1_train;
  logic [SLOTS-1:0] c1_misp;
  logic [SLOTS-1:0] c1_need;
  logic [SLOTS-1:0] c1_alt_step;
  logic [SLOTS*PROV_W-1:0] c1_prov;
  logic [SLOTS*GEN_W-1:0] c1_gen;
  logic [SLOTS-1:0] c1_dirs_differ;
  logic [SLOTS-1:0] c1_pdir;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [PROV_W-1:0] prov;
      logic prov_new;
      logic prov_dir;
      logic alt_dir;
      logic live;
      logic pred_dir;
      prov = meta_rd_data[slot*SLOT_W+`KX_TG_REC_PROV_LSB+:PROV_W];
      prov_new = meta_rd_data[slot*SLOT_W+`KX_TG_REC_NEW];
      prov_dir = meta_rd_data[slot*SLOT_W+`KX_TG_REC_PDIR];
      alt_dir = meta_rd_data[slot*SLOT_W+`KX_TG_REC_ADIR];
      live = (slot == 0) ? q1_slot_valid[0] : q1_slot_valid[1] && !(q1_slot_valid[0] && q1_taken[0]);
      pred_dir = meta_rd_data[slot*SLOT_W+`KX_TG_REC_ALT] ? alt_dir : prov_dir;
      c1_train[slot] = q1_valid && meta_rd_valid && ctrl_en && live;
      c1_misp[slot] = c1_train[slot] && (pred_dir != q1_taken[slot]);
      c1_need[slot] = c1_misp[slot] && (prov != PROV_W'(TABLES));
      c1_alt_step[slot] = c1_train[slot] && (prov != `KX_TG_PROV_BASE) && prov_new &&
          (prov_dir != alt_dir);
      c1_prov[slot*PROV_W+:PROV_W] = prov;
      c1_gen[slot*GEN_W+:GEN_W] = meta_rd_data[slot*SLOT_W+`KX_TG_REC_GEN_LSB+:GEN_W];
      c1_dirs_differ[slot] = (prov_dir != alt_dir);
      c1_pdir[slot] = prov_dir;
    end
  end

  a_stall_rule :
  assert property (@(posedge clk) disable iff (!rst_n) stall_set == |c1_need);

  logic                    q2_valid;
  logic                    q2_thread;
  logic [       SLOTS-1:0] q2_train;
  logic [       SLOTS-1:0] q2_misp;
  logic [       SLOTS-1:0] q2_need;
  logic [       SLOTS-1:0] q2_alt_step;
  logic [       SLOTS-1:0] q2_taken;
  logic [SLOTS*PROV_W-1:0] q2_prov;
  logic [ SLOTS*GEN_W-1:0] q2_gen;
  logic [       SLOTS-1:0] q2_dirs_differ;
  logic [       SLOTS-1:0] q2_pdir;
  logic [ BANKS*IDX_W-1:0] q2_index;
  logic [ BANKS*TAG_W-1:0] q2_tag;
  logic [SLOTS*BASE_W-1:0] q2_base_index;

  logic                    q3_valid;
  logic                    q3_thread;
  logic [       SLOTS-1:0] q3_train;
  logic [       SLOTS-1:0] q3_misp;
  logic [       SLOTS-1:0] q3_need;
  logic [       SLOTS-1:0] q3_alt_step;
  logic [       SLOTS-1:0] q3_taken;
  logic [SLOTS*PROV_W-1:0] q3_prov;
  logic [ SLOTS*GEN_W-1:0] q3_gen;
  logic [       SLOTS-1:0] q3_dirs_differ;
  logic [       SLOTS-1:0] q3_pdir;
  logic [ BANKS*IDX_W-1:0] q3_index;
  logic [ BANKS*TAG_W-1:0] q3_tag;
  logic [SLOTS*BASE_W-1:0] q3_base_index;
  logic [       BANKS-1:0] q3_read_valid;
  logic [ BANKS*CTR_W-1:0] q3_read_ctr;
  logic [       BANKS-1:0] q3_read_useful;
  logic [ BANKS*GEN_W-1:0] q3_read_gen;
  logic [SLOTS*BCTR_W-1:0] q3_read_base;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q2_valid    <= 1'b0;
      q2_train    <= '0;
      q2_misp     <= '0;
      q2_need     <= '0;
      q2_alt_step <= '0;
      q3_valid    <= 1'b0;
      q3_train    <= '0;
      q3_misp     <= '0;
      q3_need     <= '0;
      q3_alt_step <= '0;
    end else begin
      q2_valid    <= q1_valid;
      q2_train    <= c1_train;
      q2_misp     <= c1_misp;
      q2_need     <= c1_need;
      q2_alt_step <= c1_alt_step;
      q3_valid    <= q2_valid;
      q3_train    <= q2_train;
      q3_misp     <= q2_misp;
      q3_need     <= q2_need;
      q3_alt_step <= q2_alt_step;
    end
    q2_thread      <= q1_thread;
    q2_taken       <= q1_taken;
    q2_prov        <= c1_prov;
    q2_gen         <= c1_gen;
    q2_dirs_differ <= c1_dirs_differ;
    q2_pdir        <= c1_pdir;
    q2_index       <= hash_index;
    q2_tag         <= hash_tag;
    q2_base_index  <= hash_base_index;
    q3_thread      <= q2_thread;
    q3_taken       <= q2_taken;
    q3_prov        <= q2_prov;
    q3_gen         <= q2_gen;
    q3_dirs_differ <= q2_dirs_differ;
    q3_pdir        <= q2_pdir;
    q3_index       <= q2_index;
    q3_tag         <= q2_tag;
    q3_base_index  <= q2_base_index;
    q3_read_valid  <= bank_cr_valid;
    q3_read_ctr    <= bank_cr_ctr;
    q3_read_useful <= bank_cr_useful;
    q3_read_gen    <= bank_cr_gen;
    q3_read_base   <= base_cr_ctr;
  end

  // --------------------------------------------------------------------------
  // C2 read addresses
  // --------------------------------------------------------------------------
  a_read_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      q2_valid |-> bank_cr_index == q2_index && base_cr_index == q2_base_index);

  // --------------------------------------------------------------------------
  // Entry view in C3
  // --------------------------------------------------------------------------
  // The copy of the last cycle's writes replaces a read that missed it.
  logic [       BANKS-1:0] last_en;
  logic [ BANKS*IDX_W-1:0] last_index;
  logic [       BANKS-1:0] last_valid;
  logic [ BANKS*CTR_W-1:0] last_ctr;
  logic [       BANKS-1:0] last_useful;
  logic [ BANKS*GEN_W-1:0] last_gen;
  logic [       SLOTS-1:0] last_base_en;
  logic [SLOTS*BASE_W-1:0] last_base_index;
  logic [SLOTS*BCTR_W-1:0] last_base_ctr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_en      <= '0;
      last_base_en <= '0;
    end else begin
      last_en      <= bank_wr_en;
      last_base_en <= base_wr_en;
    end
    last_index      <= bank_wr_index;
    last_valid      <= bank_wr_valid;
    last_ctr        <= bank_wr_ctr;
    last_useful     <= bank_wr_useful;
    last_gen        <= bank_wr_gen;
    last_base_index <= base_wr_index;
    last_base_ctr   <= base_wr_ctr;
  end

  logic [       BANKS-1:0] view_valid;
  logic [ BANKS*CTR_W-1:0] view_ctr;
  logic [       BANKS-1:0] view_useful;
  logic [ BANKS*GEN_W-1:0] view_gen;
  logic [SLOTS*BCTR_W-1:0] view_base;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      logic hit;
      hit = last_en[bank] && (last_index[bank*IDX_W+:IDX_W] == q3_index[bank*IDX_W+:IDX_W]);
      view_valid[bank] = hit ? last_valid[bank] : q3_read_valid[bank];
      view_ctr[bank*CTR_W+:CTR_W] = hit ? last_ctr[bank*CTR_W+:CTR_W] :
          q3_read_ctr[bank*CTR_W+:CTR_W];
      view_useful[bank] = hit ? last_useful[bank] : q3_read_useful[bank];
      view_gen[bank*GEN_W+:GEN_W] = hit ? last_gen[bank*GEN_W+:GEN_W] :
          q3_read_gen[bank*GEN_W+:GEN_W];
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      view_base[slot*BCTR_W+:BCTR_W] = q3_read_base[slot*BCTR_W+:BCTR_W];
      for (int source = 0; source < SLOTS; source++) begin
        if (last_base_en[source] && (last_base_index[source*BASE_W+:BASE_W] ==
                                     q3_base_index[slot*BASE_W+:BASE_W])) begin
          view_base[slot*BCTR_W+:BCTR_W] = last_base_ctr[source*BCTR_W+:BCTR_W];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  a_event_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ev_valid == q3_valid);

  a_event_thread :
  assert property (@(posedge clk) disable iff (!rst_n) ev_valid |-> ev_thread == q3_thread);

  a_event_train :
  assert property (@(posedge clk) disable iff (!rst_n) ev_train == q3_train && ev_misp == q3_misp);

  // Rule 3 runs exactly for the slots that raised the stall
  a_event_rule3 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ev_alloc | ev_fail) == q3_need && (ev_alloc & ev_fail) == '0);

  a_writes_in_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bank_wr_en != '0 || base_wr_en != '0) |-> q3_valid);

  // --------------------------------------------------------------------------
  // Writes of each slot
  // --------------------------------------------------------------------------
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    wire [PROV_W-1:0] prov = q3_prov[slot*PROV_W+:PROV_W];
    wire [GEN_W-1:0] gen = q3_gen[slot*GEN_W+:GEN_W];
    wire taken = q3_taken[slot];
    wire [BCTR_W-1:0] base = view_base[slot*BCTR_W+:BCTR_W];
    wire [BCTR_W-1:0] base_step = taken ? ((base == '1) ? base : base + 1'b1) :
        ((base == '0) ? base : base - 1'b1);
    wire base_shared = base_wr_en[1] && (q3_base_index[0+:BASE_W] == q3_base_index[BASE_W+:BASE_W]);

    logic [TABLES-1:0] longer;
    logic [TABLES-1:0] free;
    logic [TABLES-1:0] shortest;
    logic [TABLES-1:0] tag_en;

    always_comb begin
      shortest = '0;
      for (int index = 0; index < TABLES; index++) begin
        longer[index] = (32'(prov) <= index);
        free[index] = longer[index] &&
            !(view_valid[index*SLOTS+slot] && view_useful[index*SLOTS+slot]);
        tag_en[index] = bank_wr_tag_en[index*SLOTS+slot];
      end
      for (int index = TABLES - 1; index >= 0; index--) begin
        if (free[index]) begin
          shortest = TABLES'(1) << index;
        end
      end
    end

    a_alloc_choice :
    assert property (@(posedge clk) disable iff (!rst_n) tag_en == (q3_need[slot] ? shortest : '0));

    a_alloc_event :
    assert property (@(posedge clk) disable iff (!rst_n)
        ev_alloc[slot] == (tag_en != '0) && ev_fail[slot] == (q3_need[slot] && free == '0));

    a_base_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        base_wr_en[slot] |-> q3_train[slot] && prov == `KX_TG_PROV_BASE &&
        base_wr_index[slot*BASE_W+:BASE_W] == q3_base_index[slot*BASE_W+:BASE_W] &&
        base_wr_ctr[slot*BCTR_W+:BCTR_W] == base_step);

    // Slot 0 leaves a counter that slot 1 also trains to slot 1's write
    a_base_trained :
    assert property (@(posedge clk) disable iff (!rst_n)
        q3_train[slot] && prov == `KX_TG_PROV_BASE |->
        base_wr_en[slot] || (slot == 0 && base_shared));

    for (genvar index = 0; index < TABLES; index++) begin : g_table
      localparam int B = index * SLOTS + slot;

      wire [CTR_W-1:0] ctr = view_ctr[B*CTR_W+:CTR_W];
      wire [GEN_W-1:0] entry_gen = view_gen[B*GEN_W+:GEN_W];
      wire provider = q3_train[slot] && (32'(prov) == index + 1) && (entry_gen == gen);
      wire cleared = ev_fail[slot] && longer[index];
      wire [CTR_W-1:0] ctr_step = taken ? ((ctr == '1) ? ctr : ctr + 1'b1) :
          ((ctr == '0) ? ctr : ctr - 1'b1);

      a_write_index :
      assert property (@(posedge clk) disable iff (!rst_n)
          bank_wr_en[B] |-> bank_wr_index[B*IDX_W+:IDX_W] == q3_index[B*IDX_W+:IDX_W]);

      // Each write is exactly one of rule 1 and 2, an allocation or a clear
      a_write_kind :
      assert property (@(posedge clk) disable iff (!rst_n)
          bank_wr_en[B] == (provider || tag_en[index] || cleared) &&
          $onehot0(
          {provider, tag_en[index], cleared}
      ));

      a_write_provider :
      assert property (@(posedge clk) disable iff (!rst_n) provider |->
          bank_wr_valid[B] == view_valid[B] && bank_wr_gen[B*GEN_W+:GEN_W] == entry_gen &&
          bank_wr_ctr[B*CTR_W+:CTR_W] == ctr_step &&
          bank_wr_useful[B] == (q3_dirs_differ[slot] ? (q3_pdir[slot] == taken) :
                                view_useful[B]));

      a_write_alloc :
      assert property (@(posedge clk) disable iff (!rst_n) tag_en[index] |->
          bank_wr_valid[B] && !bank_wr_useful[B] &&
          bank_wr_gen[B*GEN_W+:GEN_W] == entry_gen + 1'b1 &&
          bank_wr_ctr[B*CTR_W+:CTR_W] == (taken ? `KX_TG_CTR_WEAK_T : `KX_TG_CTR_WEAK_NT) &&
          bank_wr_tag[B*TAG_W+:TAG_W] == q3_tag[B*TAG_W+:TAG_W]);

      a_write_clear :
      assert property (@(posedge clk) disable iff (!rst_n) cleared |->
          bank_wr_valid[B] == view_valid[B] && !bank_wr_useful[B] &&
          bank_wr_gen[B*GEN_W+:GEN_W] == entry_gen && bank_wr_ctr[B*CTR_W+:CTR_W] == ctr);
    end
  end

  a_base_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(base_wr_en == '1 &&
      base_wr_index[0+:BASE_W] == base_wr_index[BASE_W+:BASE_W]));

  // --------------------------------------------------------------------------
  // Use-alternate counters
  // --------------------------------------------------------------------------
  logic [THREADS*UA_W-1:0] last_use_alt;
  logic                    last_reset;
  logic                    last_valid_commit;
  logic                    last_thread;
  logic [             1:0] last_steps;

  always_ff @(posedge clk) begin
    last_reset        <= !rst_n;
    last_use_alt      <= use_alt;
    last_valid_commit <= q3_valid;
    last_thread       <= q3_thread;
    last_steps        <= 2'(q3_alt_step[0]) + 2'(q3_alt_step[1]);
  end

  a_use_alt_reset :
  assert property (@(posedge clk) disable iff (!rst_n) last_reset |-> use_alt == {THREADS{`KX_TG_USE_ALT_RESET}});

  for (genvar thread = 0; thread < THREADS; thread++) begin : g_use_alt
    wire [UA_W-1:0] current = use_alt[thread*UA_W+:UA_W];
    wire [UA_W-1:0] previous = last_use_alt[thread*UA_W+:UA_W];
    wire [UA_W:0] distance = (current >= previous) ? {1'b0, current - previous} : {1'b0, previous - current};
    wire [1:0] allowed = (last_valid_commit && last_thread == thread) ? last_steps : 2'd0;

    // A wrap would show as a distance of 15
    a_use_alt_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        !last_reset |-> distance <= (UA_W + 1)'(allowed));
  end

endmodule

bind kx_tg_update kx_tg_update_chk #(
    .BASE_W(BASE_W),
    .IDX_W (IDX_W),
    .REC_W (REC_W)
) u_update_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .cmt_take        (cmt_take),
    .s_cmt_thread    (s_cmt_thread),
    .s_cmt_slot_valid(s_cmt_slot_valid),
    .s_cmt_taken     (s_cmt_taken),
    .meta_rd_valid   (meta_rd_valid),
    .meta_rd_data    (meta_rd_data),
    .ctrl_en         (ctrl_en),
    .stall_set       (stall_set),
    .hash_base_index (hash_base_index),
    .hash_index      (hash_index),
    .hash_tag        (hash_tag),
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
