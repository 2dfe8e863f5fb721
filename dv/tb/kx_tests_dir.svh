// ==========================================================================
// kx_tests_dir.svh : slot responses and learned loop direction tests
// ==========================================================================

// --------------------------------------------------------------------------
// Scripted branches
// --------------------------------------------------------------------------

// One block with a single backward branch. A wrong final direction is
// redirected in the commit cycle, so the speculative count stays exact.
task s_branch_rsp(int t, longint unsigned pc, bit taken, bit main_dir, output kx_rsp_t r);
  int ftq;
  bit final_dir;
  s_fetch(t, pc >> 4, 2'b01, {4'h0, 4'(pc)}, {1'b0, main_dir}, ftq, 400, 0);
  r = rsp_pipe[2'(now + 1)];
  idle(2);
  final_dir = r.override_[0] ? r.loop_dir[0] : main_dir;
  if (final_dir != taken) s_redirect(t, ftq, 1'b0, 1'b1, taken);
  s_lane(0, t, ftq, 1'b0, pc, taken, 1'b1, main_dir);
  step();
endtask

// Rounds of a loop of trip iterations in the direction cont and one exit,
// with the main predictor always right
task s_rounds(int t, longint unsigned pc, bit cont, int trip, int rounds);
  kx_rsp_t r;
  for (int round = 0; round < rounds; round++) begin
    for (int i = 0; i < trip; i++) s_branch_rsp(t, pc, cont, cont, r);
    s_branch_rsp(t, pc, !cont, !cont, r);
  end
endtask

// Model entry of a branch, or -1
function int model_entry_of(int t, longint unsigned pc);
  for (int w = 0; w < 4; w++) begin
    int v, th, d, tg, tr, cf, ag, g, sp, cm;
    int e = set_of(pc) * 4 + w;
    kx_model_get_entry(e, v, th, d, tg, tr, cf, ag, g, sp, cm);
    if (v != 0 && th == t && tg == tag_of(pc)) return e;
  end
  return -1;
endfunction

function int model_conf_of(int t, longint unsigned pc);
  int v, th, d, tg, tr, cf, ag, g, sp, cm;
  int e = model_entry_of(t, pc);
  if (e < 0) return -1;
  kx_model_get_entry(e, v, th, d, tg, tr, cf, ag, g, sp, cm);
  return cf;
endfunction

function int model_dir_of(int t, longint unsigned pc);
  int e = model_entry_of(t, pc);
  return e < 0 ? -1 : kx_model_entry_dir(e);
endfunction

// An entry for pc with the given loop direction, trip and confidence 7
task s_confident(int t, longint unsigned pc, bit cont, int trip);
  kx_obs_t o;
  s_alloc(t, pc, o);
  expect_alloc(o, $sformatf("entry of pc 0x%010x", pc));
  idle(2);
  s_rounds(t, pc, cont, trip, 10);
  if (model_conf_of(t, pc) != 7 || model_dir_of(t, pc) != int'(cont))
    err($sformatf("setup: model entry of pc 0x%010x has conf %0d dir %0d, not 7 and %0d", pc, model_conf_of(t, pc),
                  model_dir_of(t, pc), cont));
endtask

function void expect_rsp(kx_rsp_t r, bit [1:0] hit, bit [1:0] ovr, bit [1:0] loop_dir, string what);
  if (r.hit != hit || r.override_ != ovr || r.loop_dir != loop_dir)
    err($sformatf("%s: model response hit %b override %b loop_dir %b, case needs %b %b %b", what, r.hit, r.override_,
                  r.loop_dir, hit, ovr, loop_dir));
endfunction

// --------------------------------------------------------------------------
// Responses as if each slot is reached
// --------------------------------------------------------------------------

// Entry A (offset 2, trip 2) and entry B (offset 13, trip 3) at full
// confidence. Slot 1 on B reports its hit and override after slot 0 is
// overridden taken, main-predicted taken while it hits, and main-predicted
// taken while it misses, and logs no record and changes no count each time.
// A and B share the tag of the block, so their offsets differ in the parity
// of PC bits 4:2, which keeps them in different sets also at 2 sets.
task test_rsp_slot0_taken_slot1_hit();
  longint unsigned blk = 64'({2'(rnd(4)), 32'(rnd32())});
  longint unsigned pc_a = make_pc(blk, 2);
  longint unsigned pc_b = make_pc(blk, 13);
  longint unsigned pc_miss = make_pc(blk, 5);
  kx_rsp_t r;
  int      ftq;
  int      occupancy;

  fresh_start();
  s_confident(0, pc_a, 1'b1, 2);
  s_confident(0, pc_b, 1'b1, 3);
  quiet_check();

  // Slot 0 overridden taken at count 0, main not taken
  occupancy = kx_model_log_occupancy(0);
  s_fetch(0, blk, 2'b11, 8'hD2, 2'b00, ftq, 400, 0);
  r = rsp_pipe[2'(now + 1)];
  expect_rsp(r, 2'b11, 2'b11, 2'b11, "slot 0 overridden taken");
  if (kx_model_log_occupancy(0) != occupancy + 1) err("slot 0 overridden taken: model logged a record for slot 1");
  idle(2);
  s_lane(0, 0, ftq, 1'b0, pc_a, 1'b1, 1'b1, 1'b0);
  step();
  s_branch_rsp(0, pc_a, 1'b1, 1'b1, r);
  s_branch_rsp(0, pc_a, 1'b0, 1'b0, r);
  quiet_check();

  // Slot 0 hits without an override (confidence 3 against a limit of 2) and
  // the main predicts it taken
  apb_write(REG_QUOTA, 32'h0000_0222);
  occupancy = kx_model_log_occupancy(0);
  s_fetch(0, blk, 2'b11, 8'hD2, 2'b01, ftq, 400, 3);
  r = rsp_pipe[2'(now + 1)];
  expect_rsp(r, 2'b11, 2'b10, 2'b11, "slot 0 main taken");
  if (kx_model_log_occupancy(0) != occupancy + 1) err("slot 0 main taken: model logged a record for slot 1");
  idle(2);
  s_lane(0, 0, ftq, 1'b0, pc_a, 1'b1, 1'b1, 1'b1);
  step();
  s_branch_rsp(0, pc_a, 1'b1, 1'b1, r);
  s_branch_rsp(0, pc_a, 1'b0, 1'b0, r);
  apb_write(REG_QUOTA, 32'h0000_0422);
  quiet_check();

  // Entry B alone for the slot 0 misses
  // Every word of the block folds to the tag of A and B, and at 2 sets the
  // slot 0 word shares the set of one of them, so A is left out.
  fresh_start();
  s_confident(0, pc_b, 1'b1, 3);
  quiet_check();

  // Slot 0 misses and the main predicts it taken
  occupancy = kx_model_log_occupancy(0);
  s_fetch(0, blk, 2'b11, 8'hD5, 2'b01, ftq, 400, 0);
  r = rsp_pipe[2'(now + 1)];
  expect_rsp(r, 2'b10, 2'b10, 2'b10, "slot 0 miss, main taken");
  if (kx_model_log_occupancy(0) != occupancy) err("slot 0 miss, main taken: model logged a record for slot 1");
  idle(2);
  s_lane(0, 0, ftq, 1'b0, pc_miss, 1'b1, 1'b0, 1'b1);
  step();
  quiet_check();

  // Slot 0 misses not taken, so slot 1 is live and counts
  occupancy = kx_model_log_occupancy(0);
  s_fetch(0, blk, 2'b11, 8'hD5, 2'b00, ftq, 400, 0);
  r = rsp_pipe[2'(now + 1)];
  expect_rsp(r, 2'b10, 2'b10, 2'b10, "slot 0 miss, main not taken");
  if (kx_model_log_occupancy(0) != occupancy + 1) err("slot 0 miss, main not taken: model logged no record for slot 1");
  idle(2);
  s_lane(0, 0, ftq, 1'b0, pc_miss, 1'b0, 1'b0, 1'b0);
  s_lane(1, 0, ftq, 1'b1, pc_b, 1'b1, 1'b1, 1'b0);
  step();
  for (int i = 0; i < 2; i++) s_branch_rsp(0, pc_b, 1'b1, 1'b1, r);
  s_branch_rsp(0, pc_b, 1'b0, 1'b0, r);
  quiet_check();
  figure($sformatf("slot1_hits_not_live=%0d", cnt_slot1_hit_not_live));
  if (cnt_slot1_hit_not_live < 3) err("corner not reached: fewer than three slot 1 hits after a taken slot 0");
endtask

// Both slots on one entry (offsets 4 and 5) with slot 0 taken, once for an
// entry that continues on taken and once for one that continues on not
// taken, where slot 1 sees slot 0's count plus one
task test_rsp_both_one_entry_taken();
  longint unsigned blk = 64'({2'(rnd(4)), 32'(rnd32())});
  longint unsigned pc0 = make_pc(blk, 4);
  longint unsigned pc1 = make_pc(blk, 5);
  kx_rsp_t r;
  int      ftq;

  // Continues on taken, trip 2
  fresh_start();
  s_confident(0, pc0, 1'b1, 2);
  for (int i = 0; i < 2; i++) begin
    s_fetch(0, blk, 2'b11, 8'h54, 2'b00, ftq, 400, 0);
    r = rsp_pipe[2'(now + 1)];
    expect_rsp(r, 2'b11, 2'b11, 2'b11, $sformatf("taken entry, count %0d", i));
    if (r.records != 1) err("taken entry: slot 1 after a taken slot 0 counted as live");
    idle(2);
    s_lane(0, 0, ftq, 1'b0, pc0, 1'b1, 1'b1, 1'b0);
    step();
  end
  s_fetch(0, blk, 2'b11, 8'h54, 2'b00, ftq, 400, 0);
  r = rsp_pipe[2'(now + 1)];
  expect_rsp(r, 2'b11, 2'b11, 2'b10, "taken entry, slot 0 exit");
  idle(2);
  s_lane(0, 0, ftq, 1'b0, pc0, 1'b0, 1'b1, 1'b0);
  s_lane(1, 0, ftq, 1'b1, pc1, 1'b1, 1'b1, 1'b0);
  step();
  quiet_check();

  // Continues on not taken, trip 2
  fresh_start();
  s_confident(0, pc0, 1'b0, 2);
  s_fetch(0, blk, 2'b11, 8'h54, 2'b11, ftq, 400, 0);
  r = rsp_pipe[2'(now + 1)];
  expect_rsp(r, 2'b11, 2'b11, 2'b00, "not-taken entry, count 0");
  if (r.records != 2) err("not-taken entry: slot 1 after a not-taken slot 0 not live");
  idle(2);
  s_lane(0, 0, ftq, 1'b0, pc0, 1'b0, 1'b1, 1'b1);
  s_lane(1, 0, ftq, 1'b1, pc1, 1'b0, 1'b1, 1'b1);
  step();
  s_fetch(0, blk, 2'b11, 8'h54, 2'b00, ftq, 400, 0);
  r = rsp_pipe[2'(now + 1)];
  expect_rsp(r, 2'b11, 2'b11, 2'b01, "not-taken entry, slot 0 exit at count 2");
  if (r.records != 1) err("not-taken entry: slot 1 after a taken slot 0 counted as live");
  idle(2);
  s_lane(0, 0, ftq, 1'b0, pc0, 1'b1, 1'b1, 1'b0);
  step();
  quiet_check();
  figure($sformatf("both_slots_one_entry=%0d slot0_taken=%0d", cnt_both_slots_one_entry, cnt_both_one_entry_slot0_taken));
endtask

// --------------------------------------------------------------------------
// Learned loop direction
// --------------------------------------------------------------------------

// An inner loop and an outer branch that falls through to continue and is
// taken to leave. Warm-up lasts until the model's entry of the outer branch
// is confident, plus a full FTQ of blocks. From then on every exit and every
// iteration of that branch must be predicted by an override.
task test_dir_exit_taken_loop();
  kx_program p = new(64'({2'(rnd(4)), 32'(rnd32())} & 34'h3_FFFF_FF00));
  int inner = p.add_loop(rnd_range(2, 5));
  int outer = p.add_loop(rnd_range(12, 30));
  longint unsigned pc;
  longint start;
  longint warm;
  int offset;
  void'(p.add_block());
  void'(p.add_block());
  void'(p.add_block());
  p.add_branch(1, rnd_range(0, 15), BR_LOOP, 1, inner, 0);

  // Blocks 1 and 2 share a tag, so the exit branch is kept out of the set of
  // the inner loop branch, which at 2 sets depends on their offsets.
  do offset = rnd_range(0, 15);
  while (set_of(make_pc(64'(p.base[33:0] + 34'd2), offset)) == set_of(p.pc_of(1, 0)));
  p.add_branch(2, offset, BR_EXIT, 0, outer, 0);
  pc = p.pc_of(2, 0);
  make_front_end(0, p);
  fe[0].fetch_permille = 1000;
  fresh_start();
  start = now;
  while (model_conf_of(0, pc) != 7 && now - start < 30000 && errors == 0) traffic(500, 0);
  if (model_conf_of(0, pc) != 7) err("warm-up: the exit-taken branch never reached confidence 7 in the model");
  traffic(600, 0);
  warm = now;
  watch_start(pc, 1'b0);
  traffic(10000, 2500);
  watch_on = 1'b0;
  finish_test();
  figure($sformatf("exit_taken_loop trip=%0d warmup_cycles=%0d exits=%0d predicted=%0d iterations=%0d predicted=%0d",
                   p.trip[outer], warm, watch_exits, watch_exits_ok, watch_iters, watch_iters_ok));
  if (watch_exits < 5) err($sformatf("only %0d exits after warm-up", watch_exits));
  if (watch_exits_ok != watch_exits)
    err($sformatf("%0d of %0d exits after warm-up not predicted", watch_exits - watch_exits_ok, watch_exits));
  if (watch_iters_ok != watch_iters)
    err($sformatf("%0d of %0d iterations after warm-up not predicted", watch_iters - watch_iters_ok, watch_iters));
endtask

// A confident loop of trip 3 is entered once with no taken iteration, which
// inverts its entry, and then runs its usual trips until it overrides again.
// A random program then repeats zero trips every few visits.
task test_dir_loop_once();
  longint unsigned pc = make_pc(64'({2'(rnd(4)), 32'(rnd32())}), 3);
  kx_rsp_t r;
  int      rounds = 0;

  fresh_start();
  s_confident(0, pc, 1'b1, 3);
  s_branch_rsp(0, pc, 1'b0, 1'b1, r);
  if (!r.override_[0] || !r.loop_dir[0]) err("zero trip: the model did not override taken");
  if (model_dir_of(0, pc) != 0) err("zero trip: the model entry did not invert");
  quiet_check();
  do begin
    s_rounds(0, pc, 1'b1, 3, 1);
    rounds++;
  end while (model_conf_of(0, pc) != 7 && rounds < 20);
  s_rounds(0, pc, 1'b1, 3, 1);
  if (model_dir_of(0, pc) != 1 || model_conf_of(0, pc) != 7) err("after the zero trip the entry never regained confidence");
  quiet_check();
  figure($sformatf("loop_once rounds_to_confidence=%0d inversions=%0d", rounds, cnt_invert));

  for (int t = 0; t < 2; t++) begin
    kx_program p = new(64'({2'(rnd(4)), 32'(rnd32())} & 34'h3_FFFF_FF00));
    int inner = p.add_loop(rnd_range(3, 8));
    int outer = p.add_loop(rnd_range(3, 6));
    void'(p.add_block());
    void'(p.add_block());
    void'(p.add_block());
    p.zero_every[inner] = rnd_range(4, 9);
    p.add_branch(1, rnd_range(0, 15), BR_LOOP, 1, inner, 0);
    p.add_branch(2, rnd_range(0, 15), BR_LOOP, 0, outer, 0);
    make_front_end(t, p);
    random_knobs(t);
  end
  fresh_start();
  traffic(10000, 2500);
  finish_test();
  figure($sformatf("loop_once program inversions=%0d overrides=%0d", cnt_invert, cnt_override));
  if (cnt_invert < 4) err("corner not reached: fewer than four inversions");
endtask

// Thirty blocks predict a fresh entry at count 0 and the first one commits
// not taken, which inverts the entry and kills the other records. A
// redirect at the second block rewinds across the inversion: before it,
// with three younger blocks of the new direction, in the commit's cycle, and
// one and three cycles into the rewind.
task test_dir_change_rewind();
  int delays [5] = '{-1, 0, 1, 3, 6};
  foreach (delays[i]) begin
    longint unsigned pc = make_pc(64'({2'(rnd(4)), 32'(rnd32())}), 6);
    kx_obs_t o;
    int      first;
    int      ftq;
    fresh_start();
    s_alloc(0, pc, o);
    expect_alloc(o, "dir_change_rewind entry");
    idle(2);
    first = s_pos[0];
    for (int b = 0; b < 30; b++) s_fetch(0, pc >> 4, 2'b01, {4'h0, 4'(pc)}, 2'b00, ftq, 400, 0);
    idle(3);
    if (delays[i] < 0) begin
      s_lane(0, 0, ftq_of_pos(first), 1'b0, pc, 1'b0, 1'b1, 1'b0);
      step();
      for (int b = 0; b < 3; b++) s_fetch(0, pc >> 4, 2'b01, {4'h0, 4'(pc)}, 2'b00, ftq, 400, 0);
      idle(3);
      s_redirect(0, ftq_of_pos(first + 1), 1'b0, 1'b1, 1'b1);
      step();
    end else begin
      s_redirect(0, ftq_of_pos(first + 1), 1'b0, 1'b1, 1'b1);
      idle(delays[i]);
      s_lane(0, 0, ftq_of_pos(first), 1'b0, pc, 1'b0, 1'b1, 1'b0);
      step();
    end
    if (acc_obs[0].invert == 0 && delays[i] >= 0) err($sformatf("delay %0d: the model did not invert", delays[i]));
    quiet_check();
    s_lane(0, 0, ftq_of_pos(first + 1), 1'b0, pc, 1'b1, 1'b1, 1'b0);
    step();
    quiet_check();
    begin
      int v, th, d, tg, tr, cf, ag, g, sp, cm;
      kx_model_get_entry(model_entry_of(0, pc), v, th, d, tg, tr, cf, ag, g, sp, cm);
      figure($sformatf("dir_change_rewind delay %0d: spec %0d commit %0d dir %0d", delays[i], sp, cm,
                       model_dir_of(0, pc)));
    end
  end
  figure($sformatf("inversions=%0d", cnt_invert));
endtask

// Two commits of one entry in one cycle: the zero trip on lane 0 with the
// next commit on lane 1, a normal exit on lane 0 with a zero trip on lane 1,
// and a zero trip on lane 0 beside a normal exit of another entry of the
// same set on lane 1
task test_dir_two_lanes_one_entry();
  longint unsigned pc = make_pc(64'({2'(rnd(4)), 32'(rnd32())}), 8);
  longint unsigned pc_b;
  kx_obs_t o;
  kx_rsp_t r;
  int      first;
  int      ftq;

  // Zero trip, then a record killed by it
  fresh_start();
  s_alloc(0, pc, o);
  expect_alloc(o, "two_lanes entry");
  idle(2);
  first = s_pos[0];
  for (int b = 0; b < 2; b++) s_fetch(0, pc >> 4, 2'b01, {4'h0, 4'(pc)}, 2'b00, ftq, 400, 0);
  idle(3);
  s_lane(0, 0, ftq_of_pos(first), 1'b0, pc, 1'b0, 1'b1, 1'b0);
  s_lane(1, 0, ftq_of_pos(first + 1), 1'b0, pc, 1'b0, 1'b1, 1'b0);
  step();
  if (acc_obs[0].invert == 0 || acc_obs[1].live != 0) err("zero trip first: the model did not invert and kill lane 1");
  quiet_check();

  // Normal exit on lane 0, zero trip on lane 1
  fresh_start();
  s_alloc(0, pc, o);
  idle(2);
  s_rounds(0, pc, 1'b1, 2, 4);
  for (int i = 0; i < 2; i++) s_branch_rsp(0, pc, 1'b1, 1'b1, r);
  first = s_pos[0];
  for (int b = 0; b < 2; b++) s_fetch(0, pc >> 4, 2'b01, {4'h0, 4'(pc)}, 2'b00, ftq, 400, 0);
  idle(3);
  s_lane(0, 0, ftq_of_pos(first), 1'b0, pc, 1'b0, 1'b1, 1'b0);
  s_lane(1, 0, ftq_of_pos(first + 1), 1'b0, pc, 1'b0, 1'b1, 1'b0);
  step();
  if (acc_obs[0].invert != 0 || acc_obs[1].invert == 0) err("zero trip second: the model did not invert on lane 1");
  quiet_check();

  // Zero trip on lane 0, another entry of the set learns on lane 1
  fresh_start();
  pc_b = make_pc(blk_in_set(set_of(pc), 64'(tag_of(pc))), 4);
  s_alloc(0, pc, o);
  s_alloc(0, pc_b, o);
  expect_alloc(o, "two_lanes second entry");
  idle(2);
  s_rounds(0, pc_b, 1'b1, 1, 2);
  s_branch_rsp(0, pc_b, 1'b1, 1'b1, r);
  first = s_pos[0];
  s_fetch(0, pc >> 4, 2'b01, {4'h0, 4'(pc)}, 2'b00, ftq, 400, 0);
  s_fetch(0, pc_b >> 4, 2'b01, {4'h0, 4'(pc_b)}, 2'b00, ftq, 400, 0);
  idle(3);
  s_lane(0, 0, ftq_of_pos(first), 1'b0, pc, 1'b0, 1'b1, 1'b0);
  s_lane(1, 0, ftq_of_pos(first + 1), 1'b0, pc_b, 1'b0, 1'b1, 1'b0);
  step();
  if (acc_obs[0].invert == 0 || acc_obs[1].live == 0) err("one set: the model did not invert lane 0 and learn on lane 1");
  quiet_check();
  figure($sformatf("inversions=%0d two_lane_inversions=%0d", cnt_invert, cnt_invert_two_lanes));
endtask

// A branch that alternates taken and not taken, first with serial commits,
// where the inverting commit counts as the first not-taken iteration and
// trip 1 is learned at the next exit, then as the inner loop of trip 1 of a
// program with blocks in flight
task test_dir_alternating();
  longint unsigned pc = make_pc(64'({2'(rnd(4)), 32'(rnd32())}), 10);
  kx_obs_t o;
  kx_rsp_t r;
  int      wrong = 0;
  kx_program p = new(64'({2'(rnd(4)), 32'(rnd32())} & 34'h3_FFFF_FF00));
  int inner = p.add_loop(1);
  int outer = p.add_loop(rnd_range(100, 200));
  longint unsigned inner_pc;

  fresh_start();
  s_alloc(0, pc, o);
  expect_alloc(o, "dir_alternating entry");
  idle(2);
  for (int i = 0; i < 20; i++) begin
    s_branch_rsp(0, pc, 1'b0, 1'b0, r);
    if (i >= 10 && !(r.override_[0] && r.loop_dir[0] == 1'b0)) wrong++;
    s_branch_rsp(0, pc, 1'b1, 1'b1, r);
    if (i >= 10 && !(r.override_[0] && r.loop_dir[0] == 1'b1)) wrong++;
  end
  if (model_conf_of(0, pc) != 7) err($sformatf("serial: model confidence %0d after 20 pairs, not 7", model_conf_of(0, pc)));
  if (wrong != 0) err($sformatf("serial: %0d of the last 20 commits not predicted by the model", wrong));
  quiet_check();

  void'(p.add_block());
  void'(p.add_block());
  void'(p.add_block());
  p.add_branch(1, rnd_range(0, 15), BR_LOOP, 1, inner, 0);
  p.add_branch(2, rnd_range(0, 15), BR_LOOP, 0, outer, 0);
  inner_pc = p.pc_of(1, 0);
  make_front_end(0, p);
  random_knobs(0);
  fresh_start();
  traffic(8000, 2000);
  finish_test();
  figure($sformatf("alternating inner conf=%0d dir=%0d inversions=%0d", model_conf_of(0, inner_pc),
                   model_dir_of(0, inner_pc), cnt_invert));
  if (model_conf_of(0, inner_pc) != 7) err("program: the alternating inner branch did not reach confidence 7");
endtask

// The zero trip of an entry of trip 2 below full confidence commits in cycle C, on
// lane 0 or on lane 1 behind another branch, while one request of the
// entry is accepted in each of cycles C to C + 3. The request of cycle C sees
// the entry before the inversion (loop direction taken) and loses its
// record, and the later ones see the inverted entry at counts 1, 2 and 3.
task test_dir_change_next_request();
  for (int lane = 0; lane < 2; lane++) begin
    longint unsigned blk = 64'({2'(rnd(4)), 32'(rnd32())});
    longint unsigned pc = make_pc(blk, 12);
    longint unsigned pc_other = make_pc(blk ^ 64'h40, 2);
    kx_obs_t o;
    kx_rsp_t r;
    int      ftq;
    int      zero;
    int      other;

    fresh_start();
    s_alloc(0, pc, o);
    expect_alloc(o, "next_request entry");
    idle(2);
    s_rounds(0, pc, 1'b1, 2, 3);
    s_fetch(0, pc_other >> 4, 2'b01, {4'h0, 4'(pc_other)}, 2'b00, other, 400, 0);
    s_fetch(0, blk, 2'b01, 8'h0C, 2'b00, zero, 400, 0);
    idle(3);
    if (lane == 1) s_lane(0, 0, other, 1'b0, pc_other, 1'b0, 1'b0, 1'b0);
    s_lane(lane, 0, zero, 1'b0, pc, 1'b0, 1'b1, 1'b0);
    for (int d = 0; d < 4; d++) begin
      s_fetch(0, blk, 2'b01, 8'h0C, 2'b00, ftq, 1, 0);
      r = rsp_pipe[2'(now + 1)];
      if (d == 0 && (acc_obs[lane].invert == 0 || r.loop_dir[0] != 1'b1))
        err($sformatf("lane %0d: the model did not invert, or the request of the commit cycle saw the new entry", lane));
      if (d > 0 && r.loop_dir[0] != 1'b0)
        err($sformatf("lane %0d, cycle C + %0d: the model request did not see the inverted entry", lane, d));
    end
    quiet_check();
  end
  figure($sformatf("inversions=%0d", cnt_invert));
endtask

// Both slots on an entry that continues not taken, trip 2, counts 1: slot 0
// is not overridden (main confidence 3 against a limit of 2) and continues,
// so slot 1 is live on count 2 and overrides the exit
task test_dir_both_slots_inverted();
  longint unsigned blk = 64'({2'(rnd(4)), 32'(rnd32())});
  longint unsigned pc0 = make_pc(blk, 4);
  longint unsigned pc1 = make_pc(blk, 5);
  kx_rsp_t r;
  int      ftq;

  fresh_start();
  s_confident(0, pc0, 1'b0, 2);
  s_branch_rsp(0, pc0, 1'b0, 1'b0, r);
  apb_write(REG_QUOTA, 32'h0000_0222);
  s_fetch(0, blk, 2'b11, 8'h54, 2'b00, ftq, 400, 3);
  r = rsp_pipe[2'(now + 1)];
  expect_rsp(r, 2'b11, 2'b10, 2'b10, "slot 0 continues on count 1, slot 1 exits on count 2");
  if (r.records != 2) err("slot 1 after a not-taken slot 0 is not live in the model");
  idle(2);
  s_lane(0, 0, ftq, 1'b0, pc0, 1'b0, 1'b1, 1'b0);
  s_lane(1, 0, ftq, 1'b1, pc1, 1'b1, 1'b1, 1'b0);
  step();
  quiet_check();
  apb_write(REG_QUOTA, 32'h0000_0422);
  s_rounds(0, pc0, 1'b0, 2, 2);
  quiet_check();
endtask

// A zero trip commits in cycle C and a flush of its thread is accepted in
// cycle C + d. With d = 0 the flush comes first and the record is dead, so
// nothing inverts. Later flushes meet the inversion in training and leave
// the entry invalid with its generation inverted twice.
task test_dir_change_flush();
  for (int d = 0; d < 4; d++) begin
    longint unsigned pc = make_pc(64'({2'(rnd(4)), 32'(rnd32())}), 14);
    kx_obs_t o;
    int      ftq;
    fresh_start();
    s_alloc(0, pc, o);
    expect_alloc(o, "change_flush entry");
    idle(2);
    s_fetch(0, pc >> 4, 2'b01, {4'h0, 4'(pc)}, 2'b00, ftq, 400, 0);
    s_fetch(0, pc >> 4, 2'b01, {4'h0, 4'(pc)}, 2'b00, ftq, 400, 0);
    idle(3);
    s_lane(0, 0, ftq_of_pos(s_pos[0] - 2), 1'b0, pc, 1'b0, 1'b1, 1'b0);
    if (d > 0) begin
      step();
      if (acc_obs[0].invert == 0) err($sformatf("flush delay %0d: the model did not invert", d));
      idle(d - 1);
    end
    cy.flush_valid  = 1'b1;
    cy.flush_kind   = 0;
    cy.flush_thread = 1'b0;
    cy.flush_domain = 0;
    step();
    if (d == 0 && acc_obs[0].invert != 0) err("flush in the commit cycle: the model inverted a dead record");
    s_lane(0, 0, ftq, 1'b0, pc, 1'b0, 1'b1, 1'b0);
    step();
    quiet_check();
  end
endtask
