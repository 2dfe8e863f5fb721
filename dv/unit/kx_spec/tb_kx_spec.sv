// ============================================================================
// tb_kx_spec.sv : kx_spec unit testbench and count model
// ============================================================================

`timescale 1ns / 1ps

`include "kx_params.vh"

// ============================================================================
// Undo record
// ============================================================================
class spec_record;
  int ftq;
  int slot;
  int entry;
  bit gen;
  int old;
  bit loop_dir;
  bit main_dir;
  bit overrode;
  bit confident;
  int domain;
  bit dead;
  bit final_dir;
endclass

// ============================================================================
// Transaction-level model of counts, logs and entry generations
// ============================================================================
class spec_model;
  int ftq_depth;
  int log_depth;
  int ptr_width;
  int entries;

  int spec[];
  int commit[];
  bit valid[];
  bit owner[];
  int domain[];
  bit gen[];

  spec_record log[2][$];
  int         corrections;
  // records retired in the last cycle, which the T2 stand-in still kills
  spec_record retired[$];

  function new(int entries, int ftq_depth, int log_depth, int ptr_width);
    this.entries   = entries;
    this.ftq_depth = ftq_depth;
    this.log_depth = log_depth;
    this.ptr_width = ptr_width;
    spec   = new[entries];
    commit = new[entries];
    valid  = new[entries];
    owner  = new[entries];
    domain = new[entries];
    gen    = new[entries];
    reset();
  endfunction

  function void reset();
    foreach (valid[e]) begin
      valid[e]  = 0;
      gen[e]    = 0;
      owner[e]  = 0;
      domain[e] = 0;
      spec[e]   = 0;
      commit[e] = 0;
    end
    log[0].delete();
    log[1].delete();
    retired.delete();
    corrections = 0;
  endfunction

  // --------------------------------------------------------------------------
  // Pointer order
  // --------------------------------------------------------------------------
  function int lin(int ptr);
    return (ptr & ((1 << (ptr_width - 1)) - 1)) + ftq_depth * ((ptr >> (ptr_width - 1)) & 1);
  endfunction

  function int ptr_at(int position);
    int wrapped;
    wrapped = ((position % (2 * ftq_depth)) + 2 * ftq_depth) % (2 * ftq_depth);
    if (wrapped >= ftq_depth) return (1 << (ptr_width - 1)) | (wrapped - ftq_depth);
    return wrapped;
  endfunction

  function int ptr_step(int ptr, int steps);
    return ptr_at(lin(ptr) + steps);
  endfunction

  function bit younger(int a, int b);
    int distance;
    distance = (lin(a) - lin(b) + 2 * ftq_depth) % (2 * ftq_depth);
    return (distance >= 1) && (distance <= ftq_depth);
  endfunction

  function bit point_younger(int a, int slot_a, int b, int slot_b);
    return younger(a, b) || ((a == b) && (slot_a == 1) && (slot_b == 0));
  endfunction

  function int adv(int count, bit taken);
    if (!taken) return 0;
    if (count >= 16383) return 16383;
    return count + 1;
  endfunction

  function bit flush_match(int kind, int flush_thread, int flush_domain, int thread, int dom);
    return (kind == 2) || ((kind == 0) && (thread == flush_thread)) ||
           ((kind == 1) && (dom == flush_domain));
  endfunction

  function bit live(spec_record record);
    return !record.dead && (record.gen == gen[record.entry]);
  endfunction

  // --------------------------------------------------------------------------
  // Kills
  // --------------------------------------------------------------------------
  function void kill_entry(int e);
    for (int t = 0; t < 2; t++) begin
      foreach (log[t][i]) if (log[t][i].entry == e) log[t][i].dead = 1;
    end
    foreach (retired[i]) if (retired[i].entry == e) retired[i].dead = 1;
  endfunction

  function void flush_records(int kind, int flush_thread, int flush_domain);
    for (int t = 0; t < 2; t++) begin
      foreach (log[t][i]) begin
        if (flush_match(kind, flush_thread, flush_domain, t, log[t][i].domain)) log[t][i].dead = 1;
      end
    end
  endfunction

  function void flush_table(int kind, int flush_thread, int flush_domain);
    foreach (valid[e]) begin
      if (valid[e] && flush_match(kind, flush_thread, flush_domain, owner[e], domain[e])) begin
        valid[e] = 0;
        gen[e]   = !gen[e];
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Redirect, returns the number of removed records
  // --------------------------------------------------------------------------
  function int redirect(int t, int ptr, int slot, bit mispredict, bit taken);
    int removed;
    spec_record tail;
    removed = 0;
    while (log[t].size() != 0) begin
      tail = log[t][$];
      if (!point_younger(tail.ftq, tail.slot, ptr, slot)) break;
      void'(log[t].pop_back());
      if (live(tail)) spec[tail.entry] = tail.old;
      removed++;
    end
    if (mispredict && (log[t].size() != 0)) begin
      tail = log[t][$];
      if ((tail.ftq == ptr) && (tail.slot == slot) && live(tail)) begin
        spec[tail.entry] = adv(tail.old, taken);
        tail.final_dir   = taken;
        corrections++;
      end
    end
    return removed;
  endfunction

  // --------------------------------------------------------------------------
  // Retire of one commit lane; returns the record or null
  // --------------------------------------------------------------------------
  function spec_record retire(int t, int ptr, int slot, output bit orphan);
    spec_record head;
    orphan = 0;
    if (log[t].size() == 0) return null;
    head = log[t][0];
    if ((head.ftq == ptr) && (head.slot == slot)) begin
      void'(log[t].pop_front());
      retired.push_back(head);
      return head;
    end
    if (point_younger(ptr, slot, head.ftq, head.slot)) begin
      void'(log[t].pop_front());
      orphan = 1;
    end
    return null;
  endfunction

  // --------------------------------------------------------------------------
  // Count invariant over the live records of one entry
  // --------------------------------------------------------------------------
  function int fold(int e, int committed);
    int count;
    count = committed;
    for (int t = 0; t < 2; t++) begin
      foreach (log[t][i]) begin
        if ((log[t][i].entry == e) && live(log[t][i])) count = adv(count, log[t][i].final_dir);
      end
    end
    return count;
  endfunction
endclass

// ============================================================================
// Front-end block for random traffic
// ============================================================================
class ftq_block;
  int ptr;
  int thread;
  int domain;
  bit present[2];
  int hit_entry[2];
  bit hit_gen[2];
  bit p1_dead;
  bit delivered;
  int deliver_cycle;
  bit squashed;
  bit branch[2];
  bit final_dir[2];
  bit committed[2];

  function bit done();
    return (!branch[0] || committed[0]) && (!branch[1] || committed[1]);
  endfunction
endclass

