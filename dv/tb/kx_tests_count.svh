// ==========================================================================
// kx_tests_count.svh : retires that leave the count invariant
// ==========================================================================

// --------------------------------------------------------------------------
// Scripted steps
// --------------------------------------------------------------------------

function void expect_counts(int entry, int spec, int commit, string what);
  int v, t, d, tg, tr, cf, ag, g, sp, cm;
  kx_model_get_entry(entry, v, t, d, tg, tr, cf, ag, g, sp, cm);
  if (v == 0 || sp != spec || cm != commit)
    err($sformatf("%s: model entry %0d valid %0d spec %0d commit %0d, expected spec %0d commit %0d", what, entry, v,
                  sp, cm, spec, commit));
endfunction

function void expect_records(kx_rsp_t r, int records, string what);
  if (!r.valid || r.squashed || r.override_ != 2'b00 || r.records != records)
    err($sformatf("%s: model response valid %0d override %b with %0d records, expected %0d without override", what,
                  r.valid, r.override_, r.records, records));
endfunction

// Slot 0 alone on the entry, committed on the given lane with the given PC
task count_block(int t, int lane, longint unsigned blk, bit main_dir, longint unsigned cmt_pc, bit taken,
                 string what);
  int ftq;
  s_fetch(t, blk, 2'b01, 8'h04, {1'b0, main_dir}, ftq);
  expect_records(rsp_pipe[2'(now + 1)], 1, what);
  idle(3);
  s_lane(lane, t, ftq, 1'b0, cmt_pc, taken, 1'b0, main_dir);
  step();
endtask

// Both slots on the entry, slot 0 on lane 0 and slot 1 on lane 1 in one cycle
task count_pair(int t, longint unsigned blk, bit [1:0] main_dir, longint unsigned pc1, bit [1:0] taken,
                string what);
  int ftq;
  s_fetch(t, blk, 2'b11, 8'h54, main_dir, ftq);
  expect_records(rsp_pipe[2'(now + 1)], 2, what);
  idle(3);
  s_lane(0, t, ftq, 1'b0, make_pc(blk, 4), taken[0], 1'b0, main_dir[0]);
  s_lane(1, t, ftq, 1'b1, pc1, taken[1], 1'b0, main_dir[1]);
  step();
endtask

// One continuing block on the entry and a redirect at the block before it.
// The rewind ends with the counts that the round left, and the checkers
// judge the entry in the cycle after.
task count_rewind(int t, longint unsigned blk, int entry, int spec, int commit, string what);
  int pos = s_pos[t];
  int ftq;
  s_fetch(t, blk, 2'b01, 8'h04, 2'b01, ftq);
  idle(3);
  s_redirect(t, ftq_of_pos(pos + LOG_DEPTH - 1), 1'b1, 1'b0, 1'b0);
  step();
  s_pos[t] = pos;
  wait_ready();
  idle(2);
  if (kx_model_log_occupancy(t) != 0)
    err($sformatf("%s: model keeps %0d records after the rewind", what, kx_model_log_occupancy(t)));
  expect_counts(entry, spec, commit, $sformatf("%s after the rewind", what));
endtask

// A continue and then an exit, each committed as predicted. The exit
// learns a committed count of 0 from a count above 0, so both counts are 0
// and the entry must be judged again after the next rewind.
task count_rejoin(int t, int lane, longint unsigned blk, int entry, string what);
  longint unsigned pc = make_pc(blk, 4);
  count_block(t, lane, blk, 1'b1, pc, 1'b1, $sformatf("%s rejoin continue", what));
  count_block(t, lane, blk, 1'b0, pc, 1'b0, $sformatf("%s rejoin exit", what));
  idle(2);
  expect_counts(entry, 0, 0, $sformatf("%s rejoin", what));
  count_rewind(t, blk, entry, 0, 0, $sformatf("%s rejoin", what));
endtask

// --------------------------------------------------------------------------
// Retire in the other direction
// --------------------------------------------------------------------------

// A live record is retired by a commit whose outcome differs from the
// record's final direction, and no redirect corrects it first. Learning
// follows the outcome and the speculative count keeps the final direction.
// The variants are:
//
//   0  continue predicted, exit committed from count 1
//   1  exit predicted, continue committed
//   2  as 0 with a younger block in flight, then a mispredicting redirect at
//      the committed slot in the next cycle, which removes the younger
//      block and finds no record to correct
//   3  both slots predict the exit, lane 0 commits the exit and lane 1 the
//      continue, so the exit of the older record is followed by a younger
//      record left apart in the same cycle
//   4  as 3 with the outcomes swapped, so the younger exit takes the entry
//      back after the older record left it apart
task count_other_round(int t, int lane, int variant, output int spec, output int commit);
  longint unsigned blk = fresh_blk();
  longint unsigned pc = make_pc(blk, 4);
  kx_obs_t         o;
  int              entry;
  int              pos;
  int              ftq;
  int              ftq_b;
  string           what = $sformatf("count_other_dir t%0d lane %0d variant %0d", t, lane, variant);

  fresh_start();
  s_alloc(t, pc, o);
  expect_alloc(o, $sformatf("%s entry", what));
  entry = o.alloc_entry;

  case (variant)
    0: begin
      count_block(t, lane, blk, 1'b1, pc, 1'b1, what);
      count_block(t, lane, blk, 1'b1, pc, 1'b0, what);
      spec   = 2;
      commit = 0;
    end
    1: begin
      count_block(t, lane, blk, 1'b0, pc, 1'b1, what);
      spec   = 0;
      commit = 1;
    end
    2: begin
      count_block(t, lane, blk, 1'b1, pc, 1'b1, what);
      pos = s_pos[t];
      s_fetch(t, blk, 2'b01, 8'h04, 2'b01, ftq_b);
      s_fetch(t, blk, 2'b01, 8'h04, 2'b01, ftq);
      idle(3);
      s_lane(lane, t, ftq_b, 1'b0, pc, 1'b0, 1'b0, 1'b1);
      step();
      s_redirect(t, ftq_b, 1'b0, 1'b1, 1'b0);
      step();
      s_pos[t] = (pos + 1) % LOG_DEPTH;
      wait_ready();
      spec   = 2;
      commit = 0;
    end
    3: begin
      count_block(t, 0, blk, 1'b1, pc, 1'b1, what);
      count_pair(t, blk, 2'b00, make_pc(blk, 5), 2'b10, what);
      spec   = 0;
      commit = 1;
    end
    default: begin
      count_block(t, 0, blk, 1'b1, pc, 1'b1, what);
      count_pair(t, blk, 2'b00, make_pc(blk, 5), 2'b01, what);
      spec   = 0;
      commit = 0;
    end
  endcase
  idle(2);
  if (kx_model_log_occupancy(t) != 0)
    err($sformatf("%s: model keeps %0d records after the retire", what, kx_model_log_occupancy(t)));
  expect_counts(entry, spec, commit, what);

  count_rewind(t, blk, entry, spec, commit, what);
  count_rejoin(t, lane, blk, entry, what);
  quiet_check();
  debug_entry(entry);
endtask

task test_count_other_dir();
  int rounds = 0;
  int apart = 0;
  int spec;
  int commit;

  for (int t = 0; t < 2; t++)
    for (int variant = 0; variant < 5; variant++)
      for (int lane = 0; lane < 2; lane++) begin
        count_other_round(t, lane, variant, spec, commit);
        rounds++;
        if (spec != commit) apart++;
      end
  figure($sformatf("count_other_dir rounds=%0d counts_apart=%0d", rounds, apart));
  debug_all();
endtask

// --------------------------------------------------------------------------
// Retire outside the commit's set
// --------------------------------------------------------------------------

// A live record is retired by a commit whose PC lies in another set, so it
// retires as dead and learns nothing, while the speculative count keeps its
// advance. The variants are:
//
//   0  continue predicted, spec 1 against commit 0
//   1  exit predicted after a committed continue, spec 0 against commit 1
//   2  both slots on the entry, lane 0 commits the exit of slot 0 in its
//      set and lane 1 the continue of slot 1 with a PC of another set
task count_wrong_set_round(int t, int lane, int variant);
  longint unsigned blk = fresh_blk();
  longint unsigned pc = make_pc(blk, 4);
  longint unsigned other = make_pc(blk_off_set(set_of(pc)), 4);
  kx_obs_t         o;
  int              entry;
  int              spec;
  int              commit;
  string           what = $sformatf("count_wrong_set t%0d lane %0d variant %0d", t, lane, variant);

  fresh_start();
  s_alloc(t, pc, o);
  expect_alloc(o, $sformatf("%s entry", what));
  entry = o.alloc_entry;

  expect_protocol("record_set", 1);
  case (variant)
    0: begin
      count_block(t, lane, blk, 1'b1, other, 1'b1, what);
      spec   = 1;
      commit = 0;
    end
    1: begin
      count_block(t, lane, blk, 1'b1, pc, 1'b1, what);
      count_block(t, lane, blk, 1'b0, other, 1'b0, what);
      spec   = 0;
      commit = 1;
    end
    default: begin
      count_block(t, 0, blk, 1'b1, pc, 1'b1, what);
      count_pair(t, blk, 2'b10, other, 2'b10, what);
      spec   = 1;
      commit = 0;
    end
  endcase
  idle(2);
  if (kx_model_log_occupancy(t) != 0)
    err($sformatf("%s: model keeps %0d records after the retire", what, kx_model_log_occupancy(t)));
  expect_counts(entry, spec, commit, what);

  count_rewind(t, blk, entry, spec, commit, what);
  count_rejoin(t, lane, blk, entry, what);
  quiet_check();
  debug_entry(entry);
endtask

task test_count_wrong_set();
  int rounds = 0;

  for (int t = 0; t < 2; t++)
    for (int variant = 0; variant < 3; variant++)
      for (int lane = 0; lane < 2; lane++) begin
        count_wrong_set_round(t, lane, variant);
        rounds++;
      end
  figure($sformatf("count_wrong_set rounds=%0d", rounds));
  debug_all();
endtask
