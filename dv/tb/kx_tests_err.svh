// ==========================================================================
// kx_tests_err.svh : Protocol errors and their stated effects
// ==========================================================================

// --------------------------------------------------------------------------
// Commit ahead of its response
// --------------------------------------------------------------------------

// The block hits entry E with slot 0, or with both slots on one word. Its
// commit is accepted lag cycles after the request (0 or 1, before the
// response, or 2, in the response cycle), on lane 0, lane 1 or both, and
// finds no record. The record then leaves by a commit after the response, by a redirect at the
// block before, by a mispredicting redirect at the block and its commit, or
// as an orphan of a younger block's commit.
// Overrides are off, so the final direction is the main direction and the
// later commits resolve as predicted. An orphan keeps its entry's advance,
// so the orphaned block predicts not taken to leave the count invariant
// holding.
task commit_early_case(int t, longint unsigned blk, int lag, int lanes, int ending, output int early_seen);
  bit              both = lanes == 2;
  bit [1:0]        slots = both ? 2'b11 : 2'b01;
  bit [1:0]        main_dir = (both || ending == 3) ? 2'b00 : 2'(rnd(2));
  longint unsigned pc [2];
  bit              taken [2];
  int              pos = s_pos[t];
  int              ftq = ftq_of_pos(pos);
  int              young;
  string           what = $sformatf("commit_early t%0d lag %0d lanes %0d ending %0d", t, lag, lanes, ending);

  pc[0] = make_pc(blk, 4);
  pc[1] = make_pc(blk, 5);
  taken[0] = 1'(rnd(2));
  taken[1] = 1'(rnd(2));
  early_seen = 0;
  if (trace) $display("TRACE %0d %s", now, what);
  if (kx_model_log_occupancy(t) != 0) err($sformatf("%s: log of thread %0d not empty at the start", what, t));

  // Request, with the early commit lag cycles later
  for (int k = 0; k <= lag; k++) begin
    if (k == 0) begin
      cy.req_valid      = 1'b1;
      cy.req_thread     = 1'(t);
      cy.req_ftq        = ftq;
      cy.req_blk        = blk;
      cy.req_slot_valid = slots;
      cy.req_slot_off   = 8'h54;
      cy.req_main_dir   = main_dir;
      cy.req_main_conf  = 4'(rnd(16));
    end
    if (k == lag) begin
      expect_protocol("early_commit", both ? 2 : 1);
      if (both) begin
        s_lane(0, t, ftq, 1'b0, pc[0], taken[0], 1'b1, main_dir[0]);
        s_lane(1, t, ftq, 1'b1, pc[1], taken[1], 1'b1, main_dir[1]);
      end else begin
        s_lane(lanes, t, ftq, 1'b0, pc[0], taken[0], 1'b1, main_dir[0]);
      end
    end
    step();
    if (k == 0 && !acc_req) err($sformatf("%s: request refused after a quiet point", what));
    if (k == lag)
      for (int l = 0; l < 2; l++)
        if (acc_obs[l].valid) begin
          early_seen++;
          if (acc_obs[l].retire != 0 || acc_obs[l].orphan != 0)
            err($sformatf("%s: model retired or removed a record on lane %0d", what, l));
        end
  end
  s_pos[t] = (pos + 1) % LOG_DEPTH;
  idle(3);
  if (kx_model_log_occupancy(t) != int'(slots[0]) + int'(slots[1]))
    err($sformatf("%s: model keeps %0d records after the early commit", what, kx_model_log_occupancy(t)));

  // Way out of the log
  case (ending)
    0: begin
      s_lane(0, t, ftq, 1'b0, pc[0], main_dir[0], 1'b1, main_dir[0]);
      if (both) s_lane(1, t, ftq, 1'b1, pc[1], main_dir[1], 1'b1, main_dir[1]);
      step();
    end
    1: begin
      s_redirect(t, ftq_of_pos(pos + LOG_DEPTH - 1), 1'b1, 1'b0, 1'b0);
      step();
      s_pos[t] = pos;
      wait_ready();
    end
    2: begin
      s_redirect(t, ftq, 1'b0, 1'b1, ~main_dir[0]);
      step();
      s_pos[t] = (pos + 1) % LOG_DEPTH;
      wait_ready();
      s_lane(0, t, ftq, 1'b0, pc[0], ~main_dir[0], 1'b1, main_dir[0]);
      step();
    end
    default: begin
      expect_protocol("orphan", int'(slots[0]) + int'(slots[1]));
      s_fetch(t, blk, 2'b01, 8'h04, 2'b00, young);
      idle(3);
      for (int guard = 0; kx_model_log_occupancy(t) > 0 && guard < 4; guard++) begin
        s_lane(0, t, young, 1'b0, pc[0], 1'b0, 1'b1, 1'b0);
        step();
      end
    end
  endcase
  if (kx_model_log_occupancy(t) != 0)
    err($sformatf("%s: model keeps %0d records at the end", what, kx_model_log_occupancy(t)));
endtask

task test_commit_early();
  longint unsigned blk [2];
  kx_obs_t         o;
  int              entry [2];
  int              cases = 0;
  int              early = 0;
  int              seen;

  fresh_start();
  apb_write(REG_CTRL, 32'h0000_0039);
  blk[0] = blk_in_set(rnd(SETS));
  blk[1] = blk_in_set(rnd(SETS));
  for (int t = 0; t < 2; t++) begin
    s_alloc(t, make_pc(blk[t], 4), o);
    expect_alloc(o, $sformatf("commit_early thread %0d entry", t));
    entry[t] = o.alloc_entry;
  end
  idle(3);

  for (int t = 0; t < 2; t++)
    for (int lag = 0; lag <= 2; lag++)
      for (int lanes = 0; lanes <= 2; lanes++) begin
        commit_early_case(t, blk[t], lag, lanes, (lag + 2 * lanes + t) % 4, seen);
        early += seen;
        cases++;
        quiet_check();
        debug_entry(entry[t]);
      end
  figure($sformatf("commit_early cases=%0d early_commits=%0d", cases, early));
  debug_all();
endtask

// --------------------------------------------------------------------------
// Scripted helpers
// --------------------------------------------------------------------------

// Request of one block in this cycle, without waiting for ready
function void s_request(int t, int ftq, longint unsigned blk, bit [1:0] slot_valid, bit [7:0] slot_off,
                        bit [1:0] main_dir);
  cy.req_valid      = 1'b1;
  cy.req_thread     = 1'(t);
  cy.req_ftq        = ftq;
  cy.req_blk        = blk;
  cy.req_slot_valid = slot_valid;
  cy.req_slot_off   = slot_off;
  cy.req_main_dir   = main_dir;
  cy.req_main_conf  = 4'(rnd(16));
endfunction

// Allocate one entry per thread and turn overrides off, so that every final
// direction is the main direction that the script chose
task err_setup(output longint unsigned blk [2], output int entry [2]);
  kx_obs_t o;
  fresh_start();
  apb_write(REG_CTRL, 32'h0000_0039);
  blk[0] = blk_in_set(rnd(SETS));
  blk[1] = blk_in_set(rnd(SETS));
  for (int t = 0; t < 2; t++) begin
    s_alloc(t, make_pc(blk[t], 4), o);
    expect_alloc(o, $sformatf("%s thread %0d entry", test_name, t));
    entry[t] = o.alloc_entry;
  end
  idle(3);
endtask

// --------------------------------------------------------------------------
// Redirect at a block without a delivered response
// --------------------------------------------------------------------------

// Blocks A, B, C and D of two not-taken records each are requested in
// cycles r - 3 (delivered before r), r - 2, r - 1 and r. The redirect in
// cycle r names B, whose response comes in cycle r, or C, which it
// squashes itself, or a pointer five blocks past A that no request carried.
// C and D are squashed in every case, and the blocks left are committed.
// The pointer past A is also a far point. The rule of interface section 4.2
// finds the records of B not younger than it, so the removal stops there and
// the records of A and B survive.
task rdr_undelivered_case(int t, longint unsigned blk, int which, bit slot, bit mispredict, bit taken);
  int    pos = s_pos[t];
  int    point;
  int    left;
  bit    last_taken;
  string what = $sformatf("rdr_undelivered t%0d case %0d point slot %0d mispredict %0d", t, which, slot, mispredict);

  if (trace) $display("TRACE %0d %s", now, what);
  for (int k = 0; k < 4; k++) begin
    s_request(t, ftq_of_pos(pos + k), blk, 2'b11, 8'h54, 2'b00);
    if (k == 3) begin
      point = which == 2 ? pos + 5 : pos + 1 + which;

      // The point two positions past the youngest request lies 94 positions
      // before it in the order of interface section 4.2, a far point as well.
      expect_protocol("redirect_undelivered", 1);
      if (which == 2) expect_protocol("redirect_far", 1);
      s_redirect(t, ftq_of_pos(point), slot, mispredict, taken);
    end
    step();
    if (!acc_req) err($sformatf("%s: request %0d refused", what, k));
    if (k == 0) idle(3);
  end
  s_pos[t] = (point + 1) % LOG_DEPTH;
  wait_ready();

  // Commit what the model keeps, A first, each record as its final direction
  left = kx_model_log_occupancy(t);
  if (left < 2 || left > 4) err($sformatf("%s: model keeps %0d records", what, left));
  s_lane(0, t, ftq_of_pos(pos), 1'b0, make_pc(blk, 4), 1'b0, 1'b1, 1'b0);
  s_lane(1, t, ftq_of_pos(pos), 1'b1, make_pc(blk, 5), 1'b0, 1'b1, 1'b0);
  step();
  last_taken = which == 0 && mispredict && taken;
  if (left >= 3) begin
    s_lane(0, t, ftq_of_pos(pos + 1), 1'b0, make_pc(blk, 4), which == 0 && mispredict && slot == 0 && taken, 1'b1, 1'b0);
    if (left == 4) s_lane(1, t, ftq_of_pos(pos + 1), 1'b1, make_pc(blk, 5), last_taken, 1'b1, 1'b0);
    step();
  end
  idle(2);
  if (kx_model_log_occupancy(t) != 0)
    err($sformatf("%s: model keeps %0d records at the end", what, kx_model_log_occupancy(t)));
endtask

// The far point needs a pointer that no request has carried since reset.
// At 8 FTQ entries the 16 pointers are reused within a few cases, so the
// setup and its reset are repeated before a far case whose point would wrap.
task test_rdr_undelivered();
  longint unsigned blk [2];
  int              entry [2];
  int              used [2];
  err_setup(blk, entry);
  used = s_pos;
  for (int t = 0; t < 2; t++)
    for (int which = 0; which < 3; which++)
      for (int variant = 0; variant < 4; variant++) begin
        int pos = s_pos[t];
        if (which == 2 && used[t] + 6 > LOG_DEPTH) begin
          err_setup(blk, entry);
          used = s_pos;
          pos  = s_pos[t];
        end
        rdr_undelivered_case(t, blk[t], which, 1'(variant), variant >= 2, 1'(rnd(2)));
        used[t] += (s_pos[t] - pos + LOG_DEPTH) % LOG_DEPTH;
        quiet_check();
        debug_entry(entry[t]);
      end
  debug_all();
endtask

// --------------------------------------------------------------------------
// Record entry outside the commit's set
// --------------------------------------------------------------------------

// The commit carries the record's pointer and slot with the PC of a branch
// in another set. The record retires as dead, and the commit may then make
// an allocation attempt in its own set.
task test_cmt_wrong_set();
  longint unsigned blk [2];
  int              entry [2];
  int              ftq;
  int              dead = 0;
  int              allocs = 0;
  expect_protocol("record_set", 12);
  err_setup(blk, entry);
  for (int t = 0; t < 2; t++)
    for (int variant = 0; variant < 6; variant++) begin
      longint unsigned other = make_pc(blk_off_set(set_of(make_pc(blk[t], 4))), 4);
      int lane = variant % 2;
      bit attempt = variant >= 2;
      if (trace) $display("TRACE %0d cmt_wrong_set t%0d lane %0d attempt %0d", now, t, lane, attempt);
      s_fetch(t, blk[t], 2'b01, 8'h04, 2'b00, ftq);
      idle(3);
      s_lane(lane, t, ftq, 1'b0, other, attempt, attempt, 1'b0);
      step();
      if (acc_obs[lane].retire == 0 || acc_obs[lane].live != 0)
        err($sformatf("cmt_wrong_set: model retire %0d live %0d", acc_obs[lane].retire, acc_obs[lane].live));
      dead += acc_obs[lane].retire;
      allocs += acc_obs[lane].alloc;
      idle(2);
      quiet_check();
      debug_entry(entry[t]);
      if (acc_obs[lane].alloc != 0) debug_entry(acc_obs[lane].alloc_entry);
    end
  figure($sformatf("cmt_wrong_set dead_retires=%0d allocations=%0d", dead, allocs));
  debug_all();
endtask

// --------------------------------------------------------------------------
// Ready held low by a full log until records retire
// --------------------------------------------------------------------------

// FTQ_DEPTH blocks of two records fill the log, so the next block is
// refused until the oldest block commits.
task test_inflight_limit();
  longint unsigned blk [2];
  int              entry [2];
  int              first;
  int              ftq;
  int              refused;
  int              waited;
  err_setup(blk, entry);
  for (int t = 0; t < 2; t++) begin
    s_fill(t, blk[t], FTQ_DEPTH, first);
    idle(3);
    if (kx_model_log_occupancy(t) != LOG_DEPTH) err($sformatf("inflight_limit: model log of thread %0d not full", t));
    refused = 0;
    for (int i = 0; i < 20; i++) begin
      s_request(t, ftq_of_pos(s_pos[t]), blk[t], 2'b11, 8'h54, 2'b00);
      step();
      if (acc_req) err($sformatf("inflight_limit: block %0d of thread %0d accepted with a full log", FTQ_DEPTH + 1, t));
      else refused++;
    end

    // Oldest block commits, and the next block must then be accepted
    s_lane(0, t, ftq_of_pos(first), 1'b0, make_pc(blk[t], 4), 1'b0, 1'b1, 1'b0);
    s_lane(1, t, ftq_of_pos(first), 1'b1, make_pc(blk[t], 5), 1'b0, 1'b1, 1'b0);
    step();
    waited = 0;
    do begin
      s_request(t, ftq_of_pos(s_pos[t]), blk[t], 2'b11, 8'h54, 2'b00);
      step();
      waited++;
    end while (!acc_req && waited < 8);
    if (!acc_req) err($sformatf("inflight_limit: thread %0d still refused 8 cycles after a block retired", t));
    s_pos[t] = (s_pos[t] + 1) % LOG_DEPTH;
    figure($sformatf("inflight_limit thread%0d refused=%0d accepted_after=%0d", t, refused, waited));
    idle(3);
    s_drain_fill(t, blk[t], first + 1, FTQ_DEPTH);
    idle(2);
    quiet_check();
    debug_entry(entry[t]);
  end
  debug_all();
endtask

// --------------------------------------------------------------------------
// Redirect point far behind the youngest request
// --------------------------------------------------------------------------

// Block 0 has committed and blocks 1 to FTQ_DEPTH are in flight with one
// record each. A redirect at (FTQ_DEPTH, 1) squashes block FTQ_DEPTH + 1 of
// its own cycle, and a redirect at (0, 1) in the next cycle, or two cycles
// later, lies FTQ_DEPTH + 1 positions before that request. The ordering
// rule of interface section 4.2 finds every record younger than (0, 1).
// Block FTQ_DEPTH + 1 is accepted with FTQ_DEPTH blocks in flight, so it is
// an in_flight error as well.
task rdr_far_case(int t, longint unsigned blk, int gap);
  longint unsigned pc = make_pc(blk, 4);
  int              ftq;

  while (s_pos[t] != 0) s_fetch(t, blk + 1, 2'b00, 8'h00, 2'b00, ftq);
  s_fetch(t, blk, 2'b01, 8'h04, 2'b00, ftq);
  idle(3);
  s_lane(0, t, ftq, 1'b0, pc, 1'b0, 1'b1, 1'b0);
  step();
  for (int i = 0; i < FTQ_DEPTH; i++) s_fetch(t, blk, 2'b01, 8'h04, 2'b00, ftq);
  idle(3);

  s_request(t, ftq_of_pos(FTQ_DEPTH + 1), blk, 2'b01, 8'h04, 2'b00);
  s_redirect(t, ftq_of_pos(FTQ_DEPTH), 1'b1, 1'b0, 1'b0);
  step();
  if (!acc_req) err("rdr_far_point: request beside the first redirect refused");
  idle(gap - 1);
  s_redirect(t, ftq_of_pos(0), 1'b1, 1'b0, 1'b0);
  step();
  wait_ready();
  if (kx_model_log_occupancy(t) != 0)
    err($sformatf("rdr_far_point: model keeps %0d records of thread %0d", kx_model_log_occupancy(t), t));

  // Thread goes on behind block 0
  s_pos[t] = 1;
  for (int i = 0; i < 3; i++) begin
    s_fetch(t, blk, 2'b01, 8'h04, 2'b00, ftq);
    idle(3);
    s_lane(0, t, ftq, 1'b0, pc, 1'b0, 1'b1, 1'b0);
    step();
  end
endtask

task test_rdr_far_point();
  longint unsigned blk [2];
  int              entry [2];
  expect_protocol("redirect_far", 4);
  expect_protocol("in_flight", 4);
  err_setup(blk, entry);
  for (int t = 0; t < 2; t++)
    for (int gap = 1; gap <= 2; gap++) begin
      rdr_far_case(t, blk[t], gap);
      quiet_check();
      debug_entry(entry[t]);
    end
  debug_all();
endtask

// --------------------------------------------------------------------------
// Redirect point older than a committed slot
// --------------------------------------------------------------------------

// Block B hits entry E with slot 0 and misses with slot 1, and both slots
// commit. A redirect at (B, 0) is then older than the committed (B, 1).
// Block C after it hits E with slot 0 alone and commits, and a redirect at
// (B, 1) is older than (C, 0). Neither point has a record younger than it,
// so the log and the counts stay as they are.
task test_rdr_committed();
  longint unsigned blk [2];
  int              entry [2];
  int              b_ftq;
  int              c_ftq;
  int              b_pos;

  err_setup(blk, entry);
  expect_protocol("redirect_committed", 4);
  for (int t = 0; t < 2; t++) begin
    if (trace) $display("TRACE %0d rdr_committed t%0d", now, t);
    b_pos = s_pos[t];
    s_fetch(t, blk[t], 2'b11, 8'h74, 2'b00, b_ftq);
    idle(3);
    s_lane(0, t, b_ftq, 1'b0, make_pc(blk[t], 4), 1'b0, 1'b1, 1'b0);
    s_lane(1, t, b_ftq, 1'b1, make_pc(blk[t], 7), 1'b0, 1'b1, 1'b0);
    step();
    s_redirect(t, b_ftq, 1'b0, 1'b0, 1'b0);
    step();
    wait_ready();
    if (kx_model_log_occupancy(t) != 0)
      err($sformatf("rdr_committed: model keeps %0d records after the point at (B, 0)", kx_model_log_occupancy(t)));

    s_fetch(t, blk[t], 2'b01, 8'h04, 2'b00, c_ftq);
    idle(3);
    s_lane(0, t, c_ftq, 1'b0, make_pc(blk[t], 4), 1'b0, 1'b1, 1'b0);
    step();
    s_redirect(t, b_ftq, 1'b1, 1'b0, 1'b0);
    step();
    s_pos[t] = (b_pos + 1) % LOG_DEPTH;
    wait_ready();
    if (kx_model_log_occupancy(t) != 0)
      err($sformatf("rdr_committed: model keeps %0d records after the point at (B, 1)", kx_model_log_occupancy(t)));
    idle(2);
    quiet_check();
    debug_entry(entry[t]);
  end
  debug_all();
endtask