// ============================================================================
// Testbench
// ============================================================================
module tb_kx_spec;

  parameter int SETS      = 64;
  parameter int FTQ_DEPTH = 48;
  parameter int LOG_DEPTH = 96;
  parameter int LOG_BANKS = 8;

  localparam int WAYS      = 4;
  localparam int SET_W     = $clog2(SETS);
  localparam int ENTRY_W   = SET_W + 2;
  localparam int ENTRIES   = SETS * WAYS;
  localparam int FTQ_PTR_W = $clog2(FTQ_DEPTH) + 1;
  localparam int LOG_CNT_W = $clog2(LOG_DEPTH + 1);
  localparam int CNT_W     = `KX_CNT_W;
  localparam int DOM_W     = `KX_DOM_W;

  // --------------------------------------------------------------------------
  // Unit ports
  // --------------------------------------------------------------------------
  logic                        clk;
  logic                        rst_n;
  logic [2*SET_W-1:0]          cr_set;
  logic [2*WAYS*CNT_W-1:0]     cr_spec;
  logic [1:0]                  pq_valid;
  logic                        pq_thread;
  logic [FTQ_PTR_W-1:0]        pq_ftq;
  logic [2*ENTRY_W-1:0]        pq_entry;
  logic [1:0]                  pq_gen;
  logic [2*CNT_W-1:0]          pq_old;
  logic [2*CNT_W-1:0]          pq_new;
  logic [1:0]                  pq_loop_dir;
  logic [1:0]                  pq_main_dir;
  logic [1:0]                  pq_override;
  logic [1:0]                  pq_confident;
  logic [DOM_W-1:0]            pq_domain;
  logic [1:0]                  pq_dead;
  logic [1:0]                  pq_landed;
  logic                        p0_fire;
  logic                        p0_thread;
  logic [FTQ_PTR_W-1:0]        p0_ftq;
  logic [1:0]                  cmt_valid;
  logic [1:0]                  cmt_thread;
  logic [2*FTQ_PTR_W-1:0]      cmt_ftq;
  logic [1:0]                  cmt_slot;
  logic                        rdr_valid;
  logic                        rdr_thread;
  logic [FTQ_PTR_W-1:0]        rdr_ftq;
  logic                        rdr_slot;
  logic                        rdr_mispredict;
  logic                        rdr_taken;
  logic [1:0]                  t1_retire;
  logic [1:0]                  t1_orphan;
  logic [2*ENTRY_W-1:0]        t1_rec_entry;
  logic [1:0]                  t1_rec_gen;
  logic [2*CNT_W-1:0]          t1_rec_old;
  logic [1:0]                  t1_rec_loop_dir;
  logic [1:0]                  t1_rec_main_dir;
  logic [1:0]                  t1_rec_override;
  logic [1:0]                  t1_rec_confident;
  logic [1:0]                  t1_rec_dead;
  logic [2*CNT_W-1:0]          t1_commit_count;
  logic [ENTRY_W-1:0]          dbg_entry;
  logic [1:0]                  t2_ccnt_we;
  logic [2*ENTRY_W-1:0]        t2_ccnt_entry;
  logic [2*CNT_W-1:0]          t2_ccnt_value;
  logic [1:0]                  t2_kill_valid;
  logic [2*ENTRY_W-1:0]        t2_kill_entry;
  logic [1:0]                  t2_alloc_valid;
  logic [1:0]                  t2_invert_valid;
  logic [1:0]                  fl_threads;
  logic                        fl_dom_valid;
  logic [DOM_W-1:0]            fl_domain;
  logic [ENTRIES-1:0]          ent_gen;
  logic [ENTRIES-1:0]          ent_dir;
  logic                        rewind_busy;
  logic [1:0]                  pending;
  logic [2*LOG_CNT_W-1:0]      log_free;
  logic [2*LOG_CNT_W-1:0]      log_occ;
  logic [ENTRIES*CNT_W-1:0]    ent_spec;
  logic [ENTRIES*CNT_W-1:0]    ent_commit;

  kx_spec #(
      .SETS     (SETS),
      .FTQ_DEPTH(FTQ_DEPTH),
      .LOG_DEPTH(LOG_DEPTH),
      .LOG_BANKS(LOG_BANKS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cr_set          (cr_set),
      .cr_spec         (cr_spec),
      .pq_valid        (pq_valid),
      .pq_thread       (pq_thread),
      .pq_ftq          (pq_ftq),
      .pq_entry        (pq_entry),
      .pq_gen          (pq_gen),
      .pq_old          (pq_old),
      .pq_new          (pq_new),
      .pq_loop_dir     (pq_loop_dir),
      .pq_main_dir     (pq_main_dir),
      .pq_override     (pq_override),
      .pq_confident    (pq_confident),
      .pq_domain       (pq_domain),
      .pq_dead         (pq_dead),
      .pq_landed       (pq_landed),
      .p0_fire         (p0_fire),
      .p0_thread       (p0_thread),
      .p0_ftq          (p0_ftq),
      .cmt_valid       (cmt_valid),
      .cmt_thread      (cmt_thread),
      .cmt_ftq         (cmt_ftq),
      .cmt_slot        (cmt_slot),
      .rdr_valid       (rdr_valid),
      .rdr_thread      (rdr_thread),
      .rdr_ftq         (rdr_ftq),
      .rdr_slot        (rdr_slot),
      .rdr_mispredict  (rdr_mispredict),
      .rdr_taken       (rdr_taken),
      .t1_retire       (t1_retire),
      .t1_orphan       (t1_orphan),
      .t1_rec_entry    (t1_rec_entry),
      .t1_rec_gen      (t1_rec_gen),
      .t1_rec_old      (t1_rec_old),
      .t1_rec_loop_dir (t1_rec_loop_dir),
      .t1_rec_main_dir (t1_rec_main_dir),
      .t1_rec_override (t1_rec_override),
      .t1_rec_confident(t1_rec_confident),
      .t1_rec_dead     (t1_rec_dead),
      .t1_commit_count (t1_commit_count),
      .dbg_entry       (dbg_entry),
      .t2_ccnt_we      (t2_ccnt_we),
      .t2_ccnt_entry   (t2_ccnt_entry),
      .t2_ccnt_value   (t2_ccnt_value),
      .t2_kill_valid   (t2_kill_valid),
      .t2_kill_entry   (t2_kill_entry),
      .t2_alloc_valid  (t2_alloc_valid),
      .t2_invert_valid (t2_invert_valid),
      .fl_threads      (fl_threads),
      .fl_dom_valid    (fl_dom_valid),
      .fl_domain       (fl_domain),
      .ent_gen         (ent_gen),
      .ent_dir         (ent_dir),
      .rewind_busy     (rewind_busy),
      .pending         (pending),
      .log_free        (log_free),
      .log_occ         (log_occ),
      .ent_spec        (ent_spec),
      .ent_commit      (ent_commit)
  );

  initial clk = 0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Run state
  // ==========================================================================
  spec_model model;
  string     test_name;
  string     report_name;
  int        seed;
  int        cycle;
  int        errors;
  string     first_error;
  int        max_cycles;

  // one-cycle stimulus, cleared after every tick
  bit st_pq_valid[2];
  int st_pq_thread;
  int st_pq_ftq;
  int st_pq_entry[2];
  bit st_pq_gen[2];
  int st_pq_old[2];
  int st_pq_new[2];
  bit st_pq_loop[2];
  bit st_pq_main[2];
  bit st_pq_ovr[2];
  bit st_pq_conf[2];
  bit st_pq_dead[2];
  bit st_pq_final[2];
  int st_pq_domain;

  bit st_cmt_valid[2];
  int st_cmt_thread[2];
  int st_cmt_ftq[2];
  int st_cmt_slot[2];

  bit st_rdr_valid;
  int st_rdr_thread;
  int st_rdr_ftq;
  int st_rdr_slot;
  bit st_rdr_mis;
  bit st_rdr_taken;

  bit st_fl_valid;
  int st_fl_kind;
  int st_fl_thread;
  int st_fl_domain;

  bit st_alloc[2];
  bit st_kill[2];
  int st_kill_entry[2];
  int st_alloc_thread[2];
  int st_alloc_domain[2];

  int st_cr_set[2];
  int st_dbg_entry;

  bit st_p0_fire;
  int st_p0_thread;
  int st_p0_ftq;

  // T2 lanes of this cycle
  bit t2_we[2];
  int t2_entry[2];
  int t2_value[2];
  bit t2_kill[2];
  int t2_kentry[2];
  bit t2_alloc[2];
  int t2_athread[2];
  int t2_adomain[2];

  // learning planned for T2 of earlier commits
  typedef struct {
    int cycle;
    int lane;
    int thread;
    int domain;
    spec_record record;
  } t2_plan_t;
  t2_plan_t t2_plan[$];

  // expected T1 outputs of the commits of the previous cycle
  bit         t1_exp_valid;
  bit         t1_exp_commit[2];
  bit         t1_exp_retire[2];
  bit         t1_exp_orphan[2];
  spec_record t1_exp_record[2];
  int         t1_exp_thread[2];

  // rewind tracking
  int rewind_mask;
  bit rdr_prev;
  int meas_start;
  int meas_removed;
  int meas_redirects;
  bit meas_open;
  int last_low_cycles;
  int last_removed;
  int last_redirects;
  int rewinds_checked;
  int busy_run;
  int redirects_merged;
  int redirects_pending;
  int commits_in_rewind;
  int kills_in_rewind;
  int flushes_in_rewind;

  // quiet points
  int quiet_run;
  bit invariant_on;
  int invariant_checks;
  int debug_checks;

  // random traffic
  bit       random_on;
  int       random_pool;
  int       dom_reg[2];
  ftq_block ftq_queue[2][$];
  int       next_ptr[2];
  ftq_block p1_block;
  ftq_block p2_block;
  ftq_block p0_block;
  int       pause_left;
  bit       allow_redirect_busy;
  int       commit_rate;

  // ==========================================================================
  // Errors and report
  // ==========================================================================
  function automatic void fail(string message);
    errors++;
    if (errors == 1) first_error = message;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic void figure(string text);
    $display("FIGURE %s %s", report_name, text);
  endfunction

  function automatic void finish_test();
    if (errors == 0) $display("PASS %s", report_name);
    else $display("FAIL %s %s (%0d errors)", report_name, first_error, errors);
    $finish;
  endfunction

  // ==========================================================================
  // Field access on packed ports
  // ==========================================================================
  function automatic int ent_spec_of(int e);
    return int'(ent_spec[e*CNT_W+:CNT_W]);
  endfunction

  function automatic int ent_commit_of(int e);
    return int'(ent_commit[e*CNT_W+:CNT_W]);
  endfunction

  function automatic int log_occ_of(int t);
    return int'(log_occ[t*LOG_CNT_W+:LOG_CNT_W]);
  endfunction

  function automatic int log_free_of(int t);
    return int'(log_free[t*LOG_CNT_W+:LOG_CNT_W]);
  endfunction

  function automatic int ceil_div(int a, int b);
    return (a + b - 1) / b;
  endfunction

  function automatic int rewind_bound(int removed);
    return ceil_div(removed, LOG_BANKS) + 2;
  endfunction

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  function automatic void clear_stimulus();
    for (int i = 0; i < 2; i++) begin
      st_pq_valid[i]  = 0;
      st_pq_entry[i]  = 0;
      st_pq_gen[i]    = 0;
      st_pq_old[i]    = 0;
      st_pq_new[i]    = 0;
      st_pq_loop[i]   = 0;
      st_pq_main[i]   = 0;
      st_pq_ovr[i]    = 0;
      st_pq_conf[i]   = 0;
      st_pq_dead[i]   = 0;
      st_pq_final[i]  = 0;
      st_cmt_valid[i] = 0;
      st_cmt_thread[i] = 0;
      st_cmt_ftq[i]   = 0;
      st_cmt_slot[i]  = 0;
      st_alloc[i]     = 0;
      st_kill[i]      = 0;
      st_kill_entry[i] = 0;
      st_alloc_thread[i] = 0;
      st_alloc_domain[i] = 0;
      st_cr_set[i]    = $urandom_range(SETS - 1);
    end
    st_dbg_entry  = $urandom_range(ENTRIES - 1);
    st_p0_fire    = 0;
    st_p0_thread  = 0;
    st_p0_ftq     = 0;
    st_pq_thread  = 0;
    st_pq_ftq     = 0;
    st_pq_domain  = 0;
    st_rdr_valid  = 0;
    st_rdr_thread = 0;
    st_rdr_ftq    = 0;
    st_rdr_slot   = 0;
    st_rdr_mis    = 0;
    st_rdr_taken  = 0;
    st_fl_valid   = 0;
    st_fl_kind    = 0;
    st_fl_thread  = 0;
    st_fl_domain  = 0;
  endfunction

  // Record fields of one hitting slot with the given final direction.
  function automatic void pred_slot(int slot, int e, int old, bit final_dir);
    st_pq_valid[slot] = 1;
    st_pq_entry[slot] = e;
    st_pq_gen[slot]   = model.gen[e];
    st_pq_old[slot]   = old;
    st_pq_new[slot]   = model.adv(old, final_dir);
    st_pq_final[slot] = final_dir;
    st_pq_ovr[slot]   = $urandom_range(1);
    st_pq_conf[slot]  = st_pq_ovr[slot] | $urandom_range(1);
    if (st_pq_ovr[slot]) begin
      st_pq_loop[slot] = final_dir;
      st_pq_main[slot] = $urandom_range(1);
    end else begin
      st_pq_main[slot] = final_dir;
      st_pq_loop[slot] = $urandom_range(1);
    end
    st_cr_set[slot] = e / WAYS;
  endfunction

  // Prediction in P2 of this cycle; an entry of -1 is a miss. Slot 1 may hit
  // only when slot 0 is not taken.
  // The directed tests report the acceptance in the P2 cycle, which is enough
  // for the youngest pointer that orders two redirect points.
  function automatic void pred(int t, int ptr, int e0, int e1, bit f0, bit f1);
    int old1;
    st_pq_thread = t;
    st_pq_ftq    = ptr;
    st_p0_fire   = 1;
    st_p0_thread = t;
    st_p0_ftq    = ptr;
    if (e0 >= 0) begin
      pred_slot(0, e0, model.spec[e0], f0);
      st_pq_domain = model.domain[e0];
    end
    if (e1 >= 0) begin
      old1 = ((e0 == e1) && (e0 >= 0)) ? st_pq_new[0] : model.spec[e1];
      pred_slot(1, e1, old1, f1);
      st_pq_domain = model.domain[e1];
    end
  endfunction

  function automatic void cmt(int lane, int t, int ptr, int slot);
    st_cmt_valid[lane]  = 1;
    st_cmt_thread[lane] = t;
    st_cmt_ftq[lane]    = ptr;
    st_cmt_slot[lane]   = slot;
  endfunction

  function automatic void rdr(int t, int ptr, int slot, bit mispredict, bit taken);
    st_rdr_valid  = 1;
    st_rdr_thread = t;
    st_rdr_ftq    = ptr;
    st_rdr_slot   = slot;
    st_rdr_mis    = mispredict;
    st_rdr_taken  = taken;
  endfunction

  function automatic void flush(int kind, int t, int d);
    st_fl_valid  = 1;
    st_fl_kind   = kind;
    st_fl_thread = t;
    st_fl_domain = d;
  endfunction

  function automatic void alloc(int lane, int e, int t, int d);
    st_kill[lane]         = 1;
    st_alloc[lane]        = 1;
    st_kill_entry[lane]   = e;
    st_alloc_thread[lane] = t;
    st_alloc_domain[lane] = d;
  endfunction

  function automatic void kill(int lane, int e);
    st_kill[lane]       = 1;
    st_alloc[lane]      = 0;
    st_kill_entry[lane] = e;
  endfunction

  // ==========================================================================
  // T2 lanes: planned learning plus forced kills and allocations
  // ==========================================================================
  function automatic void build_t2();
    for (int lane = 0; lane < 2; lane++) begin
      t2_we[lane]      = 0;
      t2_entry[lane]   = 0;
      t2_value[lane]   = 0;
      t2_kill[lane]    = st_kill[lane];
      t2_kentry[lane]  = st_kill_entry[lane];
      t2_alloc[lane]   = st_alloc[lane];
      t2_athread[lane] = st_alloc_thread[lane];
      t2_adomain[lane] = st_alloc_domain[lane];
    end

    for (int lane = 0; lane < 2; lane++) begin
      foreach (t2_plan[i]) begin
        spec_record record;
        int committed;
        if ((t2_plan[i].cycle != cycle) || (t2_plan[i].lane != lane)) continue;
        record = t2_plan[i].record;
        if (record == null) begin
          if (random_on && !t2_kill[lane] && ($urandom_range(5) == 0)) begin
            int e;
            e = $urandom_range(random_pool - 1);
            if (!((lane == 1) && t2_kill[0] && (t2_kentry[0] == e))) begin
              t2_kill[lane]    = 1;
              t2_alloc[lane]   = 1;
              t2_kentry[lane]  = e;
              t2_athread[lane] = t2_plan[i].thread;
              t2_adomain[lane] = t2_plan[i].domain;
            end
          end
          continue;
        end
        if (record.dead || (record.gen != model.gen[record.entry]) || !model.valid[record.entry]) continue;
        if ((lane == 1) && t2_kill[0] && (t2_kentry[0] == record.entry)) continue;
        committed = model.commit[record.entry];
        if ((lane == 1) && t2_we[0] && (t2_entry[0] == record.entry)) committed = t2_value[0];
        if (record.final_dir && (committed == 16383)) begin
          if (!t2_kill[lane]) begin
            t2_kill[lane]   = 1;
            t2_alloc[lane]  = 0;
            t2_kentry[lane] = record.entry;
          end
          continue;
        end
        t2_we[lane]    = 1;
        t2_entry[lane] = record.entry;
        t2_value[lane] = model.adv(committed, record.final_dir);
      end
    end

    for (int i = t2_plan.size() - 1; i >= 0; i--) begin
      if (t2_plan[i].cycle <= cycle) t2_plan.delete(i);
    end
  endfunction

  // ==========================================================================
  // Drive the unit inputs
  // ==========================================================================
  function automatic void drive();
    for (int s = 0; s < 2; s++) begin
      cr_set[s*SET_W+:SET_W]         = SET_W'(st_cr_set[s]);
      pq_valid[s]                    = st_pq_valid[s];
      pq_entry[s*ENTRY_W+:ENTRY_W]   = ENTRY_W'(st_pq_entry[s]);
      pq_gen[s]                      = st_pq_gen[s];
      pq_old[s*CNT_W+:CNT_W]         = CNT_W'(st_pq_old[s]);
      pq_new[s*CNT_W+:CNT_W]         = CNT_W'(st_pq_new[s]);
      pq_loop_dir[s]                 = st_pq_loop[s];
      pq_main_dir[s]                 = st_pq_main[s];
      pq_override[s]                 = st_pq_ovr[s];
      pq_confident[s]                = st_pq_conf[s];
      pq_dead[s]                     = st_pq_dead[s];
      cmt_valid[s]                   = st_cmt_valid[s];
      cmt_thread[s]                  = st_cmt_thread[s][0];
      cmt_ftq[s*FTQ_PTR_W+:FTQ_PTR_W] = FTQ_PTR_W'(st_cmt_ftq[s]);
      cmt_slot[s]                    = st_cmt_slot[s][0];
      t2_ccnt_we[s]                  = t2_we[s];
      t2_ccnt_entry[s*ENTRY_W+:ENTRY_W] = ENTRY_W'(t2_entry[s]);
      t2_ccnt_value[s*CNT_W+:CNT_W]  = CNT_W'(t2_value[s]);
      t2_kill_valid[s]               = t2_kill[s];
      t2_kill_entry[s*ENTRY_W+:ENTRY_W] = ENTRY_W'(t2_kentry[s]);
      t2_alloc_valid[s]              = t2_alloc[s];
    end
    p0_fire        = st_p0_fire;
    p0_thread      = st_p0_thread[0];
    p0_ftq         = FTQ_PTR_W'(st_p0_ftq);
    dbg_entry      = ENTRY_W'(st_dbg_entry);
    pq_thread      = st_pq_thread[0];
    pq_ftq         = FTQ_PTR_W'(st_pq_ftq);
    pq_domain      = DOM_W'(st_pq_domain);
    rdr_valid      = st_rdr_valid;
    rdr_thread     = st_rdr_thread[0];
    rdr_ftq        = FTQ_PTR_W'(st_rdr_ftq);
    rdr_slot       = st_rdr_slot[0];
    rdr_mispredict = st_rdr_mis;
    rdr_taken      = st_rdr_taken;
    // Decoded flush: kind 0 one thread, 1 one domain, 2 every thread
    fl_threads     = !st_fl_valid ? 2'b00 :
                     (st_fl_kind == 2) ? 2'b11 :
                     (st_fl_kind == 0) ? (2'b01 << st_fl_thread[0]) : 2'b00;
    fl_dom_valid   = st_fl_valid && (st_fl_kind == 1);
    fl_domain      = DOM_W'(st_fl_domain);
    for (int e = 0; e < ENTRIES; e++) ent_gen[e] = model.gen[e];

    // Every entry continues on taken here, and the top-level tests cover
    // the inversion
    ent_dir         = '1;
    t2_invert_valid = 2'b00;
  endfunction

  // ==========================================================================
  // Checks of registered state against the model at the start of the cycle
  // ==========================================================================
  function automatic void check_state();
    bit fall;
    fall = 0;

    // rewind end
    if (rewind_busy) begin
      busy_run++;
      if (busy_run > 4 * ceil_div(LOG_DEPTH, LOG_BANKS) + 40) begin
        fail($sformatf("watchdog: rewind_busy high for %0d cycles", busy_run));
        busy_run = 0;
      end
    end else begin
      busy_run = 0;
      if (pending != 2'b00) fail($sformatf("pending=%b while rewind_busy is low", pending));
      if (rewind_mask != 0) begin
        fall = 1;
        if (rdr_prev) fail("rewind_busy low in the cycle after a redirect");
        if (meas_open) begin
          last_low_cycles = cycle - meas_start - 1;
          last_removed    = meas_removed;
          last_redirects  = meas_redirects;
          if ((meas_redirects == 1) && (last_low_cycles > rewind_bound(meas_removed))) begin
            fail($sformatf("rewind of %0d records held ready low %0d cycles, bound %0d",
                           meas_removed, last_low_cycles, rewind_bound(meas_removed)));
          end
          rewinds_checked++;
          meas_open = 0;
        end
        rewind_mask = 0;
      end
    end
    if (rewind_busy && !rewind_mask) fail("rewind_busy high with no redirect");

    // counts
    for (int e = 0; e < ENTRIES; e++) begin
      if (!model.valid[e]) continue;
      if (ent_commit_of(e) != model.commit[e]) begin
        fail($sformatf("ent_commit[%0d]=%0d, model %0d", e, ent_commit_of(e), model.commit[e]));
      end
      if (rewind_mask[model.owner[e]]) continue;
      if (ent_spec_of(e) != model.spec[e]) begin
        fail($sformatf("ent_spec[%0d]=%0d, model %0d%s", e, ent_spec_of(e), model.spec[e],
                       fall ? " at the end of a rewind" : ""));
      end
    end

    // log occupancy
    for (int t = 0; t < 2; t++) begin
      if (log_occ_of(t) + log_free_of(t) != LOG_DEPTH) begin
        fail($sformatf("log_occ[%0d]=%0d plus log_free=%0d is not %0d", t, log_occ_of(t),
                       log_free_of(t), LOG_DEPTH));
      end
      if (rewind_mask[t]) continue;
      if (log_occ_of(t) != model.log[t].size()) begin
        fail($sformatf("log_occ[%0d]=%0d, model %0d", t, log_occ_of(t), model.log[t].size()));
      end
    end

    // count invariant at quiet points
    if (!rewind_busy && (quiet_run >= 5) && invariant_on) begin
      invariant_checks++;
      for (int e = 0; e < ENTRIES; e++) begin
        if (!model.valid[e]) continue;
        if (model.fold(e, model.commit[e]) != model.spec[e]) begin
          fail($sformatf("model invariant broken on entry %0d", e));
        end
        if (model.fold(e, ent_commit_of(e)) != ent_spec_of(e)) begin
          fail($sformatf("count invariant: entry %0d spec %0d, commit %0d advanced by records %0d",
                         e, ent_spec_of(e), ent_commit_of(e), model.fold(e, ent_commit_of(e))));
        end
      end
    end
  endfunction

  // ==========================================================================
  // Count read ports (P1)
  // ==========================================================================
  // The reads return the state left by every earlier cycle, without the
  // writes, kills or allocations of this cycle.
  function automatic void check_count_read();
    for (int s = 0; s < 2; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        int e;
        int seen;
        e = st_cr_set[s] * WAYS + w;
        seen = int'(cr_spec[(s*WAYS+w)*CNT_W+:CNT_W]);
        if (!model.valid[e] || rewind_mask[model.owner[e]]) continue;
        if (seen != model.spec[e]) begin
          fail($sformatf("cr_spec slot %0d entry %0d=%0d, model %0d", s, e, seen, model.spec[e]));
        end
      end
    end
  endfunction

  // ==========================================================================
  // T1 outputs of the commits of the previous cycle
  // ==========================================================================
  function automatic void check_t1();
    for (int lane = 0; lane < 2; lane++) begin
      bit retire;
      bit orphan;
      spec_record record;
      retire = t1_exp_valid && t1_exp_retire[lane];
      orphan = t1_exp_valid && t1_exp_orphan[lane];
      if (t1_retire[lane] !== retire) begin
        fail($sformatf("t1_retire[%0d]=%b, model %b", lane, t1_retire[lane], retire));
      end
      if (t1_orphan[lane] !== orphan) begin
        fail($sformatf("t1_orphan[%0d]=%b, model %b", lane, t1_orphan[lane], orphan));
      end
      if (!retire) continue;
      record = t1_exp_record[lane];
      if (int'(t1_rec_entry[lane*ENTRY_W+:ENTRY_W]) != record.entry) begin
        fail($sformatf("t1_rec_entry[%0d]=%0d, model %0d", lane,
                       t1_rec_entry[lane*ENTRY_W+:ENTRY_W], record.entry));
        continue;
      end
      if (t1_rec_gen[lane] !== record.gen) fail($sformatf("t1_rec_gen[%0d] differs", lane));
      if (int'(t1_rec_old[lane*CNT_W+:CNT_W]) != record.old) begin
        fail($sformatf("t1_rec_old[%0d]=%0d, model %0d", lane, t1_rec_old[lane*CNT_W+:CNT_W],
                       record.old));
      end
      if (t1_rec_loop_dir[lane] !== record.loop_dir) fail($sformatf("t1_rec_loop_dir[%0d] differs", lane));
      if (t1_rec_main_dir[lane] !== record.main_dir) fail($sformatf("t1_rec_main_dir[%0d] differs", lane));
      if (t1_rec_override[lane] !== record.overrode) fail($sformatf("t1_rec_override[%0d] differs", lane));
      if (t1_rec_confident[lane] !== record.confident) fail($sformatf("t1_rec_confident[%0d] differs", lane));
      // Kills and flushes up to the C cycle, none of the T1 cycle
      if (t1_rec_dead[lane] !== record.dead) begin
        fail($sformatf("t1_rec_dead[%0d]=%b, model %b (entry %0d)", lane, t1_rec_dead[lane],
                       record.dead, record.entry));
      end
      if (int'(t1_commit_count[lane*CNT_W+:CNT_W]) != model.commit[record.entry]) begin
        fail($sformatf("t1_commit_count[%0d]=%0d, model %0d (entry %0d)", lane,
                       t1_commit_count[lane*CNT_W+:CNT_W], model.commit[record.entry], record.entry));
      end
    end

    // Debug read on lane 1 while its T1 holds no commit
    if (!(t1_exp_valid && t1_exp_commit[1]) && model.valid[st_dbg_entry]) begin
      debug_checks++;
      if (int'(t1_commit_count[CNT_W+:CNT_W]) != model.commit[st_dbg_entry]) begin
        fail($sformatf("debug read of entry %0d: t1_commit_count[1]=%0d, model %0d", st_dbg_entry,
                       t1_commit_count[CNT_W+:CNT_W], model.commit[st_dbg_entry]));
      end
    end
  endfunction

  // ==========================================================================
  // One clock cycle
  // ==========================================================================
  bit verbose;

  function automatic void trace_cycle();
    string line;
    line = $sformatf("TRACE %0d busy=%b pend=%b occ=%0d/%0d", cycle, rewind_busy, pending,
                     log_occ_of(0), log_occ_of(1));
    for (int s = 0; s < 2; s++) begin
      if (st_pq_valid[s]) line = {line, $sformatf(" pq%0d(t%0d p%0d e%0d g%0d %0d->%0d d%0d)", s,
                                              st_pq_thread, st_pq_ftq, st_pq_entry[s], st_pq_gen[s],
                                              st_pq_old[s], st_pq_new[s], st_pq_dead[s])};
    end
    for (int l = 0; l < 2; l++) begin
      if (st_cmt_valid[l]) line = {line, $sformatf(" c%0d(t%0d p%0d s%0d)", l, st_cmt_thread[l],
                                               st_cmt_ftq[l], st_cmt_slot[l])};
      if (t2_we[l]) line = {line, $sformatf(" w%0d(e%0d=%0d)", l, t2_entry[l], t2_value[l])};
      if (t2_kill[l]) line = {line, $sformatf(" k%0d(e%0d a%0d t%0d)", l, t2_kentry[l], t2_alloc[l],
                                           t2_athread[l])};
    end
    if (st_rdr_valid) line = {line, $sformatf(" rdr(t%0d p%0d s%0d m%0d k%0d)", st_rdr_thread,
                                           st_rdr_ftq, st_rdr_slot, st_rdr_mis, st_rdr_taken)};
    if (st_fl_valid) line = {line, $sformatf(" fl(k%0d t%0d d%0d)", st_fl_kind, st_fl_thread,
                                          st_fl_domain)};
    $display("%s", line);
  endfunction

  function automatic void cycle_begin();
    if (random_on) random_stimulus();
    build_t2();
    drive();
  endfunction

  function automatic void cycle_check();
    bit activity;
    int removed;
    activity = st_pq_valid[0] || st_pq_valid[1] || st_cmt_valid[0] || st_cmt_valid[1] ||
               st_rdr_valid || st_fl_valid || t2_we[0] || t2_we[1] || t2_kill[0] || t2_kill[1];
    if (activity) quiet_run = 0;
    else quiet_run++;

    if (verbose) trace_cycle();
    check_state();
    check_count_read();

    // flush
    if (st_fl_valid) model.flush_records(st_fl_kind, st_fl_thread, st_fl_domain);

    // prediction
    for (int s = 0; s < 2; s++) begin
      spec_record record;
      bit live;
      bit forward;
      if (!st_pq_valid[s]) begin
        if (pq_landed[s] !== 1'b0) fail($sformatf("pq_landed[%0d] with no request", s));
        continue;
      end
      live = !st_pq_dead[s] && (st_pq_gen[s] == model.gen[st_pq_entry[s]]) &&
             !(st_fl_valid && model.flush_match(st_fl_kind, st_fl_thread, st_fl_domain,
                                                st_pq_thread, st_pq_domain));
      // The forwarding flag also covers a bump stopped only by a flush of this
      // cycle (microarchitecture, rewind and visibility rules).
      forward = !st_pq_dead[s] && (st_pq_gen[s] == model.gen[st_pq_entry[s]]);
      for (int lane = 0; lane < 2; lane++) begin
        if (t2_kill[lane] && (t2_kentry[lane] == st_pq_entry[s])) begin
          live = 0;
          forward = 0;
        end
      end
      // Slot 0 on the entry that slot 1 also writes may report either value,
      // because its bump is overwritten in the same cycle.
      if ((s == 0) && forward && st_pq_valid[1] && (st_pq_entry[1] == st_pq_entry[0])) begin
        if (pq_landed[0] === 1'bx) fail("pq_landed[0] unknown");
      end else if (pq_landed[s] !== forward) begin
        fail($sformatf("pq_landed[%0d]=%b, model %b (entry %0d)", s, pq_landed[s], forward,
                       st_pq_entry[s]));
      end
      record           = new();
      record.ftq       = st_pq_ftq;
      record.slot      = s;
      record.entry     = st_pq_entry[s];
      record.gen       = st_pq_gen[s];
      record.old       = st_pq_old[s];
      record.loop_dir  = st_pq_loop[s];
      record.main_dir  = st_pq_main[s];
      record.overrode  = st_pq_ovr[s];
      record.confident = st_pq_conf[s];
      record.domain    = st_pq_domain;
      record.dead      = !live;
      record.final_dir = st_pq_final[s];
      model.log[st_pq_thread].push_back(record);
      if (model.log[st_pq_thread].size() > LOG_DEPTH) fail("testbench overfilled a log");
      if (live) model.spec[st_pq_entry[s]] = st_pq_new[s];
    end

    // T1 outputs, on the state before this cycle's T2
    check_t1();

    // T2 count writes, kills and resets
    for (int lane = 0; lane < 2; lane++) begin
      if (t2_we[lane]) model.commit[t2_entry[lane]] = t2_value[lane];
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (t2_kill[lane]) model.kill_entry(t2_kentry[lane]);
      if (t2_kill[lane] && t2_alloc[lane]) begin
        model.spec[t2_kentry[lane]]   = 0;
        model.commit[t2_kentry[lane]] = 0;
      end
    end
    model.retired.delete();

    // redirect
    if (st_rdr_valid) begin
      bit running;
      running = rewind_busy || (rewind_mask != 0);
      removed = model.redirect(st_rdr_thread, st_rdr_ftq, st_rdr_slot, st_rdr_mis, st_rdr_taken);
      if (running && rewind_mask[st_rdr_thread]) redirects_merged++;
      else if (running) redirects_pending++;
      if (!running) begin
        meas_open      = 1;
        meas_start     = cycle;
        meas_removed   = removed;
        meas_redirects = 1;
      end else if (meas_open) begin
        meas_removed += removed;
        meas_redirects++;
      end
      rewind_mask[st_rdr_thread] = 1;
    end
    rdr_prev = st_rdr_valid;
    if (rewind_mask != 0) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (st_cmt_valid[lane] && rewind_mask[st_cmt_thread[lane]]) commits_in_rewind++;
        if (t2_kill[lane]) kills_in_rewind++;
      end
      if (st_fl_valid) flushes_in_rewind++;
    end

    // commits
    t1_exp_valid = 1;
    for (int lane = 0; lane < 2; lane++) begin
      spec_record record;
      bit orphan;
      t2_plan_t plan;
      t1_exp_commit[lane] = st_cmt_valid[lane];
      t1_exp_retire[lane] = 0;
      t1_exp_orphan[lane] = 0;
      t1_exp_record[lane] = null;
      if (!st_cmt_valid[lane]) continue;
      record = model.retire(st_cmt_thread[lane], st_cmt_ftq[lane], st_cmt_slot[lane], orphan);
      t1_exp_retire[lane] = (record != null);
      t1_exp_orphan[lane] = orphan;
      t1_exp_record[lane] = record;
      t1_exp_thread[lane] = st_cmt_thread[lane];
      plan.cycle  = cycle + 2;
      plan.lane   = lane;
      plan.thread = st_cmt_thread[lane];
      plan.domain = dom_reg[st_cmt_thread[lane]];
      plan.record = record;
      t2_plan.push_back(plan);
    end

    // entry table: training writes, then the flush
    for (int lane = 0; lane < 2; lane++) begin
      if (!t2_kill[lane]) continue;
      model.gen[t2_kentry[lane]] = !model.gen[t2_kentry[lane]];
      if (t2_alloc[lane]) begin
        model.valid[t2_kentry[lane]]  = 1;
        model.owner[t2_kentry[lane]]  = t2_athread[lane][0];
        model.domain[t2_kentry[lane]] = t2_adomain[lane];
      end else begin
        model.valid[t2_kentry[lane]] = 0;
      end
    end
    if (st_fl_valid) model.flush_table(st_fl_kind, st_fl_thread, st_fl_domain);

    if (random_on) random_after_cycle();
  endfunction

  function automatic void cycle_end();
    clear_stimulus();
    cycle++;
    if (cycle > max_cycles) begin
      fail($sformatf("watchdog: cycle limit %0d reached", max_cycles));
      finish_test();
    end
  endfunction

  // The cycle work runs from these two blocks only, so Verilator expands it
  // once instead of at every tick() call of the tests.
  bit   run_active;
  event cycle_done;

  always @(negedge clk) begin
    if (run_active) begin
      cycle_begin();
      #1;
      cycle_check();
    end
  end

  always @(posedge clk) begin
    if (run_active) begin
      #1;
      cycle_end();
      ->cycle_done;
    end
  end

  task automatic tick();
    @(cycle_done);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) tick();
  endtask

  // Wait for the end of every rewind and of the learning of earlier commits.
  task automatic rewind_end();
    int guard;
    guard = 0;
    do begin
      tick();
      guard++;
    end while ((rewind_busy || (rewind_mask != 0) || (t2_plan.size() != 0)) && (guard < 400));
  endtask

  // Wait for the end of every rewind, then a few quiet cycles.
  task automatic settle();
    rewind_end();
    idle(6);
  endtask

  // With first_cycle_inputs set, every input is driven in the first cycle
  // after reset, and the unit must ignore all of it.
  task automatic reset_unit(bit first_cycle_inputs = 0);
    int spec_before[6];
    int commit_before[6];
    run_active = 0;
    rst_n = 0;
    clear_stimulus();
    for (int lane = 0; lane < 2; lane++) begin
      t2_we[lane]    = 0;
      t2_kill[lane]  = 0;
      t2_alloc[lane] = 0;
    end
    model.reset();
    drive();
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1;
    t2_plan.delete();
    t1_exp_valid = 0;
    rewind_mask  = 0;
    rdr_prev     = 0;
    meas_open    = 0;
    quiet_run    = 0;
    busy_run     = 0;
    ftq_queue[0].delete();
    ftq_queue[1].delete();
    next_ptr[0] = 0;
    next_ptr[1] = 0;
    p1_block = null;
    p2_block = null;
    if (first_cycle_inputs) begin
      for (int e = 0; e < 6; e++) begin
        spec_before[e]   = ent_spec_of(e);
        commit_before[e] = ent_commit_of(e);
      end
      drive_every_input();
      #1;
      if (pq_landed !== 2'b00) fail($sformatf("pq_landed=%b in the first cycle after reset", pq_landed));
    end
    @(posedge clk);
    #1;
    if (first_cycle_inputs) begin
      clear_stimulus();
      for (int lane = 0; lane < 2; lane++) begin
        t2_we[lane]    = 0;
        t2_kill[lane]  = 0;
        t2_alloc[lane] = 0;
      end
      drive();
      for (int k = 0; k < 3; k++) begin
        if ((t1_retire !== 2'b00) || (t1_orphan !== 2'b00))
          fail("a commit of the first cycle after reset reached T1");
        if ((rewind_busy !== 1'b0) || (pending !== 2'b00))
          fail("a redirect of the first cycle after reset started a rewind");
        if ((log_occ_of(0) != 0) || (log_occ_of(1) != 0))
          fail("a record of the first cycle after reset was appended");
        for (int e = 0; e < 6; e++) begin
          if ((ent_spec_of(e) != spec_before[e]) || (ent_commit_of(e) != commit_before[e]))
            fail($sformatf("counts of entry %0d changed by the first cycle after reset", e));
        end
        @(posedge clk);
        #1;
      end
      figure("every input driven in the first cycle after reset, none taken");
    end
    #1;
    run_active = 1;
  endtask

  // Prediction, commits, redirect, flush, T2 writes, kills and allocations
  // and an acceptance, all at once
  function automatic void drive_every_input();
    clear_stimulus();
    pred(0, 0, 0, 1, 0, 1);
    cmt(0, 0, 0, 0);
    cmt(1, 1, 0, 1);
    rdr(0, 0, 0, 1, 1);
    flush(2, 0, 0);
    for (int lane = 0; lane < 2; lane++) begin
      t2_we[lane]      = 1;
      t2_entry[lane]   = 2 + lane;
      t2_value[lane]   = 100 + lane;
      t2_kill[lane]    = 1;
      t2_kentry[lane]  = 4 + lane;
      t2_alloc[lane]   = 1;
      t2_athread[lane] = lane;
      t2_adomain[lane] = 0;
    end
    drive();
  endfunction

  // ==========================================================================
  // Directed building blocks
  // ==========================================================================

  // Allocate entries first .. first+count-1 to (t, d), two per cycle.
  task automatic setup_entries(int first, int count, int t, int d);
    for (int i = 0; i < count; i += 2) begin
      alloc(0, first + i, t, d);
      if (i + 1 < count) alloc(1, first + i + 1, t, d);
      tick();
    end
    tick();
  endtask

  // Blocks of two hitting slots (slot 0 not taken), one block per cycle,
  // entries taken round-robin from entry_list.
  task automatic fill(int t, int first_ptr, int blocks, int entry_list[$]);
    int next;
    next = 0;
    for (int b = 0; b < blocks; b++) begin
      int e0;
      int e1;
      e0 = entry_list[next % entry_list.size()];
      e1 = entry_list[(next + 1) % entry_list.size()];
      next += 2;
      pred(t, model.ptr_step(first_ptr, b), e0, e1, 0, $urandom_range(3) != 0);
      tick();
    end
  endtask

  // Point that keeps exactly the oldest keep records of a log filled by fill().
  function automatic void point_keeping(int first_ptr, int keep, output int ptr, output int slot);
    if (keep == 0) begin
      ptr  = model.ptr_step(first_ptr, -1);
      slot = 1;
    end else begin
      ptr  = model.ptr_step(first_ptr, (keep - 1) / 2);
      slot = (keep - 1) % 2;
    end
  endfunction

  function automatic void entry_range(int first, int count, ref int list[$]);
    list.delete();
    for (int i = 0; i < count; i++) list.push_back(first + i);
  endfunction

  function automatic int min_int(int a, int b);
    return (a < b) ? a : b;
  endfunction

  // ==========================================================================
  // Random traffic
  // ==========================================================================

  function automatic int records_reserved(int t);
    int count;
    count = 0;
    if ((p1_block != null) && (p1_block.thread == t)) count += 2;
    if ((p2_block != null) && (p2_block.thread == t)) count += 2;
    return count;
  endfunction

  function automatic void random_stimulus();
    bit paused;
    paused = (pause_left > 0);
    if (pause_left > 0) pause_left--;
    else if ($urandom_range(400) == 0) pause_left = 12;

    // P2: deliver the block accepted two cycles ago
    if ((p2_block != null) && !p2_block.squashed) begin
      ftq_block b;
      int old0;
      b = p2_block;
      st_pq_thread = b.thread;
      st_pq_ftq    = b.ptr;
      st_pq_domain = b.domain;
      b.final_dir[0] = $urandom_range(1);
      b.final_dir[1] = $urandom_range(1);
      b.branch[0] = b.present[0];
      b.branch[1] = b.present[1] && (!b.present[0] || !b.final_dir[0]);
      for (int s = 0; s < 2; s++) begin
        if (!b.branch[s] || (b.hit_entry[s] < 0)) continue;
        if ((s == 1) && st_pq_valid[0] && (st_pq_entry[0] == b.hit_entry[1]))
          old0 = st_pq_new[0];
        else
          old0 = model.spec[b.hit_entry[s]];
        pred_slot(s, b.hit_entry[s], old0, b.final_dir[s]);
        st_pq_gen[s]  = b.hit_gen[s];
        st_pq_dead[s] = b.p1_dead;
      end
      b.delivered = 1;
      b.deliver_cycle = cycle;
    end

    // redirect
    // phases of slow commit let the logs fill, and redirects come thicker
    // during a rewind so that merges and pending redirects occur
    if ((cycle % 1000) == 0) commit_rate = $urandom_range(1, 6);
    if (!paused && (allow_redirect_busy || !rewind_busy) &&
        ($urandom_range(rewind_busy ? 5 : 30) == 0)) begin
      int t;
      t = $urandom_range(1);
      random_redirect(t);
    end

    // commits
    if (!paused) begin
      for (int lane = 0; lane < 2; lane++) begin
        int t;
        if ($urandom_range(9) >= commit_rate) continue;
        t = $urandom_range(1);
        random_commit(lane, t);
      end
    end

    // flush
    if (!paused && ($urandom_range(250) == 0)) begin
      flush($urandom_range(2), $urandom_range(1), $urandom_range(2));
    end
  endfunction

  function automatic void random_redirect(int t);
    ftq_block candidates[$];
    ftq_block b;
    int slot;
    bit mispredict;
    bit taken;
    foreach (ftq_queue[t][i]) begin
      if (ftq_queue[t][i].delivered && (ftq_queue[t][i].deliver_cycle < cycle) &&
          !ftq_queue[t][i].done())
        candidates.push_back(ftq_queue[t][i]);
    end
    if (candidates.size() == 0) return;
    b = candidates[$urandom_range(candidates.size() - 1)];
    slot = 1;
    mispredict = 0;
    taken = 0;
    if ((b.branch[0] && !b.committed[0]) || (b.branch[1] && !b.committed[1])) begin
      if (b.branch[0] && !b.committed[0] && (!b.branch[1] || $urandom_range(1))) slot = 0;
      else slot = 1;
      if ($urandom_range(9) < 6) begin
        mispredict = 1;
        taken = !b.final_dir[slot];
      end
    end
    rdr(t, b.ptr, slot, mispredict, taken);

    // front-end state after the redirect
    if (mispredict) b.final_dir[slot] = taken;
    if (slot == 0) b.branch[1] = 0;
    while (ftq_queue[t].size() != 0) begin
      ftq_block tail;
      tail = ftq_queue[t][$];
      if (tail == b) break;
      tail.squashed = 1;
      void'(ftq_queue[t].pop_back());
    end
    next_ptr[t] = model.ptr_step(b.ptr, 1);
  endfunction

  function automatic void random_commit(int lane, int t);
    ftq_block b;
    int slot;
    if (ftq_queue[t].size() == 0) return;
    b = ftq_queue[t][0];
    if (!b.delivered || (b.deliver_cycle >= cycle - 1)) return;
    if (b.branch[0] && !b.committed[0]) slot = 0;
    else if (b.branch[1] && !b.committed[1]) slot = 1;
    else return;
    cmt(lane, t, b.ptr, slot);
    b.committed[slot] = 1;
    if (b.done()) void'(ftq_queue[t].pop_front());
  endfunction

  function automatic void random_after_cycle();
    // P1: hit selection on the table after this cycle's training writes
    if ((p1_block != null) && !p1_block.squashed) begin
      for (int s = 0; s < 2; s++) begin
        int hits[$];
        p1_block.hit_entry[s] = -1;
        if (!p1_block.present[s] || ($urandom_range(4) == 0)) continue;
        for (int e = 0; e < random_pool; e++) begin
          if (model.valid[e] && (model.owner[e] == p1_block.thread) &&
              (model.domain[e] == p1_block.domain))
            hits.push_back(e);
        end
        if (hits.size() == 0) continue;
        p1_block.hit_entry[s] = hits[$urandom_range(hits.size() - 1)];
        p1_block.hit_gen[s]   = model.gen[p1_block.hit_entry[s]];
      end
      p1_block.p1_dead = st_fl_valid &&
                         model.flush_match(st_fl_kind, st_fl_thread, st_fl_domain,
                                           p1_block.thread, p1_block.domain);
    end

    // P0: acceptance when ready
    p0_block = null;
    if ((pause_left == 0) && !rewind_busy && !rdr_prev && ($urandom_range(9) < 7)) begin
      int t;
      t = $urandom_range(1);
      if (!(st_rdr_valid && (st_rdr_thread == t)) && (ftq_queue[t].size() < FTQ_DEPTH) &&
          (LOG_DEPTH - model.log[t].size() - records_reserved(t) >= 2)) begin
        ftq_block b;
        int mask;
        b = new();
        b.ptr = next_ptr[t];
        b.thread = t;
        b.domain = dom_reg[t];
        mask = $urandom_range(2) + 1;
        b.present[0] = mask[0];
        b.present[1] = mask[1];
        b.hit_entry[0] = -1;
        b.hit_entry[1] = -1;
        next_ptr[t] = model.ptr_step(next_ptr[t], 1);
        ftq_queue[t].push_back(b);
        p0_block = b;
        // Acceptance is decided after the checks of the cycle, ahead of the
        // clock edge, so the P0 port is driven here.
        p0_fire   = 1'b1;
        p0_thread = t[0];
        p0_ftq    = FTQ_PTR_W'(b.ptr);
      end
    end

    // squash of P0 and P1 of the redirected thread is done by the FTQ cut
    p2_block = p1_block;
    p1_block = p0_block;

    // domain register changes
    if ($urandom_range(300) == 0) dom_reg[$urandom_range(1)] = $urandom_range(2);
  endfunction

  task automatic run_random(int cycles, bit redirect_busy);
    random_on = 1;
    allow_redirect_busy = redirect_busy;
    random_pool = min_int(ENTRIES, 24);
    pause_left = 0;
    repeat (cycles) tick();
    random_on = 0;
    p1_block = null;
    p2_block = null;
    settle();
    figure($sformatf("random cycles %0d, rewinds measured %0d, quiet invariant checks %0d",
                     cycles, rewinds_checked, invariant_checks));
    figure($sformatf("random redirects merged %0d, pending %0d, corrections %0d",
                     redirects_merged, redirects_pending, model.corrections));
    figure($sformatf("random during rewinds: commits %0d, kills %0d, flushes %0d",
                     commits_in_rewind, kills_in_rewind, flushes_in_rewind));
    figure($sformatf("random debug reads checked %0d", debug_checks));
    if (debug_checks == 0) fail("no debug read was checked");
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  // Commit every record left in the logs in order, both lanes mixing the
  // threads, with an occasional commit of an older point that has no record.
  task automatic drain_logs();
    int guard;
    guard = 0;
    while (((model.log[0].size() + model.log[1].size()) != 0) && (guard < 4 * LOG_DEPTH)) begin
      int used[2];
      used[0] = 0;
      used[1] = 0;
      for (int lane = 0; lane < 2; lane++) begin
        int t;
        spec_record next;
        t = $urandom_range(1);
        if (model.log[t].size() <= used[t]) t = 1 - t;
        if (model.log[t].size() <= used[t]) continue;
        next = model.log[t][used[t]];
        if ($urandom_range(7) == 0) begin
          cmt(lane, t, model.ptr_step(next.ftq, -1), 1);
        end else begin
          cmt(lane, t, next.ftq, next.slot);
          used[t]++;
        end
      end
      tick();
      guard++;
    end
    settle();
    if ((model.log[0].size() != 0) || (model.log[1].size() != 0)) fail("logs not drained");
  endtask

  task automatic test_append_retire();
    setup_entries(0, 4, 0, 0);
    setup_entries(4, 4, 1, 0);
    for (int b = 0; b < 24; b++) begin
      int t;
      int e1;
      t = b % 2;
      e1 = ((b % 3) == 0) ? -1 : t * 4 + ((b + 1) % 4);
      pred(t, model.ptr_step(0, b / 2), t * 4 + (b % 4), e1, 0, (b / 2) % 2);
      tick();
      if ((b % 5) == 4) begin
        idle(2);
        drain_logs();
      end
    end
    idle(2);
    drain_logs();
  endtask

  task automatic test_reset_inputs();
    reset_unit(1);
    test_append_retire();
  endtask

  task automatic test_orphan();
    invariant_on = 0;
    setup_entries(0, 4, 0, 0);
    pred(0, 0, 0, -1, 0, 0);
    tick();
    pred(0, 1, 1, 2, 0, 1);
    tick();
    pred(0, 2, -1, 3, 0, 1);
    tick();
    idle(2);
    // (1,0) finds (0,0) older: orphan only
    cmt(0, 0, 1, 0);
    tick();
    // (1,1) finds (1,0) older: orphan; lane 1 then retires (1,1)
    cmt(0, 0, 1, 1);
    cmt(1, 0, 1, 1);
    tick();
    // an older point than the head leaves the log alone
    cmt(0, 0, 0, 0);
    tick();
    cmt(0, 0, 2, 1);
    tick();
    settle();
    if (model.log[0].size() != 0) fail("log not drained after orphans");
  endtask

  task automatic test_both_slots();
    setup_entries(0, 2, 0, 0);
    pred(0, 0, 0, 0, 0, 1);
    tick();
    pred(0, 1, 0, 0, 0, 1);
    tick();
    pred(0, 2, 1, 1, 0, 0);
    tick();
    idle(2);
    cmt(0, 0, 0, 0);
    cmt(1, 0, 0, 1);
    tick();
    idle(3);
    // squash slot 1 of block 1 with a taken correction of slot 0
    rdr(0, 1, 0, 1, 1);
    tick();
    settle();
    pred(0, 2, 0, 0, 0, 1);
    tick();
    idle(2);
    // squash both slots of block 2
    rdr(0, 1, 1, 0, 0);
    tick();
    settle();
    cmt(0, 0, 1, 0);
    tick();
    settle();
  endtask

  task automatic test_rewind_full();
    int list[$];
    int ptr;
    int slot;
    entry_range(0, min_int(ENTRIES, 16), list);
    setup_entries(0, list.size(), 0, 0);
    fill(0, 5, LOG_DEPTH / 2, list);
    idle(2);
    if (log_occ_of(0) != LOG_DEPTH) fail($sformatf("log_occ %0d before the rewind", log_occ_of(0)));
    point_keeping(5, 0, ptr, slot);
    rdr(0, ptr, slot, 0, 0);
    tick();
    settle();
    if (LOG_DEPTH == 96)
      figure($sformatf("rewind of %0d records: ready low %0d cycles (target 14)", last_removed,
                       last_low_cycles));
    else
      figure($sformatf("rewind of %0d records: ready low %0d cycles (bound %0d)", last_removed,
                       last_low_cycles, rewind_bound(LOG_DEPTH)));
    if (last_removed != LOG_DEPTH) fail($sformatf("model removed %0d records", last_removed));
    if ((LOG_DEPTH == 96) && (last_low_cycles > 14)) fail("full rewind misses the 14-cycle target");
  endtask

  task automatic test_rewind_n();
    int sizes[$];
    int list[$];
    sizes = '{0, 1, 7, 8, 9, 95};
    if (LOG_DEPTH != 96) sizes = '{0, 1, LOG_BANKS, LOG_BANKS + 1, LOG_DEPTH - 1};
    foreach (sizes[i]) begin
      int ptr;
      int slot;
      int n;
      n = sizes[i];
      reset_unit();
      entry_range(0, min_int(ENTRIES, 12), list);
      setup_entries(0, list.size(), 0, 0);
      fill(0, 17, LOG_DEPTH / 2, list);
      idle(2);
      point_keeping(17, LOG_DEPTH - n, ptr, slot);
      rdr(0, ptr, slot, 0, 0);
      tick();
      settle();
      figure($sformatf("rewind n=%0d: ready low %0d cycles, bound %0d", n, last_low_cycles,
                       rewind_bound(n)));
      if (last_removed != n) fail($sformatf("model removed %0d records for n=%0d", last_removed, n));
      // the remaining records still retire in order
      for (int k = 0; k < (LOG_DEPTH - n); k++) begin
        cmt(0, 0, model.ptr_step(17, k / 2), k % 2);
        tick();
      end
      settle();
    end
  endtask

  // Second redirect of the same thread during the walk.
  task automatic two_points(int first_keep, int second_keep, bit mis1, bit taken1, bit mis2,
                            bit taken2, int gap, string label);
    int list[$];
    int ptr;
    int slot;
    reset_unit();
    entry_range(0, min_int(ENTRIES, 6), list);
    setup_entries(0, list.size(), 0, 0);
    fill(0, 3, LOG_DEPTH / 2, list);
    idle(2);
    point_keeping(3, first_keep, ptr, slot);
    rdr(0, ptr, slot, mis1, taken1);
    tick();
    idle(gap);
    point_keeping(3, second_keep, ptr, slot);
    rdr(0, ptr, slot, mis2, taken2);
    tick();
    settle();
    figure($sformatf("%s: ready low %0d cycles for %0d records in %0d redirects", label,
                     last_low_cycles, last_removed, last_redirects));
    // retire what is left, so the corrected direction reaches the committed count
    drain_logs();
  endtask

  task automatic test_merge_older();
    two_points(LOG_DEPTH * 3 / 4, LOG_DEPTH / 4, 0, 0, 0, 0, 1, "merge older point");
    two_points(LOG_DEPTH * 3 / 4, LOG_DEPTH / 4 + 1, 1, 1, 1, 1, 0, "merge older point with correction");
  endtask

  task automatic test_younger_ignored();
    two_points(LOG_DEPTH / 4 + 1, LOG_DEPTH * 3 / 4, 0, 0, 1, 1, 1, "younger point");
    two_points(LOG_DEPTH / 4 + 1, LOG_DEPTH / 4 + 3, 1, 0, 1, 1, 0, "younger point after correction");
  endtask

  task automatic test_equal_point();
    two_points(LOG_DEPTH / 2 + 1, LOG_DEPTH / 2 + 1, 1, 1, 0, 0, 1, "equal, mispredict first");
    two_points(LOG_DEPTH / 2 + 1, LOG_DEPTH / 2 + 1, 0, 0, 1, 1, 1, "equal, mispredict second");
    two_points(LOG_DEPTH / 2 + 1, LOG_DEPTH / 2 + 1, 1, 1, 1, 0, 0, "equal, both mispredict");
    two_points(LOG_DEPTH / 2 + 2, LOG_DEPTH / 2 + 2, 1, 0, 0, 0, 0, "equal slot 1, mispredict first");
  endtask

  // Block 0 has committed and blocks 1 to FTQ_DEPTH fill the log. A
  // mispredict at the youngest slot is followed by an exception of block 1,
  // named as (0, 1). Pointer 0 lies FTQ_DEPTH positions after the first
  // point in the modulo order, so only the distance from the youngest
  // pointer finds it older. With behind_other set, a full rewind of thread 1
  // runs first, so both points of thread 0 meet in the waiting register.
  task automatic wrap_case(int gap, bit behind_other, string label);
    int list0[$];
    int list1[$];
    int young;
    int ptr;
    int slot;
    reset_unit();
    entry_range(0, min_int(ENTRIES / 2, 8), list0);
    entry_range(ENTRIES / 2, min_int(ENTRIES / 2, 8), list1);
    setup_entries(list0[0], list0.size(), 0, 0);
    setup_entries(list1[0], list1.size(), 1, 0);
    pred(0, 0, list0[0], list0[1], 0, 1);
    tick();
    idle(2);
    cmt(0, 0, 0, 0);
    cmt(1, 0, 0, 1);
    tick();
    fill(0, 1, FTQ_DEPTH, list0);
    if (behind_other) fill(1, 5, FTQ_DEPTH, list1);
    idle(2);
    if (log_occ_of(0) != LOG_DEPTH) fail($sformatf("log_occ %0d before the redirects", log_occ_of(0)));
    if (behind_other) begin
      point_keeping(5, 0, ptr, slot);
      rdr(1, ptr, slot, 0, 0);
      tick();
    end
    young = model.ptr_step(0, FTQ_DEPTH);
    rdr(0, young, 1, 1, 1);
    tick();
    idle(gap);
    if (behind_other && (pending[0] !== 1'b1)) fail($sformatf("%s: thread 0 is not waiting", label));
    rdr(0, 0, 1, 0, 0);
    tick();
    settle();
    figure($sformatf("%s: ready low %0d cycles for %0d records in %0d redirects", label,
                     last_low_cycles, last_removed, last_redirects));
    if (log_occ_of(0) != 0) fail($sformatf("%s: log_occ %0d after the rewind", label, log_occ_of(0)));
    if (rewind_busy) fail($sformatf("%s: rewind still busy", label));
  endtask

  task automatic test_wrap_merge();
    wrap_case(0, 0, "exception during the walk");
    wrap_case(1, 0, "exception in the finishing cycle");
    wrap_case(0, 1, "exception while waiting");
  endtask

  // Thread 1 fills its log, so that its full rewind, started by
  // other_rewind_start(), holds a redirect of thread 0 in the waiting
  // register.
  task automatic other_log_fill(ref int list1[$]);
    entry_range(ENTRIES / 2, min_int(ENTRIES / 2, 8), list1);
    setup_entries(list1[0], list1.size(), 1, 0);
    fill(1, 5, FTQ_DEPTH, list1);
  endtask

  task automatic other_rewind_start();
    int ptr;
    int slot;
    point_keeping(5, 0, ptr, slot);
    rdr(1, ptr, slot, 0, 0);
    tick();
  endtask

  function automatic int record_index(int t, int ptr, int slot);
    foreach (model.log[t][i]) begin
      if ((model.log[t][i].ftq == ptr) && (model.log[t][i].slot == slot)) return i;
    end
    return -1;
  endfunction

  // Thread 0 holds far blocks, more than FTQ_DEPTH before its latest block,
  // then block A exactly FTQ_DEPTH before it and slot 1 of the latest block.
  // The first point, slot 0 of the latest block, finds every record younger
  // in the modulo order and removes them all. The second point, slot 0 of A,
  // is older by its distance from the latest block. It applies to the empty
  // log that the first point leaves, so A is undone and not corrected,
  // although A is not younger than the second point.
  task automatic clear_case(int gap, bit behind_other, string label);
    int list1[$];
    int latest;
    int point_a;
    int far_blocks;
    int index_a;
    int old_a;
    int corrections;
    reset_unit();
    setup_entries(0, 4, 0, 0);

    // Far blocks on entries 0 and 1, A alone on entry 2
    latest     = model.ptr_at(2 * FTQ_DEPTH - 3);
    point_a    = model.ptr_step(latest, -FTQ_DEPTH);
    far_blocks = min_int(10, FTQ_DEPTH - 2);
    for (int k = far_blocks; k >= 1; k--) begin
      pred(0, model.ptr_step(point_a, -k), 0, 1, 0, 1);
      tick();
    end
    pred(0, point_a, 2, 3, 0, 1);
    tick();
    pred(0, latest, -1, 0, 0, 1);
    tick();
    if (behind_other) other_log_fill(list1);
    idle(2);
    index_a = record_index(0, point_a, 0);
    if (index_a < 0) fail($sformatf("%s: no record of A", label));
    else old_a = model.log[0][index_a].old;

    // First point
    if (behind_other) other_rewind_start();
    rdr(0, latest, 0, 1, 1);
    tick();
    idle(gap);
    if (model.log[0].size() != 0) fail($sformatf("%s: first point keeps %0d records", label,
                                                 model.log[0].size()));
    if (behind_other && (pending[0] !== 1'b1)) fail($sformatf("%s: thread 0 is not waiting", label));
    if (!rewind_busy) fail($sformatf("%s: first rewind over before the second point", label));

    // Second, older point with a mispredict at A
    corrections = model.corrections;
    rdr(0, point_a, 0, 1, 1);
    tick();
    settle();
    figure($sformatf("%s: ready low %0d cycles for %0d records in %0d redirects", label,
                     last_low_cycles, last_removed, last_redirects));
    if (log_occ_of(0) != 0) fail($sformatf("%s: log_occ %0d after the rewind", label, log_occ_of(0)));
    if (model.corrections != corrections) fail($sformatf("%s: second point corrected", label));
    if (ent_spec_of(2) != old_a) begin
      fail($sformatf("%s: spec of A's entry %0d, expected its old count %0d", label, ent_spec_of(2),
                     old_a));
    end
  endtask

  task automatic test_older_cleared();
    clear_case(0, 0, "cleared, older point one cycle later");
    clear_case(1, 0, "cleared, older point two cycles later");
    clear_case(0, 1, "cleared while waiting, older point one cycle later");
    clear_case(1, 1, "cleared while waiting, older point two cycles later");
  endtask

  // Thread 0 fills its log. The first point keeps the oldest three records
  // and the second point, the oldest record, is older, so the walk goes on
  // to it. The two records above it are undone, and only the second
  // correction stands. With commit_head set, the first point keeps the
  // oldest record alone, the second point lies before it, and the commit of
  // that record comes in the cycle of the second point. The redirect is
  // ordered first and removes the record, so the commit finds none.
  task automatic keep_case(int gap, bit behind_other, bit commit_head, string label);
    int list0[$];
    int list1[$];
    int ptr;
    int slot;
    int keep;
    spec_record head;
    reset_unit();
    entry_range(0, 4, list0);
    setup_entries(0, list0.size(), 0, 0);
    fill(0, 7, LOG_DEPTH / 2, list0);
    if (behind_other) other_log_fill(list1);
    idle(2);
    head = model.log[0][0];

    // First point
    if (behind_other) other_rewind_start();
    keep = commit_head ? 1 : 3;
    point_keeping(7, keep, ptr, slot);
    rdr(0, ptr, slot, 1, 0);
    tick();
    idle(gap);
    if (model.log[0].size() != keep) fail($sformatf("%s: first point keeps %0d records", label,
                                                    model.log[0].size()));
    if (behind_other && (pending[0] !== 1'b1)) fail($sformatf("%s: thread 0 is not waiting", label));
    if (!rewind_busy) fail($sformatf("%s: first rewind over before the second point", label));

    // Second, older point
    if (commit_head) begin
      point_keeping(7, 0, ptr, slot);
      rdr(0, ptr, slot, 0, 0);
      cmt(0, 0, head.ftq, head.slot);
    end else begin
      rdr(0, head.ftq, head.slot, 1, 1);
    end
    tick();
    settle();
    figure($sformatf("%s: ready low %0d cycles for %0d records in %0d redirects", label,
                     last_low_cycles, last_removed, last_redirects));
    if (commit_head) begin
      if (log_occ_of(0) != 0) fail($sformatf("%s: log_occ %0d after the rewind", label, log_occ_of(0)));
      if (ent_spec_of(head.entry) != head.old) begin
        fail($sformatf("%s: spec of the head entry %0d, expected its old count %0d", label,
                       ent_spec_of(head.entry), head.old));
      end
    end else begin
      if (log_occ_of(0) != 1) fail($sformatf("%s: log_occ %0d after the rewind", label, log_occ_of(0)));
      if (ent_spec_of(head.entry) != model.adv(head.old, 1)) begin
        fail($sformatf("%s: spec of the head entry %0d, expected the second correction %0d", label,
                       ent_spec_of(head.entry), model.adv(head.old, 1)));
      end
    end

    // retire what is left, so the corrected direction reaches the committed count
    drain_logs();
  endtask

  task automatic test_older_kept();
    keep_case(0, 0, 0, "kept, older point one cycle later");
    keep_case(1, 0, 0, "kept, older point two cycles later");
    keep_case(0, 1, 0, "kept while waiting, older point one cycle later");
    keep_case(1, 1, 0, "kept while waiting, older point two cycles later");
    keep_case(0, 0, 1, "kept head, older point beside its commit");
    keep_case(1, 1, 1, "kept head while waiting, older point beside its commit");
  endtask

  // Thread 0 holds a taken stop record S on entry 0, FTQ_DEPTH + 2 positions
  // before its latest block, and both slots of the latest block. The first
  // point lies 5 positions before the latest block (3 at the small size), so
  // it removes that block and stops at S, which the modulo order finds older.
  // The second point, slot 1 of the squashed latest block, finds S younger
  // and removes it. While the first rewind runs, the RTL orders the second
  // point by its distance from the latest request and drops it as younger,
  // so S stays and the test is a listed known failure. With after_rewind
  // set, the second point comes after the first rewind and must pass.
  task automatic far_stop_case(int gap, bit after_rewind, string label);
    int latest;
    int point_stop;
    int point_first;
    spec_record stop;
    reset_unit();
    setup_entries(0, 4, 0, 0);

    // Stop record, then the latest block
    latest      = model.ptr_at(FTQ_DEPTH + 2);
    point_stop  = model.ptr_step(latest, -(FTQ_DEPTH + 2));
    point_first = model.ptr_step(latest, -min_int(5, FTQ_DEPTH));
    pred(0, point_stop, 0, -1, 1, 0);
    tick();
    pred(0, latest, 1, 2, 0, 1);
    tick();
    idle(2);
    stop = model.log[0][0];

    // First point
    rdr(0, point_first, 1, 0, 0);
    tick();
    if (after_rewind) rewind_end();
    else idle(gap);
    if (model.log[0].size() != 1) begin
      fail($sformatf("%s: first point keeps %0d records, expected the stop record alone", label,
                     model.log[0].size()));
    end
    if (!after_rewind && !rewind_busy) fail($sformatf("%s: first rewind over before the second point", label));

    // Second point at the squashed latest block
    rdr(0, latest, 1, 0, 0);
    tick();
    rewind_end();
    if (model.log[0].size() != 0) fail($sformatf("%s: model keeps %0d records", label, model.log[0].size()));
    if (log_occ_of(0) != model.log[0].size()) begin
      fail($sformatf("%s: log_occ %0d after the rewind, expected %0d from the model", label,
                     log_occ_of(0), model.log[0].size()));
    end
    if (ent_spec_of(stop.entry) != model.spec[stop.entry]) begin
      fail($sformatf("%s: spec of the stop entry %0d, expected %0d from the model", label,
                     ent_spec_of(stop.entry), model.spec[stop.entry]));
    end
  endtask

  task automatic test_younger_far_stop();
    far_stop_case(0, 0, "far stop, younger point one cycle later");
    far_stop_case(1, 0, "far stop, younger point two cycles later");
    far_stop_case(0, 1, "far stop, younger point after the first rewind");
    settle();
  endtask

  // Thread 0 fills its log, and a redirect at the head record, with or
  // without a taken mispredict, starts a full rewind. The head commits in
  // the next cycle, and a mispredict at the head against its final direction
  // follows one cycle later while the walk runs. That is not taken after the
  // taken correction, and taken after a plain redirect, because the head of
  // a fill is not taken and a not-taken correction would leave the same
  // count. The second redirect finds an empty log, so the count left by the
  // first redirect stands. The RTL merges the second point into the walk and
  // corrects the entry through its own copy of the point record, so the
  // test is a listed known failure. A mispredict at a branch that has
  // already committed is a protocol error.
  task automatic retired_point_case(bit mispredict_first, string label);
    int list[$];
    spec_record head;
    bit taken_second;
    reset_unit();
    entry_range(0, 4, list);
    setup_entries(0, list.size(), 0, 0);
    fill(0, 4, LOG_DEPTH / 2, list);
    idle(2);
    head = model.log[0][0];

    // First point, then the commit of its record
    rdr(0, head.ftq, head.slot, mispredict_first, 1);
    tick();
    cmt(0, 0, head.ftq, head.slot);
    tick();
    if (model.log[0].size() != 0) fail($sformatf("%s: model keeps %0d records", label, model.log[0].size()));
    if (!rewind_busy) fail($sformatf("%s: first rewind over before the second point", label));

    // Second point at the retired record
    taken_second = !head.final_dir;
    rdr(0, head.ftq, head.slot, 1, taken_second);
    tick();
    rewind_end();
    if (ent_spec_of(head.entry) != model.spec[head.entry]) begin
      fail($sformatf("%s: spec of the head entry %0d, expected %0d from the model", label,
                     ent_spec_of(head.entry), model.spec[head.entry]));
    end
    if (log_occ_of(0) != model.log[0].size()) begin
      fail($sformatf("%s: log_occ %0d after the rewind, expected %0d from the model", label,
                     log_occ_of(0), model.log[0].size()));
    end
  endtask

  task automatic test_equal_after_retire();
    retired_point_case(1, "equal point after retire, first point mispredicts");
    retired_point_case(0, "equal point after retire, first point without mispredict");
    settle();
  endtask

  task automatic test_pending_other();
    int list0[$];
    int list1[$];
    int ptr;
    int slot;
    int r1;
    int pending_low;
    entry_range(0, min_int(ENTRIES / 2, 8), list0);
    entry_range(ENTRIES / 2, min_int(ENTRIES / 2, 8), list1);
    setup_entries(list0[0], list0.size(), 0, 0);
    setup_entries(list1[0], list1.size(), 1, 0);
    for (int b = 0; b < LOG_DEPTH / 2; b++) begin
      pred(0, model.ptr_step(9, b), list0[(2 * b) % list0.size()], list0[(2 * b + 1) % list0.size()], 0, 1);
      tick();
      pred(1, model.ptr_step(30, b), list1[(2 * b) % list1.size()], list1[(2 * b + 1) % list1.size()], 0, b % 2);
      tick();
    end
    idle(2);
    point_keeping(9, 0, ptr, slot);
    rdr(0, ptr, slot, 0, 0);
    r1 = cycle;
    tick();
    tick();
    point_keeping(30, 0, ptr, slot);
    rdr(1, ptr, slot, 0, 0);
    tick();
    if (pending[1] !== 1'b1) fail("pending[1] low while thread 1 waits behind thread 0");
    pending_low = -1;
    while (rewind_busy || rewind_mask) begin
      if ((pending_low < 0) && (pending[1] === 1'b0)) pending_low = cycle;
      tick();
      if (cycle - r1 > 200) break;
    end
    figure($sformatf("back-to-back rewinds of %0d records: ready low %0d cycles from the first redirect, bound %0d",
                     last_removed, last_low_cycles, 2 * rewind_bound(LOG_DEPTH)));
    if (pending_low >= 0)
      figure($sformatf("second rewind ran %0d cycles after pending fell, bound %0d",
                       cycle - pending_low, rewind_bound(LOG_DEPTH)));
    if (last_low_cycles > 2 * rewind_bound(LOG_DEPTH))
      fail($sformatf("back-to-back rewinds took %0d cycles", last_low_cycles));
    settle();
  endtask

  // Correction at the oldest record, with its commit at a given delay after
  // the redirect (-1 for a commit after the walk, -2 while pending).
  task automatic correction_case(int delay, string label);
    int list[$];
    int ptr;
    int slot;
    int r;
    spec_record head;
    reset_unit();
    entry_range(0, min_int(ENTRIES, 4), list);
    setup_entries(0, list.size(), 0, 0);
    setup_entries(list.size(), 2, 1, 0);
    // every block hits entry 0 in slot 0 with a not-taken final direction
    fill(0, 4, LOG_DEPTH / 2, list);
    if (delay == -2) begin
      for (int b = 0; b < LOG_DEPTH / 2; b++) begin
        pred(1, model.ptr_step(40, b), list.size(), list.size() + 1, 0, 1);
        tick();
      end
    end
    idle(2);
    head = model.log[0][0];
    if (delay == -2) begin
      point_keeping(40, 0, ptr, slot);
      rdr(1, ptr, slot, 0, 0);
      tick();
    end
    rdr(0, head.ftq, head.slot, 1, 1);
    r = cycle;
    if (delay == 0) cmt(0, 0, head.ftq, head.slot);
    tick();
    if (delay > 0) begin
      while (cycle < r + delay) tick();
      cmt(0, 0, head.ftq, head.slot);
      tick();
    end else if (delay == -2) begin
      if (pending[0] !== 1'b1) fail("pending[0] low while thread 0 waits");
      cmt(0, 0, head.ftq, head.slot);
      tick();
    end
    settle();
    if (delay == -1) begin
      cmt(0, 0, head.ftq, head.slot);
      tick();
      settle();
    end
    if (model.spec[0] != 1) fail($sformatf("%s: model count %0d", label, model.spec[0]));
    figure($sformatf("correction %s: ready low %0d cycles", label, last_low_cycles));
  endtask

  task automatic test_correction();
    correction_case(-1, "handed over by the walk");
    correction_case(0, "commit in the redirect cycle");
    correction_case(1, "commit one cycle later");
    correction_case(12, "commit twelve cycles later");
    correction_case(-2, "commit while pending");
  endtask

  // Every record of thread 0 sits on entry 0 or 1; entry 0 is reallocated
  // (or killed) in one cycle of the walk.
  task automatic kill_case(int offset, bit with_alloc, bit realloc);
    int list[$];
    int ptr;
    int slot;
    int r;
    reset_unit();
    list = '{0, 0, 1, 0};
    setup_entries(0, 2, 0, 0);
    fill(0, 6, LOG_DEPTH / 2, list);
    idle(2);
    point_keeping(6, 1, ptr, slot);
    rdr(0, ptr, slot, 0, 0);
    r = cycle;
    if (offset == 0) begin
      if (with_alloc) alloc(0, 0, 1, 0);
      else kill(0, 0);
    end
    tick();
    while (cycle < r + offset) tick();
    if (offset > 0) begin
      if (with_alloc) alloc(1, 0, 1, 0);
      else kill(1, 0);
      tick();
    end
    // A second allocation brings the generation back to the records' value,
    // so only their dead bits keep the rest of the walk off entry 0.
    if (realloc) begin
      idle(3);
      alloc(0, 0, 1, 0);
      tick();
    end
    settle();
  endtask

  task automatic test_kill_walk();
    int span;
    span = rewind_bound(LOG_DEPTH) + 1;
    for (int offset = 0; offset <= span; offset++) kill_case(offset, 1, 0);
    for (int offset = 0; offset <= span; offset += 3) kill_case(offset, 0, 0);
    for (int offset = 0; offset <= span / 2; offset++) kill_case(offset, 1, 1);
    figure($sformatf("allocation reset swept over cycles 0 to %0d of the walk", span));
  endtask

  // Thread 0 fills half of its log in domain 1 and half in domain 2, and a
  // flush of domain 1 lands during the rewind. The flushed entries are
  // reallocated at once, so their generation is back at the records' value
  // and only the dead bit stops the undo.
  task automatic flush_case(int offset, int kind, string label);
    int list1[$];
    int list2[$];
    int ptr;
    int slot;
    int r;
    reset_unit();
    entry_range(0, 4, list1);
    entry_range(4, 4, list2);
    setup_entries(0, 4, 0, 1);
    setup_entries(4, 4, 0, 2);
    fill(0, 2, LOG_DEPTH / 4, list1);
    fill(0, model.ptr_step(2, LOG_DEPTH / 4), LOG_DEPTH / 4, list2);
    idle(2);
    point_keeping(2, 1, ptr, slot);
    rdr(0, ptr, slot, 0, 0);
    r = cycle;
    if (offset == 0) flush(kind, 0, 1);
    tick();
    while (cycle < r + offset) tick();
    if (offset > 0) begin
      flush(kind, 0, 1);
      tick();
    end
    alloc(0, 0, 0, 1);
    alloc(1, 1, 0, 1);
    tick();
    alloc(0, 2, 0, 1);
    alloc(1, 3, 0, 1);
    tick();
    settle();
    figure($sformatf("flush %s at cycle %0d of the rewind", label, offset));
  endtask

  task automatic test_flush_walk();
    int walk;
    walk = ceil_div(LOG_DEPTH - 1, LOG_BANKS);
    flush_case(0, 1, "start");
    flush_case(walk / 2, 1, "middle");
    flush_case(walk, 1, "end");
    flush_case(walk + 1, 1, "after end");
    flush_case(walk / 2, 0, "thread, middle");
    flush_case(1, 2, "all, early");
  endtask

  task automatic test_random();
    run_random(20000, 1);
  endtask

  task automatic test_random_quiet();
    run_random(20000, 0);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "none";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    report_name = (SETS == 64 && FTQ_DEPTH == 48 && LOG_DEPTH == 96 && LOG_BANKS == 8)
                ? test_name : {test_name, "_small"};
    void'($urandom(seed));
    model = new(ENTRIES, FTQ_DEPTH, LOG_DEPTH, FTQ_PTR_W);
    errors = 0;
    cycle = 0;
    max_cycles = 200000;
    invariant_on = 1;
    invariant_checks = 0;
    debug_checks = 0;
    rewinds_checked = 0;
    redirects_merged = 0;
    redirects_pending = 0;
    commits_in_rewind = 0;
    kills_in_rewind = 0;
    flushes_in_rewind = 0;
    random_on = 0;
    random_pool = ENTRIES;
    dom_reg[0] = 0;
    dom_reg[1] = 0;
    pause_left = 0;
    reset_unit();

    case (test_name)
      "append_retire":      test_append_retire();
      "orphan":             test_orphan();
      "both_slots":         test_both_slots();
      "rewind_full":        test_rewind_full();
      "rewind_n":           test_rewind_n();
      "merge_older":        test_merge_older();
      "younger_ignored":    test_younger_ignored();
      "equal_point":        test_equal_point();
      "pending_other":      test_pending_other();
      "wrap_merge":         test_wrap_merge();
      "older_cleared":      test_older_cleared();
      "older_kept":         test_older_kept();
      "younger_far_stop":   test_younger_far_stop();
      "equal_after_retire": test_equal_after_retire();
      "reset_inputs":       test_reset_inputs();
      "correction":         test_correction();
      "kill_walk":          test_kill_walk();
      "flush_walk":         test_flush_walk();
      "random":             test_random();
      "random_quiet":       test_random_quiet();
      default:              fail($sformatf("unknown test %s", test_name));
    endcase
    if (invariant_on && (invariant_checks == 0)) fail("no quiet point reached for the count invariant");
    finish_test();
  end

endmodule
