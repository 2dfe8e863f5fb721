// ============================================================================
// tb_kx_tg_update.sv : Training unit testbench
// ============================================================================

`timescale 1ns / 1ps

`include "kx_tg_params.vh"

module tb_kx_tg_update;

  localparam BASE_W = `KX_TG_BASE_W;
  localparam IDX_W = `KX_TG_IDX_W;
  localparam FTQ_DEPTH = `KX_TG_FTQ_DEPTH;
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
  localparam OFF_W = `KX_TG_OFF_W;
  localparam PC_W = `KX_TG_BLOCK_W;
  localparam ADDR_W = `KX_TG_PC_W;
  localparam FTQ_W = `KX_TG_FTQ_W;
  localparam INDEX_W = `KX_TG_FTQ_IDX_W;
  localparam SLOT_W = `KX_TG_REC_SLOT_W;
  localparam FOLD_W = IDX_W + TAG_W;
  localparam REC_W = `KX_TG_REC_FOLD_LSB + TABLES * FOLD_W;
  localparam ENTRIES = 1 << IDX_W;
  localparam COUNTERS = 1 << BASE_W;
  localparam RECORDS = 1 << INDEX_W;

  // --------------------------------------------------------------------------
  // Clock, reset and test selection
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  string test_name;
  int seed;
  int errors = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // The stimulus and the scoreboard keep their own error counts
  int board_errors = 0;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  task automatic board_fail(input string message);
    board_errors++;
    if (board_errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // --------------------------------------------------------------------------
  // Device ports
  // --------------------------------------------------------------------------
  logic                    cmt_take = 1'b0;
  logic                    s_cmt_thread = 1'b0;
  logic [       FTQ_W-1:0] s_cmt_ftq = '0;
  logic [        PC_W-1:0] s_cmt_pc = '0;
  logic [       SLOTS-1:0] s_cmt_slot_valid = '0;
  logic [ SLOTS*OFF_W-1:0] s_cmt_slot_off = '0;
  logic [       SLOTS-1:0] s_cmt_taken = '0;

  logic                    meta_rd_en;
  logic                    meta_rd_thread;
  logic [     INDEX_W-1:0] meta_rd_index;
  logic                    meta_rd_valid;
  logic [       REC_W-1:0] meta_rd_data;

  logic                    ctrl_en = 1'b1;
  logic                    stall_set;

  logic [ BANKS*IDX_W-1:0] bank_cr_index;
  logic [       BANKS-1:0] bank_cr_valid;
  logic [ BANKS*CTR_W-1:0] bank_cr_ctr;
  logic [       BANKS-1:0] bank_cr_useful;
  logic [ BANKS*GEN_W-1:0] bank_cr_gen;
  logic [       BANKS-1:0] bank_wr_en;
  logic [ BANKS*IDX_W-1:0] bank_wr_index;
  logic [       BANKS-1:0] bank_wr_valid;
  logic [ BANKS*CTR_W-1:0] bank_wr_ctr;
  logic [       BANKS-1:0] bank_wr_useful;
  logic [ BANKS*GEN_W-1:0] bank_wr_gen;
  logic [       BANKS-1:0] bank_wr_tag_en;
  logic [ BANKS*TAG_W-1:0] bank_wr_tag;

  logic [SLOTS*BASE_W-1:0] base_cr_index;
  logic [SLOTS*BCTR_W-1:0] base_cr_ctr;
  logic [       SLOTS-1:0] base_wr_en;
  logic [SLOTS*BASE_W-1:0] base_wr_index;
  logic [SLOTS*BCTR_W-1:0] base_wr_ctr;

  logic [THREADS*UA_W-1:0] use_alt;
  logic                    ev_valid;
  logic                    ev_thread;
  logic [       SLOTS-1:0] ev_train;
  logic [       SLOTS-1:0] ev_misp;
  logic [       SLOTS-1:0] ev_alloc;
  logic [       SLOTS-1:0] ev_fail;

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
  // Transactions
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                        thread;
    logic [FTQ_W-1:0]            ftq;
    logic [PC_W-1:0]             pc;
    logic [SLOTS-1:0]            slot_valid;
    logic [SLOTS-1:0][OFF_W-1:0] off;
    logic [SLOTS-1:0]            taken;
  } commit_t;

  typedef struct packed {
    logic [PROV_W-1:0] prov;
    logic [GEN_W-1:0]  gen;
    logic              prov_new;
    logic              alt;
    logic              pdir;
    logic              adir;
  } slot_rec_t;

  typedef struct packed {
    slot_rec_t [SLOTS-1:0]        slot;
    logic [TABLES-1:0][IDX_W-1:0] fi;
    logic [TABLES-1:0][TAG_W-1:0] fc;
  } record_t;

  function automatic logic [REC_W-1:0] encode(input record_t rec);
    logic [REC_W-1:0] data = '0;
    for (int s = 0; s < SLOTS; s++) begin
      data[s*SLOT_W+`KX_TG_REC_PROV_LSB+:PROV_W] = rec.slot[s].prov;
      data[s*SLOT_W+`KX_TG_REC_GEN_LSB+:GEN_W] = rec.slot[s].gen;
      data[s*SLOT_W+`KX_TG_REC_NEW] = rec.slot[s].prov_new;
      data[s*SLOT_W+`KX_TG_REC_ALT] = rec.slot[s].alt;
      data[s*SLOT_W+`KX_TG_REC_PDIR] = rec.slot[s].pdir;
      data[s*SLOT_W+`KX_TG_REC_ADIR] = rec.slot[s].adir;
    end
    for (int i = 0; i < TABLES; i++) begin
      data[`KX_TG_REC_FOLD_LSB+i*FOLD_W+:IDX_W] = rec.fi[i];
      data[`KX_TG_REC_FOLD_LSB+i*FOLD_W+IDX_W+:TAG_W] = rec.fc[i];
    end
    return data;
  endfunction

  function automatic record_t decode(input logic [REC_W-1:0] data);
    record_t rec;
    for (int s = 0; s < SLOTS; s++) begin
      rec.slot[s].prov = data[s*SLOT_W+`KX_TG_REC_PROV_LSB+:PROV_W];
      rec.slot[s].gen = data[s*SLOT_W+`KX_TG_REC_GEN_LSB+:GEN_W];
      rec.slot[s].prov_new = data[s*SLOT_W+`KX_TG_REC_NEW];
      rec.slot[s].alt = data[s*SLOT_W+`KX_TG_REC_ALT];
      rec.slot[s].pdir = data[s*SLOT_W+`KX_TG_REC_PDIR];
      rec.slot[s].adir = data[s*SLOT_W+`KX_TG_REC_ADIR];
    end
    for (int i = 0; i < TABLES; i++) begin
      rec.fi[i] = data[`KX_TG_REC_FOLD_LSB+i*FOLD_W+:IDX_W];
      rec.fc[i] = data[`KX_TG_REC_FOLD_LSB+i*FOLD_W+IDX_W+:TAG_W];
    end
    return rec;
  endfunction

  // --------------------------------------------------------------------------
  // Reference hashes
  // --------------------------------------------------------------------------
  // Table numbers run 1 to 4, and bank (table - 1) * 2 + slot holds them.
  function automatic int bank_of(input int table_number, input int s);
    return (table_number - 1) * SLOTS + s;
  endfunction

  function automatic logic [ADDR_W-1:0] branch(input commit_t cm, input int s);
    return {cm.pc, cm.off[s]};
  endfunction

  function automatic logic [IDX_W-1:0] spec_index(
      input commit_t cm, input int s, input int table_number, input logic [IDX_W-1:0] fi);
    logic [ADDR_W-1:0] p = branch(cm, s);
    logic [ IDX_W-1:0] thread_bit = IDX_W'(cm.thread) << (IDX_W - 1);
    return p[0+:IDX_W] ^ p[IDX_W+table_number+:IDX_W] ^ fi ^ thread_bit;
  endfunction

  function automatic logic [TAG_W-1:0] spec_tag(input commit_t cm, input int s,
                                                input int table_number, input logic [TAG_W-1:0] fc);
    logic [ADDR_W-1:0] p = branch(cm, s);
    logic [ TAG_W-1:0] thread_bit = TAG_W'(cm.thread) << (TAG_W - 1);
    return p[0+:TAG_W] ^ p[TAG_W+2*table_number+:TAG_W] ^ fc ^ thread_bit;
  endfunction

  function automatic logic [BASE_W-1:0] spec_base(input commit_t cm, input int s);
    logic [ADDR_W-1:0] p = branch(cm, s);
    logic [BASE_W-1:0] thread_bit = BASE_W'(cm.thread) << (BASE_W - 1);
    return p[0+:BASE_W] ^ p[BASE_W+:BASE_W] ^ thread_bit;
  endfunction

  // Index fold that puts slot 0 of a commit on a chosen entry
  function automatic logic [IDX_W-1:0] fold_for(input commit_t cm, input int table_number,
                                                input logic [IDX_W-1:0] target);
    return spec_index(cm, 0, table_number, '0) ^ target;
  endfunction

  // --------------------------------------------------------------------------
  // Behavioural banks, base table and record file
  // --------------------------------------------------------------------------
  logic                          bank_valid           [   BANKS] [ENTRIES];
  logic [  CTR_W-1:0]            bank_ctr             [   BANKS] [ENTRIES];
  logic                          bank_useful          [   BANKS] [ENTRIES];
  logic [  GEN_W-1:0]            bank_gen             [   BANKS] [ENTRIES];
  logic [  TAG_W-1:0]            bank_tag             [   BANKS] [ENTRIES];
  logic [ BCTR_W-1:0]            base_ctr             [COUNTERS];

  logic                          record_valid         [ THREADS] [RECORDS];
  logic [  REC_W-1:0]            record_data          [ THREADS] [RECORDS];

  // Direct entry writes of the bench, applied at the next edge
  logic [  BANKS-1:0]            poke_en = '0;
  logic [  IDX_W-1:0]            poke_index = '0;
  logic [  BANKS-1:0]            poke_valid = '0;
  logic [  BANKS-1:0][CTR_W-1:0] poke_ctr = '0;
  logic [  BANKS-1:0]            poke_useful = '0;
  logic [  BANKS-1:0][GEN_W-1:0] poke_gen = '0;
  logic [  BANKS-1:0][TAG_W-1:0] poke_tag = '0;
  logic                          poke_base_en = 1'b0;
  logic [ BASE_W-1:0]            poke_base_index = '0;
  logic [ BCTR_W-1:0]            poke_base_ctr = '0;

  // Record writes of the bench
  logic                          rec_wr_en = 1'b0;
  logic                          rec_wr_thread = 1'b0;
  logic [INDEX_W-1:0]            rec_wr_index = '0;
  logic                          rec_wr_valid = 1'b0;
  logic [  REC_W-1:0]            rec_wr_data = '0;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic [IDX_W-1:0] index;
      index = bank_cr_index[b*IDX_W+:IDX_W];
      bank_cr_valid[b] = bank_valid[b][index];
      bank_cr_ctr[b*CTR_W+:CTR_W] = bank_ctr[b][index];
      bank_cr_useful[b] = bank_useful[b][index];
      bank_cr_gen[b*GEN_W+:GEN_W] = bank_gen[b][index];
    end
    for (int s = 0; s < SLOTS; s++) begin
      base_cr_ctr[s*BCTR_W+:BCTR_W] = base_ctr[base_cr_index[s*BASE_W+:BASE_W]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int e = 0; e < ENTRIES; e++) begin
          bank_valid[b][e]  <= 1'b0;
          bank_ctr[b][e]    <= '0;
          bank_useful[b][e] <= 1'b0;
          bank_gen[b][e]    <= '0;
        end
      end
      for (int e = 0; e < COUNTERS; e++) begin
        base_ctr[e] <= `KX_TG_BASE_RESET;
      end
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        logic [IDX_W-1:0] index;
        index = bank_wr_index[b*IDX_W+:IDX_W];
        if (bank_wr_en[b]) begin
          bank_valid[b][index]  <= bank_wr_valid[b];
          bank_ctr[b][index]    <= bank_wr_ctr[b*CTR_W+:CTR_W];
          bank_useful[b][index] <= bank_wr_useful[b];
          bank_gen[b][index]    <= bank_wr_gen[b*GEN_W+:GEN_W];
        end
        if (bank_wr_tag_en[b]) begin
          bank_tag[b][index] <= bank_wr_tag[b*TAG_W+:TAG_W];
        end
        if (poke_en[b]) begin
          bank_valid[b][poke_index]  <= poke_valid[b];
          bank_ctr[b][poke_index]    <= poke_ctr[b];
          bank_useful[b][poke_index] <= poke_useful[b];
          bank_gen[b][poke_index]    <= poke_gen[b];
          bank_tag[b][poke_index]    <= poke_tag[b];
        end
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (base_wr_en[s]) begin
          base_ctr[base_wr_index[s*BASE_W+:BASE_W]] <= base_wr_ctr[s*BCTR_W+:BCTR_W];
        end
      end
      if (poke_base_en) begin
        base_ctr[poke_base_index] <= poke_base_ctr;
      end
    end
  end

  // The read port gives noise outside a commit, which the unit must ignore
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < THREADS; t++) begin
        for (int r = 0; r < RECORDS; r++) begin
          record_valid[t][r] <= 1'b0;
        end
      end
      meta_rd_valid <= 1'(($urandom));
      meta_rd_data  <= {$urandom, $urandom, $urandom, $urandom};
    end else begin
      if (rec_wr_en) begin
        record_valid[rec_wr_thread][rec_wr_index] <= rec_wr_valid;
        record_data[rec_wr_thread][rec_wr_index]  <= rec_wr_data;
      end
      if (meta_rd_en) begin
        meta_rd_valid <= record_valid[meta_rd_thread][meta_rd_index] &&
            (32'(meta_rd_index) < FTQ_DEPTH) && !(rec_wr_en && rec_wr_thread == meta_rd_thread &&
            rec_wr_index == meta_rd_index);
        meta_rd_data <= record_data[meta_rd_thread][meta_rd_index];
      end else begin
        meta_rd_valid <= 1'(($urandom));
        meta_rd_data  <= {$urandom, $urandom, $urandom, $urandom};
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reference state and training rules
  // --------------------------------------------------------------------------
  logic                ref_valid         [   BANKS]           [ENTRIES];
  logic   [ CTR_W-1:0] ref_ctr           [   BANKS]           [ENTRIES];
  logic                ref_useful        [   BANKS]           [ENTRIES];
  logic   [ GEN_W-1:0] ref_gen           [   BANKS]           [ENTRIES];
  logic   [ TAG_W-1:0] ref_tag           [   BANKS]           [ENTRIES];
  logic   [BCTR_W-1:0] ref_base          [COUNTERS];
  int                  ref_use_alt       [ THREADS];
  bit                  ref_ready = 1'b0;

  // Entry touches of the last application, compared at the next edge
  int                  touch_bank        [       $];
  int                  touch_index       [       $];
  int                  touch_base        [       $];

  // Cycle of the last application that touched each entry
  longint              apply_cycle = 0;
  longint              last_apply_cycle  [   BANKS]           [ENTRIES];

  // Figures of one run
  int                  n_commit = 0;
  int                  n_train = 0;
  int                  n_misp = 0;
  int                  n_alloc = 0;
  int                  n_fail = 0;
  int                  n_stall = 0;
  int                  n_fwd_1 = 0;
  int                  n_fwd_2 = 0;
  int                  n_base_shared = 0;
  int                  n_alt_up = 0;
  int                  n_alt_down = 0;
  int                  n_alt_sat = 0;
  int                  n_gen_miss = 0;
  int                  n_reset = 0;

  // Event counts of the device, per thread
  int                  ev_count_train    [ THREADS] = '{0, 0};
  int                  ev_count_misp     [ THREADS] = '{0, 0};
  int                  ev_count_alloc    [ THREADS] = '{0, 0};
  int                  ev_count_fail     [ THREADS] = '{0, 0};

  function automatic logic [CTR_W-1:0] step_ctr(input logic [CTR_W-1:0] value, input logic up);
    if (up) return (value == 7) ? value : value + 1;
    return (value == 0) ? value : value - 1;
  endfunction

  function automatic logic [BCTR_W-1:0] step_base(input logic [BCTR_W-1:0] value, input logic up);
    if (up) return (value == 3) ? value : value + 1;
    return (value == 0) ? value : value - 1;
  endfunction

  function automatic bit slot_live(input commit_t cm, input int s);
    if (s == 0) return cm.slot_valid[0];
    return cm.slot_valid[1] && !(cm.slot_valid[0] && cm.taken[0]);
  endfunction

  function automatic bit predicted(input slot_rec_t f);
    return f.alt ? f.adir : f.pdir;
  endfunction

  task automatic note_touch(input int b, input int index);
    touch_bank.push_back(b);
    touch_index.push_back(index);
    if (last_apply_cycle[b][index] == apply_cycle - 1) n_fwd_1++;
    if (last_apply_cycle[b][index] == apply_cycle - 2) n_fwd_2++;
    last_apply_cycle[b][index] = apply_cycle;
  endtask

  // Rules 1 to 3 for one commit, slot 0 first
  task automatic ref_apply(input commit_t cm, input bit record_ok, input bit enabled,
                           input record_t rec, output logic [SLOTS-1:0] train,
                           output logic [SLOTS-1:0] misp, output logic [SLOTS-1:0] alloc,
                           output logic [SLOTS-1:0] failed);
    logic [BASE_W-1:0] base_index [SLOTS];
    logic [BCTR_W-1:0] base_before[SLOTS];
    logic [ SLOTS-1:0] base_write;
    logic [BCTR_W-1:0] base_result[SLOTS];
    train = '0;
    misp = '0;
    alloc = '0;
    failed = '0;
    base_write = '0;
    for (int s = 0; s < SLOTS; s++) begin
      base_index[s]  = spec_base(cm, s);
      base_before[s] = ref_base[base_index[s]];
      base_result[s] = '0;
    end
    for (int s = 0; s < SLOTS; s++) begin
      slot_rec_t f = rec.slot[s];
      logic o = cm.taken[s];
      logic [IDX_W-1:0] index[TABLES+1];
      if (!(record_ok && enabled && slot_live(cm, s))) continue;
      train[s] = 1'b1;
      for (int i = 1; i <= TABLES; i++) index[i] = spec_index(cm, s, i, rec.fi[i-1]);

      // Rules 1 and 2
      if (f.prov == 0) begin
        base_write[s]  = 1'b1;
        base_result[s] = step_base(base_before[s], o);
      end else if (f.prov <= TABLES) begin
        int b = bank_of(f.prov, s);
        int e = index[f.prov];
        if (ref_gen[b][e] == f.gen) begin
          ref_ctr[b][e] = step_ctr(ref_ctr[b][e], o);
          if (f.pdir != f.adir) ref_useful[b][e] = (f.pdir == o);
          note_touch(b, e);
        end else begin
          n_gen_miss++;
        end
      end
      if (f.prov != 0 && f.prov_new && f.pdir != f.adir) begin
        int t = cm.thread;
        if (f.adir == o) begin
          n_alt_up++;
          if (ref_use_alt[t] == 15) n_alt_sat++;
          else ref_use_alt[t]++;
        end else begin
          n_alt_down++;
          if (ref_use_alt[t] == 0) n_alt_sat++;
          else ref_use_alt[t]--;
        end
      end

      // Rule 3
      if (predicted(f) != o) begin
        misp[s] = 1'b1;
        if (f.prov != TABLES) begin
          int chosen = 0;
          for (int i = 1; i <= TABLES; i++) begin
            int b = bank_of(i, s);
            if (i > f.prov && chosen == 0 &&
                (!ref_valid[b][index[i]] || !ref_useful[b][index[i]])) begin
              chosen = i;
            end
          end
          if (chosen != 0) begin
            int b = bank_of(chosen, s);
            int e = index[chosen];
            ref_valid[b][e] = 1'b1;
            ref_tag[b][e] = spec_tag(cm, s, chosen, rec.fc[chosen-1]);
            ref_gen[b][e] = ref_gen[b][e] + 1;
            ref_ctr[b][e] = o ? `KX_TG_CTR_WEAK_T : `KX_TG_CTR_WEAK_NT;
            ref_useful[b][e] = 1'b0;
            note_touch(b, e);
            alloc[s] = 1'b1;
          end else begin
            for (int i = f.prov + 1; i <= TABLES; i++) begin
              ref_useful[bank_of(i, s)][index[i]] = 1'b0;
              note_touch(bank_of(i, s), index[i]);
            end
            failed[s] = 1'b1;
          end
        end
      end
    end

    // Base counters, slot 1 last and from the value before the commit
    if (base_write == '1 && base_index[0] == base_index[1]) n_base_shared++;
    for (int s = 0; s < SLOTS; s++) begin
      if (base_write[s]) begin
        ref_base[base_index[s]] = base_result[s];
        touch_base.push_back(base_index[s]);
      end
    end
  endtask

  task automatic ref_reset();
    for (int b = 0; b < BANKS; b++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        ref_valid[b][e] = 1'b0;
        ref_ctr[b][e] = '0;
        ref_useful[b][e] = 1'b0;
        ref_gen[b][e] = '0;
        last_apply_cycle[b][e] = -10;
      end
    end
    for (int e = 0; e < COUNTERS; e++) ref_base[e] = `KX_TG_BASE_RESET;
    for (int t = 0; t < THREADS; t++) ref_use_alt[t] = 8;
    touch_bank.delete();
    touch_index.delete();
    touch_base.delete();
    ref_ready = 1'b1;
  endtask

  task automatic compare_entry(input int b, input int e);
    if (bank_valid[b][e] !== ref_valid[b][e] || bank_useful[b][e] !== ref_useful[b][e] ||
        bank_gen[b][e] !== ref_gen[b][e] || bank_ctr[b][e] !== ref_ctr[b][e] ||
        (ref_valid[b][e] && bank_tag[b][e] !== ref_tag[b][e])) begin
      board_fail($sformatf(
                 "bank %0d entry %0d is v%0b c%0d u%0b g%0d t%03h",
                 b,
                 e,
                 bank_valid[b][e],
                 bank_ctr[b][e],
                 bank_useful[b][e],
                 bank_gen[b][e],
                 bank_tag[b][e]
                 ));
      board_fail($sformatf(
                 "bank %0d entry %0d expected v%0b c%0d u%0b g%0d t%03h",
                 b,
                 e,
                 ref_valid[b][e],
                 ref_ctr[b][e],
                 ref_useful[b][e],
                 ref_gen[b][e],
                 ref_tag[b][e]
                 ));
    end
  endtask

  task automatic compare_base(input int e);
    if (base_ctr[e] !== ref_base[e]) begin
      board_fail($sformatf("base counter %0d is %0d, expected %0d", e, base_ctr[e], ref_base[e]));
    end
  endtask

  task automatic compare_all();
    for (int b = 0; b < BANKS; b++) begin
      for (int e = 0; e < ENTRIES; e++) compare_entry(b, e);
    end
    for (int e = 0; e < COUNTERS; e++) compare_base(e);
  endtask

  // --------------------------------------------------------------------------
  // Scoreboard
  // --------------------------------------------------------------------------
  typedef struct {
    bit               valid;
    commit_t          cm;
    bit               record_ok;
    bit               enabled;
    logic [REC_W-1:0] data;
  } stage_t;

  stage_t stage_1;
  stage_t stage_2;
  stage_t stage_3;

  logic   reset_seen = 1'b0;
  logic   compare_request = 1'b0;

  always @(posedge clk) begin
    // Every control output is quiet in the cycle after a reset edge
    if (reset_seen && (bank_wr_en !== '0 || base_wr_en !== '0 || stall_set !== 1'b0 ||
                       ev_valid !== 1'b0 || ev_train !== '0 || use_alt !== 8'h88)) begin
      board_fail("control outputs active after a reset edge");
    end
    reset_seen <= !rst_n;

    // Writes of the last application have landed
    if (ref_ready) begin
      while (touch_bank.size() > 0) begin
        compare_entry(touch_bank.pop_front(), touch_index.pop_front());
      end
      while (touch_base.size() > 0) compare_base(touch_base.pop_front());
      if (cycle % 512 == 0 || compare_request) compare_all();
      for (int t = 0; t < THREADS; t++) begin
        if (use_alt[t*UA_W+:UA_W] !== UA_W'(ref_use_alt[t])) begin
          board_fail($sformatf(
                     "use-alternate counter %0d is %0d, expected %0d",
                     t,
                     use_alt[t*UA_W+:UA_W],
                     ref_use_alt[t]
                     ));
        end
      end
    end

    if (!rst_n) begin
      ref_reset();
      stage_1.valid = 1'b0;
      stage_2.valid = 1'b0;
      stage_3.valid = 1'b0;
    end else begin
      logic [SLOTS-1:0] train;
      logic [SLOTS-1:0] misp;
      logic [SLOTS-1:0] alloc;
      logic [SLOTS-1:0] failed;
      logic expect_stall;

      // C3 of the last cycle
      train  = '0;
      misp   = '0;
      alloc  = '0;
      failed = '0;
      if (stage_3.valid) begin
        apply_cycle = cycle;
        ref_apply(stage_3.cm, stage_3.record_ok, stage_3.enabled, decode(stage_3.data), train, misp,
                  alloc, failed);
        n_commit++;
        n_train += $countones(train);
        n_misp += $countones(misp);
        n_alloc += $countones(alloc);
        n_fail += $countones(failed);
      end
      if ({ev_train, ev_misp, ev_alloc, ev_fail} !== {train, misp, alloc, failed}) begin
        board_fail($sformatf(
                   "events train %b misp %b alloc %b fail %b, expected %b %b %b %b",
                   ev_train,
                   ev_misp,
                   ev_alloc,
                   ev_fail,
                   train,
                   misp,
                   alloc,
                   failed
                   ));
      end
      if ({train, misp, alloc, failed} != '0 &&
          (ev_valid !== 1'b1 || ev_thread !== stage_3.cm.thread)) begin
        board_fail($sformatf("event valid %b thread %b", ev_valid, ev_thread));
      end
      if (ev_valid === 1'b1) begin
        ev_count_train[ev_thread] += $countones(ev_train);
        ev_count_misp[ev_thread] += $countones(ev_misp);
        ev_count_alloc[ev_thread] += $countones(ev_alloc);
        ev_count_fail[ev_thread] += $countones(ev_fail);
      end

      // Pokes land with this edge
      for (int b = 0; b < BANKS; b++) begin
        if (poke_en[b]) begin
          ref_valid[b][poke_index] = poke_valid[b];
          ref_ctr[b][poke_index] = poke_ctr[b];
          ref_useful[b][poke_index] = poke_useful[b];
          ref_gen[b][poke_index] = poke_gen[b];
          ref_tag[b][poke_index] = poke_tag[b];
          touch_bank.push_back(b);
          touch_index.push_back(poke_index);
        end
      end
      if (poke_base_en) begin
        ref_base[poke_base_index] = poke_base_ctr;
        touch_base.push_back(poke_base_index);
      end

      stage_3 = stage_2;

      // C1 of the last cycle: record, enable and the stall
      stage_2 = stage_1;
      expect_stall = 1'b0;
      if (stage_1.valid) begin
        record_t rec;
        stage_2.record_ok = meta_rd_valid;
        stage_2.enabled = ctrl_en;
        stage_2.data = meta_rd_data;
        rec = decode(meta_rd_data);
        for (int s = 0; s < SLOTS; s++) begin
          if (meta_rd_valid && ctrl_en && slot_live(
                  stage_1.cm, s
              ) && predicted(
                  rec.slot[s]
              ) != stage_1.cm.taken[s] && rec.slot[s].prov != TABLES) begin
            expect_stall = 1'b1;
          end
        end
      end
      if (stall_set !== expect_stall) begin
        board_fail($sformatf("stall_set %b, expected %b", stall_set, expect_stall));
      end
      if (expect_stall) n_stall++;

      // C0 of the last cycle
      stage_1.valid = cmt_take;
      stage_1.cm.thread = s_cmt_thread;
      stage_1.cm.ftq = s_cmt_ftq;
      stage_1.cm.pc = s_cmt_pc;
      stage_1.cm.slot_valid = s_cmt_slot_valid;
      stage_1.cm.off = s_cmt_slot_off;
      stage_1.cm.taken = s_cmt_taken;
      if (cmt_take && (meta_rd_en !== 1'b1 || meta_rd_thread !== s_cmt_thread ||
                       meta_rd_index !== s_cmt_ftq[INDEX_W-1:0])) begin
        board_fail("record read does not follow the commit");
      end
      if (!cmt_take && meta_rd_en !== 1'b0) board_fail("record read without a commit");
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  logic first_cycle = 1'b0;

  task automatic next_cycle();
    @(posedge clk);
    cmt_take     <= 1'b0;
    rec_wr_en    <= 1'b0;
    poke_en      <= '0;
    poke_base_en <= 1'b0;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) next_cycle();
  endtask

  task automatic drive_commit(input commit_t cm);
    cmt_take         <= 1'b1;
    s_cmt_thread     <= cm.thread;
    s_cmt_ftq        <= cm.ftq;
    s_cmt_pc         <= cm.pc;
    s_cmt_slot_valid <= cm.slot_valid;
    s_cmt_slot_off   <= cm.off;
    s_cmt_taken      <= cm.taken;
  endtask

  task automatic write_record(input commit_t cm, input bit valid, input record_t rec);
    rec_wr_en     <= 1'b1;
    rec_wr_thread <= cm.thread;
    rec_wr_index  <= cm.ftq[INDEX_W-1:0];
    rec_wr_valid  <= valid;
    rec_wr_data   <= encode(rec);
  endtask

  task automatic do_reset(input int cycles);
    rst_n <= 1'b0;
    idle(cycles);
    rst_n <= 1'b1;
    n_reset++;
    // Cycle 0 takes no commit
    next_cycle();
  endtask

  // One entry in one bank, with the others unchanged
  task automatic poke_entry(input int b, input int e, input logic valid, input int ctr,
                            input logic useful, input int gen, input int tag);
    next_cycle();
    poke_en[b] <= 1'b1;
    poke_index <= IDX_W'(e);
    poke_valid[b] <= valid;
    poke_ctr[b] <= CTR_W'(ctr);
    poke_useful[b] <= useful;
    poke_gen[b] <= GEN_W'(gen);
    poke_tag[b] <= TAG_W'(tag);
  endtask

  task automatic poke_base(input int e, input int ctr);
    next_cycle();
    poke_base_en <= 1'b1;
    poke_base_index <= BASE_W'(e);
    poke_base_ctr <= BCTR_W'(ctr);
  endtask

  // Sequences: records first, one a cycle, then the commits with their gaps
  commit_t seq_cm       [$];
  record_t seq_rec      [$];
  bit      seq_rec_valid[$];
  int      seq_gap      [$];

  task automatic queue_commit(input commit_t cm, input record_t rec, input int gap = 1,
                              input bit rec_valid = 1'b1);
    seq_cm.push_back(cm);
    seq_rec.push_back(rec);
    seq_rec_valid.push_back(rec_valid);
    seq_gap.push_back(gap);
  endtask

  task automatic run_sequence();
    for (int k = 0; k < seq_cm.size(); k++) begin
      next_cycle();
      write_record(seq_cm[k], seq_rec_valid[k], seq_rec[k]);
    end
    for (int k = 0; k < seq_cm.size(); k++) begin
      if (k == 0) next_cycle();
      else idle(seq_gap[k]);
      drive_commit(seq_cm[k]);
    end
    idle(6);
    seq_cm.delete();
    seq_rec.delete();
    seq_rec_valid.delete();
    seq_gap.delete();
  endtask

  // --------------------------------------------------------------------------
  // Directed helpers
  // --------------------------------------------------------------------------
  int ftq_next = 0;

  function automatic commit_t make_commit(input bit thread, input logic [PC_W-1:0] pc,
                                          input logic [1:0] slot_valid, input int off_0,
                                          input int off_1, input logic [1:0] taken);
    commit_t cm;
    cm.thread = thread;
    cm.ftq = FTQ_W'(ftq_next);
    ftq_next = (ftq_next + 1) % FTQ_DEPTH;
    cm.pc = pc;
    cm.slot_valid = slot_valid;
    cm.off[0] = OFF_W'(off_0);
    cm.off[1] = OFF_W'(off_1);
    cm.taken = taken;
    return cm;
  endfunction

  function automatic slot_rec_t make_slot(input int prov, input int gen, input bit prov_new,
                                          input bit alt, input bit pdir, input bit adir);
    slot_rec_t f;
    f.prov = PROV_W'(prov);
    f.gen = GEN_W'(gen);
    f.prov_new = prov_new;
    f.alt = alt;
    f.pdir = pdir;
    f.adir = adir;
    return f;
  endfunction

  // Slot 0 of the commit lands on entry 16 * table + 1 + spot of each table
  function automatic record_t make_record(input commit_t cm, input slot_rec_t f0,
                                          input slot_rec_t f1, input int spot = 0);
    record_t rec;
    rec.slot[0] = f0;
    rec.slot[1] = f1;
    for (int i = 1; i <= TABLES; i++) begin
      rec.fi[i-1] = fold_for(cm, i, IDX_W'(16 * i + 1 + spot));
      rec.fc[i-1] = TAG_W'(12'h100 * i + spot);
    end
    return rec;
  endfunction

  function automatic int entry_of(input commit_t cm, input record_t rec, input int s,
                                  input int table_number);
    return spec_index(cm, s, table_number, rec.fi[table_number-1]);
  endfunction

  task automatic expect_entry(input string what, input int b, input int e, input logic valid,
                              input int ctr, input logic useful, input int gen);
    if (bank_valid[b][e] !== valid || bank_ctr[b][e] !== CTR_W'(ctr) ||
        bank_useful[b][e] !== useful || bank_gen[b][e] !== GEN_W'(gen)) begin
      fail($sformatf(
           "%s: bank %0d entry %0d is v%0b c%0d u%0b g%0d, expected v%0b c%0d u%0b g%0d",
           what,
           b,
           e,
           bank_valid[b][e],
           bank_ctr[b][e],
           bank_useful[b][e],
           bank_gen[b][e],
           valid,
           ctr,
           useful,
           gen
           ));
    end
  endtask

  task automatic expect_base(input string what, input int e, input int ctr);
    if (base_ctr[e] !== BCTR_W'(ctr)) begin
      fail($sformatf("%s: base counter %0d is %0d, expected %0d", what, e, base_ctr[e], ctr));
    end
  endtask

  task automatic expect_use_alt(input string what, input int t, input int value);
    if (use_alt[t*UA_W+:UA_W] !== UA_W'(value)) begin
      fail($sformatf(
           "%s: use-alternate counter %0d is %0d, expected %0d",
           what,
           t,
           use_alt[t*UA_W+:UA_W],
           value
           ));
    end
  endtask

  task automatic expect_count(input string what, input int actual, input int expected);
    if (actual != expected) begin
      fail($sformatf("%s: %0d, expected %0d", what, actual, expected));
    end
  endtask

  // Event counts since the last mark
  int mark_train[THREADS];
  int mark_misp [THREADS];
  int mark_alloc[THREADS];
  int mark_fail [THREADS];

  task automatic clear_counts();
    for (int t = 0; t < THREADS; t++) begin
      mark_train[t] = ev_count_train[t];
      mark_misp[t]  = ev_count_misp[t];
      mark_alloc[t] = ev_count_alloc[t];
      mark_fail[t]  = ev_count_fail[t];
    end
  endtask

  function automatic int count_train(input int t);
    return ev_count_train[t] - mark_train[t];
  endfunction

  function automatic int count_misp(input int t);
    return ev_count_misp[t] - mark_misp[t];
  endfunction

  function automatic int count_alloc(input int t);
    return ev_count_alloc[t] - mark_alloc[t];
  endfunction

  function automatic int count_fail(input int t);
    return ev_count_fail[t] - mark_fail[t];
  endfunction

  localparam logic [PC_W-1:0] PC_A = 34'h0_1234_5678;
  localparam logic [PC_W-1:0] PC_B = 34'h2_0F0F_3C3C;

  // --------------------------------------------------------------------------
  // Directed tests
  // --------------------------------------------------------------------------
  // Rule 1 on every table and on the base table, with saturation
  task automatic test_rule1();
    commit_t cm;
    record_t rec;
    int e[TABLES+1];
    cm  = make_commit(0, PC_A, 2'b01, 3, 0, 2'b01);
    rec = make_record(cm, make_slot(1, 2, 0, 0, 1, 1), make_slot(0, 0, 0, 0, 0, 0));
    for (int i = 1; i <= TABLES; i++) e[i] = entry_of(cm, rec, 0, i);
    poke_entry(bank_of(1, 0), e[1], 1, 5, 1, 2, 1);
    poke_entry(bank_of(2, 0), e[2], 1, 7, 0, 1, 2);
    poke_entry(bank_of(3, 0), e[3], 1, 0, 0, 3, 3);
    poke_entry(bank_of(4, 0), e[4], 1, 3, 1, 0, 4);
    poke_base(spec_base(cm, 0), 3);

    // T1 taken, T2 saturated taken, T3 saturated not taken, T4 not taken
    queue_commit(cm, rec);
    cm  = make_commit(0, PC_A, 2'b01, 3, 0, 2'b01);
    rec = make_record(cm, make_slot(2, 1, 0, 0, 1, 1), make_slot(0, 0, 0, 0, 0, 0));
    queue_commit(cm, rec, 3);
    cm  = make_commit(0, PC_A, 2'b01, 3, 0, 2'b00);
    rec = make_record(cm, make_slot(3, 3, 0, 0, 0, 0), make_slot(0, 0, 0, 0, 0, 0));
    queue_commit(cm, rec, 3);
    cm  = make_commit(0, PC_A, 2'b01, 3, 0, 2'b00);
    rec = make_record(cm, make_slot(4, 0, 0, 0, 0, 0), make_slot(0, 0, 0, 0, 0, 0));
    queue_commit(cm, rec, 3);

    // Base taken twice from 3 and then not taken
    cm  = make_commit(0, PC_A, 2'b01, 3, 0, 2'b01);
    rec = make_record(cm, make_slot(0, 0, 0, 0, 1, 1), make_slot(0, 0, 0, 0, 0, 0));
    queue_commit(cm, rec, 3);
    cm  = make_commit(0, PC_A, 2'b01, 3, 0, 2'b00);
    rec = make_record(cm, make_slot(0, 0, 0, 0, 0, 0), make_slot(0, 0, 0, 0, 0, 0));
    queue_commit(cm, rec, 3);
    run_sequence();

    expect_entry("T1 taken", bank_of(1, 0), e[1], 1, 6, 1, 2);
    expect_entry("T2 saturated", bank_of(2, 0), e[2], 1, 7, 0, 1);
    expect_entry("T3 saturated", bank_of(3, 0), e[3], 1, 0, 0, 3);
    expect_entry("T4 not taken", bank_of(4, 0), e[4], 1, 2, 1, 0);
    expect_base("base", spec_base(cm, 0), 2);
    expect_count("trained slots", count_train(0), 6);
    expect_count("mispredictions", count_misp(0), 0);
  endtask

  // Rule 2 useful bit, with and without a direction difference
  task automatic test_rule2_useful();
    commit_t cm;
    record_t rec;
    int e2;
    cm  = make_commit(1, PC_B, 2'b01, 5, 0, 2'b01);
    rec = make_record(cm, make_slot(2, 1, 0, 0, 1, 0), make_slot(0, 0, 0, 0, 0, 0));
    e2  = entry_of(cm, rec, 0, 2);
    poke_entry(bank_of(2, 0), e2, 1, 4, 0, 1, 7);

    // Provider right against the alternate sets the bit
    queue_commit(cm, rec);
    run_sequence();
    expect_entry("useful set", bank_of(2, 0), e2, 1, 5, 1, 1);

    // Equal directions leave it
    cm  = make_commit(1, PC_B, 2'b01, 5, 0, 2'b00);
    rec = make_record(cm, make_slot(2, 1, 0, 0, 1, 1), make_slot(0, 0, 0, 0, 0, 0));
    queue_commit(cm, rec);
    run_sequence();
    expect_entry("useful kept", bank_of(2, 0), e2, 1, 4, 1, 1);

    // Provider wrong against the alternate clears it
    cm  = make_commit(1, PC_B, 2'b01, 5, 0, 2'b00);
    rec = make_record(cm, make_slot(2, 1, 0, 0, 1, 0), make_slot(0, 0, 0, 0, 0, 0));
    queue_commit(cm, rec);
    run_sequence();
    expect_entry("useful cleared", bank_of(2, 0), e2, 1, 3, 0, 1);
  endtask

  // A commit whose two slots step the use-alternate counter of a thread
  task automatic queue_alt(input bit thread, input int gen, input bit slot_0, input bit up_0,
                           input bit slot_1, input bit up_1, input int gap = 1);
    commit_t   cm;
    record_t   rec;
    slot_rec_t f0;
    slot_rec_t f1;

    // Slot 0 resolves not taken so that slot 1 is live
    cm  = make_commit(thread, PC_A, {slot_1, slot_0}, 2, 9, 2'b10);
    f0  = make_slot(1, gen, 1, 1, up_0, !up_0);
    f1  = make_slot(2, gen, 1, 0, !up_1, up_1);
    rec = make_record(cm, f0, f1);
    queue_commit(cm, rec, gap);
  endtask

  task automatic test_use_alt();
    // One slot, both directions, and a provider of another generation
    queue_alt(0, 0, 1, 1, 0, 0);
    run_sequence();
    expect_use_alt("one up", 0, 9);
    expect_use_alt("other thread", 1, 8);
    queue_alt(0, 3, 1, 0, 0, 0);
    queue_alt(0, 3, 1, 0, 0, 0);
    run_sequence();
    expect_use_alt("two down, generation missed", 0, 7);

    // Both slots of one commit, back to back
    queue_alt(1, 0, 1, 1, 1, 1);
    queue_alt(1, 0, 1, 1, 1, 1);
    queue_alt(1, 0, 1, 1, 1, 0);
    run_sequence();
    expect_use_alt("both slots", 1, 12);

    // Not new or equal directions leave the counter
    begin
      commit_t cm;
      record_t rec;
      cm  = make_commit(1, PC_A, 2'b11, 2, 9, 2'b10);
      rec = make_record(cm, make_slot(1, 0, 0, 0, 1, 0), make_slot(2, 0, 1, 1, 1, 1));
      queue_commit(cm, rec);
      cm  = make_commit(1, PC_A, 2'b11, 2, 9, 2'b10);
      rec = make_record(cm, make_slot(0, 0, 1, 0, 1, 0), make_slot(0, 0, 1, 0, 1, 0));
      queue_commit(cm, rec);
      run_sequence();
      expect_use_alt("no step", 1, 12);
    end
  endtask

  task automatic test_use_alt_saturate();
    // Up to 15 from both slots, with the second slot of the last commit saturating
    for (int k = 0; k < 4; k++) queue_alt(0, 0, 1, 1, 1, 1);
    run_sequence();
    expect_use_alt("saturated high", 0, 15);

    // One step at either slot saturates alone
    queue_alt(0, 0, 1, 1, 0, 0);
    queue_alt(0, 0, 0, 0, 1, 1);
    run_sequence();
    expect_use_alt("single steps at 15", 0, 15);

    // At 15 slot 0 saturates and slot 1 steps down
    queue_alt(0, 0, 1, 1, 1, 0);
    run_sequence();
    expect_use_alt("high, up then down", 0, 14);
    queue_alt(0, 0, 1, 0, 1, 1);
    run_sequence();
    expect_use_alt("down then up", 0, 14);

    // Down to 0 and beyond
    for (int k = 0; k < 8; k++) queue_alt(0, 0, 1, 0, 1, 0);
    run_sequence();
    expect_use_alt("saturated low", 0, 0);
    queue_alt(0, 0, 1, 0, 0, 0);
    queue_alt(0, 0, 0, 0, 1, 0);
    run_sequence();
    expect_use_alt("single steps at 0", 0, 0);
    queue_alt(0, 0, 1, 0, 1, 1);
    run_sequence();
    expect_use_alt("low, down then up", 0, 1);
    queue_alt(0, 0, 1, 0, 1, 0);
    queue_alt(0, 0, 1, 1, 1, 0);
    run_sequence();
    expect_use_alt("low again", 0, 0);
    expect_use_alt("other thread", 1, 8);
  endtask

  // Rules 1 and 2 skip a provider of another generation, and rule 3 still runs
  task automatic test_gen_mismatch();
    commit_t cm;
    record_t rec;
    int e1;
    int e2;
    cm  = make_commit(0, PC_A, 2'b01, 7, 0, 2'b01);
    rec = make_record(cm, make_slot(1, 1, 0, 0, 0, 1), make_slot(0, 0, 0, 0, 0, 0));
    e1  = entry_of(cm, rec, 0, 1);
    e2  = entry_of(cm, rec, 0, 2);
    poke_entry(bank_of(1, 0), e1, 1, 2, 1, 2, 5);
    poke_entry(bank_of(2, 0), e2, 1, 6, 0, 3, 6);
    queue_commit(cm, rec);
    run_sequence();
    expect_entry("provider skipped", bank_of(1, 0), e1, 1, 2, 1, 2);
    expect_entry("allocated", bank_of(2, 0), e2, 1, 4, 0, 0);
    expect_count("allocations", count_alloc(0), 1);
  endtask

  // A provider allocated four times in the block's flight matches again
  task automatic test_gen_alias();
    commit_t old_cm;
    record_t old_rec;
    commit_t cm;
    record_t rec;
    int e1;
    old_cm = make_commit(0, PC_A, 2'b01, 4, 0, 2'b01);
    old_rec = make_record(old_cm, make_slot(1, 1, 0, 0, 1, 1), make_slot(0, 0, 0, 0, 0, 0));
    e1 = entry_of(old_cm, old_rec, 0, 1);
    poke_entry(bank_of(1, 0), e1, 1, 6, 0, 1, 9);

    // One reallocation: the old block misses the new owner
    cm = make_commit(0, PC_B, 2'b01, 4, 0, 2'b00);
    rec = make_record(cm, make_slot(0, 0, 0, 0, 1, 1), make_slot(0, 0, 0, 0, 0, 0));
    rec.fi[0] = spec_index(cm, 0, 1, '0) ^ IDX_W'(e1);
    queue_commit(cm, rec);
    queue_commit(old_cm, old_rec);
    run_sequence();
    expect_entry("one reallocation", bank_of(1, 0), e1, 1, 3, 0, 2);

    // Three more: the generation is back to 1 and the old block trains the owner
    for (int k = 0; k < 3; k++) begin
      cm = make_commit(0, PC_B, 2'b01, 4, 0, 2'b00);
      rec = make_record(cm, make_slot(0, 0, 0, 0, 1, 1), make_slot(0, 0, 0, 0, 0, 0));
      rec.fi[0] = spec_index(cm, 0, 1, '0) ^ IDX_W'(e1);
      queue_commit(cm, rec);
    end
    old_cm.ftq = FTQ_W'(ftq_next);
    ftq_next   = (ftq_next + 1) % FTQ_DEPTH;
    queue_commit(old_cm, old_rec);
    run_sequence();
    expect_entry("aliased", bank_of(1, 0), e1, 1, 4, 0, 1);
  endtask

  // Allocation into each table, skipping useful entries and taking invalid ones
  task automatic test_alloc_tables();
    commit_t cm;
    record_t rec;
    int e[TABLES+1];
    for (int prov = 0; prov < TABLES; prov++) begin
      for (int target = prov + 1; target <= TABLES; target++) begin
        cm = make_commit(1, PC_A ^ PC_W'(prov * 64 + target), 2'b01, 1, 0, 2'(target & 1));
        rec = make_record(
            cm,
            make_slot(
                prov, 0, 0, 0, !(target & 1), !(target & 1)
            ),
            make_slot(
                0, 0, 0, 0, 0, 0
            ),
            target
        );
        for (int i = 1; i <= TABLES; i++) e[i] = entry_of(cm, rec, 0, i);

        // Tables between the provider and the target are valid and useful,
        // and the target is invalid with a useful bit left set, or not useful.
        for (int i = prov + 1; i <= TABLES; i++) begin
          if (i < target) poke_entry(bank_of(i, 0), e[i], 1, 5, 1, 2, 0);
          else if (i == target) poke_entry(bank_of(i, 0), e[i], target & 1, 1, !(target & 1), 3, 0);
          else poke_entry(bank_of(i, 0), e[i], 0, 0, 0, 0, 0);
        end
        clear_counts();
        queue_commit(cm, rec);
        run_sequence();
        for (int i = prov + 1; i <= TABLES; i++) begin
          string what = $sformatf("provider %0d target %0d table %0d", prov, target, i);
          if (i < target) expect_entry(what, bank_of(i, 0), e[i], 1, 5, 1, 2);
          else if (i == target) expect_entry(what, bank_of(i, 0), e[i], 1, 3 + (target & 1), 0, 0);
          else expect_entry(what, bank_of(i, 0), e[i], 0, 0, 0, 0);
        end
        expect_count("allocation", count_alloc(1), 1);
        expect_count("failure", count_fail(1), 0);
      end
    end
  endtask

  // No free longer entry: useful bits cleared and a failure counted
  task automatic test_alloc_fail();
    commit_t cm;
    record_t rec;
    int e[TABLES+1];
    for (int prov = 0; prov <= TABLES; prov++) begin
      cm  = make_commit(0, PC_B ^ PC_W'(prov), 2'b01, 6, 0, 2'b01);
      rec = make_record(cm, make_slot(prov, 1, 0, 0, 0, 0), make_slot(0, 0, 0, 0, 0, 0), 5);
      for (int i = 1; i <= TABLES; i++) begin
        e[i] = entry_of(cm, rec, 0, i);
        poke_entry(bank_of(i, 0), e[i], 1, 2, 1, 1, 0);
      end
      clear_counts();
      queue_commit(cm, rec);
      run_sequence();
      for (int i = 1; i <= TABLES; i++) begin
        string what = $sformatf("provider %0d table %0d", prov, i);
        if (i == prov) expect_entry(what, bank_of(i, 0), e[i], 1, 3, 1, 1);
        else expect_entry(what, bank_of(i, 0), e[i], 1, 2, i < prov, 1);
      end
      expect_count("failure", count_fail(0), prov < TABLES);
      expect_count("allocation", count_alloc(0), 0);
      expect_count("misprediction", count_misp(0), 1);
    end
  endtask

  // Both slots allocate in one cycle, in their own banks
  task automatic test_alloc_both();
    commit_t cm;
    record_t rec;
    cm  = make_commit(0, PC_A, 2'b11, 2, 11, 2'b10);
    rec = make_record(cm, make_slot(0, 0, 0, 0, 1, 1), make_slot(1, 2, 0, 0, 0, 0), 7);
    poke_entry(bank_of(1, 1), entry_of(cm, rec, 1, 1), 1, 3, 0, 2, 0);
    poke_entry(bank_of(2, 1), entry_of(cm, rec, 1, 2), 1, 4, 1, 0, 0);
    clear_counts();
    queue_commit(cm, rec);
    run_sequence();
    expect_entry("slot 0 T1", bank_of(1, 0), entry_of(cm, rec, 0, 1), 1, 3, 0, 1);
    expect_entry("slot 1 T3", bank_of(3, 1), entry_of(cm, rec, 1, 3), 1, 4, 0, 1);
    expect_entry("slot 1 T2 kept", bank_of(2, 1), entry_of(cm, rec, 1, 2), 1, 4, 1, 0);
    expect_count("allocations", count_alloc(0), 2);
  endtask

  // Commits to one entry in c and c + gap, from one slot
  task automatic test_forward(input int gap);
    commit_t cm;
    record_t rec;
    int e1;
    int e2;
    int base;
    cm   = make_commit(0, PC_A, 2'b01, 8, 0, 2'b01);
    rec  = make_record(cm, make_slot(1, 0, 0, 0, 1, 1), make_slot(0, 0, 0, 0, 0, 0));
    e1   = entry_of(cm, rec, 0, 1);
    e2   = entry_of(cm, rec, 0, 2);
    base = spec_base(cm, 0);
    poke_entry(bank_of(1, 0), e1, 1, 4, 0, 0, 1);
    poke_entry(bank_of(2, 0), e2, 0, 0, 0, 3, 0);

    // Counter steps twice
    queue_commit(cm, rec);
    queue_commit(make_commit(0, PC_A, 2'b01, 8, 0, 2'b01), rec, gap);
    run_sequence();
    expect_entry("two steps", bank_of(1, 0), e1, 1, 6, 0, 0);

    // Allocation then a second allocation into the same not useful entry
    rec = make_record(cm, make_slot(1, 0, 0, 0, 1, 1), make_slot(0, 0, 0, 0, 0, 0));
    queue_commit(make_commit(0, PC_A, 2'b01, 8, 0, 2'b00), rec);
    queue_commit(make_commit(0, PC_A, 2'b01, 8, 0, 2'b00), rec, gap);
    run_sequence();
    expect_entry("two allocations", bank_of(2, 0), e2, 1, 3, 0, 1);

    // Allocation, training of the new owner with the new generation, and an
    // allocation choice that relies on the useful bit just set
    queue_commit(make_commit(0, PC_A, 2'b01, 8, 0, 2'b00), rec);
    rec = make_record(cm, make_slot(2, 2, 1, 0, 1, 0), make_slot(0, 0, 0, 0, 0, 0));
    queue_commit(make_commit(0, PC_A, 2'b01, 8, 0, 2'b01), rec, gap);
    rec = make_record(cm, make_slot(1, 0, 0, 0, 1, 1), make_slot(0, 0, 0, 0, 0, 0));
    queue_commit(make_commit(0, PC_A, 2'b01, 8, 0, 2'b00), rec, gap);
    run_sequence();
    expect_entry("new owner trained", bank_of(2, 0), e2, 1, 4, 1, 2);
    expect_entry("T3 allocated", bank_of(3, 0), entry_of(cm, rec, 0, 3), 1, 3, 0, 1);

    // Base counter twice
    poke_base(base, 1);
    rec = make_record(cm, make_slot(0, 0, 0, 0, 0, 0), make_slot(0, 0, 0, 0, 0, 0));
    queue_commit(make_commit(0, PC_A, 2'b01, 8, 0, 2'b01), rec);
    queue_commit(make_commit(0, PC_A, 2'b01, 8, 0, 2'b01), rec, gap);
    run_sequence();
    expect_base("base two steps", base, 3);
  endtask

  // Back-to-back commits of different slots: separate banks, one base counter
  task automatic test_forward_slots();
    commit_t a;
    commit_t b;
    record_t rec_a;
    record_t rec_b;
    int base;
    for (int gap = 1; gap <= 2; gap++) begin
      a = make_commit(0, PC_B, 2'b01, 4, 0, 2'b01);
      b = make_commit(0, PC_B, 2'b11, 1, 4, 2'b10);
      rec_a = make_record(a, make_slot(0, 0, 0, 0, 1, 1), make_slot(0, 0, 0, 0, 0, 0));
      rec_b = make_record(b, make_slot(0, 0, 0, 0, 0, 0), make_slot(0, 0, 0, 0, 1, 1));
      base = spec_base(a, 0);
      if (spec_base(b, 1) != base) fail("bench: slots do not share a base counter");
      poke_base(base, 0);
      poke_base(spec_base(b, 0), 2);
      queue_commit(a, rec_a);
      queue_commit(b, rec_b, gap);
      run_sequence();
      expect_base("slot 0 then slot 1", base, 2);
      expect_base("slot 0 of the second", spec_base(b, 0), 1);
    end

    // Both slots of one commit on one counter, then a commit that reads it
    for (int gap = 1; gap <= 2; gap++) begin
      a = make_commit(1, PC_A, 2'b11, 6, 6, 2'b10);
      rec_a = make_record(a, make_slot(0, 0, 0, 0, 0, 0), make_slot(0, 0, 0, 0, 1, 1));
      base = spec_base(a, 0);
      poke_base(base, 1);
      b = make_commit(1, PC_A, 2'b01, 6, 0, 2'b01);
      rec_b = make_record(b, make_slot(0, 0, 0, 0, 1, 1), make_slot(0, 0, 0, 0, 0, 0));
      queue_commit(a, rec_a);
      queue_commit(b, rec_b, gap);
      run_sequence();
      expect_base("shared then forwarded", base, 3);
    end
  endtask

  // Both slots on one base counter: slot 1 wins from the value before
  task automatic test_base_shared();
    commit_t cm;
    record_t rec;
    int base;
    cm   = make_commit(0, PC_A, 2'b11, 10, 10, 2'b10);
    rec  = make_record(cm, make_slot(0, 0, 0, 0, 0, 0), make_slot(0, 0, 0, 0, 0, 0));
    base = spec_base(cm, 0);
    poke_base(base, 1);
    queue_commit(cm, rec);
    run_sequence();
    expect_base("slot 1 taken wins", base, 2);

    cm  = make_commit(0, PC_A, 2'b11, 10, 10, 2'b00);
    rec = make_record(cm, make_slot(0, 0, 0, 0, 1, 1), make_slot(0, 0, 0, 0, 1, 1));
    queue_commit(cm, rec);
    run_sequence();
    expect_base("both not taken", base, 1);

    // Slot 1 with a tagged provider leaves slot 0's write
    cm  = make_commit(0, PC_A, 2'b11, 10, 10, 2'b00);
    rec = make_record(cm, make_slot(0, 0, 0, 0, 0, 0), make_slot(3, 0, 0, 0, 0, 0));
    queue_commit(cm, rec);
    run_sequence();
    expect_base("slot 0 alone", base, 0);
  endtask

  // CTRL.EN as it stands in C1 decides
  task automatic test_en_clear();
    commit_t cm;
    record_t rec;
    int e1;
    cm  = make_commit(0, PC_A, 2'b01, 12, 0, 2'b01);
    rec = make_record(cm, make_slot(1, 0, 1, 0, 0, 1), make_slot(0, 0, 0, 0, 0, 0));
    e1  = entry_of(cm, rec, 0, 1);
    poke_entry(bank_of(1, 0), e1, 1, 3, 0, 0, 0);
    clear_counts();

    // Clear in C1 only
    next_cycle();
    write_record(cm, 1, rec);
    next_cycle();
    drive_commit(cm);
    next_cycle();
    ctrl_en <= 1'b0;
    next_cycle();
    ctrl_en <= 1'b1;
    idle(6);
    expect_entry("clear in C1", bank_of(1, 0), e1, 1, 3, 0, 0);
    expect_count("trained", count_train(0), 0);

    // Clear in C0 and C2 only
    cm.ftq   = FTQ_W'(ftq_next);
    ftq_next = (ftq_next + 1) % FTQ_DEPTH;
    next_cycle();
    write_record(cm, 1, rec);
    next_cycle();
    drive_commit(cm);
    ctrl_en <= 1'b0;
    next_cycle();
    ctrl_en <= 1'b1;
    next_cycle();
    ctrl_en <= 1'b0;
    next_cycle();
    ctrl_en <= 1'b1;
    idle(6);
    expect_entry("set in C1", bank_of(1, 0), e1, 1, 4, 0, 0);
    expect_count("trained", count_train(0), 1);
    expect_use_alt("use-alternate", 0, 9);
  endtask

  // An invalid record or an index past the records trains nothing
  task automatic test_record_invalid();
    commit_t cm;
    record_t rec;
    cm  = make_commit(1, PC_B, 2'b11, 3, 8, 2'b00);
    rec = make_record(cm, make_slot(0, 0, 0, 0, 1, 1), make_slot(1, 0, 1, 0, 1, 0));
    clear_counts();
    queue_commit(cm, rec, 1, 1'b0);
    run_sequence();
    cm.ftq = FTQ_W'(FTQ_DEPTH + 3);
    queue_commit(cm, rec);
    run_sequence();
    expect_count("trained", count_train(1), 0);
    expect_base("base", spec_base(cm, 0), 1);
    expect_use_alt("use-alternate", 1, 8);

    // A valid one then trains
    cm.ftq   = FTQ_W'(ftq_next);
    ftq_next = (ftq_next + 1) % FTQ_DEPTH;
    queue_commit(cm, rec);
    run_sequence();
    expect_count("trained", count_train(1), 2);
  endtask

  // Slot 1 is live only when slot 0 is not valid or not taken
  task automatic test_slot1_live();
    commit_t cm;
    record_t rec;
    int base_1;
    for (int mode = 0; mode < 4; mode++) begin
      logic [1:0] valid;
      logic [1:0] taken;
      valid = (mode == 3) ? 2'b10 : 2'b11;
      taken = (mode == 1) ? 2'b10 : (mode == 2) ? 2'b01 : 2'b11;
      cm = make_commit(0, PC_B ^ PC_W'(mode), valid, 1, 14, taken);
      rec = make_record(cm, make_slot(0, 0, 0, 0, 1, 1), make_slot(0, 0, 0, 0, 1, 1));
      base_1 = spec_base(cm, 1);
      poke_base(base_1, 1);
      clear_counts();
      queue_commit(cm, rec);
      run_sequence();
      // Slot 1 is dropped in modes 0 and 2, where slot 0 is valid and taken
      if (mode == 0 || mode == 2) begin
        expect_base($sformatf("mode %0d", mode), base_1, 1);
        expect_count("trained", count_train(0), 1);
      end else begin
        expect_base($sformatf("mode %0d", mode), base_1, 2);
        expect_count("trained", count_train(0), (mode == 1) ? 2 : 1);
      end
    end
  endtask

  // The stall follows the record alone
  task automatic test_stall();
    commit_t cm;
    record_t rec;
    int e[TABLES+1];

    // T4 provider wrong: no stall and no rule 3
    cm  = make_commit(0, PC_A, 2'b01, 0, 0, 2'b01);
    rec = make_record(cm, make_slot(4, 0, 0, 0, 0, 0), make_slot(0, 0, 0, 0, 0, 0));
    clear_counts();
    queue_commit(cm, rec);
    run_sequence();
    expect_count("misprediction", count_misp(0), 1);
    expect_count("failure", count_fail(0), 0);

    // Wrong through the alternate, with the provider right
    cm  = make_commit(0, PC_A, 2'b01, 0, 0, 2'b01);
    rec = make_record(cm, make_slot(2, 0, 1, 1, 1, 0), make_slot(0, 0, 0, 0, 0, 0));
    queue_commit(cm, rec);

    // Right through the alternate, with the provider wrong
    cm  = make_commit(0, PC_A, 2'b01, 0, 0, 2'b01);
    rec = make_record(cm, make_slot(2, 0, 1, 1, 0, 1), make_slot(0, 0, 0, 0, 0, 0));
    queue_commit(cm, rec);

    // A failing allocation stalls too
    cm  = make_commit(0, PC_A, 2'b01, 0, 0, 2'b00);
    rec = make_record(cm, make_slot(3, 0, 0, 0, 1, 1), make_slot(0, 0, 0, 0, 0, 0));
    for (int i = 1; i <= TABLES; i++) e[i] = entry_of(cm, rec, 0, i);
    poke_entry(bank_of(4, 0), e[4], 1, 0, 1, 0, 0);
    queue_commit(cm, rec);
    run_sequence();
    expect_count("stalls", n_stall, 2);
    expect_count("misprediction", count_misp(0), 3);
    expect_count("failure", count_fail(0), 1);
  endtask

  // --------------------------------------------------------------------------
  // Random traffic
  // --------------------------------------------------------------------------
  logic [PC_W-1:0] pc_pool[4];
  logic [OFF_W-1:0] off_pool[4];
  logic [IDX_W-1:0] index_pool[TABLES][3];

  // A dense run draws from one entry per table and two addresses
  int pool_last = 3;
  int index_last = 2;
  int ftq_random[THREADS];

  task automatic random_state();
    for (int k = 0; k < 4; k++) begin
      pc_pool[k]  = {$urandom, $urandom};
      off_pool[k] = OFF_W'($urandom);
    end
    for (int i = 0; i < TABLES; i++) begin
      for (int k = 0; k < 3; k++) index_pool[i][k] = IDX_W'($urandom);
    end

    // Every entry, eight banks a cycle
    for (int e = 0; e < ENTRIES; e++) begin
      next_cycle();
      poke_index <= IDX_W'(e);
      for (int b = 0; b < BANKS; b++) begin
        poke_en[b] <= 1'b1;
        poke_valid[b] <= ($urandom_range(9, 0) < 7);
        poke_ctr[b] <= CTR_W'($urandom);
        poke_useful[b] <= ($urandom_range(9, 0) < 5);
        poke_gen[b] <= GEN_W'($urandom);
        poke_tag[b] <= TAG_W'($urandom);
      end
    end
    for (int k = 0; k < 64; k++) begin
      commit_t cm;
      cm.thread = k[0];
      cm.pc = pc_pool[k[2:1]];
      cm.off[0] = off_pool[k[4:3]];
      poke_base(spec_base(cm, 0), $urandom_range(3, 0));
    end
  endtask

  function automatic slot_rec_t random_slot(input commit_t cm, input record_t rec, input int s);
    slot_rec_t f;
    int pick = $urandom_range(99, 0);
    f.prov = (pick < 25) ? 0 : (pick < 45) ? 1 : (pick < 65) ? 2 : (pick < 80) ? 3 : 4;
    f.gen = GEN_W'($urandom);
    f.prov_new = 1'($urandom);
    f.alt = 1'($urandom);
    f.pdir = 1'($urandom);
    f.adir = 1'($urandom);
    if ($urandom_range(4, 0) != 0) begin
      // As the lookup would give it
      if (f.prov == 0) begin
        f.gen = '0;
        f.prov_new = 1'b0;
        f.alt = 1'b0;
        f.adir = f.pdir;
      end else begin
        int b = bank_of(f.prov, s);
        if ($urandom_range(3, 0) != 0) begin
          f.gen = ref_gen[b][entry_of(cm, rec, s, f.prov)];
        end
        f.alt = f.alt && f.prov_new;
      end
    end
    return f;
  endfunction

  task automatic random_commit(output commit_t cm, output record_t rec, output bit rec_valid);
    int pick;
    cm.thread = 1'($urandom);
    cm.ftq = FTQ_W'(ftq_random[cm.thread]) | (FTQ_W'($urandom_range(1, 0)) << INDEX_W);
    ftq_random[cm.thread] = (ftq_random[cm.thread] + 1) % FTQ_DEPTH;
    if ($urandom_range(59, 0) == 0)
      cm.ftq[INDEX_W-1:0] = INDEX_W'(FTQ_DEPTH + $urandom_range(15, 0));
    cm.pc = pc_pool[$urandom_range(pool_last, 0)];
    cm.off[0] = off_pool[$urandom_range(pool_last, 0)];
    cm.off[1] = ($urandom_range(7, 0) == 0) ? cm.off[0] : off_pool[$urandom_range(pool_last, 0)];
    pick = $urandom_range(9, 0);
    cm.slot_valid = (pick < 6) ? 2'b11 : (pick < 8) ? 2'b01 : (pick < 9) ? 2'b10 : 2'b00;
    cm.taken = 2'($urandom);
    if ($urandom_range(1, 0) == 0) cm.taken[0] = 1'b0;
    for (int i = 1; i <= TABLES; i++) begin
      rec.fi[i-1] = fold_for(cm, i, index_pool[i-1][$urandom_range(index_last, 0)]);
      rec.fc[i-1] = TAG_W'($urandom);
    end
    for (int s = 0; s < SLOTS; s++) rec.slot[s] = random_slot(cm, rec, s);
    rec_valid = ($urandom_range(29, 0) != 0);
  endtask

  // Each commit's record is written one cycle ahead of it
  task automatic random_traffic(input int cycles, input bit resets);
    commit_t cm;
    record_t rec;
    bit rec_valid;
    bit pending = 1'b0;
    commit_t pending_cm;
    int until_reset = $urandom_range(400, 150);
    int load = $urandom_range(90, 50);
    for (int k = 0; k < cycles; k++) begin
      next_cycle();
      if (resets && --until_reset == 0) begin
        do_reset($urandom_range(4, 1));
        until_reset = $urandom_range(400, 150);
        pending = 1'b0;
      end
      if ($urandom_range(199, 0) == 0) ctrl_en <= !ctrl_en;
      else if (!ctrl_en && $urandom_range(19, 0) == 0) ctrl_en <= 1'b1;
      if ($urandom_range(499, 0) == 0) load = $urandom_range(100, 20);
      if (pending) drive_commit(pending_cm);
      pending = 1'b0;
      if ($urandom_range(99, 0) < load) begin
        random_commit(cm, rec, rec_valid);
        write_record(cm, rec_valid, rec);
        pending = 1'b1;
        pending_cm = cm;
      end
    end
    next_cycle();
    if (pending) drive_commit(pending_cm);
    ctrl_en <= 1'b1;
    idle(8);
  endtask

  task automatic test_random(input bit resets);
    random_state();
    random_traffic(resets ? 60000 : 100000, resets);
    if (n_alloc == 0 || n_fail == 0 || n_fwd_1 < 20 || n_fwd_2 < 20 || n_base_shared == 0 ||
        n_alt_up == 0 || n_alt_down == 0 || (!resets && n_alt_sat == 0) || n_gen_miss == 0 ||
        (resets && n_reset < 10)) begin
      fail($sformatf(
           "traffic missed a case: alloc %0d fail %0d fwd %0d/%0d shared %0d",
           n_alloc,
           n_fail,
           n_fwd_1,
           n_fwd_2,
           n_base_shared
           ));
    end
  endtask

  // --------------------------------------------------------------------------
  // Run
  // --------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    ftq_random[0] = 0;
    ftq_random[1] = 0;

    rst_n <= 1'b0;
    idle(3);
    rst_n <= 1'b1;
    next_cycle();

    case (test_name)
      "rule1": test_rule1();
      "rule2_useful": test_rule2_useful();
      "use_alt": test_use_alt();
      "use_alt_saturate": test_use_alt_saturate();
      "gen_mismatch": test_gen_mismatch();
      "gen_alias": test_gen_alias();
      "alloc_tables": test_alloc_tables();
      "alloc_fail": test_alloc_fail();
      "alloc_both": test_alloc_both();
      "forward_1": test_forward(1);
      "forward_2": test_forward(2);
      "forward_slots": test_forward_slots();
      "base_shared": test_base_shared();
      "en_clear": test_en_clear();
      "record_invalid": test_record_invalid();
      "slot1_live": test_slot1_live();
      "stall": test_stall();
      "random": test_random(1'b0);
      "reset_traffic": test_random(1'b1);
      "random_dense": begin
        pool_last  = 1;
        index_last = 0;
        test_random(1'b0);
      end
      default: fail({"unknown test ", test_name});
    endcase

    compare_request <= 1'b1;
    idle(2);
    $display("%s %s: seed %0d, %0d commits, %0d trained, %0d mispredicted, %s",
             (errors + board_errors == 0) ? "PASS" : "FAIL", test_name, seed, n_commit, n_train,
             n_misp, $sformatf("%0d allocations, %0d failures, %0d stalls, %0d/%0d forwarded, %s",
                               n_alloc, n_fail, n_stall, n_fwd_1, n_fwd_2,
                               $sformatf("%0d resets, %0d errors", n_reset,
                                         errors + board_errors)));
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL %s: watchdog", test_name);
    $finish;
  end

endmodule
