// ============================================================================
// kx_spec_chk.sv : Log, rewind budget and count invariant checker
// ============================================================================

`include "kx_params.vh"

module kx_spec_chk #(
    parameter SETS      = `KX_SETS,
    parameter FTQ_DEPTH = `KX_FTQ_DEPTH,
    parameter LOG_DEPTH = `KX_LOG_DEPTH,
    parameter LOG_BANKS = `KX_LOG_BANKS,
    parameter REC_W     = $clog2(FTQ_DEPTH) + $clog2(SETS) + `KX_CNT_W + `KX_DOM_W + 10
) (
    input logic clk,
    input logic rst_n,

    // Entry state
    input logic [SETS*`KX_WAYS-1:0] ent_valid,
    input logic [SETS*`KX_WAYS-1:0] ent_gen,
    input logic [SETS*`KX_WAYS-1:0] ent_dir,
    input logic [SETS*`KX_WAYS*`KX_CNT_W-1:0] ent_spec,
    input logic [SETS*`KX_WAYS*`KX_CNT_W-1:0] ent_commit,

    // Log state, thread 0 and thread 1
    input logic [LOG_DEPTH-1:0] head_hot0,
    input logic [$clog2(LOG_DEPTH)-1:0] top0,
    input logic [LOG_DEPTH-1:0] window0,
    input logic [LOG_BANKS-1:0] top_bank0,
    input logic [$clog2(LOG_DEPTH)-1:0] tail0,
    input logic [$clog2(LOG_DEPTH+1)-1:0] occ0,
    input logic [LOG_DEPTH*REC_W-1:0] rec0,
    input logic [LOG_DEPTH-1:0] dead0,
    input logic [LOG_DEPTH-1:0] fill0,
    input logic [`KX_SLOTS-1:0] app0,
    input logic [1:0] ret0,
    input logic [LOG_BANKS-1:0] pop_mask0,
    input logic [LOG_DEPTH-1:0] head_hot1,
    input logic [$clog2(LOG_DEPTH)-1:0] top1,
    input logic [LOG_DEPTH-1:0] window1,
    input logic [LOG_BANKS-1:0] top_bank1,
    input logic [$clog2(LOG_DEPTH)-1:0] tail1,
    input logic [$clog2(LOG_DEPTH+1)-1:0] occ1,
    input logic [LOG_DEPTH*REC_W-1:0] rec1,
    input logic [LOG_DEPTH-1:0] dead1,
    input logic [LOG_DEPTH-1:0] fill1,
    input logic [`KX_SLOTS-1:0] app1,
    input logic [1:0] ret1,
    input logic [LOG_BANKS-1:0] pop_mask1,

    // Rewind
    input logic rdr_valid,
    input logic rdr_thread,
    input logic [$clog2(FTQ_DEPTH):0] rdr_ftq,
    input logic rdr_slot,
    input logic rewind_busy,
    input logic run,
    input logic run_thread,
    input logic finish,
    input logic [`KX_THREADS-1:0] fdir_we,
    input logic [$clog2(LOG_DEPTH)-1:0] fdir_pos,
    input logic [`KX_THREADS-1:0] point_valid,
    input logic [`KX_THREADS*($clog2(FTQ_DEPTH)+1)-1:0] point_ftq,
    input logic [`KX_THREADS-1:0] point_slot,
    input logic [`KX_THREADS-1:0] point_misp,
    input logic [`KX_THREADS-1:0] point_taken,
    input logic [`KX_THREADS-1:0] point_older,
    input logic [`KX_THREADS-1:0] hold_clear,

    // Commit pipeline and kills
    input logic [`KX_LANES-1:0] cmt_valid,
    input logic [`KX_LANES-1:0] cmt_thread,
    input logic [`KX_LANES*($clog2(FTQ_DEPTH)+1)-1:0] cmt_ftq,
    input logic [`KX_LANES-1:0] cmt_slot,
    input logic [`KX_LANES-1:0] cmt_taken,
    input logic [`KX_LANES*`KX_PC_W-1:0] cmt_pc,
    input logic [`KX_SLOTS-1:0] pq_valid,
    input logic [$clog2(FTQ_DEPTH):0] pq_ftq,
    input logic [`KX_LANES-1:0] t1_retire,
    input logic [`KX_LANES-1:0] t1_orphan,
    input logic [`KX_LANES*($clog2(SETS)+2)-1:0] t1_rec_entry,
    input logic [`KX_LANES-1:0] t1_rec_gen,
    input logic [`KX_LANES-1:0] t1_rec_dead,
    input logic [`KX_LANES*REC_W-1:0] t1_rec,
    input logic [`KX_LANES-1:0] t2_ccnt_we,
    input logic [`KX_LANES*($clog2(SETS)+2)-1:0] t2_ccnt_entry,
    input logic [`KX_LANES*`KX_CNT_W-1:0] t2_ccnt_value,
    input logic [`KX_LANES-1:0] t2_kill_valid,
    input logic [`KX_LANES-1:0] t2_alloc_valid,
    input logic fl_valid,

    // Registered T2 kills, applied in this cycle
    input logic [`KX_LANES-1:0] kill_valid_reg,
    input logic [`KX_LANES*($clog2(SETS)+2)-1:0] kill_entry_reg,

    // First cycle after reset
    input logic in_ready
);

  localparam ENTRIES = SETS * `KX_WAYS;
  localparam SET_W = $clog2(SETS);
  localparam ENTRY_W = SET_W + `KX_WAY_W;
  localparam FTQ_PTR_W = $clog2(FTQ_DEPTH) + 1;
  localparam CNT_W = `KX_CNT_W;
  localparam POS_W = $clog2(LOG_DEPTH);
  localparam LOG_CNT_W = $clog2(LOG_DEPTH + 1);
  localparam CYCLE_W = 16;

  `include "kx_record.vh"
  `include "kx_func.vh"

  initial begin
    a_record_width :
    assert (REC_W == R_FTQ + FTQ_PTR_W)
    else $fatal(1, "REC_W %0d does not match the record layout", REC_W);
  end

  // The second argument is set when the direction continues the loop
  function automatic logic [CNT_W-1:0] adv(input logic [CNT_W-1:0] count, input logic stay);
    if (!stay) return '0;
    if (count == `KX_CNT_MAX) return count;
    return count + 1'b1;
  endfunction

  function automatic logic [POS_W-1:0] pos_step(input logic [POS_W-1:0] pos, input int delta);
    int sum;
    sum = int'(pos) + delta;
    if (sum >= LOG_DEPTH) sum = sum - LOG_DEPTH;
    return sum[POS_W-1:0];
  endfunction

  // --------------------------------------------------------------------------
  // First cycle after reset
  // --------------------------------------------------------------------------
  a_first_cycle_ignored :
  assert property (@(posedge clk) disable iff (!rst_n)
      !in_ready |=> (!rewind_busy && (occ0 == '0) && (occ1 == '0) && (t1_retire == '0)));

  // --------------------------------------------------------------------------
  // Log as a FIFO
  // --------------------------------------------------------------------------
  logic [LOG_CNT_W-1:0] app_num0;
  logic [LOG_CNT_W-1:0] app_num1;
  logic [LOG_CNT_W-1:0] pop0;
  logic [LOG_CNT_W-1:0] pop1;

  assign app_num0 = LOG_CNT_W'(app0[0]) + LOG_CNT_W'(app0[1]);
  assign app_num1 = LOG_CNT_W'(app1[0]) + LOG_CNT_W'(app1[1]);
  assign pop0 = LOG_CNT_W'($countones(pop_mask0));
  assign pop1 = LOG_CNT_W'($countones(pop_mask1));

  // The walk pops a run of records from the tail
  a_pop_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((pop_mask0 & (pop_mask0 + 1'b1)) == '0) && ((pop_mask1 & (pop_mask1 + 1'b1)) == '0));

  // Head position from its one-hot register
  logic [POS_W-1:0] head0;
  logic [POS_W-1:0] head1;

  always_comb begin
    head0 = '0;
    head1 = '0;
    for (int index = 0; index < LOG_DEPTH; index++) begin
      if (head_hot0[index]) head0 = POS_W'(index);
      if (head_hot1[index]) head1 = POS_W'(index);
    end
  end

  a_head_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(head_hot0) && $onehot(head_hot1));

  // Precomputed neighbour of the tail
  a_pointer_copies :
  assert property (@(posedge clk) disable iff (!rst_n) (pos_step(
      top0, 1
  ) == tail0) && (pos_step(
      top1, 1
  ) == tail1));

  a_occ_range :
  assert property (@(posedge clk) disable iff (!rst_n) (occ0 <= LOG_DEPTH) && (occ1 <= LOG_DEPTH));

  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) (pos_step(
      head0, int'(occ0) % LOG_DEPTH
  ) == tail0) && (pos_step(
      head1, int'(occ1) % LOG_DEPTH
  ) == tail1));

  a_no_append_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      (int'(occ0) + int'(app_num0) <= LOG_DEPTH) && (int'(occ1) + int'(app_num1) <= LOG_DEPTH));

  function automatic logic [LOG_DEPTH-1:0] fill_of(input logic [POS_W-1:0] head,
                                                   input logic [LOG_CNT_W-1:0] occ);
    logic [LOG_DEPTH-1:0] fill;
    fill = '0;
    for (int index = 0; index < LOG_DEPTH; index++) begin
      if (index < int'(occ)) fill[pos_step(head, index)] = 1'b1;
    end
    return fill;
  endfunction

  // Positions in use match the head and the occupancy
  a_fill_copies :
  assert property (@(posedge clk) disable iff (!rst_n) (fill0 == fill_of(
      head0, occ0
  )) && (fill1 == fill_of(
      head1, occ1
  )));

  // While a thread holds a redirect point, ready is low and its requests in
  // P0 and P1 were squashed, so its log takes no record. The rewind's test
  // of a held point against the whole log (hold_clear) relies on it.
  a_no_append_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((|app0) && point_valid[0]) && !((|app1) && point_valid[1]));

  a_retire_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
      (int'(ret0) + int'(pop0) <= int'(occ0)) && (int'(ret1) + int'(pop1) <= int'(occ1)));

  function automatic logic [LOG_DEPTH-1:0] window_of(input logic [POS_W-1:0] top);
    logic [LOG_DEPTH-1:0] window;
    window = '0;
    for (int index = 0; index < LOG_BANKS; index++) begin
      window[pos_step(top, LOG_DEPTH-index)] = 1'b1;
    end
    return window;
  endfunction

  a_window_copies :
  assert property (@(posedge clk) disable iff (!rst_n) (window0 == window_of(
      top0
  )) && (window1 == window_of(
      top1
  )) && (top_bank0 == LOG_BANKS'(1) << (int'(top0) % LOG_BANKS)) &&
      (top_bank1 == LOG_BANKS'(1) << (int'(top1) % LOG_BANKS)));

  // The order compares of kx_spec take every FTQ index below FTQ_DEPTH.
  // The wrap bit may take either value.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic index_ok(input logic [FTQ_PTR_W-1:0] ptr);
    return int'(ptr[FTQ_PTR_W-2:0]) < FTQ_DEPTH;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  a_ftq_index :
  assert property (@(posedge clk) disable iff (!rst_n) (!rdr_valid || index_ok(
      rdr_ftq
  )) && (!(|pq_valid) || index_ok(
      pq_ftq
  )) && (!cmt_valid[0] || index_ok(
      cmt_ftq[0+:FTQ_PTR_W]
  )) && (!cmt_valid[1] || index_ok(
      cmt_ftq[FTQ_PTR_W+:FTQ_PTR_W]
  )));

  a_no_append_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      run |-> (run_thread ? (app1 == '0) : (app0 == '0)));

  a_pop_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((pop0 != '0) |-> (run && !run_thread)) and ((pop1 != '0) |-> (run && run_thread)));

  // --------------------------------------------------------------------------
  // Rewind budget
  // --------------------------------------------------------------------------
  // Only a rewind that starts from idle and sees no further redirect is
  // measured. Merged and pending redirects have no bound of their own.
  logic [CYCLE_W-1:0] busy_cycles;
  logic [CYCLE_W-1:0] removed;
  logic               alone;
  logic [CYCLE_W-1:0] budget;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_cycles <= '0;
      removed     <= '0;
      alone       <= 1'b0;
    end else if (!rewind_busy) begin
      busy_cycles <= '0;
      removed     <= CYCLE_W'(pop0) + CYCLE_W'(pop1);
      alone       <= 1'b1;
    end else begin
      busy_cycles <= busy_cycles + 1'b1;
      removed     <= removed + CYCLE_W'(pop0) + CYCLE_W'(pop1);
      if (rdr_valid) begin
        alone <= 1'b0;
      end
    end
  end

  assign budget = CYCLE_W'((int'(removed) + LOG_BANKS - 1) / LOG_BANKS + 2);

  a_rewind_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rewind_busy && alone && !rdr_valid) |-> (busy_cycles < budget));

  // --------------------------------------------------------------------------
  // Older second redirect
  // --------------------------------------------------------------------------
  // point_older is set for a first point as well, so both covers require a
  // held point. The rewind drops the older point under hold_clear.
  c_older_dropped_clear :
  cover property (@(posedge clk) disable iff (!rst_n)
      rdr_valid && point_valid[rdr_thread] && point_older[rdr_thread] && hold_clear[rdr_thread]);

  c_older_taken_kept :
  cover property (@(posedge clk) disable iff (!rst_n)
      rdr_valid && point_valid[rdr_thread] && point_older[rdr_thread] && !hold_clear[rdr_thread]);

  // --------------------------------------------------------------------------
  // Corrected direction
  // --------------------------------------------------------------------------
  // A correction must land on the log record that carries the redirect point,
  // because the count invariant reads its final direction.
  logic fdir_ok;

  always_comb begin
    logic [    REC_W-1:0] rec;
    logic [    POS_W-1:0] head;
    logic [LOG_CNT_W-1:0] occ;
    int                   offset;

    rec = '0;
    head = '0;
    occ = '0;
    offset = 0;
    fdir_ok = 1'b1;
    for (int thread = 0; thread < `KX_THREADS; thread++) begin
      if (fdir_we[thread]) begin
        rec = (thread == 0) ? rec0[fdir_pos*REC_W+:REC_W] : rec1[fdir_pos*REC_W+:REC_W];
        head = (thread == 0) ? head0 : head1;
        occ = (thread == 0) ? occ0 : occ1;
        offset = int'(fdir_pos) - int'(head);
        if (offset < 0) offset = offset + LOG_DEPTH;
        if ((offset >= int'(occ)) ||
            (rec[R_FTQ+:FTQ_PTR_W] != point_ftq[thread*FTQ_PTR_W+:FTQ_PTR_W]) ||
            (rec[R_SLOT] != point_slot[thread])) begin
          fdir_ok = 1'b0;
        end
      end
    end
  end

  a_fdir_point :
  assert property (@(posedge clk) disable iff (!rst_n) fdir_ok)
  else
    $error(
        "corrected direction written at position %0d, which holds no record of the point", fdir_pos
    );

  // --------------------------------------------------------------------------
  // Count invariant after a rewind
  // --------------------------------------------------------------------------
  // Checked in the cycle after the finish, on the current state, when no
  // other rewind starts. A waiting rewind may still owe a correction, and a
  // T1 retire, a kill or a flush leaves an entry between the log and the
  // committed count, so those cycles are skipped. The registered T2 kills
  // are not yet in the dead bits and are applied here.
  logic                     finish_seen;
  logic [ENTRIES*CNT_W-1:0] expect_count;
  logic                     count_ok;
  int                       bad_entry;

  function automatic logic kill_reg_hit(input logic [ENTRY_W-1:0] entry);
    return (kill_valid_reg[0] && (kill_entry_reg[0+:ENTRY_W] == entry)) ||
           (kill_valid_reg[1] && (kill_entry_reg[ENTRY_W+:ENTRY_W] == entry));
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finish_seen <= 1'b0;
    end else begin
      finish_seen <= finish;
    end
  end

  // A live orphan, a live retire outside the commit's set and a live retire
  // whose outcome differs from its final direction leave the record's
  // advance in spec but not in commit (Interface Specification sections 6.2,
  // 7.1 and 12). Such an entry is left out from the T1 cycle, by which the
  // log has dropped the record, until it changes valid bit or generation or
  // an exit retire takes it back.
  logic [  ENTRIES-1:0] diverged;
  logic [  ENTRIES-1:0] valid_q;
  logic [  ENTRIES-1:0] gen_q;
  logic [`KX_LANES-1:0] orphan_lane;
  logic [  ENTRIES-1:0] orphan_live;
  logic [  ENTRIES-1:0] rejoined;
  logic [  ENTRIES-1:0] left_out;

  always_comb begin
    logic [ENTRY_W-1:0] entry;

    orphan_live = '0;
    for (int lane = 0; lane < `KX_LANES; lane++) begin
      entry = t1_rec_entry[lane*ENTRY_W+:ENTRY_W];
      orphan_lane[lane] = t1_orphan[lane] && !t1_rec_dead[lane] &&
          (t1_rec_gen[lane] == ent_gen[entry]);
      if (orphan_lane[lane]) orphan_live[entry] = 1'b1;
    end
  end

  // Held or incoming redirect at the commit's point
  logic [`KX_LANES-1:0] point_held;
  logic [`KX_LANES-1:0] point_held_q;
  logic [`KX_LANES-1:0] thread_q;
  logic [`KX_LANES-1:0] taken_q;
  logic [`KX_LANES*SET_W-1:0] set_q;

  always_comb begin
    logic                 thread;
    logic [FTQ_PTR_W-1:0] ptr;
    logic                 slot;

    for (int lane = 0; lane < `KX_LANES; lane++) begin
      thread = cmt_thread[lane];
      ptr = cmt_ftq[lane*FTQ_PTR_W+:FTQ_PTR_W];
      slot = cmt_slot[lane];
      point_held[lane] = (point_valid[thread] &&
                          (point_ftq[thread*FTQ_PTR_W+:FTQ_PTR_W] == ptr) &&
                          (point_slot[thread] == slot)) ||
          (rdr_valid && (rdr_thread == thread) && (rdr_ftq == ptr) && (rdr_slot == slot));
    end
  end

  // Live retires
  // The correction of a held or incoming redirect at the commit's point
  // reaches the retired record only after C, so its direction is taken from
  // the point flags, which hold every redirect up to C in the T1 cycle.
  logic [`KX_LANES-1:0] final_dir;
  logic [`KX_LANES-1:0] retire_live;
  logic [`KX_LANES-1:0] apart_lane;
  logic [  ENTRIES-1:0] apart_live;

  always_comb begin
    logic [ENTRY_W-1:0] entry;

    apart_live = '0;
    for (int lane = 0; lane < `KX_LANES; lane++) begin
      entry = t1_rec_entry[lane*ENTRY_W+:ENTRY_W];
      if (point_held_q[lane] && point_misp[thread_q[lane]]) begin
        final_dir[lane] = point_taken[thread_q[lane]];
      end else begin
        final_dir[lane] = t1_rec[lane*REC_W+R_FDIR];
      end
      retire_live[lane] = t1_retire[lane] && !t1_rec_dead[lane] &&
          (t1_rec_gen[lane] == ent_gen[entry]);
      apart_lane[lane] = retire_live[lane] &&
          ((entry[ENTRY_W-1:`KX_WAY_W] != set_q[lane*SET_W+:SET_W]) ||
           (final_dir[lane] != taken_q[lane]));
      if (apart_lane[lane]) apart_live[entry] = 1'b1;
    end
  end

  // Exit retire of the oldest record
  // A live retire in its own set whose final direction and outcome both exit
  // and whose learning writes commit 0 takes the entry back in its T2 cycle,
  // because its record has already set spec to 0 and both counts then follow
  // the same later records.
  logic [        `KX_LANES-1:0] exit_retire;
  logic [        `KX_LANES-1:0] exit_retire_q;
  logic [`KX_LANES*ENTRY_W-1:0] exit_entry_q;

  always_comb begin
    for (int lane = 0; lane < `KX_LANES; lane++) begin
      exit_retire[lane] = retire_live[lane] && !apart_lane[lane] &&
          (final_dir[lane] != ent_dir[t1_rec_entry[lane*ENTRY_W+:ENTRY_W]]);
    end

    // A lane 1 orphan or apart retire of the same entry lies behind the lane 0
    // record, and its mark is set in this cycle, ahead of the lane 0 release.
    if ((orphan_lane[1] || apart_lane[1]) &&
        (t1_rec_entry[ENTRY_W+:ENTRY_W] == t1_rec_entry[0+:ENTRY_W])) begin
      exit_retire[0] = 1'b0;
    end
  end

  always_comb begin
    rejoined = '0;
    for (int lane = 0; lane < `KX_LANES; lane++) begin
      if (exit_retire_q[lane] && t2_ccnt_we[lane] && (t2_ccnt_value[lane*CNT_W+:CNT_W] == '0) &&
          (t2_ccnt_entry[lane*ENTRY_W+:ENTRY_W] == exit_entry_q[lane*ENTRY_W+:ENTRY_W])) begin
        rejoined[exit_entry_q[lane*ENTRY_W+:ENTRY_W]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      point_held_q  <= '0;
      exit_retire_q <= '0;
    end else begin
      point_held_q  <= point_held;
      exit_retire_q <= exit_retire;
    end
    thread_q     <= cmt_thread;
    exit_entry_q <= t1_rec_entry;
    for (int lane = 0; lane < `KX_LANES; lane++) begin
      taken_q[lane]            <= cmt_taken[lane];
      set_q[lane*SET_W+:SET_W] <= kx_fold_set(cmt_pc[lane*`KX_PC_W+:`KX_PC_W]);
    end
  end

  // Mask
  assign left_out = (diverged & ~((valid_q ^ ent_valid) | (gen_q ^ ent_gen) | rejoined)) |
      orphan_live | apart_live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      diverged <= '0;
    end else begin
      diverged <= left_out;
    end
    valid_q <= ent_valid;
    gen_q   <= ent_gen;
  end

  always_comb begin
    logic [  REC_W-1:0] rec;
    logic [ENTRY_W-1:0] entry;
    logic [  POS_W-1:0] pos;

    rec = '0;
    entry = '0;
    count_ok = 1'b1;
    bad_entry = 0;
    expect_count = ent_commit;
    for (int lane = 0; lane < `KX_LANES; lane++) begin
      if (t2_ccnt_we[lane]) begin
        expect_count[t2_ccnt_entry[lane*ENTRY_W+:ENTRY_W]*CNT_W+:CNT_W] =
            t2_ccnt_value[lane*CNT_W+:CNT_W];
      end
    end

    pos = head0;
    for (int index = 0; index < LOG_DEPTH; index++) begin
      if (index < int'(occ0)) begin
        rec   = rec0[pos*REC_W+:REC_W];
        entry = rec[R_ENTRY+:ENTRY_W];
        if (!dead0[pos] && !kill_reg_hit(entry) && (rec[R_GEN] == ent_gen[entry])) begin
          expect_count[entry*CNT_W+:CNT_W] =
              adv(expect_count[entry*CNT_W+:CNT_W], rec[R_FDIR] == ent_dir[entry]);
        end
      end
      pos = pos_step(pos, 1);
    end

    pos = head1;
    for (int index = 0; index < LOG_DEPTH; index++) begin
      if (index < int'(occ1)) begin
        rec   = rec1[pos*REC_W+:REC_W];
        entry = rec[R_ENTRY+:ENTRY_W];
        if (!dead1[pos] && !kill_reg_hit(entry) && (rec[R_GEN] == ent_gen[entry])) begin
          expect_count[entry*CNT_W+:CNT_W] =
              adv(expect_count[entry*CNT_W+:CNT_W], rec[R_FDIR] == ent_dir[entry]);
        end
      end
      pos = pos_step(pos, 1);
    end

    count_ok  = 1'b1;
    bad_entry = 0;
    for (int index = 0; index < ENTRIES; index++) begin
      if (ent_valid[index] && !left_out[index] &&
          (ent_spec[index*CNT_W+:CNT_W] != expect_count[index*CNT_W+:CNT_W])) begin
        count_ok  = 1'b0;
        bad_entry = index;
      end
    end
  end

  a_count_invariant :
  assert property (@(posedge clk) disable iff (!rst_n)
      (finish_seen && !run && (t1_retire == '0) && (t2_kill_valid == '0) && (t2_alloc_valid == '0) &&
       !fl_valid) |-> count_ok)
  else
    $error(
        "entry %0d spec %0d, commit and log give %0d",
        bad_entry,
        ent_spec[bad_entry*CNT_W+:CNT_W],
        expect_count[bad_entry*CNT_W+:CNT_W]
    );

endmodule

bind kx_top kx_spec_chk #(
    .SETS     (SETS),
    .FTQ_DEPTH(FTQ_DEPTH),
    .LOG_DEPTH(LOG_DEPTH),
    .LOG_BANKS(LOG_BANKS)
) u_kx_spec_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ent_valid     (u_table.ent_valid),
    .ent_gen       (u_spec.ent_gen),
    .ent_dir       (u_table.ent_dir),
    .ent_spec      (u_spec.ent_spec),
    .ent_commit    (u_spec.ent_commit),
    .head_hot0     (u_spec.gen_log[0].u_log.head_hot_reg),
    .tail0         (u_spec.gen_log[0].u_log.tail_reg),
    .occ0          (u_spec.gen_log[0].u_log.occ_reg),
    .rec0          (u_spec.gen_log[0].u_log.rec_reg),
    .dead0         (u_spec.gen_log[0].u_log.dead_reg),
    .fill0         (u_spec.gen_log[0].u_log.fill_reg),
    .app0          (u_spec.gen_log[0].u_log.app_valid),
    .ret0          (u_spec.gen_log[0].u_log.ret_num),
    .top0          (u_spec.gen_log[0].u_log.top_reg),
    .window0       (u_spec.gen_log[0].u_log.window_reg),
    .top_bank0     (u_spec.gen_log[0].u_log.top_bank_reg),
    .pop_mask0     (u_spec.gen_log[0].u_log.pop_mask),
    .head_hot1     (u_spec.gen_log[1].u_log.head_hot_reg),
    .tail1         (u_spec.gen_log[1].u_log.tail_reg),
    .occ1          (u_spec.gen_log[1].u_log.occ_reg),
    .rec1          (u_spec.gen_log[1].u_log.rec_reg),
    .dead1         (u_spec.gen_log[1].u_log.dead_reg),
    .fill1         (u_spec.gen_log[1].u_log.fill_reg),
    .app1          (u_spec.gen_log[1].u_log.app_valid),
    .ret1          (u_spec.gen_log[1].u_log.ret_num),
    .top1          (u_spec.gen_log[1].u_log.top_reg),
    .window1       (u_spec.gen_log[1].u_log.window_reg),
    .top_bank1     (u_spec.gen_log[1].u_log.top_bank_reg),
    .pop_mask1     (u_spec.gen_log[1].u_log.pop_mask),
    .rdr_valid     (u_spec.rdr_valid_in),
    .rdr_thread    (u_spec.rdr_thread),
    .rdr_ftq       (u_spec.rdr_ftq),
    .rdr_slot      (u_spec.rdr_slot),
    .cmt_valid     (u_spec.cmt_valid_in),
    .cmt_thread    (u_spec.cmt_thread),
    .cmt_ftq       (u_spec.cmt_ftq),
    .cmt_slot      (u_spec.cmt_slot),
    .cmt_taken     (s_cmt_taken),
    .cmt_pc        (s_cmt_pc),
    .pq_valid      (u_spec.pq_valid_in),
    .pq_ftq        (u_spec.pq_ftq),
    .rewind_busy   (u_spec.rewind_busy),
    .run           (u_spec.u_rewind.run_reg),
    .run_thread    (u_spec.u_rewind.run_thread_reg),
    .finish        (u_spec.u_rewind.finish_now),
    .fdir_we       (u_spec.u_rewind.fdir_we),
    .fdir_pos      (u_spec.u_rewind.fdir_pos),
    .point_valid   (u_spec.u_rewind.rdr_valid_reg),
    .point_ftq     (u_spec.u_rewind.rdr_ftq_reg),
    .point_slot    (u_spec.u_rewind.rdr_slot_reg),
    .point_misp    (u_spec.u_rewind.rdr_misp_reg),
    .point_taken   (u_spec.u_rewind.rdr_taken_reg),
    .point_older   (u_spec.point_new),
    .hold_clear    (u_spec.hold_clear),
    .t1_retire     (u_spec.t1_retire),
    .t1_orphan     (u_spec.t1_orphan),
    .t1_rec_entry  (u_spec.t1_rec_entry),
    .t1_rec_gen    (u_spec.t1_rec_gen),
    .t1_rec_dead   (u_spec.t1_rec_dead),
    .t1_rec        (u_spec.t1_rec_reg),
    .t2_ccnt_we    (u_spec.t2_ccnt_we),
    .t2_ccnt_entry (u_spec.t2_ccnt_entry),
    .t2_ccnt_value (u_spec.t2_ccnt_value),
    .t2_kill_valid (u_spec.t2_kill_valid),
    .t2_alloc_valid(u_spec.t2_alloc_valid),
    .fl_valid      ((u_spec.fl_threads != '0) || u_spec.fl_dom_valid),
    .kill_valid_reg(u_spec.kill_valid_reg),
    .kill_entry_reg(u_spec.kill_entry_reg),
    .in_ready      (u_spec.in_ready_reg)
);
