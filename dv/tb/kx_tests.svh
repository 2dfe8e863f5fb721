// ==========================================================================
// kx_tests.svh : Kalix-LP top-level random and directed tests
// ==========================================================================

// --------------------------------------------------------------------------
// Scripted front end
// --------------------------------------------------------------------------

int s_pos [2];

function longint unsigned make_pc(longint unsigned blk, int off);
  return (blk << 4) | 64'(off & 15);
endfunction

// A block address whose word at halfword offset 4 folds into a given set
function longint unsigned blk_in_set(int set, longint unsigned avoid_tag = 64'hFFFF);
  for (int i = 0; i < 100000; i++) begin
    longint unsigned blk = 64'({2'(rnd(4)), 32'(rnd32())});
    longint unsigned pc = make_pc(blk, 4);
    if (set_of(pc) == set && tag_of(pc) != int'(avoid_tag)) return blk;
  end
  err("no block address found for a set");
  return 0;
endfunction

task s_fetch(int t, longint unsigned blk, bit [1:0] slot_valid, bit [7:0] slot_off, bit [1:0] main_dir,
             output int ftq, input int limit = 400, input int main_conf = -1);
  int tries = 0;
  ftq = ftq_of_pos(s_pos[t]);
  do begin
    cy.req_valid      = 1'b1;
    cy.req_thread     = 1'(t);
    cy.req_ftq        = ftq;
    cy.req_blk        = blk;
    cy.req_slot_valid = slot_valid;
    cy.req_slot_off   = slot_off;
    cy.req_main_dir   = main_dir;
    cy.req_main_conf  = main_conf >= 0 ? 4'(main_conf) : 4'(rnd(16));
    step();
    tries++;
  end while (!acc_req && tries < limit);
  if (!acc_req) err($sformatf("scripted request of thread %0d not accepted in %0d cycles", t, limit));
  s_pos[t] = (s_pos[t] + 1) % LOG_DEPTH;
endtask

function void s_lane(int l, int t, int ftq, bit slot, longint unsigned pc, bit taken, bit backward, bit main_dir);
  cy.cmt_valid[l]    = 1'b1;
  cy.cmt_thread[l]   = 1'(t);
  cy.cmt_ftq[l]      = ftq;
  cy.cmt_slot[l]     = slot;
  cy.cmt_pc[l]       = pc;
  cy.cmt_taken[l]    = taken;
  cy.cmt_backward[l] = backward;
  cy.cmt_main_dir[l] = main_dir;
endfunction

function void s_redirect(int t, int ftq, bit slot, bit mispredict, bit taken);
  cy.rdr_valid      = 1'b1;
  cy.rdr_thread     = 1'(t);
  cy.rdr_ftq        = ftq;
  cy.rdr_slot       = slot;
  cy.rdr_mispredict = mispredict;
  cy.rdr_taken      = taken;
endfunction

// Predict a block with one backward branch and commit it as a main mispredict
task s_alloc(int t, longint unsigned pc, output kx_obs_t o);
  int ftq;
  s_fetch(t, pc >> 4, 2'b01, {4'h0, 4'(pc)}, 2'b00, ftq);
  idle(3);
  s_lane(0, t, ftq, 1'b0, pc, 1'b1, 1'b1, 1'b0);
  step();
  o = acc_obs[0];
endtask

// Blocks of two live slots on one word, so each logs two records on one entry
task s_fill(int t, longint unsigned blk, int blocks, output int first_pos);
  int ftq;
  first_pos = s_pos[t];
  for (int i = 0; i < blocks; i++) s_fetch(t, blk, 2'b11, 8'h54, 2'b00, ftq);
endtask

function void expect_alloc(kx_obs_t o, string what);
  if (o.alloc == 0) err($sformatf("%s: model did not allocate (attempt %0d)", what, o.attempt));
endfunction

function void s_reset_positions();
  s_pos[0] = 0;
  s_pos[1] = 0;
endfunction

task fresh_start();
  do_reset(4);
  s_reset_positions();
endtask

// Count the cycles with ready low from the cycle after the redirect
task measure_low_ready(output int low);
  int guard = 0;
  low = 0;
  step();
  do begin
    step();
    if (!sampled_ready) low++;
    guard++;
  end while (!sampled_ready && guard < 500);
endtask

// --------------------------------------------------------------------------
// Random traffic
// --------------------------------------------------------------------------

function void random_knobs(int t);
  fe[t].fetch_permille     = rnd_range(400, 1000);
  fe[t].commit_permille    = rnd_range(300, 900);
  fe[t].commit_delay_min   = rnd_range(1, 4);
  fe[t].commit_delay_max   = rnd_range(4, 30);
  fe[t].resolve_delay_max  = rnd_range(0, 12);
  fe[t].plain_rdr_permille = rnd_range(0, 4);
endfunction

task test_random(int cycles, bit with_reset);
  for (int t = 0; t < 2; t++) begin
    make_front_end(t, random_program(rnd_range(3, 8), 3, 60, 80, 600));
    random_knobs(t);
  end
  ctl_random     = 1'b1;
  flush_permille = 1;
  write_permille = 3;
  read_permille  = 6;
  domain_writes  = 1'b1;
  fresh_start();
  if (with_reset) begin
    traffic(cycles / 2 + rnd(cycles / 4), 0);
    figure($sformatf("reset asserted at cycle %0d", now));
    do_reset(rnd_range(1, 6));
    quiet_check();
    traffic(cycles / 2, 2500);
  end else begin
    traffic(cycles, 2500);
  end
  finish_test();
endtask

task test_rand_init();
  int unsigned data;
  for (int t = 0; t < 2; t++) begin
    make_front_end(t, random_program(4, 3, 40, 0, 0));
    random_knobs(t);
  end
  fresh_start();
  quiet_check();
  apb_read(REG_ID, 1'b1, data);
  if (data !== ID_VALUE) err($sformatf("ID after reset: expected 0x%08x, seen 0x%08x", ID_VALUE, data));
  debug_all();

  // The ports-only build has the debug reads above for VALID and GEN
  for (int e = 0; e < ENTRIES && !PORTS_ONLY; e++)
    if (bus.obs_valid[e] !== 1'b0 || bus.obs_gen[e] !== 1'b0)
      err($sformatf("entry %0d after reset: expected invalid with generation 0, seen valid %b gen %b", e,
                    bus.obs_valid[e], bus.obs_gen[e]));
  traffic(4000, 2000);
  finish_test();
endtask

// --------------------------------------------------------------------------
// Program-driven corner tests
// --------------------------------------------------------------------------

task test_rdr_cmt_same_entry();
  for (int t = 0; t < 2; t++) begin
    kx_program p = new(64'({2'(rnd(4)), 32'(rnd32())}));
    int l = p.add_loop(rnd_range(3, 8));
    int k = p.add_block();
    p.add_branch(k, rnd_range(0, 15), BR_LOOP, k, l, 0);
    make_front_end(t, p);
    fe[t].fetch_permille    = 1000;
    fe[t].commit_permille   = 900;
    fe[t].commit_delay_min  = 1;
    fe[t].commit_delay_max  = 3;
    fe[t].resolve_delay_max = 6;
  end
  fresh_start();
  traffic(6000, 2000);
  finish_test();
  figure($sformatf("redirect_with_commit_of_point_branch=%0d", cnt_rdr_cmt_same));
  if (cnt_rdr_cmt_same == 0) err("corner not reached: no commit of the point branch in a redirect cycle");
endtask

// The inner and outer branches share one entry, whose trip is the inner trip
// plus one. An outer exit is a zero trip that inverts the entry, so the
// outer trip is long enough for the entry to regain full confidence after
// each exit, and both slots of one block then override.
task test_both_slots_one_entry();
  kx_program p = new(64'({2'(rnd(4)), 32'(rnd32())}));
  int inner = p.add_loop(rnd_range(3, 6));
  int outer = p.add_loop(rnd_range(150, 300));
  int k = p.add_block();
  p.add_branch(k, 6, BR_LOOP, k, inner, 0);
  p.add_branch(k, 7, BR_LOOP, k, outer, 0);
  make_front_end(0, p);
  fe[0].fetch_permille = 900;
  fresh_start();
  traffic(8000, 2000);
  finish_test();
  figure($sformatf("blocks_with_both_slots_on_one_entry=%0d both_overriding=%0d slot0_taken=%0d inversions=%0d",
                   cnt_both_slots_one_entry, cnt_both_one_entry_override, cnt_both_one_entry_slot0_taken, cnt_invert));
  if (cnt_both_slots_one_entry == 0) err("corner not reached: no response with both slots hitting one word");
  if (cnt_both_one_entry_override == 0) err("corner not reached: both slots on one entry never overrode together");
endtask

task test_trip_overflow();
  kx_program p = new(64'({2'(rnd(4)), 32'(rnd32())}));
  int l = p.add_loop(16500);
  int k = p.add_block();
  longint start;
  p.add_branch(k, 3, BR_LOOP, k, l, 0);
  make_front_end(0, p);
  fe[0].fetch_permille   = 1000;
  fe[0].commit_permille  = 1000;
  fe[0].commit_delay_max = 3;
  fresh_start();
  start = now;
  while (cnt_inval == 0 && now - start < 60000 && errors == 0) traffic(2000, 0);
  finish_test();
  figure($sformatf("overflow_invalidations=%0d", cnt_inval));
  if (cnt_inval == 0) err("corner not reached: no entry invalidated by a count past 16383");
endtask

task test_slot1_fwd();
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
  traffic(8000, 2000);
  finish_test();
  figure($sformatf("overrides=%0d", cnt_override));
  if (cnt_override == 0) err("corner not reached: the slot-1 loop branch never overrode");
endtask

task test_late_main();
  for (int t = 0; t < 2; t++) begin
    make_front_end(t, random_program(rnd_range(3, 6), 3, 30, 0, 0));
    random_knobs(t);
    fe[t].fetch_permille = 1000;
  end
  fresh_start();
  late_main = 1'b1;
  apb_write(REG_QUOTA, 32'h0000_0222);
  traffic(10000, 2500);
  finish_test();
  if (cnt_override == 0) err("corner not reached: no override under late main inputs");
endtask

// --------------------------------------------------------------------------
// Scripted corner tests
// --------------------------------------------------------------------------

task test_same_set_alloc();
  kx_obs_t o;
  fresh_start();
  for (int round = 0; round < 6; round++) begin
    int set = rnd(SETS);
    longint unsigned blk = blk_in_set(set);
    longint unsigned pc = make_pc(blk, 4);
    int f0;
    int f1;

    // Prefill part of the set so that quota and aging take part
    for (int i = 0; i < round % 3; i++) begin
      longint unsigned other = make_pc(blk_in_set(set, 64'(tag_of(pc))), 4);
      s_alloc(i % 2, other, o);
    end

    s_fetch(0, blk, 2'b01, 8'h04, 2'b00, f0);
    s_fetch(1, blk, 2'b01, 8'h04, 2'b00, f1);
    idle(3);
    s_lane(0, 0, f0, 1'b0, pc, 1'b1, 1'b1, 1'b0);
    s_lane(1, 1, f1, 1'b0, pc, 1'b1, 1'b1, 1'b0);
    step();
    if (acc_obs[0].alloc != 0 && acc_obs[1].alloc != 0 && acc_obs[0].alloc_entry / 4 != acc_obs[1].alloc_entry / 4)
      err("both lanes allocated, but the model placed them in different sets");
    idle(3);
  end
  quiet_check();
  figure($sformatf("same_cycle_same_set_allocations=%0d", cnt_same_set_alloc));
  if (cnt_same_set_alloc == 0) err("corner not reached: no two-thread allocation into one set in one cycle");
endtask

// Full log rewind, measured alone and with the other thread one cycle behind
task test_rewind_full();
  kx_obs_t o;
  int      first [2];
  int      low;
  longint unsigned blk [2];

  fresh_start();
  blk[0] = 64'({2'(rnd(4)), 32'(rnd32())});
  s_alloc(0, make_pc(blk[0], 4), o);
  expect_alloc(o, "rewind_full thread 0 entry");
  idle(2);
  s_fill(0, blk[0], FTQ_DEPTH, first[0]);
  idle(3);
  if (kx_model_log_occupancy(0) != LOG_DEPTH)
    err($sformatf("rewind_full setup: model log holds %0d records, not %0d", kx_model_log_occupancy(0), LOG_DEPTH));
  s_redirect(0, ftq_of_pos(first[0] + LOG_DEPTH - 1), 1'b1, 1'b0, 1'b0);
  measure_low_ready(low);
  figure($sformatf("rewind_full_alone records=%0d low_ready_cycles=%0d target=14", LOG_DEPTH, low));
  if (low > 14) err($sformatf("full rewind alone held ready low for %0d cycles, target 14", low));
  quiet_check();

  fresh_start();
  blk[1] = 64'({2'(rnd(4)), 32'(rnd32())});
  while (set_of(make_pc(blk[1], 4)) == set_of(make_pc(blk[0], 4))) blk[1] = 64'({2'(rnd(4)), 32'(rnd32())});
  s_alloc(0, make_pc(blk[0], 4), o);
  s_alloc(1, make_pc(blk[1], 4), o);
  expect_alloc(o, "rewind_full thread 1 entry");
  idle(2);
  s_fill(1, blk[1], 8, first[1]);
  s_fill(0, blk[0], FTQ_DEPTH, first[0]);
  idle(3);
  s_redirect(0, ftq_of_pos(first[0] + LOG_DEPTH - 1), 1'b1, 1'b0, 1'b0);
  step();
  s_redirect(1, ftq_of_pos(first[1] + LOG_DEPTH - 1), 1'b1, 1'b0, 1'b0);
  step();
  low = sampled_ready ? 0 : 1;
  for (int guard = 0; !sampled_ready && guard < 500; guard++) begin
    step();
    if (!sampled_ready) low++;
  end
  figure($sformatf("rewind_full_with_other records=%0d+16 low_ready_cycles=%0d target=14 bound=%0d", LOG_DEPTH, low,
                   14 + 4));
  if (low > 18) err($sformatf("full rewind with the other thread one cycle later held ready low for %0d cycles, bound 18", low));
  quiet_check();
endtask

// Long log on one thread, returns the first position of the filled blocks
task long_log(int t, longint unsigned blk, int blocks, output int first);
  kx_obs_t o;
  s_alloc(t, make_pc(blk, 4), o);
  expect_alloc(o, "long_log entry");
  idle(2);
  s_fill(t, blk, blocks, first);
  idle(3);
endtask

task test_equal_point();
  longint unsigned blk [2];
  int first [2];
  blk[0] = 64'({2'(rnd(4)), 32'(rnd32())});
  blk[1] = blk[0] ^ 64'h1_0000_0040;
  for (int pending = 0; pending < 2; pending++) begin
    for (int order = 0; order < 2; order++) begin
      fresh_start();
      if (pending != 0) long_log(1, blk[1], 40, first[1]);
      long_log(0, blk[0], 40, first[0]);
      if (pending != 0) begin
        s_redirect(1, ftq_of_pos(first[1] + 2), 1'b0, 1'b0, 1'b0);
        step();
      end
      s_redirect(0, ftq_of_pos(first[0] + 10), 1'b0, 1'b1, 1'(order));
      step();
      s_redirect(0, ftq_of_pos(first[0] + 10), 1'b0, 1'b1, 1'(1 - order));
      step();
      figure($sformatf("equal_point %s order %0d ready_at_second_redirect=%b busy=%b", pending != 0 ? "pending" : "walking",
                       order, sampled_ready, sampled_busy));
      quiet_check();
    end
  end
endtask

task test_corr_retire();
  longint unsigned blk [2];
  int delays [4] = '{0, 1, 12, -1};
  blk[0] = 64'({2'(rnd(4)), 32'(rnd32())});
  blk[1] = blk[0] ^ 64'h0_0100_0080;
  foreach (delays[i]) begin
    int first [2];
    int ftq;
    kx_obs_t o;
    longint unsigned pc = make_pc(blk[0], 4);
    bit pending = delays[i] < 0;
    fresh_start();
    if (pending) long_log(1, blk[1], 40, first[1]);
    s_alloc(0, pc, o);
    expect_alloc(o, "corr_retire entry");
    idle(2);
    first[0] = s_pos[0];
    for (int b = 0; b < 20; b++) s_fetch(0, blk[0], 2'b01, 8'h04, 2'b01, ftq);
    idle(3);
    for (int b = 0; b < 5; b++) begin
      s_lane(0, 0, ftq_of_pos(first[0] + b), 1'b0, pc, 1'b1, 1'b1, 1'b1);
      step();
    end
    if (pending) begin
      s_redirect(1, ftq_of_pos(first[1] + 1), 1'b1, 1'b0, 1'b0);
      step();
    end
    s_redirect(0, ftq_of_pos(first[0] + 5), 1'b0, 1'b1, 1'b0);
    if (delays[i] == 0) s_lane(0, 0, ftq_of_pos(first[0] + 5), 1'b0, pc, 1'b0, 1'b1, 1'b1);
    step();
    if (pending) begin
      s_lane(0, 0, ftq_of_pos(first[0] + 5), 1'b0, pc, 1'b0, 1'b1, 1'b1);
      step();
    end else if (delays[i] > 0) begin
      idle(delays[i] - 1);
      s_lane(0, 0, ftq_of_pos(first[0] + 5), 1'b0, pc, 1'b0, 1'b1, 1'b1);
      step();
    end
    quiet_check();
    figure($sformatf("corr_retire commit %s done", pending ? "while pending" : $sformatf("at redirect+%0d", delays[i])));
  end
endtask

// Set of four thread-0 ways, aged to zero by three attempts of a fifth tag
task aged_set(int set, output longint unsigned way_blk [4], output longint unsigned newcomer,
              output int newcomer_ftq [4]);
  kx_obs_t o;
  apb_write(REG_CTRL, 32'h0000_001F);
  apb_write(REG_TOKEN, 32'h0000_010F);
  for (int w = 0; w < 4; w++) begin
    way_blk[w] = blk_in_set(set);
    for (int v = 0; v < w; v++) if (tag_of(make_pc(way_blk[w], 4)) == tag_of(make_pc(way_blk[v], 4))) begin
      way_blk[w] = blk_in_set(set);
      v = -1;
    end
    s_alloc(0, make_pc(way_blk[w], 4), o);
    expect_alloc(o, $sformatf("aged_set way %0d", w));
  end
  newcomer = blk_in_set(set);
  for (int n = 0; n < 4; n++) s_fetch(0, newcomer, 2'b01, 8'h04, 2'b00, newcomer_ftq[n]);
  idle(3);
  for (int n = 0; n < 3; n++) begin
    s_lane(0, 0, newcomer_ftq[n], 1'b0, make_pc(newcomer, 4), 1'b1, 1'b1, 1'b0);
    step();
  end
endtask

task test_gen_collision();
  int offsets [5] = '{0, 1, 2, 4, 7};
  longint unsigned way_blk [4];
  longint unsigned newcomer;
  int newcomer_ftq [4];
  int set = rnd(SETS);

  // Allocation landing on an entry that the rewind is restoring
  foreach (offsets[i]) begin
    int first;
    fresh_start();
    aged_set(set, way_blk, newcomer, newcomer_ftq);
    s_fill(0, way_blk[0], 30, first);
    idle(3);
    s_redirect(0, newcomer_ftq[3], 1'b1, 1'b0, 1'b0);
    if (offsets[i] == 0) s_lane(0, 0, newcomer_ftq[3], 1'b0, make_pc(newcomer, 4), 1'b1, 1'b1, 1'b0);
    step();
    if (offsets[i] > 0) begin
      idle(offsets[i] - 1);
      s_lane(0, 0, newcomer_ftq[3], 1'b0, make_pc(newcomer, 4), 1'b1, 1'b1, 1'b0);
      step();
    end
    if (acc_obs[0].alloc == 0 && offsets[i] > 0) err("gen_collision: model did not allocate during the rewind");
    quiet_check();
    figure($sformatf("gen_collision allocation at redirect+%0d done", offsets[i]));
  end

  // P2 bump of a block and the allocation of its entry close together
  for (int lag = 0; lag <= 4; lag++) begin
    int ftq;
    fresh_start();
    aged_set(set, way_blk, newcomer, newcomer_ftq);
    if (lag == 0) s_lane(0, 0, newcomer_ftq[3], 1'b0, make_pc(newcomer, 4), 1'b1, 1'b1, 1'b0);
    s_fetch(0, way_blk[0], 2'b11, 8'h54, 2'b00, ftq);
    if (lag > 0) begin
      idle(lag - 1);
      s_lane(0, 0, newcomer_ftq[3], 1'b0, make_pc(newcomer, 4), 1'b1, 1'b1, 1'b0);
      step();
    end
    idle(4);
    s_lane(0, 0, ftq, 1'b0, make_pc(way_blk[0], 4), 1'b0, 1'b1, 1'b0);
    s_lane(1, 0, ftq, 1'b1, make_pc(way_blk[0], 5), 1'b1, 1'b1, 1'b0);
    step();
    quiet_check();
    figure($sformatf("gen_collision bump and allocation with the commit at request+%0d done", lag));
  end
endtask

task test_window_squash();
  kx_obs_t o;
  for (int round = 0; round < 2; round++) begin
    longint unsigned blk [2];
    int first;
    int ftq;
    fresh_start();
    blk[0] = 64'({2'(rnd(4)), 32'(rnd32())});
    blk[1] = 64'({2'(rnd(4)), 32'(rnd32())});
    s_alloc(0, make_pc(blk[0], 4), o);
    s_alloc(0, make_pc(blk[1], 4), o);
    if (round == 1) begin
      // Move the pointer close to the wrap
      for (int i = 0; i < 88; i++) s_fetch(0, blk[1] + 1, 2'b00, 8'h00, 2'b00, ftq);
    end
    idle(3);
    first = s_pos[0];
    for (int i = 0; i < FTQ_DEPTH; i++) begin
      int pick = rnd(4);
      case (pick)
        0: s_fetch(0, blk[0], 2'b11, 8'h54, 2'(rnd(4)) & 2'b10, ftq);
        1: s_fetch(0, blk[1], 2'b01, 8'h04, 2'(rnd(2)), ftq);
        2: s_fetch(0, blk[1] + 2, 2'b01, 8'h04, 2'(rnd(2)), ftq);
        default: s_fetch(0, blk[0], 2'b01, 8'h04, 2'b01, ftq);
      endcase
    end
    idle(3);
    s_redirect(0, ftq_of_pos(first + LOG_DEPTH - 1), 1'b1, 1'(rnd(2)), 1'(rnd(2)));
    step();
    idle(2);
    idle(20);
    s_pos[0] = first;
    for (int i = 0; i < 6; i++) begin
      s_fetch(0, blk[0], 2'b01, 8'h04, 2'b01, ftq);
      idle(3);
      s_lane(0, 0, ftq, 1'b0, make_pc(blk[0], 4), 1'b1, 1'b1, 1'b1);
      step();
    end
    quiet_check();
    figure($sformatf("window_squash round %0d first position %0d done", round, first));
  end
endtask

task test_log_room();
  kx_obs_t o;
  longint unsigned blk = 64'({2'(rnd(4)), 32'(rnd32())});
  int first;
  int ftq;
  int refused = 0;
  int stall_before;
  make_front_end(1, random_program(4, 3, 30, 0, 0));
  fe[1].fetch_permille  = 1000;
  fe[1].commit_permille = 900;
  fe_on[1] = 1'b0;
  fresh_start();
  s_alloc(0, make_pc(blk, 4), o);
  expect_alloc(o, "log_room entry");
  fe_on[1] = 1'b1;
  first = s_pos[0];
  for (int i = 0; i < FTQ_DEPTH; i++) begin
    s_fetch(0, blk, 2'b11, 8'h54, 2'b00, ftq);
    idle(1);
  end
  idle(3);
  stall_before = cnt_ready_stall[1];

  // Thread 0 keeps asking while its log is full
  for (int i = 0; i < 200; i++) begin
    if (i % 3 == 0) begin
      cy.req_valid      = 1'b1;
      cy.req_thread     = 1'b0;
      cy.req_ftq        = ftq_of_pos(s_pos[0]);
      cy.req_blk        = blk;
      cy.req_slot_valid = 2'b11;
      cy.req_slot_off   = 8'h54;
      cy.req_main_dir   = 2'b00;
    end
    step();
    if (i % 3 == 0) begin
      if (acc_req)
        err($sformatf("thread 0 request accepted with %0d records in its log and 48 blocks in flight",
                      kx_model_log_occupancy(0)));
      else refused++;
    end
  end
  figure($sformatf("log_room thread0_refused=%0d of 67 thread1_stalls=%0d thread1_blocks=%0d", refused,
                   cnt_ready_stall[1] - stall_before, fe[1].blocks_fetched));

  // Drain thread 0 in order
  for (int i = 0; i < FTQ_DEPTH; i++) begin
    s_lane(0, 0, ftq_of_pos(first + i), 1'b0, make_pc(blk, 4), 1'b0, 1'b1, 1'b0);
    step();
    s_lane(0, 0, ftq_of_pos(first + i), 1'b1, make_pc(blk, 5), 1'b0, 1'b1, 1'b0);
    step();
  end
  finish_test();
endtask

// Predictions of one entry, first spaced apart and then back to back
task test_spacing();
  kx_obs_t         o;
  longint unsigned blk = 64'({2'(rnd(4)), 32'(rnd32())});
  int              ftq;
  int              spaced_errors;
  int              blocks = FTQ_DEPTH < 12 ? FTQ_DEPTH / 2 : 6;
  fresh_start();
  s_alloc(0, make_pc(blk, 4), o);
  expect_alloc(o, "spacing entry");
  idle(3);
  for (int i = 0; i < blocks; i++) begin
    s_fetch(0, blk, 2'b01, 8'h04, 2'b01, ftq);
    idle(3);
  end
  spaced_errors = errors;
  for (int i = 0; i < blocks; i++) s_fetch(0, blk, 2'b01, 8'h04, 2'b01, ftq);
  idle(3);
  quiet_check();
  figure($sformatf("spacing errors_spaced=%0d errors_back_to_back=%0d", spaced_errors, errors - spaced_errors));
endtask

// --------------------------------------------------------------------------
// Older second redirect across the pointer wrap
// --------------------------------------------------------------------------

// Block 0 of thread 0 has committed and blocks 1 to 48 are in flight with
// 96 records, slot 0 on entry A and slot 1 on entry B. A mispredict at
// (48, 1) is followed in the next cycle by (0, 1), which squashes every
// record. Variant 1 runs a rewind of thread 1 from the cycle before, and
// variant 2 sends the redirect of thread 1 behind both.
task redirect_wrap_case(int variant);
  kx_obs_t         o;
  longint unsigned blk = fresh_blk();
  longint unsigned other_blk = blk_off_set(set_of(make_pc(blk, 4)));
  longint unsigned pc0 = make_pc(blk, 4);
  longint unsigned pc1 = make_pc(blk, 6);
  int              first1 = 0;
  int              ftq;
  int              low = 0;

  fresh_start();
  apb_write(REG_TOKEN, 32'h0000_010F);
  s_alloc(0, pc0, o);
  expect_alloc(o, "redirect_wrap entry A");
  s_alloc(0, pc1, o);
  expect_alloc(o, "redirect_wrap entry B");
  if (variant != 0) long_log(1, other_blk, 20, first1);

  // Blocks without branches bring thread 0 to position 0
  while (s_pos[0] != 0) s_fetch(0, blk + 1, 2'b00, 8'h00, 2'b00, ftq);

  s_fetch(0, blk, 2'b11, 8'h64, 2'b10, ftq);
  idle(3);
  s_lane(0, 0, ftq, 1'b0, pc0, 1'b0, 1'b1, 1'b0);
  s_lane(1, 0, ftq, 1'b1, pc1, 1'b1, 1'b1, 1'b1);
  step();
  for (int i = 0; i < FTQ_DEPTH; i++) s_fetch(0, blk, 2'b11, 8'h64, 2'b10, ftq);
  idle(3);
  if (kx_model_log_occupancy(0) != LOG_DEPTH)
    err($sformatf("redirect_wrap setup: model log holds %0d records, not %0d", kx_model_log_occupancy(0), LOG_DEPTH));

  if (variant == 1) begin
    s_redirect(1, ftq_of_pos(first1 + 2), 1'b1, 1'b0, 1'b0);
    step();
  end
  s_redirect(0, ftq_of_pos(FTQ_DEPTH), 1'b1, 1'b1, 1'b0);
  step();
  s_redirect(0, ftq_of_pos(0), 1'b1, 1'b0, 1'b0);
  step();
  if (!sampled_ready) low++;
  if (variant == 2) begin
    s_redirect(1, ftq_of_pos(first1 + 2), 1'b1, 1'b0, 1'b0);
    step();
    if (!sampled_ready) low++;
  end
  for (int guard = 0; !sampled_ready && guard < 100; guard++) begin
    step();
    if (!sampled_ready) low++;
  end
  if (!sampled_ready) err("redirect_wrap: s_req_ready still low 100 cycles after the second redirect");
  if (kx_model_log_occupancy(0) != 0)
    err($sformatf("redirect_wrap: model keeps %0d records of thread 0", kx_model_log_occupancy(0)));
  figure($sformatf("redirect_wrap variant=%0d low_ready_cycles=%0d", variant, low));
  quiet_check();

  // Thread 0 goes on behind block 0
  s_pos[0] = 1;
  for (int i = 0; i < 4; i++) begin
    s_fetch(0, blk, 2'b11, 8'h64, 2'b10, ftq);
    idle(3);
    s_lane(0, 0, ftq, 1'b0, pc0, 1'b0, 1'b1, 1'b0);
    s_lane(1, 0, ftq, 1'b1, pc1, 1'b1, 1'b1, 1'b1);
    step();
  end
  quiet_check();
endtask

task test_redirect_wrap();
  for (int variant = 0; variant < 3; variant++) redirect_wrap_case(variant);
  debug_all();
endtask

// --------------------------------------------------------------------------
// Inputs in the first cycle after reset
// --------------------------------------------------------------------------

// Every input carries a transaction in the first cycle after reset, and the
// APB write has its setup phase in the last reset cycle. None may take
// effect: the commits would allocate, the redirect would start a rewind and
// the write would change a register.
task first_cycle_round(int round);
  int              addrs [6] = '{REG_CTRL, REG_TOKEN, REG_DOMAIN, REG_QUOTA, REG_DBG_INDEX, REG_OVR_CNT0};
  int unsigned     datas [6] = '{32'h0000_0000, 32'h0000_0000, 32'h0000_0055, 32'h0000_0400, 32'h0000_0005, 32'h0};
  longint unsigned blk [2];
  kx_obs_t         o;

  blk[0] = fresh_blk();
  blk[1] = blk_off_set(set_of(make_pc(blk[0], 4)));
  first_cy = '{default: 0};
  first_cy.req_valid      = 1'b1;
  first_cy.req_thread     = 1'(round);
  first_cy.req_ftq        = 0;
  first_cy.req_blk        = blk[0];
  first_cy.req_slot_valid = 2'b01;
  first_cy.req_slot_off   = 8'h04;
  for (int l = 0; l < 2; l++) begin
    first_cy.cmt_valid[l]    = 1'b1;
    first_cy.cmt_thread[l]   = 1'(l);
    first_cy.cmt_ftq[l]      = 0;
    first_cy.cmt_slot[l]     = 1'b0;
    first_cy.cmt_pc[l]       = make_pc(blk[l], 4);
    first_cy.cmt_taken[l]    = 1'b1;
    first_cy.cmt_backward[l] = 1'b1;
    first_cy.cmt_main_dir[l] = 1'b0;
  end
  first_cy.rdr_valid      = 1'b1;
  first_cy.rdr_thread     = 1'(round);
  first_cy.rdr_ftq        = 0;
  first_cy.rdr_slot       = 1'b1;
  first_cy.rdr_mispredict = 1'b1;
  first_cy.rdr_taken      = 1'b1;
  first_cy.flush_valid    = 1'b1;
  first_cy.flush_kind     = round % 3;
  first_cy.flush_thread   = 1'(round);
  first_cy.flush_domain   = 0;
  first_apb = '{write: 1'b1, addr: addrs[round], data: datas[round], strb: 'hF, quiet: 1'b0, prot: 0};

  do_reset(1 + round % 3, 1'b1);
  s_reset_positions();
  idle(3);
  quiet_check();

  // Both commits of the first cycle must find no entry
  s_alloc(0, make_pc(blk[0], 4), o);
  expect_alloc(o, $sformatf("reset_first_cycle round %0d thread 0", round));
  s_alloc(1, make_pc(blk[1], 4), o);
  expect_alloc(o, $sformatf("reset_first_cycle round %0d thread 1", round));
  quiet_check();
  figure($sformatf("reset_first_cycle round %0d write 0x%03x=0x%08x done", round, addrs[round], datas[round]));
endtask

task test_reset_first_cycle();
  fresh_start();
  for (int round = 0; round < 6; round++) first_cycle_round(round);

  // The same reset in the middle of random traffic
  for (int t = 0; t < 2; t++) begin
    make_front_end(t, random_program(rnd_range(3, 6), 3, 30, 0, 0));
    random_knobs(t);
  end
  fresh_start();
  traffic(3000, 0);
  fe_on[0] = 1'b0;
  fe_on[1] = 1'b0;
  first_cycle_round(0);
  for (int t = 0; t < 2; t++) begin
    fe[t].next_pos = s_pos[t];
    fe_on[t]       = 1'b1;
  end
  traffic(3000, 1500);
  finish_test();
endtask

// --------------------------------------------------------------------------
// Debug read of the entry state
// --------------------------------------------------------------------------

task test_debug_read();
  int unsigned data;
  int          e;
  int          owner;
  int          first [2];
  int          blocks = 30;
  int          done;
  longint unsigned blk [2];
  kx_obs_t     o;

  // Invalid entries of generation 0, and the index register
  fresh_start();
  debug_all();
  for (int strb = 0; strb < 16; strb++) begin
    apb_write(REG_DBG_INDEX, rnd32(), strb);
    apb_read(REG_DBG_INDEX, 1'b0, data);
  end

  // Random traffic with flushes, every entry read at each quiet point
  for (int t = 0; t < 2; t++) begin
    make_front_end(t, random_program(rnd_range(4, 8), 3, 40, 0, 0));
    random_knobs(t);
  end
  ctl_random     = 1'b1;
  flush_permille = 2;
  write_permille = 4;
  read_permille  = 8;
  domain_writes  = 1'b1;
  fresh_start();
  for (int i = 0; i < 4; i++) begin
    traffic(3000, 0);
    quiet_check();
    debug_all();
  end

  // A snapshot taken at a quiet point stands through traffic
  write_permille = 0;
  read_permille  = 0;
  flush_permille = 0;
  e = int'($urandom_range(ENTRIES - 1));
  for (int i = 0; i < ENTRIES; i++) if (model_valid((e + i) % ENTRIES, owner)) begin
    e = (e + i) % ENTRIES;
    break;
  end
  paused = 1'b1;
  quiet_check();
  debug_entry(e);
  paused = 1'b0;
  for (int i = 0; i < 20; i++) begin
    traffic(50, 0);
    apb_q.push_back('{write: 1'b0, addr: i % 2 ? REG_DBG_COUNT : REG_DBG_TRIP, data: 0, strb: 0, quiet: 1'b0, prot: 0});
  end
  drain(20000);
  figure($sformatf("debug_read snapshot of entry %0d kept through traffic", e));

  // Rewinds of several depths, each followed by a full read
  fe_on[0] = 1'b0;
  fe_on[1] = 1'b0;
  ctl_random = 1'b0;
  fresh_start();
  blk[0] = fresh_blk();
  blk[1] = blk_off_set(set_of(make_pc(blk[0], 4)));
  long_log(1, blk[1], 12, first[1]);
  long_log(0, blk[0], blocks, first[0]);
  done = 0;
  for (int depth = 1; depth < blocks; depth += 9) begin
    s_redirect(0, ftq_of_pos(first[0] + blocks - 1 - depth), 1'b1, 1'(rnd(2)), 1'(rnd(2)));
    if (depth > 1) begin
      s_lane(0, 1, ftq_of_pos(first[1] + done), 1'b0, make_pc(blk[1], 4), 1'b0, 1'b1, 1'b0);
      s_lane(1, 1, ftq_of_pos(first[1] + done), 1'b1, make_pc(blk[1], 5), 1'b0, 1'b1, 1'b0);
      done++;
    end
    step();
    wait_ready();
    quiet_check();
    debug_all();
    figure($sformatf("debug_read after a rewind of %0d blocks, %0d records left", depth, kx_model_log_occupancy(0)));
  end

  // Thread 1 commits its other blocks first, because the reallocation below
  // commits a younger block and would otherwise leave them as orphans.
  s_drain_fill(1, blk[1], first[1] + done, 12 - done);
  idle(2);

  // Invalid entries of both generations after a flush
  s_flush(2, 0, 0);
  step();
  s_alloc(1, make_pc(blk[1], 4), o);
  expect_alloc(o, "debug_read reallocation");
  quiet_check();
  debug_all();
endtask

// --------------------------------------------------------------------------
// Debug read held by a busy lane 1
// --------------------------------------------------------------------------

// Thread 0 predicts a block of two records every cycle, and every block
// commits three cycles after it, slot 1 on lane 1. The read of DBG_ENTRY
// starts inside the stream, so its snapshot can be taken only once ready has
// been held low for DBG_WAIT and the blocks in flight have committed. The
// snapshot then falls two cycles after the last lane 1 commit or request,
// and the read completes one cycle later. In round 1 every other request is
// a miss of thread 1.
task test_debug_bound();
  kx_obs_t         o;
  longint unsigned blk = fresh_blk();
  longint unsigned pc0 = make_pc(blk, 4);
  longint unsigned pc1 = make_pc(blk, 5);
  longint unsigned miss = blk_off_set(set_of(pc0));

  fresh_start();
  s_alloc(0, pc0, o);
  expect_alloc(o, "debug_bound entry");
  idle(3);
  for (int round = 0; round < 3; round++) begin
    int     q_ftq [$];
    longint q_acc [$];
    int     reads_before = dbg_reads;
    longint read_start = -1;
    longint last_l1 = -1;
    longint last_req = -1;
    int     lead = 12 + 9 * round;
    bit     done = 1'b0;

    for (int cyc = 0; cyc < 400 && !done; cyc++) begin
      bit t = round == 1 ? 1'(cyc % 2) : 1'b0;
      cy.req_valid      = 1'b1;
      cy.req_thread     = t;
      cy.req_ftq        = ftq_of_pos(s_pos[t]);
      cy.req_blk        = t ? miss : blk;
      cy.req_slot_valid = t ? 2'b01 : 2'b11;
      cy.req_slot_off   = 8'h54;
      cy.req_main_dir   = 2'b00;
      cy.req_main_conf  = 4'(rnd(16));
      if (q_ftq.size() > 0 && now >= q_acc[0] + 3) begin
        s_lane(0, 0, q_ftq[0], 1'b0, pc0, 1'b0, 1'b1, 1'b0);
        s_lane(1, 0, q_ftq[0], 1'b1, pc1, 1'b0, 1'b1, 1'b0);
        void'(q_ftq.pop_front());
        void'(q_acc.pop_front());
        last_l1 = now;
      end
      if (cyc == lead) begin
        apb_q.push_back('{write: 1'b0, addr: REG_DBG_ENTRY, data: 0, strb: 0, quiet: 1'b0, prot: 0});
        read_start = now + 1;
      end
      step();
      done = dbg_reads > reads_before;
      if (acc_req) begin
        if (!t) begin
          q_ftq.push_back(acc_req_ftq);
          q_acc.push_back(now - 1);
        end
        s_pos[t] = (s_pos[t] + 1) % LOG_DEPTH;
        if (!done) last_req = now - 1;
      end
    end

    if (!done) err($sformatf("debug_bound round %0d: the read of DBG_ENTRY did not complete", round));
    else begin
      longint idle_from = last_l1 > last_req ? last_l1 : last_req;
      figure($sformatf({"debug_bound round %0d access_cycles=%0d last_lane1_commit=+%0d last_request=+%0d ",
                        "completion=+%0d bound=+%0d"}, round, dbg_last_wait + 1, last_l1 - read_start,
                       last_req - read_start, dbg_last_done - read_start, idle_from + 3 - read_start));
      if (dbg_last_wait <= DBG_WAIT)
        err($sformatf("debug_bound round %0d: the read waited %0d cycles, so ready was never held", round, dbg_last_wait));
      if (dbg_last_done > idle_from + 3)
        err($sformatf("debug_bound round %0d: the read completed %0d cycles after lane 1 and requests went idle, bound 3",
                      round, dbg_last_done - idle_from));
    end

    // Commit what is left, then compare
    while (q_ftq.size() > 0) begin
      if (now >= q_acc[0] + 3) begin
        s_lane(0, 0, q_ftq[0], 1'b0, pc0, 1'b0, 1'b1, 1'b0);
        s_lane(1, 0, q_ftq[0], 1'b1, pc1, 1'b0, 1'b1, 1'b0);
        void'(q_ftq.pop_front());
        void'(q_acc.pop_front());
      end
      step();
    end
    quiet_check();
  end
  debug_all();
endtask

// --------------------------------------------------------------------------
// Orphan records and a full log of thread 1
// --------------------------------------------------------------------------

// Commits that name the youngest block while older records are still in the
// log, so every lane that finds an older record removes it as an orphan.
// Rounds of a full log, 288 records in all, take STATUS.ORPHAN past 255.
task test_orphan();
  kx_obs_t         o;
  longint unsigned blk = 64'({2'(rnd(4)), 32'(rnd32())});
  longint unsigned other = blk_off_set(set_of(make_pc(blk, 4)));
  int              first;
  int              young;
  int              other_ftq;
  int              orphans = 0;
  int              pairs = 0;
  int              lane1_alone = 0;
  int              expected;
  int unsigned     status;

  fresh_start();
  s_alloc(0, make_pc(blk, 4), o);
  expect_alloc(o, "orphan entry");
  s_fetch(1, other, 2'b01, 8'h04, 2'b00, other_ftq);

  for (int round = 0; round < (288 + LOG_DEPTH - 1) / LOG_DEPTH; round++) begin
    idle(2);
    s_fill(0, blk, FTQ_DEPTH, first);
    idle(3);
    young = ftq_of_pos(first + FTQ_DEPTH - 1);
    for (int guard = 0; kx_model_log_occupancy(0) > 0 && guard < 400; guard++) begin
      case (rnd(4))
        0: s_lane(0, 0, young, 1'b0, make_pc(blk, 4), 1'b0, 1'b1, 1'b0);
        1: s_lane(1, 0, young, 1'b1, make_pc(blk, 5), 1'b0, 1'b1, 1'b0);
        2: begin
          s_lane(0, 1, other_ftq, 1'b0, make_pc(other, 4), 1'b0, 1'b0, 1'b0);
          s_lane(1, 0, young, 1'b1, make_pc(blk, 5), 1'b0, 1'b1, 1'b0);
        end
        default: begin
          s_lane(0, 0, young, 1'b0, make_pc(blk, 4), 1'b0, 1'b1, 1'b0);
          s_lane(1, 0, young, 1'b1, make_pc(blk, 5), 1'b0, 1'b1, 1'b0);
        end
      endcase
      step();
      orphans += acc_obs[0].orphan + acc_obs[1].orphan;
      if (acc_obs[0].orphan != 0 && acc_obs[1].orphan != 0) pairs++;
      if (acc_obs[0].orphan == 0 && acc_obs[1].orphan != 0) lane1_alone++;
    end
    if (kx_model_log_occupancy(0) != 0) err($sformatf("orphan round %0d: log of thread 0 not emptied", round));
    quiet_check();
  end

  expect_protocol("orphan", orphans);
  apb_read(REG_STATUS, 1'b1, status);
  expected = kx_model_reg_read(REG_STATUS) >> 24;
  figure($sformatf("orphan removed=%0d lane0_and_lane1=%0d lane1_only=%0d status_orphan=%0d expected=%0d", orphans,
                   pairs, lane1_alone, status[31:24], expected));
  if (orphans < 256 || expected != 255) err($sformatf("orphan setup: %0d orphans, model ORPHAN %0d", orphans, expected));
  if (pairs == 0) err("corner not reached: no lane 1 orphan behind an orphan of lane 0");
  if (lane1_alone == 0) err("corner not reached: no lane 1 orphan without one on lane 0");
  debug_all();
endtask

// Thread 1 fills its log while thread 0 keeps predicting, then rewinds it
task test_log_full_t1();
  kx_obs_t         o;
  longint unsigned blk [2];
  int              first;
  int              ftq;
  int              refused = 0;
  int              taken0 = 0;
  int              low;

  fresh_start();
  blk[0] = 64'({2'(rnd(4)), 32'(rnd32())});
  blk[1] = blk_off_set(set_of(make_pc(blk[0], 4)));
  s_alloc(0, make_pc(blk[0], 4), o);
  expect_alloc(o, "log_full_t1 thread 0 entry");
  s_alloc(1, make_pc(blk[1], 4), o);
  expect_alloc(o, "log_full_t1 thread 1 entry");
  idle(2);
  s_fill(1, blk[1], FTQ_DEPTH, first);
  idle(3);
  if (kx_model_log_occupancy(1) != LOG_DEPTH)
    err($sformatf("log_full_t1 setup: model log holds %0d records, not %0d", kx_model_log_occupancy(1), LOG_DEPTH));

  // Thread 1 is refused and thread 0 is not
  for (int i = 0; i < 60; i++) begin
    cy.req_valid      = 1'b1;
    cy.req_thread     = 1'(i % 2);
    cy.req_ftq        = ftq_of_pos(s_pos[i%2]);
    cy.req_blk        = (i % 2) ? blk[1] : blk[0] + 1;
    cy.req_slot_valid = (i % 2) ? 2'b11 : 2'b00;
    cy.req_slot_off   = 8'h54;
    cy.req_main_dir   = 2'b00;
    step();
    if (i % 2 == 1 && acc_req) err("thread 1 request accepted with a full log");
    if (i % 2 == 1 && !acc_req) refused++;
    if (i % 2 == 0 && acc_req) begin
      taken0++;
      s_pos[0] = (s_pos[0] + 1) % LOG_DEPTH;
    end
  end
  figure($sformatf("log_full_t1 thread1_refused=%0d of 30 thread0_accepted=%0d", refused, taken0));
  if (taken0 == 0) err("thread 0 refused while only the log of thread 1 was full");
  idle(3);

  s_redirect(1, ftq_of_pos(first + LOG_DEPTH - 1), 1'b1, 1'b0, 1'b0);
  measure_low_ready(low);
  figure($sformatf("log_full_t1 rewind records=%0d low_ready_cycles=%0d target=14", LOG_DEPTH, low));
  if (low > 14) err($sformatf("full rewind of thread 1 held ready low for %0d cycles, target 14", low));
  quiet_check();
  debug_all();
endtask

// --------------------------------------------------------------------------
// Selection
// --------------------------------------------------------------------------

task dispatch();
  case (test_name)
    "random", "late_main":      cycle_limit = 120000;
    "reset_mid", "rand_init":   cycle_limit = 80000;
    "trip_overflow":            cycle_limit = 150000;
    "mut_lane1_full":           cycle_limit = 150000;
    "alloc_beside_overflow":    cycle_limit = 300000;
    "flush_random", "fairness": cycle_limit = 120000;
    "quota_lower":              cycle_limit = 120000;
    "mode_same_cycle":          cycle_limit = 120000;
    "regs", "domain_write":     cycle_limit = 80000;
    "debug_read":               cycle_limit = 120000;
    "dir_exit_taken_loop":      cycle_limit = 80000;
    "dir_loop_once":            cycle_limit = 80000;
    "reset_first_cycle":        cycle_limit = 80000;
    "toggle_overflow_pair":     cycle_limit = 80000;
    "orphan_traffic":           cycle_limit = 80000;
    "orphan_rewind_end":        cycle_limit = 80000;
    "orphan_traffic_free":      cycle_limit = 80000;
    "orphan_far_head":          cycle_limit = 200000;
    "orphan_far_chain":         cycle_limit = 400000;
    default:                    cycle_limit = 40000;
  endcase
  case (test_name)
    "random":               test_random(24000, 1'b0);
    "reset_mid":            test_random(12000, 1'b1);
    "rand_init":            test_rand_init();
    "rdr_cmt_same_entry":   test_rdr_cmt_same_entry();
    "both_slots_one_entry": test_both_slots_one_entry();
    "same_set_alloc":       test_same_set_alloc();
    "trip_overflow":        test_trip_overflow();
    "rewind_full":          test_rewind_full();
    "equal_point":          test_equal_point();
    "corr_retire":          test_corr_retire();
    "gen_collision":        test_gen_collision();
    "window_squash":        test_window_squash();
    "late_main":            test_late_main();
    "log_room":             test_log_room();
    "slot1_fwd":            test_slot1_fwd();
    "spacing":              test_spacing();
    "flush_rewind":         test_flush_rewind();
    "flush_random":         test_flush_random();
    "flush_alloc":          test_flush_alloc();
    "flush_realloc":        test_flush_realloc();
    "domain_write":         test_domain_write();
    "tokens":               test_tokens();
    "regs":                 test_regs();
    "fairness":             test_fairness();
    "quota_drop":           test_quota_drop();
    "quota_lower":          test_quota_lower();
    "idle_reach4":          test_idle_reach4();
    "mode_same_cycle":      test_mode_same_cycle();
    "workload":             test_workload();
    "redirect_wrap":        test_redirect_wrap();
    "quota_flush":          test_quota_flush();
    "reset_first_cycle":    test_reset_first_cycle();
    "debug_read":           test_debug_read();
    "debug_bound":          test_debug_bound();
    "mut_orphan":           test_mut_orphan();
    "mut_lane_pairs":       test_mut_lane_pairs();
    "mut_conf_limit":       test_mut_conf_limit();
    "mut_lane1_full":       test_mut_lane1_full();
    "alloc_beside_overflow": test_alloc_beside_overflow();
    "alloc_beside_invert":   test_alloc_beside_invert();
    "orphan":               test_orphan();
    "log_full_t1":          test_log_full_t1();
    "commit_early":         test_commit_early();
    "rdr_undelivered":      test_rdr_undelivered();
    "cmt_wrong_set":        test_cmt_wrong_set();
    "inflight_limit":       test_inflight_limit();
    "rdr_far_point":        test_rdr_far_point();
    "rdr_committed":        test_rdr_committed();
    "rsp_slot0_taken_slot1_hit": test_rsp_slot0_taken_slot1_hit();
    "rsp_both_one_entry_taken":  test_rsp_both_one_entry_taken();
    "dir_exit_taken_loop":       test_dir_exit_taken_loop();
    "dir_loop_once":             test_dir_loop_once();
    "dir_change_rewind":         test_dir_change_rewind();
    "dir_two_lanes_one_entry":   test_dir_two_lanes_one_entry();
    "dir_alternating":           test_dir_alternating();
    "dir_change_next_request":   test_dir_change_next_request();
    "dir_both_slots_inverted":   test_dir_both_slots_inverted();
    "dir_change_flush":          test_dir_change_flush();
    "toggle_domains":            test_toggle_domains();
    "toggle_limits":             test_toggle_limits();
    "toggle_owner":              test_toggle_owner();
    "toggle_overflow_pair":      test_toggle_overflow_pair();
    "toggle_age":                test_toggle_age();
    "orphan_traffic":            test_orphan_traffic(20000);
    "orphan_rewind_end":         test_orphan_rewind_end();
    "orphan_traffic_free":       test_orphan_traffic(20000, 1'b1);
    "orphan_far_head":           test_orphan_far_head();
    "orphan_far_second":         test_orphan_far_second();
    "orphan_far_chain":          test_orphan_far_chain(250);
    "count_other_dir":           test_count_other_dir();
    "count_wrong_set":           test_count_wrong_set();
    default:                err($sformatf("unknown test %s", test_name));
  endcase
endtask
