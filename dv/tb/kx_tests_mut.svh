// ==========================================================================
// kx_tests_mut.svh : Directed tests for faults that random traffic missed
// ==========================================================================

// --------------------------------------------------------------------------
// Orphans per lane
// --------------------------------------------------------------------------

// Commits that skip an older record are protocol errors with a defined
// effect, so the test builds them on purpose and expects the model's
// orphan count instead of the usual zero.
task mut_orphan_round(int t, output int orphans);
  longint unsigned blk = blk_in_set(rnd(SETS));
  longint unsigned pc = make_pc(blk, 4);
  kx_obs_t o;
  int f [6];

  s_alloc(t, pc, o);
  expect_alloc(o, "orphan round");
  idle(3);
  orphans = 0;

  // Lane 0 alone skips one record
  for (int i = 0; i < 2; i++) s_fetch(t, blk, 2'b01, 8'h04, 2'b00, f[i]);
  idle(3);
  s_lane(0, t, f[1], 1'b0, pc, 1'b0, 1'b1, 1'b0);
  step();
  orphans += acc_obs[0].orphan;
  s_lane(0, t, f[1], 1'b0, pc, 1'b0, 1'b1, 1'b0);
  step();
  idle(3);

  // Lane 1 skips one record after lane 0 retires its own
  for (int i = 0; i < 3; i++) s_fetch(t, blk, 2'b01, 8'h04, 2'b00, f[i]);
  idle(3);
  s_lane(0, t, f[0], 1'b0, pc, 1'b0, 1'b1, 1'b0);
  s_lane(1, t, f[2], 1'b0, pc, 1'b0, 1'b1, 1'b0);
  step();
  orphans += acc_obs[0].orphan + acc_obs[1].orphan;
  s_lane(0, t, f[2], 1'b0, pc, 1'b0, 1'b1, 1'b0);
  step();
  idle(3);

  // Both lanes skip a record in one cycle
  for (int i = 0; i < 4; i++) s_fetch(t, blk, 2'b01, 8'h04, 2'b00, f[i]);
  idle(3);
  s_lane(0, t, f[1], 1'b0, pc, 1'b0, 1'b1, 1'b0);
  s_lane(1, t, f[3], 1'b0, pc, 1'b0, 1'b1, 1'b0);
  step();
  orphans += acc_obs[0].orphan + acc_obs[1].orphan;
  for (int i = 2; i < 4; i++) begin
    s_lane(0, t, f[i], 1'b0, pc, 1'b0, 1'b1, 1'b0);
    step();
  end
  idle(4);
endtask

task test_mut_orphan();
  int orphans;
  int total = 0;

  expect_protocol("orphan", 16);
  fresh_start();
  for (int round = 0; round < 4; round++) begin
    mut_orphan_round(round % 2, orphans);
    total += orphans;
    quiet_check();
  end
  debug_all();
  figure($sformatf("orphans=%0d", total));
  if (total != 16) err($sformatf("model removed %0d orphans, 16 expected", total));
endtask

// --------------------------------------------------------------------------
// Lane pairs on one entry
// --------------------------------------------------------------------------

// Two entries in different sets, committed in pairs with random outcomes
// and many zero-iteration visits, so that lane 1 often learns on the entry
// that lane 0 changed in the same cycle.
task test_mut_lane_pairs();
  longint unsigned blk [2];
  longint unsigned pc [2];
  kx_obs_t o;
  int pick [2];
  bit taken [2];
  int f [2];
  int chained = 0;

  fresh_start();
  blk[0] = blk_in_set(rnd(SETS));
  do blk[1] = blk_in_set(rnd(SETS)); while (set_of(make_pc(blk[1], 4)) == set_of(make_pc(blk[0], 4)));
  for (int e = 0; e < 2; e++) begin
    pc[e] = make_pc(blk[e], 4);
    s_alloc(0, pc[e], o);
    expect_alloc(o, "lane pairs");
    idle(3);
  end

  for (int pair = 0; pair < 1500; pair++) begin
    for (int l = 0; l < 2; l++) begin
      pick[l]  = (l == 0) ? int'(rnd(8) == 0) : ((rnd(4) == 0) ? 1 - pick[0] : pick[0]);
      taken[l] = rnd(100) < 55;
      s_fetch(0, blk[pick[l]], 2'b01, 8'h04, 2'(rnd(4)), f[l]);
    end
    idle(3);
    for (int l = 0; l < 2; l++) s_lane(l, 0, f[l], 1'b0, pc[pick[l]], taken[l], 1'b1, 1'b0);
    step();
    if (pick[0] == pick[1] && acc_obs[0].live != 0 && acc_obs[1].live != 0) chained++;
    if (pair % 100 == 99) begin
      idle(4);
      quiet_check();
    end
  end
  finish_test();
  figure($sformatf("pairs_on_one_entry=%0d", chained));
  if (chained == 0) err("corner not reached: no pair of live commits on one entry");
endtask

// --------------------------------------------------------------------------
// Confidence limit per slot
// --------------------------------------------------------------------------

// A forward branch in slot 0 and a loop in slot 1, run under every
// CONF_LIMIT that separates the main confidences of the two slots.
task test_mut_conf_limit();
  kx_program p = new(64'({2'(rnd(4)), 32'(rnd32())}));
  int l = p.add_loop(rnd_range(6, 24));
  int k = p.add_block();
  p.add_branch(k, 2, BR_FWD, k + 1, l, 0);
  p.add_branch(k, 9, BR_LOOP, k, l, 0);
  make_front_end(0, p);
  fe[0].fetch_permille   = 1000;
  fe[0].commit_permille  = 1000;
  fe[0].commit_delay_max = 4;
  fresh_start();
  for (int limit = 1; limit <= 3; limit++) begin
    apb_write(REG_QUOTA, 32'h0000_0022 | (limit << 8));
    traffic(4000, 2000);
  end
  finish_test();
  figure($sformatf("overrides=%0d", cnt_override));
  if (cnt_override == 0) err("corner not reached: the slot-1 loop branch never overrode");
endtask

// --------------------------------------------------------------------------
// Count past 16,383 on lane 1
// --------------------------------------------------------------------------

// Each block holds a forward branch without an entry in slot 0 and the
// loop branch in slot 1, and both commit in one cycle, so lane 1 retires
// the record while lane 0 has none. Offsets 0 and 9 fold into different
// sets at every size, so the two branches never share an entry.
task test_mut_lane1_full();
  longint unsigned blk = blk_in_set(rnd(SETS));
  longint unsigned pc_fwd = make_pc(blk, 0);
  longint unsigned pc_loop = make_pc(blk, 9);
  int batch = FTQ_DEPTH - 1;
  int taken = 0;
  int f [64];
  kx_obs_t o;

  fresh_start();
  s_alloc(0, pc_loop, o);
  expect_alloc(o, "lane 1 count");
  idle(3);

  while (cnt_inval == 0 && taken < 16500 && errors == 0) begin
    for (int i = 0; i < batch; i++) s_fetch(0, blk, 2'b11, 8'h90, 2'b10, f[i]);
    idle(3);
    for (int i = 0; i < batch; i++) begin
      s_lane(0, 0, f[i], 1'b0, pc_fwd, 1'b0, 1'b0, 1'b0);
      s_lane(1, 0, f[i], 1'b1, pc_loop, 1'b1, 1'b1, 1'b1);
      step();
      taken++;
    end
    if (cnt_inval != 0) idle(3);
  end
  finish_test();
  figure($sformatf("taken_commits=%0d overflow_invalidations=%0d", taken, cnt_inval));
  if (cnt_inval == 0) err("corner not reached: no entry invalidated by a count past 16383");
endtask
