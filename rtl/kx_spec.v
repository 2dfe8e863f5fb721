// ============================================================================
// kx_spec.v : Speculative and committed counts, logs and rewind
// ============================================================================

`include "kx_params.vh"

module kx_spec #(
    parameter SETS      = `KX_SETS,
    parameter FTQ_DEPTH = `KX_FTQ_DEPTH,
    parameter LOG_DEPTH = `KX_LOG_DEPTH,
    parameter LOG_BANKS = `KX_LOG_BANKS
) (
    input wire clk,
    input wire rst_n,

    // P1 count read
    input  wire [      `KX_SLOTS*$clog2(SETS)-1:0] cr_set,
    output wire [`KX_SLOTS*`KX_WAYS*`KX_CNT_W-1:0] cr_spec,

    // P2 record and bump
    input  wire [                 `KX_SLOTS-1:0] pq_valid,
    input  wire                                  pq_thread,
    input  wire [       $clog2(FTQ_DEPTH)+1-1:0] pq_ftq,
    input  wire [`KX_SLOTS*($clog2(SETS)+2)-1:0] pq_entry,
    input  wire [                 `KX_SLOTS-1:0] pq_gen,
    input  wire [       `KX_SLOTS*`KX_CNT_W-1:0] pq_old,
    input  wire [       `KX_SLOTS*`KX_CNT_W-1:0] pq_new,
    input  wire [                 `KX_SLOTS-1:0] pq_loop_dir,
    input  wire [                 `KX_SLOTS-1:0] pq_main_dir,
    input  wire [                 `KX_SLOTS-1:0] pq_override,
    input  wire [                 `KX_SLOTS-1:0] pq_confident,
    input  wire [                 `KX_DOM_W-1:0] pq_domain,
    input  wire [                 `KX_SLOTS-1:0] pq_dead,
    output wire [                 `KX_SLOTS-1:0] pq_landed,

    // P0 acceptance
    input wire                           p0_fire,
    input wire                           p0_thread,
    input wire [$clog2(FTQ_DEPTH)+1-1:0] p0_ftq,

    // Commit, cycle C
    input wire [                      `KX_LANES-1:0] cmt_valid,
    input wire [                      `KX_LANES-1:0] cmt_thread,
    input wire [`KX_LANES*($clog2(FTQ_DEPTH)+1)-1:0] cmt_ftq,
    input wire [                      `KX_LANES-1:0] cmt_slot,

    // Redirect
    input wire                           rdr_valid,
    input wire                           rdr_thread,
    input wire [$clog2(FTQ_DEPTH)+1-1:0] rdr_ftq,
    input wire                           rdr_slot,
    input wire                           rdr_mispredict,
    input wire                           rdr_taken,

    // T1 retire results
    output wire [                 `KX_LANES-1:0] t1_retire,
    output wire [                 `KX_LANES-1:0] t1_orphan,
    output wire [`KX_LANES*($clog2(SETS)+2)-1:0] t1_rec_entry,
    output wire [                 `KX_LANES-1:0] t1_rec_gen,
    output wire [       `KX_LANES*`KX_CNT_W-1:0] t1_rec_old,
    output wire [                 `KX_LANES-1:0] t1_rec_loop_dir,
    output wire [                 `KX_LANES-1:0] t1_rec_main_dir,
    output wire [                 `KX_LANES-1:0] t1_rec_override,
    output wire [                 `KX_LANES-1:0] t1_rec_confident,
    output wire [                 `KX_LANES-1:0] t1_rec_dead,
    output wire [       `KX_LANES*`KX_CNT_W-1:0] t1_commit_count,
    input  wire [            $clog2(SETS)+2-1:0] dbg_entry,

    // T2 count writes and kills
    input wire [                 `KX_LANES-1:0] t2_ccnt_we,
    input wire [`KX_LANES*($clog2(SETS)+2)-1:0] t2_ccnt_entry,
    input wire [       `KX_LANES*`KX_CNT_W-1:0] t2_ccnt_value,
    input wire [                 `KX_LANES-1:0] t2_kill_valid,
    input wire [`KX_LANES*($clog2(SETS)+2)-1:0] t2_kill_entry,
    input wire [                 `KX_LANES-1:0] t2_alloc_valid,
    input wire [                 `KX_LANES-1:0] t2_invert_valid,

    // Flush and generations
    input wire [  `KX_THREADS-1:0] fl_threads,
    input wire                     fl_dom_valid,
    input wire [    `KX_DOM_W-1:0] fl_domain,
    input wire [SETS*`KX_WAYS-1:0] ent_gen,
    input wire [SETS*`KX_WAYS-1:0] ent_dir,

    // Status and observation
    output wire                                       rewind_busy,
    output wire [                    `KX_THREADS-1:0] pending,
    output wire [`KX_THREADS*$clog2(LOG_DEPTH+1)-1:0] log_free,
    output wire [`KX_THREADS*$clog2(LOG_DEPTH+1)-1:0] log_occ,
    output wire [        SETS*`KX_WAYS*`KX_CNT_W-1:0] ent_spec,
    output wire [        SETS*`KX_WAYS*`KX_CNT_W-1:0] ent_commit
);

  localparam WAYS = `KX_WAYS;
  localparam SET_W = $clog2(SETS);
  localparam ENTRY_W = SET_W + `KX_WAY_W;
  localparam ENTRIES = SETS * WAYS;
  localparam FTQ_PTR_W = $clog2(FTQ_DEPTH) + 1;
  localparam CNT_W = `KX_CNT_W;
  localparam DOM_W = `KX_DOM_W;
  localparam POS_W = $clog2(LOG_DEPTH);
  localparam LOG_CNT_W = $clog2(LOG_DEPTH + 1);

  // --------------------------------------------------------------------------
  // Record layout
  // --------------------------------------------------------------------------
  `include "kx_record.vh"
  localparam REC_W = R_FTQ + FTQ_PTR_W;

  `include "kx_func.vh"

  // --------------------------------------------------------------------------
  // Input qualification
  // --------------------------------------------------------------------------
  // Every input is ignored in the first cycle after reset.
  reg in_ready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_ready_reg <= 1'b0;
    end else begin
      in_ready_reg <= 1'b1;
    end
  end

  wire [`KX_SLOTS-1:0] pq_valid_in = pq_valid & {`KX_SLOTS{in_ready_reg}};
  wire [`KX_LANES-1:0] cmt_valid_in = cmt_valid & {`KX_LANES{in_ready_reg}};
  wire rdr_valid_in = rdr_valid && in_ready_reg;
  wire p0_fire_in = p0_fire && in_ready_reg;
  wire [`KX_THREADS-1:0] fl_threads_in = fl_threads & {`KX_THREADS{in_ready_reg}};
  wire fl_dom_valid_in = fl_dom_valid && in_ready_reg;

  // --------------------------------------------------------------------------
  // T2 inputs, registered on arrival
  // --------------------------------------------------------------------------
  // The T2 writes and kills arrive late in their cycle, so they are applied
  // one cycle later. Every reader of the counts, the dead bits and the
  // correction forwards them, which keeps the order of the architecture.
  reg [`KX_LANES-1:0] ccnt_we_reg;
  reg [`KX_LANES*ENTRY_W-1:0] ccnt_entry_reg;
  reg [`KX_LANES*CNT_W-1:0] ccnt_value_reg;
  reg [`KX_LANES-1:0] kill_valid_reg;
  reg [`KX_LANES*ENTRY_W-1:0] kill_entry_reg;
  reg [`KX_LANES-1:0] alloc_valid_reg;
  reg [`KX_LANES-1:0] invert_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ccnt_we_reg      <= {`KX_LANES{1'b0}};
      kill_valid_reg   <= {`KX_LANES{1'b0}};
      alloc_valid_reg  <= {`KX_LANES{1'b0}};
      invert_valid_reg <= {`KX_LANES{1'b0}};
    end else begin
      ccnt_we_reg      <= t2_ccnt_we & {`KX_LANES{in_ready_reg}};
      kill_valid_reg   <= t2_kill_valid & {`KX_LANES{in_ready_reg}};
      alloc_valid_reg  <= t2_alloc_valid & {`KX_LANES{in_ready_reg}};
      invert_valid_reg <= t2_invert_valid & {`KX_LANES{in_ready_reg}};
    end
  end

  always @(posedge clk) begin
    ccnt_entry_reg <= t2_ccnt_entry;
    ccnt_value_reg <= t2_ccnt_value;
    kill_entry_reg <= t2_kill_entry;
  end

  // Match of an entry against the registered per-lane entries. The registers
  // are passed as arguments, because a simulator re-evaluates a function in a
  // continuous assignment only when its arguments change.
  function automatic lane_hit;
    input [`KX_LANES-1:0] valid;
    input [`KX_LANES*ENTRY_W-1:0] entries;
    input [ENTRY_W-1:0] entry;
    begin
      lane_hit = (valid[0] && (entries[0+:ENTRY_W] == entry)) ||
                 (valid[1] && (entries[ENTRY_W+:ENTRY_W] == entry));
    end
  endfunction

  // An inversion writes its committed count of 1 through the count write of
  // its entry, and the speculative count follows it (invert_valid_reg with
  // ccnt_entry_reg). An allocation of the same entry wins.

  // --------------------------------------------------------------------------
  // Counts
  // --------------------------------------------------------------------------
  // Counts are data. An allocation resets both before the entry is valid.
  reg [ENTRIES*CNT_W-1:0] spec_reg;
  reg [ENTRIES*CNT_W-1:0] commit_reg;

  // Committed count with the registered T2 writes
  function automatic [CNT_W-1:0] commit_read;
    input [ENTRIES*CNT_W-1:0] counts;
    input [`KX_LANES-1:0] write;
    input [`KX_LANES*ENTRY_W-1:0] write_entry;
    input [`KX_LANES*CNT_W-1:0] write_value;
    input [`KX_LANES-1:0] alloc;
    input [`KX_LANES*ENTRY_W-1:0] alloc_entry;
    input [ENTRY_W-1:0] entry;
    begin
      commit_read = counts[entry*CNT_W+:CNT_W];
      if (write[0] && (write_entry[0+:ENTRY_W] == entry)) begin
        commit_read = write_value[0+:CNT_W];
      end
      if (write[1] && (write_entry[ENTRY_W+:ENTRY_W] == entry)) begin
        commit_read = write_value[CNT_W+:CNT_W];
      end
      if (lane_hit(alloc, alloc_entry, entry)) begin
        commit_read = {CNT_W{1'b0}};
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Logs
  // --------------------------------------------------------------------------
  wire [`KX_THREADS*POS_W-1:0] log_top;
  wire [`KX_THREADS*2*REC_W-1:0] hd_rec;
  wire [`KX_THREADS*2-1:0] hd_dead;
  wire [`KX_THREADS*2-1:0] hd_removed;
  wire [`KX_THREADS*LOG_BANKS*REC_W-1:0] grp_rec;
  wire [`KX_THREADS*LOG_BANKS-1:0] grp_dead;
  wire [`KX_THREADS*LOG_BANKS*(FTQ_PTR_W+1)-1:0] bank_key;
  wire [`KX_THREADS*LOG_BANKS-1:0] top_bank_hot;
  wire [`KX_THREADS*2-1:0] log_ret;
  wire [`KX_THREADS*LOG_BANKS-1:0] pop_mask;
  wire [`KX_THREADS-1:0] fdir_we;
  wire [POS_W-1:0] fdir_pos;
  wire fdir_value;
  wire [`KX_THREADS-1:0] hold_valid;
  wire [`KX_THREADS*FTQ_PTR_W-1:0] hold_ftq;
  wire [`KX_THREADS-1:0] hold_slot;
  wire [`KX_THREADS-1:0] point_new;
  wire [`KX_THREADS-1:0] hold_clear;

  genvar log_thread;
  generate
    for (log_thread = 0; log_thread < `KX_THREADS; log_thread = log_thread + 1) begin : gen_log
      wire [`KX_SLOTS-1:0] app_valid = pq_valid_in & {`KX_SLOTS{pq_thread == log_thread}};

      // Every record of the log meets the redirect pointer, so each log takes
      // a gated copy, which keeps that load off the port net of the walk
      // controls.
      wire new_here = rdr_valid_in && (rdr_thread == log_thread);
      wire [FTQ_PTR_W-1:0] new_ftq = rdr_ftq & {FTQ_PTR_W{new_here}};
      wire new_slot = rdr_slot && new_here;

      kx_spec_log #(
          .THREAD   (log_thread),
          .SETS     (SETS),
          .FTQ_DEPTH(FTQ_DEPTH),
          .LOG_DEPTH(LOG_DEPTH),
          .LOG_BANKS(LOG_BANKS),
          .REC_W    (REC_W)
      ) u_log (
          .clk          (clk),
          .rst_n        (rst_n),
          .app_valid    (app_valid),
          .app_ftq      (pq_ftq),
          .app_entry    (pq_entry),
          .app_gen      (pq_gen),
          .app_old      (pq_old),
          .app_loop_dir (pq_loop_dir),
          .app_main_dir (pq_main_dir),
          .app_override (pq_override),
          .app_confident(pq_confident),
          .app_domain   (pq_domain),
          .app_dead     (pq_dead),
          .kill_valid   (kill_valid_reg),
          .kill_entry   (kill_entry_reg),
          .fl_threads   (fl_threads_in),
          .fl_dom_valid (fl_dom_valid_in),
          .fl_domain    (fl_domain),
          .ret_num      (log_ret[log_thread*2+:2]),
          .pop_mask     (pop_mask[log_thread*LOG_BANKS+:LOG_BANKS]),
          .fdir_we      (fdir_we[log_thread]),
          .fdir_pos     (fdir_pos),
          .fdir_value   (fdir_value),
          .hold_valid   (hold_valid[log_thread]),
          .hold_ftq     (hold_ftq[log_thread*FTQ_PTR_W+:FTQ_PTR_W]),
          .hold_slot    (hold_slot[log_thread]),
          .new_valid    (point_new[log_thread]),
          .new_ftq      (new_ftq),
          .new_slot     (new_slot),
          .top_pos      (log_top[log_thread*POS_W+:POS_W]),
          .occ          (log_occ[log_thread*LOG_CNT_W+:LOG_CNT_W]),
          .free         (log_free[log_thread*LOG_CNT_W+:LOG_CNT_W]),
          .hd_rec       (hd_rec[log_thread*2*REC_W+:2*REC_W]),
          .hd_dead      (hd_dead[log_thread*2+:2]),
          .hd_removed   (hd_removed[log_thread*2+:2]),
          .hold_clear   (hold_clear[log_thread]),
          .grp_rec      (grp_rec[log_thread*LOG_BANKS*REC_W+:LOG_BANKS*REC_W]),
          .grp_dead     (grp_dead[log_thread*LOG_BANKS+:LOG_BANKS]),
          .bank_key     (bank_key[log_thread*LOG_BANKS*(FTQ_PTR_W+1)+:LOG_BANKS*(FTQ_PTR_W+1)]),
          .top_bank_hot (top_bank_hot[log_thread*LOG_BANKS+:LOG_BANKS])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Retire, cycle C
  // --------------------------------------------------------------------------
  // A head record that the rewind of this cycle's redirect or of a held point
  // removes is hidden from the commit, because in transaction order the
  // redirect has removed it already. The walk pops it and writes its undo.

  // Both lanes are resolved against the head and head+1 records of both
  // threads at once, and the commit thread and lane 0 outcome only select.
  // Candidate c is record c % 2 after the head of thread c / 2.
  localparam CANDS = 2 * `KX_THREADS;

  reg [          CANDS-1:0] cand_kept;
  reg [CANDS*`KX_LANES-1:0] cand_match;
  reg [CANDS*`KX_LANES-1:0] cand_orphan;

  always @* begin : retire_candidates
    integer cand;
    integer lane_index;
    reg [REC_W-1:0] rec;
    reg [LOG_CNT_W-1:0] occ;

    for (cand = 0; cand < CANDS; cand = cand + 1) begin
      rec = hd_rec[cand*REC_W+:REC_W];
      occ = log_occ[(cand/2)*LOG_CNT_W+:LOG_CNT_W];
      cand_kept[cand] = (occ > {{(LOG_CNT_W - 1) {1'b0}}, cand[0]});
      for (lane_index = 0; lane_index < `KX_LANES; lane_index = lane_index + 1) begin
        cand_match[lane_index*CANDS+cand] = cmt_valid_in[lane_index] && cand_kept[cand] &&
            (rec[R_FTQ+:FTQ_PTR_W] == cmt_ftq[lane_index*FTQ_PTR_W+:FTQ_PTR_W]) &&
            (rec[R_SLOT] == cmt_slot[lane_index]);
        cand_orphan[lane_index*CANDS+cand] = cmt_valid_in[lane_index] && cand_kept[cand] &&
            !cand_match[lane_index*CANDS+cand] && kx_point_younger(
          cmt_ftq[lane_index*FTQ_PTR_W+:FTQ_PTR_W],
          cmt_slot[lane_index],
          rec[R_FTQ+:FTQ_PTR_W],
          rec[R_SLOT]
        );
      end
    end
  end

  // Lane 1 looks one record further when lane 0 took the head of its thread.
  // The removal test of the rewind arrives last, so every outcome is formed
  // without it and it only gates the takes. Lane 1 may select its record by
  // lane 0's outcome without the test, because when the test hides lane 0's
  // head it hides every record of that thread for lane 1 as well.
  wire lane0_thread = cmt_thread[0];
  wire lane1_thread = cmt_thread[1];
  wire [1:0] lane0_cand = {lane0_thread, 1'b0};
  wire [REC_W-1:0] lane0_rec = hd_rec[lane0_cand*REC_W+:REC_W];
  wire lane0_dead = hd_dead[lane0_cand];
  wire [CANDS-1:0] lane0_matches = cand_match[0+:CANDS];
  wire [CANDS-1:0] lane0_orphans = cand_orphan[0+:CANDS];
  wire [CANDS-1:0] lane1_matches = cand_match[CANDS+:CANDS];
  wire [CANDS-1:0] lane1_orphans = cand_orphan[CANDS+:CANDS];
  // The valid bits repeat the match terms, so that an unknown thread on an
  // idle lane selects nothing in a 4-state simulation.
  wire lane0_found = cmt_valid_in[0] && (lane0_matches[lane0_cand] || lane0_orphans[lane0_cand]);
  wire lane0_gone = hd_removed[lane0_cand];
  wire lane0_match = cmt_valid_in[0] && lane0_matches[lane0_cand] && !lane0_gone;
  wire lane0_orphan = cmt_valid_in[0] && lane0_orphans[lane0_cand] && !lane0_gone;

  wire lane1_after = lane0_found && cmt_valid_in[1] && (lane1_thread == lane0_thread);
  wire [1:0] lane1_cand = {lane1_thread, lane1_after};
  wire [REC_W-1:0] lane1_rec = hd_rec[lane1_cand*REC_W+:REC_W];
  wire lane1_dead = hd_dead[lane1_cand];
  wire [1:0] lane1_head_cand = {lane1_thread, 1'b0};
  wire [1:0] lane1_next_cand = {lane1_thread, 1'b1};
  wire lane1_gone = hd_removed[lane1_head_cand] || (lane1_after && hd_removed[lane1_next_cand]);
  wire lane1_match = cmt_valid_in[1] && !lane1_gone &&
                     (lane1_after ? lane1_matches[lane1_next_cand] : lane1_matches[lane1_head_cand]);
  wire lane1_orphan = cmt_valid_in[1] && !lane1_gone &&
                      (lane1_after ? lane1_orphans[lane1_next_cand] : lane1_orphans[lane1_head_cand]);

  wire lane0_take = lane0_match || lane0_orphan;
  wire lane1_take = lane1_match || lane1_orphan;

  assign log_ret[0+:2] = {1'b0, lane0_take && !lane0_thread} + {1'b0, lane1_take && !lane1_thread};
  assign log_ret[2+:2] = {1'b0, lane0_take && lane0_thread} + {1'b0, lane1_take && lane1_thread};

  // --------------------------------------------------------------------------
  // T1 record registers
  // --------------------------------------------------------------------------
  reg [`KX_LANES-1:0] t1_retire_reg;
  reg [`KX_LANES-1:0] t1_orphan_reg;
  reg [`KX_LANES*REC_W-1:0] t1_rec_reg;
  reg [`KX_LANES-1:0] t1_dead_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      t1_retire_reg <= {`KX_LANES{1'b0}};
      t1_orphan_reg <= {`KX_LANES{1'b0}};
    end else begin
      t1_retire_reg <= {lane1_match, lane0_match};
      t1_orphan_reg <= {lane1_orphan, lane0_orphan};
    end
  end

  // Read out from the old position in C, before an append can reuse it
  always @(posedge clk) begin
    t1_rec_reg  <= {lane1_rec, lane0_rec};
    t1_dead_reg <= {lane1_dead, lane0_dead};
  end

  genvar lane;
  generate
    for (lane = 0; lane < `KX_LANES; lane = lane + 1) begin : gen_t1
      wire [  REC_W-1:0] rec = t1_rec_reg[lane*REC_W+:REC_W];
      wire [ENTRY_W-1:0] entry = rec[R_ENTRY+:ENTRY_W];

      // Lane 1 reads the debug entry when it retired nothing. A kill of the
      // C cycle reaches the record through the T2 registers, and a kill or
      // flush of the T1 cycle is left to kx_train.
      wire [ENTRY_W-1:0] count_entry = ((lane == 1) && !t1_retire_reg[lane]) ? dbg_entry : entry;

      assign t1_rec_dead[lane] = t1_dead_reg[lane] || lane_hit(
          kill_valid_reg, kill_entry_reg, entry
      );
      assign t1_rec_entry[lane*ENTRY_W+:ENTRY_W] = entry;
      assign t1_rec_gen[lane] = rec[R_GEN];
      assign t1_rec_old[lane*CNT_W+:CNT_W] = rec[R_OLD+:CNT_W];
      assign t1_rec_loop_dir[lane] = rec[R_LOOP];
      assign t1_rec_main_dir[lane] = rec[R_MAIN];
      assign t1_rec_override[lane] = rec[R_OVR];
      assign t1_rec_confident[lane] = rec[R_CONF];
      assign t1_commit_count[lane*CNT_W+:CNT_W] = commit_read(
          commit_reg,
          ccnt_we_reg,
          ccnt_entry_reg,
          ccnt_value_reg,
          alloc_valid_reg,
          kill_entry_reg,
          count_entry
      );
    end
  endgenerate

  assign t1_retire = t1_retire_reg;
  assign t1_orphan = t1_orphan_reg;

  // --------------------------------------------------------------------------
  // Rewind engine
  // --------------------------------------------------------------------------
  wire [LOG_BANKS-1:0] undo_we;
  wire [LOG_BANKS*ENTRY_W-1:0] undo_entry;
  wire [LOG_BANKS*CNT_W-1:0] undo_value;
  wire corr_we;
  wire [ENTRY_W-1:0] corr_entry;
  wire [CNT_W-1:0] corr_value;

  kx_spec_rewind #(
      .SETS     (SETS),
      .FTQ_DEPTH(FTQ_DEPTH),
      .LOG_DEPTH(LOG_DEPTH),
      .LOG_BANKS(LOG_BANKS),
      .REC_W    (REC_W)
  ) u_rewind (
      .clk           (clk),
      .rst_n         (rst_n),
      .rdr_valid     (rdr_valid_in),
      .rdr_thread    (rdr_thread),
      .rdr_ftq       (rdr_ftq),
      .rdr_slot      (rdr_slot),
      .rdr_mispredict(rdr_mispredict),
      .rdr_taken     (rdr_taken),
      .p0_fire       (p0_fire_in),
      .p0_thread     (p0_thread),
      .p0_ftq        (p0_ftq),
      .grp_rec       (grp_rec),
      .grp_dead      (grp_dead),
      .bank_key      (bank_key),
      .top_bank_hot  (top_bank_hot),
      .log_top       (log_top),
      .log_occ       (log_occ),
      .log_ret       (log_ret),
      .ho_valid      ({lane1_match, lane0_match}),
      .ho_thread     (cmt_thread),
      .ho_ftq        (cmt_ftq),
      .ho_slot       (cmt_slot),
      .ho_entry      ({lane1_rec[R_ENTRY+:ENTRY_W], lane0_rec[R_ENTRY+:ENTRY_W]}),
      .ho_gen        ({lane1_rec[R_GEN], lane0_rec[R_GEN]}),
      .ho_old        ({lane1_rec[R_OLD+:CNT_W], lane0_rec[R_OLD+:CNT_W]}),
      .ho_domain     ({lane1_rec[R_DOM+:DOM_W], lane0_rec[R_DOM+:DOM_W]}),
      .ho_dead       ({lane1_dead, lane0_dead}),
      .kill_valid    (kill_valid_reg),
      .kill_entry    (kill_entry_reg),
      .fl_threads    (fl_threads_in),
      .fl_dom_valid  (fl_dom_valid_in),
      .fl_domain     (fl_domain),
      .ent_gen       (ent_gen),
      .ent_dir       (ent_dir),
      .hold_valid    (hold_valid),
      .hold_ftq      (hold_ftq),
      .hold_slot     (hold_slot),
      .point_new     (point_new),
      .hold_clear    (hold_clear),
      .pop_mask      (pop_mask),
      .fdir_we       (fdir_we),
      .fdir_pos      (fdir_pos),
      .fdir_value    (fdir_value),
      .undo_we       (undo_we),
      .undo_entry    (undo_entry),
      .undo_value    (undo_value),
      .corr_we       (corr_we),
      .corr_entry    (corr_entry),
      .corr_value    (corr_value),
      .rewind_busy   (rewind_busy),
      .pending       (pending)
  );

  // --------------------------------------------------------------------------
  // Bump qualification
  // --------------------------------------------------------------------------
  // pq_valid only enters the way decode, because it arrives late.
  reg [`KX_SLOTS-1:0] bump_fwd;
  reg [`KX_SLOTS-1:0] bump_blocked;
  reg [`KX_SLOTS-1:0] bump_ready;
  reg [`KX_SLOTS-1:0] bump_t2_kill;
  reg [`KX_SLOTS*SETS-1:0] bump_set_hot;
  reg [`KX_SLOTS*WAYS-1:0] bump_way_hot;
  integer slot;
  integer rec_index;
  integer set_index;
  integer way_index;

  always @* begin
    for (slot = 0; slot < `KX_SLOTS; slot = slot + 1) begin
      bump_ready[slot] = !pq_dead[slot] &&
          !kx_flush_hit(fl_threads_in, fl_dom_valid_in, fl_domain, pq_thread, pq_domain) &&
          (pq_gen[slot] == ent_gen[pq_entry[slot*ENTRY_W+:ENTRY_W]]);
      for (set_index = 0; set_index < SETS; set_index = set_index + 1) begin
        bump_set_hot[slot*SETS+set_index] =
            (pq_entry[slot*ENTRY_W+`KX_WAY_W+:SET_W] == set_index[SET_W-1:0]);
      end
      for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin
        bump_way_hot[slot*WAYS+way_index] = pq_valid_in[slot] && bump_ready[slot] &&
            (pq_entry[slot*ENTRY_W+:`KX_WAY_W] == way_index[`KX_WAY_W-1:0]);
      end

      bump_fwd[slot] = pq_valid_in[slot] && !pq_dead[slot] &&
          (pq_gen[slot] == ent_gen[pq_entry[slot*ENTRY_W+:ENTRY_W]]);
      bump_blocked[slot] = corr_we && (corr_entry == pq_entry[slot*ENTRY_W+:ENTRY_W]);
      for (rec_index = 0; rec_index < LOG_BANKS; rec_index = rec_index + 1) begin
        if (undo_we[rec_index] &&
            (undo_entry[rec_index*ENTRY_W+:ENTRY_W] == pq_entry[slot*ENTRY_W+:ENTRY_W])) begin
          bump_blocked[slot] = 1'b1;
        end
      end

      // A T2 kill of this cycle is ordered after the prediction and kills
      // its record. The bump still lands and is reset or left on an invalid
      // entry one cycle later, but the next request must not see it. The
      // kill arrives late, so it enters pq_landed last.
      bump_t2_kill[slot] = in_ready_reg &&
          ((t2_kill_valid[0] && (t2_kill_entry[0+:ENTRY_W] == pq_entry[slot*ENTRY_W+:ENTRY_W])) ||
           (t2_kill_valid[1] && (t2_kill_entry[ENTRY_W+:ENTRY_W] == pq_entry[slot*ENTRY_W+:ENTRY_W])));
    end
  end

  // A flush of this cycle is ordered after the request now in P1, which must
  // still see the bump, so the forwarding flag ignores the flush. When both
  // slots bump one entry, one kill compare covers both, so slot 0 defers to
  // slot 1 before the kill.
  wire [`KX_SLOTS-1:0] landed_early;

  assign landed_early[1] = bump_fwd[1] && !bump_blocked[1];
  assign landed_early[0] = bump_fwd[0] && !bump_blocked[0] &&
                           !(bump_fwd[1] && (pq_entry[ENTRY_W+:ENTRY_W] == pq_entry[0+:ENTRY_W]));
  assign pq_landed = landed_early & ~bump_t2_kill;

  // --------------------------------------------------------------------------
  // Count writes
  // --------------------------------------------------------------------------
  // Speculative: correction, undo group, slot 1, slot 0, registered
  // allocation or inversion reset. The reset belongs to a commit that is
  // older than the bumps of this cycle, so a bump wins, and it kills every
  // record of its entry, so no undo or correction meets it. Committed: registered
  // allocation reset, lane 1, lane 0. At most one undo record of a group
  // writes an entry.
  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : gen_count
      wire [ENTRY_W-1:0] entry_id = entry;
      wire alloc_here = lane_hit(alloc_valid_reg, kill_entry_reg, entry_id);
      wire invert_here = lane_hit(invert_valid_reg, ccnt_entry_reg, entry_id);
      wire reset_here = alloc_here || invert_here;
      wire [CNT_W-1:0] reset_count = {{(CNT_W - 1) {1'b0}}, !alloc_here && invert_here};
      wire corr_here = corr_we && (corr_entry == entry_id);
      wire bump0_here = bump_set_hot[entry/WAYS] && bump_way_hot[entry%WAYS];
      wire bump1_here = bump_set_hot[SETS+entry/WAYS] && bump_way_hot[WAYS+entry%WAYS];
      reg undo_here;
      reg [CNT_W-1:0] undo_here_value;
      wire rewind_here = corr_here || undo_here;
      wire [CNT_W-1:0] rewind_value = corr_here ? corr_value : undo_here_value;
      wire [CNT_W-1:0] bump_value = bump1_here ? pq_new[CNT_W+:CNT_W] : pq_new[0+:CNT_W];
      wire spec_source = rewind_here || bump1_here || bump0_here;
      wire [CNT_W-1:0] spec_source_value = rewind_here ? rewind_value : bump_value;
      wire spec_we = reset_here || spec_source;
      wire [CNT_W-1:0] spec_value = spec_source ? spec_source_value : reset_count;
      wire commit0_here = ccnt_we_reg[0] && (ccnt_entry_reg[0+:ENTRY_W] == entry_id);
      wire commit1_here = ccnt_we_reg[1] && (ccnt_entry_reg[ENTRY_W+:ENTRY_W] == entry_id);
      wire commit_we = alloc_here || commit0_here || commit1_here;
      wire    [  CNT_W-1:0] commit_value = alloc_here ? {CNT_W{1'b0}} :
                                           commit1_here ? ccnt_value_reg[CNT_W+:CNT_W] :
                                           ccnt_value_reg[0+:CNT_W];
      integer group_index;

      always @* begin
        undo_here = 1'b0;
        undo_here_value = {CNT_W{1'b0}};
        for (group_index = 0; group_index < LOG_BANKS; group_index = group_index + 1) begin
          if (undo_we[group_index] && (undo_entry[group_index*ENTRY_W+:ENTRY_W] == entry_id)) begin
            undo_here = 1'b1;
            undo_here_value = undo_here_value | undo_value[group_index*CNT_W+:CNT_W];
          end
        end
      end

      always @(posedge clk) begin
        if (spec_we) begin
          spec_reg[entry*CNT_W+:CNT_W] <= spec_value;
        end
        if (commit_we) begin
          commit_reg[entry*CNT_W+:CNT_W] <= commit_value;
        end
      end

      // Current state for observation, with the registered T2 writes
      assign ent_spec[entry*CNT_W+:CNT_W] = reset_here ? reset_count : spec_reg[entry*CNT_W+:CNT_W];
      assign ent_commit[entry*CNT_W+:CNT_W] = commit_we ? commit_value :
                                              commit_reg[entry*CNT_W+:CNT_W];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // P1 count read
  // --------------------------------------------------------------------------
  // The registered allocation and inversion resets are forwarded, and no
  // write of this cycle is.
  genvar read_slot;
  genvar way;
  generate
    for (read_slot = 0; read_slot < `KX_SLOTS; read_slot = read_slot + 1) begin : gen_read
      for (way = 0; way < WAYS; way = way + 1) begin : gen_way
        wire [`KX_WAY_W-1:0] way_id = way;
        wire [ENTRY_W-1:0] read_entry = {cr_set[read_slot*SET_W+:SET_W], way_id};

        wire read_alloc = lane_hit(alloc_valid_reg, kill_entry_reg, read_entry);
        wire read_invert = lane_hit(invert_valid_reg, ccnt_entry_reg, read_entry);
        wire [CNT_W-1:0] reset_count = {{(CNT_W - 1) {1'b0}}, !read_alloc && read_invert};

        assign cr_spec[(read_slot*WAYS+way)*CNT_W+:CNT_W] =
            (read_alloc || read_invert) ? reset_count : spec_reg[read_entry*CNT_W+:CNT_W];
      end
    end
  endgenerate

endmodule
