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

// --------------------------------------------------------------------------
// No allocation beside an overflow or an inversion
// --------------------------------------------------------------------------

// A block whose branch at halfword offset off folds into a set, with a tag
// that none of the given branches has
function longint unsigned blk_for(int set, int off, longint unsigned used [$]);
  for (int i = 0; i < 100000; i++) begin
    longint unsigned blk = 64'({2'(rnd(4)), 32'(rnd32())});
    longint unsigned pc = make_pc(blk, off);
    bit clash = 1'b0;
    foreach (used[k]) if (tag_of(used[k]) == tag_of(pc)) clash = 1'b1;
    if (set_of(pc) == set && !clash) return blk;
  end
  err("no block address found for a set");
  return 0;
endfunction

// The branch sits at offset 9 of its block. For lane 1 it is slot 1 behind
// a forward branch at offset 0, which folds into another set and commits
// not taken on lane 0 in the same cycle.
task beside_fetch(int t, int lane, longint unsigned blk, output int ftq);
  if (lane == 0) s_fetch(t, blk, 2'b01, 8'h09, 2'b01, ftq);
  else s_fetch(t, blk, 2'b11, 8'h90, 2'b10, ftq);
endtask

function void beside_commit(int t, int lane, int ftq, longint unsigned blk, longint unsigned pc, bit taken,
                            bit main_dir);
  if (lane == 1) s_lane(0, t, ftq, 1'b0, make_pc(blk, 0), 1'b0, 1'b0, 1'b0);
  s_lane(lane, t, ftq, 1'(lane), pc, taken, 1'b1, main_dir);
endfunction

task beside_start(int t);
  fresh_start();
  apb_write(REG_CTRL, t == 0 ? 32'h0000_001F : 32'h0000_002F);
  apb_write(REG_TOKEN, 32'h0000_010F);
endtask

task alloc_beside_overflow_round(int t, int lane);
  int set = rnd(SETS);
  int records = FTQ_DEPTH - 4 < 4 ? FTQ_DEPTH - 4 : 4;
  int batch = FTQ_DEPTH - 1;
  longint unsigned used [$];
  longint unsigned blk_filler, blk_loop, blk_new;
  longint unsigned pc_loop, pc_new;
  int loop_entry;
  int f_over, f_again, f_new;
  int f [64];
  int v, th, d, tg, tr, cf, ag, g, sp, cm;
  int last;
  kx_obs_t o;

  blk_filler = blk_for(set, 9, used);
  used.push_back(make_pc(blk_filler, 9));
  blk_loop = blk_for(set, 9, used);
  pc_loop  = make_pc(blk_loop, 9);
  used.push_back(pc_loop);
  blk_new = blk_for(set, 9, used);
  pc_new  = make_pc(blk_new, 9);

  // Filler of domain 1 in way 0, loop in way 1, then the filler flushed
  beside_start(t);
  apb_write(REG_DOMAIN, 32'h0000_0011);
  s_alloc(t, make_pc(blk_filler, 9), o);
  expect_alloc(o, "overflow filler");
  apb_write(REG_DOMAIN, 32'h0000_0000);
  s_alloc(t, pc_loop, o);
  expect_alloc(o, "overflow loop");
  loop_entry = o.alloc_entry;
  if (loop_entry != set * 4 + 1) err($sformatf("overflow setup: loop in entry %0d, not way 1", loop_entry));
  cy.flush_valid  = 1'b1;
  cy.flush_kind   = 1;
  cy.flush_thread = 1'(t);
  cy.flush_domain = 1;
  step();
  idle(3);

  // Committed count up to 16383
  kx_model_get_entry(loop_entry, v, th, d, tg, tr, cf, ag, g, sp, cm);
  last = -1;
  while (cm < 16383 && cm > last) begin
    int n = 16383 - cm < batch ? 16383 - cm : batch;
    last = cm;
    for (int i = 0; i < n; i++) beside_fetch(t, lane, blk_loop, f[i]);
    idle(3);
    for (int i = 0; i < n; i++) begin
      beside_commit(t, lane, f[i], blk_loop, pc_loop, 1'b1, 1'b1);
      step();
    end
    kx_model_get_entry(loop_entry, v, th, d, tg, tr, cf, ag, g, sp, cm);
  end
  if (cm != 16383) err($sformatf("overflow: committed count stopped at %0d", cm));

  // Overflow, the branch again, a new branch, then records of the old entry
  beside_fetch(t, lane, blk_loop, f_over);
  beside_fetch(t, lane, blk_loop, f_again);
  beside_fetch(t, lane, blk_new, f_new);
  for (int i = 0; i < records; i++) beside_fetch(t, lane, blk_loop, f[i]);
  idle(3);

  beside_commit(t, lane, f_over, blk_loop, pc_loop, 1'b1, 1'b0);
  step();
  o = acc_obs[lane];
  if (o.inval == 0) err($sformatf("corner not reached: thread %0d lane %0d commit did not overflow", t, lane));
  if (o.attempt != 0) err($sformatf("overflow: model attempted an allocation (entry %0d)", o.alloc_entry));

  beside_commit(t, lane, f_again, blk_loop, pc_loop, 1'b1, 1'b0);
  step();
  expect_alloc(acc_obs[lane], "overflow, branch again");
  beside_commit(t, lane, f_new, blk_new, pc_new, 1'b1, 1'b0);
  step();
  o = acc_obs[lane];
  expect_alloc(o, "overflow, new branch");
  if (o.alloc_entry != loop_entry)
    err($sformatf("corner not reached: the new branch took entry %0d, not the overflowed %0d", o.alloc_entry,
                  loop_entry));
  idle(2);

  // Rewind over the records made before the overflow
  s_redirect(t, f_new, 1'(lane), 1'b0, 1'b0);
  step();
  quiet_check();
  debug_entry(loop_entry);
  debug_entry(set * 4);
  check_no_orphans();
  figure($sformatf("alloc_beside_overflow thread %0d lane %0d done", t, lane));
endtask

task test_alloc_beside_overflow();
  for (int t = 0; t < 2; t++)
    for (int lane = 0; lane < 2; lane++) alloc_beside_overflow_round(t, lane);
endtask

// The inverting commit names a branch of the record's set under another tag.
// The set is then filled and aged, so that the inverted way is allocated
// again while the records made before the inversion are still in the log.
task alloc_beside_invert_round(int t, int lane);
  int set = rnd(SETS);
  int records = FTQ_DEPTH - 7 < 4 ? FTQ_DEPTH - 7 : 4;
  longint unsigned used [$];
  longint unsigned blk_loop, blk_other;
  longint unsigned blk_new [5];
  longint unsigned pc_loop;
  int loop_entry;
  int f_invert;
  int f_new [5];
  int f [64];
  kx_obs_t o;

  blk_loop = blk_for(set, 9, used);
  pc_loop  = make_pc(blk_loop, 9);
  used.push_back(pc_loop);
  blk_other = blk_for(set, 9, used);
  used.push_back(make_pc(blk_other, 9));
  for (int j = 0; j < 5; j++) begin
    blk_new[j] = blk_for(set, 9, used);
    used.push_back(make_pc(blk_new[j], 9));
  end

  // Loop in way 0, fillers in ways 1 and 2, way 3 invalid
  beside_start(t);
  s_alloc(t, pc_loop, o);
  expect_alloc(o, "invert loop");
  loop_entry = o.alloc_entry;
  for (int w = 1; w < 3; w++) begin
    longint unsigned blk_filler = blk_for(set, 9, used);
    used.push_back(make_pc(blk_filler, 9));
    s_alloc(t, make_pc(blk_filler, 9), o);
    expect_alloc(o, "invert filler");
  end
  idle(3);

  // Record to invert on, new branches, then records of the old entry
  beside_fetch(t, lane, blk_loop, f_invert);
  for (int j = 0; j < 5; j++) beside_fetch(t, lane, blk_new[j], f_new[j]);
  for (int i = 0; i < records; i++) beside_fetch(t, lane, blk_loop, f[i]);
  idle(3);

  // Exit at count 0 under the other tag, mispredicted and backward
  beside_commit(t, lane, f_invert, blk_loop, make_pc(blk_other, 9), 1'b0, 1'b1);
  step();
  o = acc_obs[lane];
  if (o.invert == 0) err($sformatf("corner not reached: thread %0d lane %0d commit did not invert", t, lane));
  if (o.attempt != 0) err($sformatf("invert: model attempted an allocation (entry %0d)", o.alloc_entry));

  // Way 3 filled, three rounds of aging, then the inverted way taken
  for (int j = 0; j < 5; j++) begin
    beside_commit(t, lane, f_new[j], blk_new[j], make_pc(blk_new[j], 9), 1'b1, 1'b0);
    step();
  end
  o = acc_obs[lane];
  expect_alloc(o, "invert, last new branch");
  if (o.alloc_entry != loop_entry)
    err($sformatf("corner not reached: the last new branch took entry %0d, not the inverted %0d", o.alloc_entry,
                  loop_entry));
  idle(2);

  // Rewind over the records made before the inversion
  s_redirect(t, f_new[4], 1'(lane), 1'b0, 1'b0);
  step();
  quiet_check();
  debug_entry(loop_entry);
  debug_entry(set * 4 + 3);
  check_no_orphans();
  figure($sformatf("alloc_beside_invert thread %0d lane %0d done", t, lane));
endtask

task test_alloc_beside_invert();
  for (int t = 0; t < 2; t++)
    for (int lane = 0; lane < 2; lane++) alloc_beside_invert_round(t, lane);
endtask
