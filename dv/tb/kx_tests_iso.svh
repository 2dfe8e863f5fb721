// ==========================================================================
// kx_tests_iso.svh : flush, domain, token, register and sharing tests
// ==========================================================================

// --------------------------------------------------------------------------
// Scripted helpers
// --------------------------------------------------------------------------

function void s_flush(int kind, int t, int d);
  cy.flush_valid  = 1'b1;
  cy.flush_kind   = kind;
  cy.flush_thread = 1'(t);
  cy.flush_domain = d;
endfunction

function string kind_name(int kind, int t, int d);
  case (kind)
    0:       return $sformatf("thread%0d", t);
    1:       return $sformatf("domain%0d", d);
    2:       return "all";
    default: return "ignored";
  endcase
endfunction

task set_domains(int d0, int d1);
  apb_write(REG_DOMAIN, {24'd0, 4'(d1), 4'(d0)});
endtask

// Setup phase of a write, so that the write completes in the next step
task s_write_next(int addr, int unsigned data, int strb = 'hF);
  apb_q.push_back('{write: 1'b1, addr: addr, data: data, strb: strb, quiet: 1'b0, prot: 0});
  step();
endtask

task wait_ready(int limit = 500);
  int guard = 0;
  do begin
    step();
    guard++;
  end while (!sampled_ready && guard < limit);
  if (!sampled_ready) err($sformatf("s_req_ready still low %0d cycles after the rewind started", limit));
endtask

function longint unsigned fresh_blk();
  return 64'({2'(rnd(4)), 32'(rnd32())});
endfunction

function longint unsigned blk_off_set(int set);
  longint unsigned blk = fresh_blk();
  while (set_of(make_pc(blk, 4)) == set) blk = fresh_blk();
  return blk;
endfunction

// Commit blocks made by s_fill in order, both slots not taken
task s_drain_fill(int t, longint unsigned blk, int first, int blocks);
  for (int i = 0; i < blocks; i++) begin
    s_lane(0, t, ftq_of_pos(first + i), 1'b0, make_pc(blk, 4), 1'b0, 1'b1, 1'b0);
    s_lane(1, t, ftq_of_pos(first + i), 1'b1, make_pc(blk, 5), 1'b0, 1'b1, 1'b0);
    step();
  end
endtask

// One-slot blocks, committed not taken as predicted by a not-taken main
task s_touch(int t, longint unsigned blk, int blocks);
  int ftq [$];
  for (int i = 0; i < blocks; i++) begin
    int f;
    s_fetch(t, blk, 2'b01, 8'h04, 2'b00, f);
    ftq.push_back(f);
  end
  idle(3);
  foreach (ftq[i]) begin
    s_lane(0, t, ftq[i], 1'b0, make_pc(blk, 4), 1'b0, 1'b1, 1'b0);
    step();
  end
endtask

// Way blocks of one set with distinct tags
function void distinct_ways(int set, int ways, output longint unsigned way_blk [4]);
  for (int w = 0; w < ways; w++) begin
    way_blk[w] = blk_in_set(set);
    for (int v = 0; v < w; v++) if (tag_of(make_pc(way_blk[w], 4)) == tag_of(make_pc(way_blk[v], 4))) begin
      way_blk[w] = blk_in_set(set);
      v = -1;
    end
  end
endfunction

// --------------------------------------------------------------------------
// Flush during a rewind
// --------------------------------------------------------------------------

// Thread 0 holds X (domain 2) and Y (domain 3) with 94 records, X oldest.
// Thread 1 holds W (domain 2) with 6 records that the rewind leaves alone.
task rewind_setup(longint unsigned blk [3], output int first0, output int first1);
  kx_obs_t o;
  int      unused;
  fresh_start();
  set_domains(2, 5);
  s_alloc(0, make_pc(blk[0], 4), o);
  expect_alloc(o, "flush_rewind entry X");
  set_domains(3, 2);
  s_alloc(0, make_pc(blk[1], 4), o);
  expect_alloc(o, "flush_rewind entry Y");
  s_alloc(1, make_pc(blk[2], 4), o);
  expect_alloc(o, "flush_rewind entry W");
  idle(2);
  s_fill(1, blk[2], 3, first1);
  set_domains(2, 2);
  s_fill(0, blk[0], 24, first0);
  set_domains(3, 2);
  s_fill(0, blk[1], 23, unused);
  idle(3);
  if (kx_model_log_occupancy(0) != 94)
    err($sformatf("flush_rewind setup: model log of thread 0 holds %0d records, not 94", kx_model_log_occupancy(0)));
endtask

task test_flush_rewind();
  longint unsigned blk [3];
  int kinds   [5] = '{0, 0, 1, 1, 2};
  int threads [5] = '{0, 1, 0, 0, 0};
  int domains [5] = '{0, 0, 2, 3, 0};
  int offsets [4];
  string where [4] = '{"redirect", "start", "middle", "end"};
  int first0;
  int first1;
  int walk;
  int reached = 0;

  blk[0] = fresh_blk();
  blk[1] = blk_off_set(set_of(make_pc(blk[0], 4)));
  blk[2] = fresh_blk();

  // Walk length without a flush
  rewind_setup(blk, first0, first1);
  s_redirect(0, ftq_of_pos(first0 - 1), 1'b1, 1'b0, 1'b0);
  measure_low_ready(walk);
  figure($sformatf("flush_rewind walk records=94 low_ready_cycles=%0d", walk));
  quiet_check();
  if (walk < 3) err($sformatf("flush_rewind: walk of 94 records held ready low for only %0d cycles", walk));

  offsets[0] = -1;
  offsets[1] = 0;
  offsets[2] = walk / 2;
  offsets[3] = walk - 1;

  foreach (kinds[k]) begin
    foreach (offsets[i]) begin
      bit low_at_flush;
      rewind_setup(blk, first0, first1);
      s_redirect(0, ftq_of_pos(first0 - 1), 1'b1, 1'b0, 1'b0);
      if (offsets[i] < 0) s_flush(kinds[k], threads[k], domains[k]);
      step();
      if (offsets[i] >= 0) begin
        idle(offsets[i]);
        s_flush(kinds[k], threads[k], domains[k]);
        step();
      end
      low_at_flush = !sampled_ready;
      if (offsets[i] >= 0 && low_at_flush) reached++;
      if (offsets[i] >= 0 && !low_at_flush)
        err($sformatf("flush_rewind %s at %s: ready was high in the flush cycle, so the walk had ended",
                      kind_name(kinds[k], threads[k], domains[k]), where[i]));
      wait_ready();
      quiet_check();

      // Survivors keep working
      s_drain_fill(1, blk[2], first1, 3);
      s_pos[0] = first0;
      set_domains(2, 2);
      s_touch(0, blk[0], 2);
      set_domains(3, 2);
      s_touch(0, blk[1], 2);
      s_touch(1, blk[2], 1);
      quiet_check();
      figure($sformatf("flush_rewind kind=%s at=%s offset=%0d ready_low_at_flush=%b",
                       kind_name(kinds[k], threads[k], domains[k]), where[i], offsets[i], low_at_flush));
    end
  end
  figure($sformatf("flush_rewind flushes_inside_walk=%0d of 15", reached));
endtask

// --------------------------------------------------------------------------
// Flushes against random traffic
// --------------------------------------------------------------------------

task test_flush_random();
  for (int t = 0; t < 2; t++) begin
    make_front_end(t, random_program(rnd_range(3, 8), 3, 40, 0, 0));
    random_knobs(t);
  end
  ctl_random         = 1'b1;
  flush_permille     = 6;
  flush_rdr_permille = 150;
  write_permille     = 3;
  read_permille      = 4;
  domain_writes      = 1'b1;
  fresh_start();
  traffic(20000, 2500);
  finish_test();
  figure($sformatf("flush_random flushes thread=%0d domain=%0d all=%0d ignored=%0d", cnt_flush_kind[0],
                   cnt_flush_kind[1], cnt_flush_kind[2], cnt_flush_kind[3]));
  figure($sformatf("flush_random meetings with_request=%0d with_commit=%0d with_redirect=%0d in_rewind=%0d",
                   cnt_flush_with_req, cnt_flush_with_cmt, cnt_flush_with_rdr, cnt_flush_in_rewind));
  for (int k = 0; k < 4; k++) if (cnt_flush_kind[k] == 0) err($sformatf("corner not reached: no flush of kind %0d", k));
  if (cnt_flush_with_req == 0 || cnt_flush_with_cmt == 0 || cnt_flush_with_rdr == 0 || cnt_flush_in_rewind == 0)
    err("corner not reached: a flush never met a request, a commit, a redirect or a rewind");
endtask

// --------------------------------------------------------------------------
// Flush right after an allocating commit
// --------------------------------------------------------------------------

// Scenario 0 allocates an invalid way. Scenario 1 replaces an aged way of
// thread 0 that still has records in flight, with the newcomer block in
// domain 9 while the set lives in domain 3.
task flush_alloc_case(int scenario, int kind, int t, int d, int lag);
  kx_obs_t         o;
  longint unsigned way_blk [4];
  longint unsigned blk;
  longint unsigned pc;
  int              newcomer_ftq [4];
  int              first = 0;
  int              set = rnd(SETS);

  fresh_start();
  if (scenario == 0) begin
    set_domains(3, 7);
    s_alloc(1, make_pc(fresh_blk(), 4), o);
    blk = fresh_blk();
    pc  = make_pc(blk, 4);
    s_fetch(0, blk, 2'b01, 8'h04, 2'b00, newcomer_ftq[3]);
    idle(3);
  end else begin
    apb_write(REG_CTRL, 32'h0000_001F);
    apb_write(REG_TOKEN, 32'h0000_010F);
    set_domains(3, 7);
    distinct_ways(set, 4, way_blk);
    for (int w = 0; w < 4; w++) begin
      s_alloc(0, make_pc(way_blk[w], 4), o);
      expect_alloc(o, $sformatf("flush_alloc way %0d", w));
    end
    blk = blk_in_set(set);
    pc  = make_pc(blk, 4);
    set_domains(9, 7);
    for (int n = 0; n < 4; n++) s_fetch(0, blk, 2'b01, 8'h04, 2'b00, newcomer_ftq[n]);
    set_domains(3, 7);
    s_fill(0, way_blk[0], 10, first);
    idle(3);
    for (int n = 0; n < 3; n++) begin
      s_lane(0, 0, newcomer_ftq[n], 1'b0, pc, 1'b1, 1'b1, 1'b0);
      step();
    end
  end

  s_lane(0, 0, newcomer_ftq[3], 1'b0, pc, 1'b1, 1'b1, 1'b0);
  if (lag == 0) s_flush(kind, t, d);
  step();
  if (acc_obs[0].alloc == 0) err($sformatf("flush_alloc scenario %0d: model did not allocate", scenario));
  if (lag > 0) begin
    idle(lag - 1);
    s_flush(kind, t, d);
    step();
  end
  quiet_check();

  if (scenario == 1) s_drain_fill(0, way_blk[0], first, 10);
  s_touch(0, blk, 1);
  quiet_check();
  figure($sformatf("flush_alloc scenario=%s kind=%s lag=%0d done", scenario == 0 ? "invalid_way" : "aged_victim",
                   kind_name(kind, t, d), lag));
endtask

task test_flush_alloc();
  for (int scenario = 0; scenario < 2; scenario++) begin
    for (int lag = 0; lag <= 3; lag++) begin
      flush_alloc_case(scenario, 0, 0, 0, lag);
      flush_alloc_case(scenario, 1, 0, scenario == 0 ? 3 : 9, lag);
    end
    flush_alloc_case(scenario, 0, 1, 0, 1);
    flush_alloc_case(scenario, 1, 0, 7, 1);
  end
endtask

// --------------------------------------------------------------------------
// Flush in a rewind, then the other thread takes the way
// --------------------------------------------------------------------------

task test_flush_realloc();
  int kinds [2] = '{0, 1};
  int lags  [3] = '{0, 1, 3};
  int reached = 0;
  foreach (kinds[k]) begin
    foreach (lags[i]) begin
      kx_obs_t         o;
      int              set = rnd(SETS);
      longint unsigned blk_e = blk_in_set(set);
      longint unsigned blk_f = blk_off_set(set);
      longint unsigned blk_p = blk_in_set(set, 64'(tag_of(make_pc(blk_e, 4))));
      int              entry_e;
      int              first;
      int              unused;
      int              p_ftq;
      bit              low;
      bit              took;

      fresh_start();
      set_domains(1, 4);
      s_alloc(0, make_pc(blk_e, 4), o);
      expect_alloc(o, "flush_realloc entry E");
      entry_e = o.alloc_entry;
      set_domains(6, 4);
      s_alloc(0, make_pc(blk_f, 4), o);
      expect_alloc(o, "flush_realloc entry F");
      idle(2);
      set_domains(1, 4);
      s_fill(0, blk_e, 8, first);
      set_domains(6, 4);
      s_fill(0, blk_f, 38, unused);
      s_fetch(1, blk_p, 2'b01, 8'h04, 2'b00, p_ftq);
      idle(3);

      // E's records are the oldest, so the walk reaches them last
      s_redirect(0, ftq_of_pos(first - 1), 1'b1, 1'b0, 1'b0);
      step();
      s_flush(kinds[k], 0, 1);
      if (lags[i] == 0) s_lane(0, 1, p_ftq, 1'b0, make_pc(blk_p, 4), 1'b1, 1'b1, 1'b0);
      step();
      if (lags[i] > 0) begin
        idle(lags[i] - 1);
        s_lane(0, 1, p_ftq, 1'b0, make_pc(blk_p, 4), 1'b1, 1'b1, 1'b0);
        step();
      end
      low  = !sampled_ready;
      took = acc_obs[0].alloc != 0 && acc_obs[0].alloc_entry == entry_e;
      if (!took) err($sformatf("flush_realloc: model did not give thread 1 the flushed entry %0d (alloc %0d entry %0d)",
                               entry_e, acc_obs[0].alloc, acc_obs[0].alloc_entry));
      if (!low) err("flush_realloc: the walk ended before thread 1 allocated");
      if (took && low) reached++;
      wait_ready();
      quiet_check();

      // New owner in use, old owner misses
      s_touch(1, blk_p, 2);
      set_domains(1, 4);
      s_pos[0] = first;
      s_touch(0, blk_e, 1);
      quiet_check();
      figure($sformatf("flush_realloc kind=%s alloc_lag=%0d entry=%0d ready_low_at_alloc=%b",
                       kind_name(kinds[k], 0, 1), lags[i], entry_e, low));
    end
  end
  figure($sformatf("flush_realloc reallocations_inside_walk=%0d of 6", reached));
endtask

// --------------------------------------------------------------------------
// DOMAIN writes with old-domain blocks in flight
// --------------------------------------------------------------------------

task test_domain_write();
  kx_obs_t         o;
  longint unsigned blk_e = fresh_blk();
  longint unsigned blk_n = fresh_blk();
  longint unsigned pc_e = make_pc(blk_e, 4);
  longint unsigned pc_n = make_pc(blk_n, 4);
  int              ftq [$];
  int              f;
  int              allocs = 0;

  fresh_start();
  set_domains(2, 1);
  s_alloc(0, pc_e, o);
  expect_alloc(o, "domain_write entry E");
  idle(2);

  // Domain 2 blocks, then a write that completes with a prediction
  for (int i = 0; i < 3; i++) begin
    s_fetch(0, blk_e, 2'b01, 8'h04, 2'b00, f);
    ftq.push_back(f);
  end
  s_fetch(0, blk_n, 2'b01, 8'h04, 2'b00, f);
  ftq.push_back(f);
  s_write_next(REG_DOMAIN, 32'h0000_0015);
  s_fetch(0, blk_e, 2'b01, 8'h04, 2'b00, f);
  ftq.push_back(f);
  s_fetch(0, blk_e, 2'b01, 8'h04, 2'b00, f);
  ftq.push_back(f);
  s_fetch(0, blk_n, 2'b01, 8'h04, 2'b00, f);
  ftq.push_back(f);
  idle(3);

  // Commits in order, one of them in the cycle of the next write
  for (int i = 0; i < 3; i++) begin
    s_lane(0, 0, ftq[i], 1'b0, pc_e, 1'b0, 1'b1, 1'b0);
    step();
  end
  s_lane(0, 0, ftq[3], 1'b0, pc_n, 1'b1, 1'b1, 1'b0);
  step();
  allocs += acc_obs[0].alloc;
  s_lane(0, 0, ftq[4], 1'b0, pc_e, 1'b0, 1'b1, 1'b0);
  step();
  s_write_next(REG_DOMAIN, 32'h0000_0018);
  s_lane(0, 0, ftq[5], 1'b0, pc_e, 1'b1, 1'b1, 1'b0);
  step();
  allocs += acc_obs[0].alloc;
  s_lane(0, 0, ftq[6], 1'b0, pc_n, 1'b1, 1'b1, 1'b0);
  step();
  allocs += acc_obs[0].alloc;
  quiet_check();
  figure($sformatf("domain_write old-domain allocations=%0d of 3", allocs));
  if (allocs != 3) err($sformatf("domain_write: model made %0d of the 3 expected allocations", allocs));

  // Each domain sees its own entry, the sibling sees none
  set_domains(5, 2);
  s_touch(1, blk_e, 1);
  s_touch(0, blk_e, 2);
  set_domains(2, 2);
  s_touch(0, blk_e, 2);
  s_touch(0, blk_n, 1);
  quiet_check();

  // Domain flush of the old domain with its blocks in flight
  ftq.delete();
  for (int i = 0; i < 2; i++) begin
    s_fetch(0, blk_e, 2'b01, 8'h04, 2'b00, f);
    ftq.push_back(f);
  end
  s_write_next(REG_DOMAIN, 32'h0000_0025);
  s_flush(1, 0, 2);
  for (int i = 0; i < 2; i++) begin
    s_fetch(0, blk_e, 2'b01, 8'h04, 2'b00, f);
    ftq.push_back(f);
  end
  idle(3);
  foreach (ftq[i]) begin
    s_lane(0, 0, ftq[i], 1'b0, pc_e, 1'b0, 1'b1, 1'b0);
    step();
  end
  quiet_check();

  // Random traffic with DOMAIN writes while blocks are in flight
  for (int t = 0; t < 2; t++) begin
    make_front_end(t, random_program(rnd_range(3, 6), 3, 30, 0, 0));
    random_knobs(t);
  end
  fresh_start();
  for (int i = 0; i < 16; i++) begin
    traffic(rnd_range(300, 900), 0);
    apb_q.push_back('{write: 1'b1, addr: REG_DOMAIN, data: {24'd0, 4'(rnd(4)), 4'(rnd(4))}, strb: 'hF, quiet: 1'b0,
                      prot: 0});
    if (i % 4 == 3) quiet_check();
  end
  finish_test();
endtask

// --------------------------------------------------------------------------
// Token buckets
// --------------------------------------------------------------------------

// Fresh blocks committed as main mispredicts of backward branches, or as
// forward branches that only refill. Returns the model's and the design's
// count of attempts that found a token.
task attempt_batch(int t, int blocks, bit backward, bit two_lanes, output int expected, output int granted);
  longint unsigned blk [$];
  int              ftq [$];
  int              attempts_before = seen_attempt[t];
  int              i = 0;
  expected = 0;
  for (int n = 0; n < blocks; n++) begin
    int f;
    blk.push_back(fresh_blk());
    s_fetch(t, blk[n], 2'b01, 8'h04, 2'b00, f);
    ftq.push_back(f);
  end
  idle(3);
  while (i < blocks) begin
    s_lane(0, t, ftq[i], 1'b0, make_pc(blk[i], 4), 1'b1, backward, 1'b0);
    i++;
    if (two_lanes && i < blocks) begin
      s_lane(1, t, ftq[i], 1'b0, make_pc(blk[i], 4), 1'b1, backward, 1'b0);
      i++;
    end
    step();
    expected += acc_obs[0].attempt + acc_obs[1].attempt;
  end
  idle(3);
  granted = seen_attempt[t] - attempts_before;
endtask

task token_phase(string what, int t, int blocks, bit backward, bit two_lanes);
  int expected;
  int granted;
  int tokens_before = kx_model_tokens(t);
  attempt_batch(t, blocks, backward, two_lanes, expected, granted);
  figure($sformatf("tokens %s thread=%0d commits=%0d tokens_before=%0d granted_model=%0d granted_design=%0d tokens_after=%0d",
                   what, t, blocks, tokens_before, expected, granted, kx_model_tokens(t)));
  if (granted != expected)
    err($sformatf("tokens %s thread %0d: model granted %0d attempts, design %0d", what, t, expected, granted));
endtask

task test_tokens();
  longint unsigned blk [4];
  int              ftq [4];
  int              attempts_before;

  fresh_start();

  // Exhaustion and refill at the reset depth 4 and refill 8
  token_phase("exhaust", 0, 12, 1'b1, 1'b0);
  token_phase("sibling", 1, 4, 1'b1, 1'b1);
  token_phase("refill_forward", 0, 16, 1'b0, 1'b0);
  token_phase("after_refill", 0, 6, 1'b1, 1'b1);
  quiet_check();

  // New depth and refill
  apb_write(REG_TOKEN, 32'h0000_0302);
  token_phase("depth2_refill3", 0, 10, 1'b1, 1'b1);
  token_phase("depth2_refill3", 1, 10, 1'b1, 1'b0);

  // Write in the same cycle as two attempts of one thread
  attempts_before = seen_attempt[0];
  for (int n = 0; n < 4; n++) begin
    blk[n] = fresh_blk();
    s_fetch(0, blk[n], 2'b01, 8'h04, 2'b00, ftq[n]);
  end
  idle(3);
  s_write_next(REG_TOKEN, 32'h0000_0103);
  s_lane(0, 0, ftq[0], 1'b0, make_pc(blk[0], 4), 1'b1, 1'b1, 1'b0);
  s_lane(1, 0, ftq[1], 1'b0, make_pc(blk[1], 4), 1'b1, 1'b1, 1'b0);
  step();
  s_lane(0, 0, ftq[2], 1'b0, make_pc(blk[2], 4), 1'b1, 1'b1, 1'b0);
  s_lane(1, 0, ftq[3], 1'b0, make_pc(blk[3], 4), 1'b1, 1'b1, 1'b0);
  step();
  idle(3);
  figure($sformatf("tokens write_with_commits granted_design=%0d tokens_after=%0d", seen_attempt[0] - attempts_before,
                   kx_model_tokens(0)));
  token_phase("depth3_refill1", 0, 8, 1'b1, 1'b1);

  // Refill 0 acts as 1, depth 0 grants nothing
  apb_write(REG_TOKEN, 32'h0000_0001);
  token_phase("depth1_refill0", 0, 8, 1'b1, 1'b1);
  apb_write(REG_TOKEN, 32'h0000_0A00);
  token_phase("depth0", 0, 6, 1'b1, 1'b1);
  token_phase("depth0", 1, 6, 1'b1, 1'b0);

  // Strobes: none changes nothing, any one refills both buckets
  apb_write(REG_TOKEN, 32'h0000_0105, 'h0);
  token_phase("strobe_none", 0, 4, 1'b1, 1'b0);
  apb_write(REG_TOKEN, 32'h0000_FF03, 'h1);
  token_phase("strobe_byte0", 0, 6, 1'b1, 1'b1);
  apb_write(REG_TOKEN, 32'h0000_0400, 'h2);
  token_phase("strobe_byte1", 1, 6, 1'b1, 1'b1);
  quiet_check();

  // Deepest bucket, slowest refill
  apb_write(REG_TOKEN, 32'h0000_FF0F);
  token_phase("depth15_refill255", 0, 20, 1'b1, 1'b1);
  token_phase("depth15_refill255", 1, 18, 1'b1, 1'b0);
  quiet_check();
endtask

// --------------------------------------------------------------------------
// Registers
// --------------------------------------------------------------------------

// Thread 0 runs one short loop at full rate, so that nearly every write
// completes in a cycle with a prediction and a commit, most of them overriding
task regs_meetings();
  kx_program   p = new(fresh_blk());
  int          l = p.add_loop(rnd_range(3, 7));
  int          k = p.add_block();
  int unsigned ctrl;
  p.add_branch(k, rnd(16), BR_LOOP, k, l, 0);
  make_front_end(0, p);
  fe_on[1] = 1'b0;
  fe[0].fetch_permille     = 1000;
  fe[0].commit_permille    = 1000;
  fe[0].commit_delay_min   = 1;
  fe[0].commit_delay_max   = 3;
  fe[0].plain_rdr_permille = 0;
  fresh_start();
  traffic(1500, 0);
  for (int i = 0; i < 48; i++) begin
    traffic(rnd_range(10, 40), 0);
    case (i % 4)
      0: ctrl = 32'h3F & ~(32'h1 << (1 + rnd(2)));
      1: ctrl = 32'h3F & ~(rnd(2) ? 32'h8 : 32'h1);
      default: ctrl = 32'h3F;
    endcase
    if (i % 2 == 0) s_write_next(REG_CTRL, ctrl, 'h1);
    else s_write_next(REG_OVR_CNT0 + 8 * rnd(2), rnd32(), 1 + rnd(15));
    step();
    if (i % 8 == 7) quiet_check();
  end
  apb_write(REG_CTRL, 32'h3F);
  quiet_check();
endtask

task test_regs();
  int unsigned data;
  int          rw_regs [5] = '{REG_CTRL, REG_QUOTA, REG_TOKEN, REG_DOMAIN, REG_DBG_INDEX};
  int          ro_regs [7] = '{REG_ID, REG_STATUS, REG_USEFUL, REG_OCCUPANCY, REG_DBG_ENTRY, REG_DBG_TRIP, REG_DBG_COUNT};
  int          unmapped [6] = '{'h040, 'h044, 'h0FC, 'h400, 'h7FC, 'hFFC};
  int unsigned reset_values [16];

  fresh_start();

  // Snapshot registers before the first read of DBG_ENTRY
  apb_read(REG_DBG_TRIP, 1'b1, data);
  apb_read(REG_DBG_COUNT, 1'b1, data);

  // Reset values and ID
  for (int a = 0; a <= REG_LAST; a += 4) begin
    apb_read(a, 1'b1, data);
    reset_values[a / 4] = data;
  end
  if (reset_values[0] !== ID_VALUE) err($sformatf("ID: expected 0x%08x, seen 0x%08x", ID_VALUE, reset_values[0]));
  figure($sformatf("regs reset ID=0x%08x CTRL=0x%08x QUOTA=0x%08x TOKEN=0x%08x DOMAIN=0x%08x", reset_values[0],
                   reset_values[1], reset_values[2], reset_values[3], reset_values[4]));
  figure($sformatf("regs reset DBG_INDEX=0x%08x DBG_ENTRY=0x%08x DBG_TRIP=0x%08x DBG_COUNT=0x%08x", reset_values[12],
                   reset_values[13], reset_values[14], reset_values[15]));

  // RO registers ignore writes without error, also the debug snapshot
  apb_write(REG_DBG_INDEX, rnd(ENTRIES));
  foreach (ro_regs[i]) begin
    apb_write(ro_regs[i], rnd32(), 'hF);
    apb_write(ro_regs[i] | 2, rnd32(), rnd(16));
    apb_read(REG_DBG_TRIP, 1'b1, data);
    apb_read(REG_DBG_COUNT, 1'b1, data);
  end
  quiet_check();

  // RW registers with every strobe pattern
  foreach (rw_regs[i]) begin
    for (int strb = 0; strb < 16; strb++) begin
      apb_write(rw_regs[i], rnd32(), strb);
      apb_read(rw_regs[i], 1'b0, data);
      apb_read(rw_regs[i] | 1, 1'b0, data);
    end
    apb_write(rw_regs[i], reset_values[rw_regs[i] / 4], 'hF);
  end

  // Unmapped addresses
  foreach (unmapped[i]) begin
    apb_write(unmapped[i], rnd32(), 'hF);
    apb_read(unmapped[i], 1'b0, data);
    apb_read(unmapped[i] | 3, 1'b0, data);
  end
  quiet_check();

  // Counters against the model under traffic, with CTRL writes and clears
  for (int t = 0; t < 2; t++) begin
    make_front_end(t, random_program(rnd_range(3, 6), 3, 24, 0, 0));
    random_knobs(t);
    fe[t].fetch_permille     = 900;
    fe[t].plain_rdr_permille = 0;
  end
  fresh_start();
  traffic(4000, 0);
  paused = 1'b1;
  quiet_check();
  for (int a = REG_OVR_CNT0; a <= REG_OVR_OK1; a += 4) begin
    apb_read(a, 1'b1, data);
    figure($sformatf("regs counter 0x%03x model=%0d design=%0d after warm-up", a, kx_model_reg_read(a), data));
  end
  if (kx_model_reg_read(REG_OVR_CNT0) == 0 && kx_model_reg_read(REG_OVR_CNT1) == 0)
    err("regs: no override counted in warm-up, so the counter clears are not exercised");
  paused = 1'b0;

  // Writes without a strobe leave the counters, one strobe clears them
  for (int a = REG_OVR_CNT0; a <= REG_OVR_OK1; a += 4) apb_write(a, rnd32(), 'h0);
  quiet_check();
  for (int strb = 1; strb < 16; strb++) begin
    traffic(250, 0);
    apb_write(REG_OVR_CNT0 + 4 * (strb % 4), rnd32(), strb);
    quiet_check();
  end

  ctl_random     = 1'b1;
  write_permille = 25;
  read_permille  = 25;
  domain_writes  = 1'b1;
  traffic(12000, 2000);
  finish_test();

  // Writes completing with predictions and commits of an overriding loop
  ctl_random = 1'b0;
  regs_meetings();
  check_no_orphans();
  figure($sformatf("regs meetings ctrl_with_request=%0d ctrl_with_commit=%0d clear_with_commit=%0d clear_after_override=%0d",
                   cnt_ctrl_with_req, cnt_ctrl_with_cmt, cnt_clear_with_cmt, cnt_clear_after_ovr));
  if (cnt_ctrl_with_req == 0 || cnt_ctrl_with_cmt == 0 || cnt_clear_with_cmt == 0 || cnt_clear_after_ovr == 0)
    err("corner not reached: a CTRL write or a counter clear never met a prediction, a commit or an override");
endtask

// --------------------------------------------------------------------------
// Fair sharing
// --------------------------------------------------------------------------

int sib_loop;
int sib_visit;
int sib_loops;
int sib_allocs;

task fair_step(bit sibling);
  if (sibling && fe[1].state.visit[sib_loop] > sib_visit) begin
    sib_visit = fe[1].state.visit[sib_loop];
    prog[1].base = fresh_blk();
    sib_loops++;
  end
  step();
  for (int l = 0; l < 2; l++) if (acc_obs[l].valid && acc_obs[l].thread == 1'b1 && acc_obs[l].alloc != 0) sib_allocs++;
endtask

// Victim on thread 0 alone (quota 4), or with a sibling on thread 1 that
// moves its loop to a fresh address on every visit of 20 branches. A visit
// repeated after a redirect keeps its address, so that each new loop is
// counted once.
task fair_run(kx_program victim, bit sibling, int warm, int window, output real coverage, output int commits,
              output int overrides, output int sibling_commits);
  longint      start;
  int unsigned data;
  int          victim_before;
  int          sibling_before;

  make_front_end(0, victim);
  fe[0].fetch_permille  = 800;
  fe[0].commit_permille = 700;
  if (sibling) begin
    kx_program p = new(fresh_blk());
    int k;
    sib_loop = p.add_loop(19);
    k = p.add_block();
    p.add_branch(k, rnd(16), BR_LOOP, k, sib_loop, 0);
    make_front_end(1, p);
    fe[1].fetch_permille  = 800;
    fe[1].commit_permille = 700;
    sib_visit = 0;
  end else begin
    fe_on[1] = 1'b0;
  end
  fresh_start();
  apb_write(REG_CTRL, sibling ? 32'h0000_003F : 32'h0000_001F);

  start = now;
  while (now - start < longint'(warm)) fair_step(sibling);
  quiet_check();
  apb_write(REG_OVR_CNT0, 0);
  victim_before  = fe[0].commits_done;
  sibling_before = sibling ? fe[1].commits_done : 0;
  sib_loops  = 0;
  sib_allocs = 0;

  start = now;
  while (now - start < longint'(window)) fair_step(sibling);
  paused = 1'b1;
  quiet_check();
  apb_read(REG_OVR_CNT0, 1'b1, data);
  paused = 1'b0;
  commits         = fe[0].commits_done - victim_before;
  sibling_commits = sibling ? fe[1].commits_done - sibling_before : 0;
  overrides       = int'(data);
  coverage        = commits > 0 ? real'(overrides) / real'(commits) : 0.0;
endtask

task test_fairness();
  kx_program victim = random_program(rnd_range(4, 6), 3, 30, 0, 0);
  real       solo;
  real       shared;
  real       ratio;
  int        commits;
  int        overrides;
  int        sibling_commits;

  fair_run(victim, 1'b0, 8000, 20000, solo, commits, overrides, sibling_commits);
  figure($sformatf("fairness solo victim_commits=%0d victim_overrides=%0d coverage=%.4f", commits, overrides, solo));
  fair_run(victim, 1'b1, 8000, 20000, shared, commits, overrides, sibling_commits);
  figure($sformatf("fairness shared victim_commits=%0d victim_overrides=%0d coverage=%.4f", commits, overrides, shared));
  figure($sformatf("fairness sibling commits=%0d new_loops=%0d allocations=%0d branches_per_new_loop=%.1f branches_per_allocation=%.1f",
                   sibling_commits, sib_loops, sib_allocs,
                   sib_loops > 0 ? real'(sibling_commits) / real'(sib_loops) : 0.0,
                   sib_allocs > 0 ? real'(sibling_commits) / real'(sib_allocs) : 0.0));
  ratio = solo > 0.0 ? shared / solo : 0.0;
  figure($sformatf("fairness coverage_ratio=%.4f target=0.90..1.10", ratio));
  if (solo == 0.0) err("fairness: the victim made no override alone, so the ratio means nothing");
  else if (ratio < 0.90 || ratio > 1.10)
    err($sformatf("fairness: victim coverage %.4f with the sibling is not within 10%% of %.4f alone (ratio %.4f)",
                  shared, solo, ratio));
  if (sib_loops == 0) err("fairness: the sibling never moved to a new loop");
endtask

// --------------------------------------------------------------------------
// Quota lowered below a holding
// --------------------------------------------------------------------------

// Sets in which a thread holds more valid ways than its effective quota
function int quota_violations(string when);
  int unsigned ctrl  = kx_model_reg_read(REG_CTRL);
  int unsigned quota = kx_model_reg_read(REG_QUOTA);
  int          q [2];
  int          over = 0;
  if (obs_missing("quota_violations")) return 0;
  for (int t = 0; t < 2; t++) begin
    q[t] = ctrl[5 - t] ? ((quota >> (4 * t)) & 7) : 4;
    if (q[t] > 4) q[t] = 4;
  end
  for (int set = 0; set < SETS; set++) begin
    int n [2] = '{0, 0};
    for (int w = 0; w < 4; w++) if (bus.obs_valid[4 * set + w] === 1'b1) n[bus.obs_thread[4 * set + w]]++;
    for (int t = 0; t < 2; t++) if (n[t] > q[t]) begin
      over++;
      if (over <= 2) err($sformatf("quota %s: set %0d holds %0d ways of thread %0d, effective quota %0d", when, set,
                                   n[t], t, q[t]));
    end
  end
  figure($sformatf("%s %s sets_over_quota=%0d quota0=%0d quota1=%0d", test_name, when, over, q[0], q[1]));
  return over;
endfunction

task test_quota_drop();
  kx_obs_t         o;
  longint unsigned way_blk [4];
  int              sets [8];
  fresh_start();
  apb_write(REG_CTRL, 32'h0000_001F);
  apb_write(REG_TOKEN, 32'h0000_010F);
  for (int i = 0; i < 8; i++) begin
    sets[i] = rnd(SETS);
    for (int j = 0; j < i; j++) if (sets[j] == sets[i]) begin
      sets[i] = rnd(SETS);
      j = -1;
    end
    distinct_ways(sets[i], 4, way_blk);
    for (int w = 0; w < 4; w++) begin
      s_alloc(0, make_pc(way_blk[w], 4), o);
      expect_alloc(o, $sformatf("quota_drop set %0d way %0d", sets[i], w));
    end
  end
  quiet_check();
  void'(quota_violations("thread1_idle"));

  // Thread 1 set active, so the quota of thread 0 drops to 2
  apb_write(REG_CTRL, 32'h0000_003F);
  idle(8);
  quiet_check();
  void'(quota_violations("thread1_active"));

  // Thread 1 allocates into every one of those sets, twice
  for (int round = 0; round < 2; round++) begin
    foreach (sets[i]) begin
      longint unsigned blk = blk_in_set(sets[i]);
      for (int n = 0; n < 4; n++) begin
        s_alloc(1, make_pc(blk, 4), o);
        if (o.alloc != 0) break;
      end
    end
    quiet_check();
    void'(quota_violations($sformatf("thread1_allocations_round%0d", round)));
  end
endtask

// --------------------------------------------------------------------------
// Mode changes under traffic
// --------------------------------------------------------------------------

int mc_writes;
int mc_idle_flushed;
int mc_quota_flushed;
int mc_alloc_meet;
int mc_hit_meet;
int mc_cmt_meet;

function bit model_valid(int e, output int t);
  int v, d, tg, tr, cf, ag, g, sp, cm;
  kx_model_get_entry(e, v, t, d, tg, tr, cf, ag, g, sp, cm);
  return v != 0;
endfunction

function int model_held(int t, int set);
  int n = 0;
  for (int w = 0; w < 4; w++) begin
    int owner;
    if (model_valid(4 * set + w, owner) && owner == t) n++;
  end
  return n;
endfunction

function int design_held(int t, int set);
  int n = 0;
  if (obs_missing("design_held")) return 0;
  for (int w = 0; w < 4; w++) if (bus.obs_valid[4 * set + w] === 1'b1 && bus.obs_thread[4 * set + w] === 1'(t)) n++;
  return n;
endfunction

// Four sets whose upper index bits differ, so every other block of a program
// can place a loop branch in one of them through its halfword offset
function void crowded_pool(output int pool [4]);
  int low = rnd(2);
  for (int i = 0; i < 4; i++) pool[i] = ((2 * i + low) << 3) | rnd(8);
endfunction

function kx_program crowded_program(int pool [4], int loops, int trip_hi);
  kx_program p = new(fresh_blk());
  while (p.nloops < loops && p.nblocks < MAX_BLOCKS) begin
    int k = p.add_block();
    int first = rnd(16);
    for (int i = 0; i < 16; i++) begin
      int off = (first + i) % 16;
      int set = set_of(make_pc(p.base + longint'(k), off));
      if (set == pool[0] || set == pool[1] || set == pool[2] || set == pool[3]) begin
        p.add_branch(k, off, BR_LOOP, k, p.add_loop(rnd_range(3, trip_hi)), 0);
        break;
      end
    end
  end
  return p;
endfunction

// Setup phase of a CTRL or QUOTA write, which completes in the next step
task mode_write_begin(int addr, int unsigned data);
  while (apb_phase != 0 || apb_q.size() != 0) step();
  apb_q.push_back('{write: 1'b1, addr: addr, data: data, strb: 'hF, quiet: 1'b0, prot: 0});
  step();
endtask

// Access phase, counting what the model takes away in the write cycle.
// Flushes and overflows are off in these tests, so a valid entry that turns
// invalid in that cycle was flushed by the write.
task mode_write_end(output int removed);
  bit          before_valid [ENTRIES];
  int          before_thread [ENTRIES];
  int          lost_sets [$];
  int unsigned old_ctrl = kx_model_reg_read(REG_CTRL);

  for (int e = 0; e < ENTRIES; e++) before_valid[e] = model_valid(e, before_thread[e]);
  step();
  if (apb_phase != 0) err("mode write did not complete in its access phase");

  removed = 0;
  for (int e = 0; e < ENTRIES; e++) begin
    int t;
    if (before_valid[e] && !model_valid(e, t)) begin
      removed++;
      lost_sets.push_back(e / 4 + SETS * before_thread[e]);
    end
  end
  mc_writes++;
  if ((old_ctrl & ~kx_model_reg_read(REG_CTRL) & 32'h30) != 0) mc_idle_flushed += removed;
  else mc_quota_flushed += removed;
  if (removed == 0) return;

  // Meetings in the write cycle
  for (int l = 0; l < 2; l++) begin
    kx_obs_t o = acc_obs[l];
    if (!o.valid) continue;
    foreach (lost_sets[i]) begin
      if (o.alloc != 0 && lost_sets[i] == o.alloc_entry / 4 + SETS * o.thread) mc_alloc_meet++;
      if (o.retire != 0 && o.live != 0 && lost_sets[i] == o.entry / 4 + SETS * o.thread) mc_cmt_meet++;
    end
  end
  if (acc_req) begin
    kx_rsp_t r = rsp_pipe[2'(now + 1)];
    for (int s = 0; s < 2; s++) begin
      int set;
      if (!r.hit[s]) continue;
      set = set_of(make_pc(last_cycle.req_blk, int'(last_cycle.req_slot_off[4*s +: 4])));
      foreach (lost_sets[i]) if (lost_sets[i] == set + SETS * r.thread) mc_hit_meet++;
    end
  end
endtask

task mode_write(int addr, int unsigned data, output int removed);
  mode_write_begin(addr, data);
  mode_write_end(removed);
endtask

function void mode_figures();
  figure($sformatf("mode writes=%0d quota_flushed=%0d idle_flushed=%0d write_cycle_allocations_in_flushed_sets=%0d",
                   mc_writes, mc_quota_flushed, mc_idle_flushed, mc_alloc_meet));
  figure($sformatf("mode write_cycle_hits_in_flushed_sets=%0d write_cycle_live_commits_in_flushed_sets=%0d",
                   mc_hit_meet, mc_cmt_meet));
endfunction

function int unsigned quota_word(int q0, int q1);
  return {21'd0, 3'd4, 1'b0, 3'(q1), 1'b0, 3'(q0)};
endfunction

task crowded_traffic(int loops, int trip_hi);
  int pool [4];
  crowded_pool(pool);
  for (int t = 0; t < 2; t++) begin
    make_front_end(t, crowded_program(pool, loops, trip_hi));
    random_knobs(t);
  end
  figure($sformatf("%s sets %0d %0d %0d %0d loops=%0d/%0d", test_name, pool[0], pool[1], pool[2], pool[3],
                   prog[0].nloops, prog[1].nloops));
  ctl_random     = 1'b1;
  flush_permille = 0;
  write_permille = 0;
  read_permille  = 4;
endtask

// QUOTA lowered and raised again by writes in the middle of traffic
task test_quota_lower();
  int q [2] = '{2, 2};
  int removed;
  int lowered = 0;

  crowded_traffic(8, 12);
  fresh_start();
  apb_write(REG_TOKEN, 32'h0000_020F);
  traffic(3000, 0);
  for (int i = 0; i < 12; i++) begin
    int next [2];
    bit lower = (i % 2 == 0);
    for (int t = 0; t < 2; t++) begin
      next[t] = lower ? rnd_range(0, q[t]) : rnd_range(q[t], 4);
      if (!lower && next[t] == 4 && rnd(3) == 0) next[t] = rnd_range(5, 7);
    end
    if (lower && next[0] == q[0] && next[1] == q[1]) next[rnd(2)] = 0;
    mode_write(REG_QUOTA, quota_word(next[0], next[1]), removed);
    figure($sformatf("quota_lower write %0d quota %0d/%0d to %0d/%0d removed=%0d", i, q[0], q[1], next[0], next[1],
                     removed));
    if (lower) lowered += removed;
    for (int t = 0; t < 2; t++) q[t] = next[t] > 4 ? 4 : next[t];
    traffic(rnd_range(300, 1500), 0);
    if (i % 3 == 2) begin
      quiet_check();
      void'(quota_violations($sformatf("after_write%0d", i)));
    end
  end
  finish_test();
  void'(quota_violations("end"));
  mode_figures();
  if (lowered == 0) err("corner not reached: no QUOTA write flushed a thread");
endtask

// Thread 1 goes idle while it holds ways, and thread 0 then fills the sets
task test_idle_reach4();
  kx_obs_t         o;
  longint unsigned way_blk [4];
  int              sets [6];
  int              hit_ftq [$];
  longint unsigned hit_pc [$];
  int              removed;

  fresh_start();
  apb_write(REG_TOKEN, 32'h0000_010F);
  foreach (sets[i]) begin
    sets[i] = rnd(SETS);
    for (int j = 0; j < i; j++) if (sets[j] == sets[i]) begin
      sets[i] = rnd(SETS);
      j = -1;
    end
  end

  // Two ways of each thread in every set
  foreach (sets[i]) begin
    distinct_ways(sets[i], 4, way_blk);
    for (int w = 0; w < 4; w++) begin
      s_alloc(w / 2, make_pc(way_blk[w], 4), o);
      expect_alloc(o, $sformatf("idle_reach4 set %0d way %0d", sets[i], w));
    end
    hit_pc.push_back(make_pc(way_blk[2], 4));
  end

  // Records of thread 1 in flight across the write
  foreach (hit_pc[i]) begin
    int f;
    s_fetch(1, hit_pc[i] >> 4, 2'b01, 8'h04, 2'b00, f);
    hit_ftq.push_back(f);
  end
  quiet_check();
  foreach (sets[i])
    if (model_held(0, sets[i]) != 2 || model_held(1, sets[i]) != 2)
      err($sformatf("idle_reach4 setup: model holds %0d/%0d ways of set %0d, not 2/2", model_held(0, sets[i]),
                    model_held(1, sets[i]), sets[i]));

  // Thread 1 idle
  mode_write(REG_CTRL, 32'h0000_001F, removed);
  figure($sformatf("idle_reach4 thread1_idle removed=%0d", removed));
  if (removed != 2 * $size(sets)) err($sformatf("idle_reach4: model removed %0d entries on the idle write, not %0d",
                                                 removed, 2 * $size(sets)));
  idle(3);
  foreach (hit_ftq[i]) begin
    s_lane(0, 1, hit_ftq[i], 1'b0, hit_pc[i], 1'b0, 1'b1, 1'b0);
    step();
    if (acc_obs[0].retire == 0 || acc_obs[0].live != 0)
      err($sformatf("idle_reach4: model retired thread 1 ftq 0x%02x with retire %0d live %0d, not a dead record",
                    hit_ftq[i], acc_obs[0].retire, acc_obs[0].live));
  end
  quiet_check();
  for (int e = 0; e < ENTRIES && !obs_missing("idle_reach4"); e++) begin
    int t;
    if (model_valid(e, t) && t == 1) err($sformatf("idle_reach4: model keeps entry %0d of idle thread 1", e));
    if (bus.obs_valid[e] === 1'b1 && bus.obs_thread[e] === 1'b1)
      err($sformatf("idle_reach4: design keeps entry %0d of idle thread 1", e));
  end

  // Thread 0 allocates until it holds every way
  foreach (sets[i]) begin
    for (int n = 0; n < 8 && model_held(0, sets[i]) < 4; n++) begin
      longint unsigned blk = blk_in_set(sets[i]);
      s_alloc(0, make_pc(blk, 4), o);
    end
  end
  quiet_check();
  foreach (sets[i]) begin
    figure($sformatf("idle_reach4 set %0d thread0 model=%0d design=%0d", sets[i], model_held(0, sets[i]),
                     design_held(0, sets[i])));
    if (model_held(0, sets[i]) != 4) err($sformatf("idle_reach4: model holds %0d ways of thread 0 in set %0d, not 4",
                                                   model_held(0, sets[i]), sets[i]));
    if (design_held(0, sets[i]) != 4) err($sformatf("idle_reach4: design holds %0d ways of thread 0 in set %0d, expected 4",
                                                    design_held(0, sets[i]), sets[i]));
  end
  void'(quota_violations("thread0_full"));

  // Thread 1 back, so the quota of thread 0 drops to 2 and thread 0 is flushed
  mode_write(REG_CTRL, 32'h0000_003F, removed);
  figure($sformatf("idle_reach4 thread1_active removed=%0d", removed));
  if (removed != 4 * $size(sets)) err($sformatf("idle_reach4: model flushed %0d entries on the active write, not %0d",
                                                 removed, 4 * $size(sets)));
  quiet_check();
  void'(quota_violations("thread1_active"));
endtask

// Directed placements of a write completing with commits and predictions
// that meet the flushed ways. Scenario 0 lowers thread 0 from 4 to 2 ways by
// setting thread 1 active, scenario 1 lowers QUOTA.Q1 to 1, scenario 2 sets
// thread 1 idle and scenario 3 drops QUOTA.Q0 to 0.
task same_cycle_case(int scenario, int held, int hit_way, int cmt_way);
  kx_obs_t         o;
  longint unsigned way_blk [4];
  longint unsigned new_blk;
  int              set = rnd(SETS);
  int              owner [4];
  int              ftq_hit;
  int              ftq_new;
  int              ftq_req;
  int              removed;
  int              t_new;
  int unsigned     addr;
  int unsigned     data;

  fresh_start();
  apb_write(REG_TOKEN, 32'h0000_010F);
  case (scenario)
    0: begin
      apb_write(REG_CTRL, 32'h0000_001F);
      owner = '{0, 0, 0, 0};
      t_new = 0;
      addr  = REG_CTRL;
      data  = 32'h0000_003F;
    end
    1: begin
      owner = '{1, 0, 0, 1};
      t_new = 1;
      addr  = REG_QUOTA;
      data  = quota_word(2, 1);
    end
    2: begin
      owner = '{1, 0, 1, 0};
      t_new = 1;
      addr  = REG_CTRL;
      data  = 32'h0000_001F;
    end
    default: begin
      owner = '{0, 1, 0, 1};
      t_new = 0;
      addr  = REG_QUOTA;
      data  = quota_word(0, 2);
    end
  endcase

  // Ways in order, the newcomer with a fifth tag
  distinct_ways(set, 4, way_blk);
  new_blk = blk_in_set(set);
  for (int w = 0; w < 4; w++) if (tag_of(make_pc(new_blk, 4)) == tag_of(make_pc(way_blk[w], 4))) begin
    new_blk = blk_in_set(set);
    w = -1;
  end
  for (int w = 0; w < held; w++) begin
    s_alloc(owner[w], make_pc(way_blk[w], 4), o);
    expect_alloc(o, $sformatf("mode_same_cycle scenario %0d way %0d", scenario, w));
  end

  // Record on the committed way, and the newcomer's block, both in flight
  s_fetch(owner[cmt_way], way_blk[cmt_way], 2'b01, 8'h04, 2'b00, ftq_hit);
  s_fetch(t_new, new_blk, 2'b01, 8'h04, 2'b00, ftq_new);
  idle(3);

  // Write cycle: prediction on hit_way, commit on cmt_way, newcomer allocation
  mode_write_begin(addr, data);
  ftq_req           = ftq_of_pos(s_pos[owner[hit_way]]);
  cy.req_valid      = 1'b1;
  cy.req_thread     = 1'(owner[hit_way]);
  cy.req_ftq        = ftq_req;
  cy.req_blk        = way_blk[hit_way];
  cy.req_slot_valid = 2'b01;
  cy.req_slot_off   = 8'h04;
  cy.req_main_dir   = 2'b00;
  cy.req_main_conf  = 4'(rnd(16));
  s_lane(0, owner[cmt_way], ftq_hit, 1'b0, make_pc(way_blk[cmt_way], 4), 1'b1, 1'b1, 1'b1);
  s_lane(1, t_new, ftq_new, 1'b0, make_pc(new_blk, 4), 1'b1, 1'b1, 1'b0);
  mode_write_end(removed);
  if (!acc_req) err($sformatf("mode_same_cycle scenario %0d: prediction in the write cycle not accepted", scenario));
  s_pos[owner[hit_way]] = (s_pos[owner[hit_way]] + 1) % LOG_DEPTH;
  figure($sformatf("mode_same_cycle scenario %0d held=%0d hit_way=%0d cmt_way=%0d: alloc %0d/%0d removed=%0d rsp_hit=%b",
                   scenario, held, hit_way, cmt_way, acc_obs[1].alloc, acc_obs[1].alloc_entry, removed,
                   rsp_pipe[2'(now + 1)].hit));

  // The write-cycle prediction commits after the flush
  idle(3);
  s_lane(0, owner[hit_way], ftq_req, 1'b0, make_pc(way_blk[hit_way], 4), 1'b1, 1'b1, 1'b1);
  step();
  quiet_check();
  void'(quota_violations($sformatf("scenario%0d", scenario)));
endtask

task test_mode_same_cycle();
  int removed;

  for (int scenario = 0; scenario < 4; scenario++)
    for (int held = 2; held <= 4; held++) begin
      same_cycle_case(scenario, held, 0, held - 1);
      same_cycle_case(scenario, held, held - 1, 0);
    end
  figure($sformatf("mode_same_cycle directed %0d writes", mc_writes));
  if (mc_alloc_meet == 0 || mc_hit_meet == 0 || mc_cmt_meet == 0)
    err("corner not reached in the directed cases: no write cycle with an allocation, a hit and a live commit in a flushed set");

  // Random phase, each lowering write undone by the next one
  mc_alloc_meet = 0;
  mc_hit_meet   = 0;
  mc_cmt_meet   = 0;
  crowded_traffic(12, 8);
  fresh_start();
  apb_write(REG_TOKEN, 32'h0000_010F);
  traffic(2000, 0);
  for (int i = 0; i < 240; i++) begin
    if (i % 2 == 0) begin
      case (rnd(3))
        0:       mode_write(REG_CTRL, 32'h3F & ~(32'h10 << rnd(2)), removed);
        1:       mode_write(REG_QUOTA, quota_word(rnd(2), rnd_range(1, 2)), removed);
        default: mode_write(REG_QUOTA, quota_word(rnd_range(1, 2), rnd(2)), removed);
      endcase
    end else begin
      mode_write(REG_CTRL, 32'h3F, removed);
      mode_write(REG_QUOTA, quota_word(rnd_range(2, 4), rnd_range(2, 4)), removed);
    end
    traffic(rnd_range(10, 120), 0);
    if (i % 40 == 39) begin
      quiet_check();
      void'(quota_violations($sformatf("random_write%0d", i)));
    end
  end
  finish_test();
  mode_figures();
  if (mc_alloc_meet == 0 || mc_hit_meet == 0)
    err("corner not reached in the random phase: no write cycle with an allocation or a hit in a flushed set");
endtask

// --------------------------------------------------------------------------
// Quota drop as a thread flush
// --------------------------------------------------------------------------

// One branch alone in its block: predict, redirect on a wrong final
// direction, commit
task s_branch(int t, longint unsigned pc, bit taken, bit main_dir);
  int      ftq;
  kx_rsp_t r;
  s_fetch(t, pc >> 4, 2'b01, {4'h0, 4'(pc)}, {1'b0, main_dir}, ftq);
  idle(2);
  r = last_rsp[t][pos_of_ftq(ftq)];
  if ((r.override_[0] ? r.loop_dir[0] : main_dir) != taken) s_redirect(t, ftq, 1'b0, 1'b1, taken);
  s_lane(0, t, ftq, 1'b0, pc, taken, 1'b1, main_dir);
  step();
endtask

task s_loop(int t, longint unsigned pc, int trip);
  for (int i = 0; i < trip; i++) s_branch(t, pc, 1'b1, 1'b1);
  s_branch(t, pc, 1'b0, 1'b1);
endtask

function int model_age(int e);
  int v, t, d, tg, tr, cf, ag, g, sp, cm;
  kx_model_get_entry(e, v, t, d, tg, tr, cf, ag, g, sp, cm);
  return ag;
endfunction

// Thread 0 holds three ways of a set: alone with CTRL lowering its quota
// from 4 to 2, or beside thread 1 with QUOTA lowering Q0 from 2 to 1. A live
// commit on way 0 and an allocating commit of a fresh tag are accepted
// rec_lag and new_lag cycles before the write completes, a prediction on
// way 1 in the write cycle, and with rewind a walk of 60 records of thread 0
// runs across the write. A second prediction on way 1 follows in the cycle
// after the write, which the mode-change flush precedes, and with
// flush_after a domain flush of domain 0 is accepted in that cycle too.
task quota_flush_case(bit by_quota, int rec_lag, int new_lag, bit rewind, bit flush_after = 1'b0);
  kx_obs_t         o;
  longint unsigned way_blk [4];
  longint unsigned new_blk;
  longint unsigned fill_blk;
  int              set = rnd(SETS);
  int              rec_ftq;
  int              new_ftq;
  int              req_ftq;
  int              fill_first;
  int              removed;
  bit              req_taken;
  longint unsigned new_pc;

  fresh_start();
  apb_write(REG_TOKEN, 32'h0000_010F);
  if (!by_quota) apb_write(REG_CTRL, 32'h0000_001F);
  distinct_ways(set, 4, way_blk);
  new_blk = by_quota ? blk_off_set(set) : way_blk[3];
  new_pc  = make_pc(new_blk, 4);
  fill_blk = blk_off_set(set);
  while (set_of(make_pc(fill_blk, 4)) == set_of(new_pc)) fill_blk = blk_off_set(set);
  s_alloc(0, make_pc(way_blk[0], 4), o);
  expect_alloc(o, "quota_flush way 0");
  s_alloc(0, make_pc(way_blk[1], 4), o);
  expect_alloc(o, "quota_flush way 1");
  s_alloc(by_quota ? 1 : 0, make_pc(way_blk[2], 4), o);
  expect_alloc(o, "quota_flush way 2");
  if (rewind) begin
    s_alloc(0, make_pc(fill_blk, 4), o);
    expect_alloc(o, "quota_flush fill entry");
  end

  // In flight: a record on way 0, the newcomer, and the walk's records
  s_fetch(0, way_blk[0], 2'b01, 8'h04, 2'b00, rec_ftq);
  s_fetch(0, new_blk, 2'b01, 8'h04, 2'b00, new_ftq);
  if (rewind) s_fill(0, fill_blk, 30, fill_first);
  idle(3);
  if (rewind) begin
    s_redirect(0, new_ftq, 1'b1, 1'b0, 1'b0);
    step();
    step();
  end

  // Write cycle minus one, then the write cycle
  if (rec_lag == 1) s_lane(0, 0, rec_ftq, 1'b0, make_pc(way_blk[0], 4), 1'b1, 1'b1, 1'b0);
  if (new_lag == 1) s_lane(1, 0, new_ftq, 1'b0, new_pc, 1'b1, 1'b1, 1'b0);
  mode_write_begin(by_quota ? REG_QUOTA : REG_CTRL, by_quota ? quota_word(1, 2) : 32'h0000_003F);
  if (rec_lag == 0) s_lane(0, 0, rec_ftq, 1'b0, make_pc(way_blk[0], 4), 1'b1, 1'b1, 1'b0);
  if (new_lag == 0) s_lane(rec_lag == 0 ? 1 : 0, 0, new_ftq, 1'b0, new_pc, 1'b1, 1'b1, 1'b0);
  req_ftq           = ftq_of_pos(s_pos[0]);
  cy.req_valid      = 1'b1;
  cy.req_thread     = 1'b0;
  cy.req_ftq        = req_ftq;
  cy.req_blk        = way_blk[1];
  cy.req_slot_valid = 2'b01;
  cy.req_slot_off   = 8'h04;
  cy.req_main_dir   = 2'b00;
  cy.req_main_conf  = 4'(rnd(16));
  mode_write_end(removed);
  req_taken = acc_req;
  if (acc_req) s_pos[0] = (s_pos[0] + 1) % LOG_DEPTH;
  if (!rewind && !acc_req) err("quota_flush: the prediction of the write cycle was not accepted");

  // Cycle after the write
  cy.req_valid      = 1'b1;
  cy.req_thread     = 1'b0;
  cy.req_ftq        = ftq_of_pos(s_pos[0]);
  cy.req_blk        = way_blk[1];
  cy.req_slot_valid = 2'b01;
  cy.req_slot_off   = 8'h04;
  cy.req_main_dir   = 2'b00;
  cy.req_main_conf  = 4'(rnd(16));
  if (flush_after) s_flush(1, 0, 0);
  step();
  if (acc_req) begin
    s_pos[0] = (s_pos[0] + 1) % LOG_DEPTH;
    if (rsp_pipe[2'(now + 1)].hit != 2'b00) err("quota_flush: model hit a flushed entry in the cycle after the write");
  end
  figure($sformatf("quota_flush by=%s rec_lag=%0d new_lag=%0d rewind=%0d flush_after=%0d removed=%0d prediction=%0d",
                   by_quota ? "QUOTA" : "CTRL", rec_lag, new_lag, rewind, flush_after, removed, req_taken));
  if (removed == 0) err("quota_flush: the model flushed nothing on the write");
  wait_ready();
  quiet_check();

  // The write-cycle prediction commits after the flush, then thread 0
  // allocates again within its new quota
  if (req_taken) begin
    idle(2);
    s_lane(0, 0, req_ftq, 1'b0, make_pc(way_blk[1], 4), 1'b1, 1'b1, 1'b1);
    step();
  end
  s_touch(0, way_blk[0], 1);
  s_alloc(0, make_pc(way_blk[1], 4), o);
  s_alloc(0, make_pc(way_blk[3], 4), o);
  quiet_check();
  void'(quota_violations($sformatf("by_%s_lag%0d%0d_rewind%0d", by_quota ? "quota" : "ctrl", rec_lag, new_lag, rewind)));
endtask

// Thread 0 alone holds one set with ages 1, 2, 2, 3, way 1 at full
// confidence. In the write cycle lane 0 commits the overriding exit of way 1,
// which raises its age, and the CTRL write that sets thread 1 active
// completes. The write flushes thread 0 whatever the ages.
task quota_flush_ages();
  kx_obs_t         o;
  longint unsigned way_blk [4];
  longint unsigned newcomer;
  int              set = rnd(SETS);
  int              exit_ftq;
  int              hit_ftq;
  int              removed;
  int              ages [4];
  kx_rsp_t         r;

  fresh_start();
  apb_write(REG_TOKEN, 32'h0000_010F);
  apb_write(REG_CTRL, 32'h0000_001F);
  distinct_ways(set, 4, way_blk);
  newcomer = blk_in_set(set);
  for (int w = 0; w < 4; w++) if (tag_of(make_pc(newcomer, 4)) == tag_of(make_pc(way_blk[w], 4))) begin
    newcomer = blk_in_set(set);
    w = -1;
  end

  // Ages 3 3 3 3, then 2 2 2 2
  s_alloc(0, make_pc(way_blk[0], 4), o);
  set_domains(5, 0);
  s_alloc(0, make_pc(way_blk[1], 4), o);
  s_alloc(0, make_pc(way_blk[2], 4), o);
  set_domains(6, 0);
  s_alloc(0, make_pc(way_blk[3], 4), o);
  set_domains(0, 0);
  s_alloc(0, make_pc(newcomer, 4), o);

  // Ways 1 and 2 again at age 3, way 1 trained to trip 4 and conf 7
  s_flush(1, 0, 5);
  step();
  s_alloc(0, make_pc(way_blk[1], 4), o);
  s_alloc(0, make_pc(way_blk[2], 4), o);
  for (int i = 0; i < 8; i++) s_loop(0, make_pc(way_blk[1], 4), 4);

  // 1 2 2 1, then way 3 again at age 3
  s_alloc(0, make_pc(newcomer, 4), o);
  s_flush(1, 0, 6);
  step();
  s_alloc(0, make_pc(way_blk[3], 4), o);
  for (int w = 0; w < 4; w++) ages[w] = model_age(4 * set + w);
  if (ages[0] != 1 || ages[1] != 2 || ages[2] != 2 || ages[3] != 3)
    err($sformatf("quota_flush ages setup: model ages %0d %0d %0d %0d, not 1 2 2 3", ages[0], ages[1], ages[2], ages[3]));
  quiet_check();

  // Four taken iterations, then the exit, which overrides a taken main
  for (int i = 0; i < 4; i++) s_branch(0, make_pc(way_blk[1], 4), 1'b1, 1'b1);
  s_fetch(0, way_blk[1], 2'b01, 8'h04, 2'b01, exit_ftq);
  idle(2);
  r = last_rsp[0][pos_of_ftq(exit_ftq)];
  if (r.override_[0] !== 1'b1 || r.loop_dir[0] !== 1'b0)
    err($sformatf("quota_flush ages: model exit prediction override %b loop_dir %b, not 1 and 0", r.override_[0],
                  r.loop_dir[0]));

  // Write cycle: prediction on way 2, the exit commit, the write
  mode_write_begin(REG_CTRL, 32'h0000_003F);
  hit_ftq           = ftq_of_pos(s_pos[0]);
  cy.req_valid      = 1'b1;
  cy.req_thread     = 1'b0;
  cy.req_ftq        = hit_ftq;
  cy.req_blk        = way_blk[2];
  cy.req_slot_valid = 2'b01;
  cy.req_slot_off   = 8'h04;
  cy.req_main_dir   = 2'b00;
  cy.req_main_conf  = 4'(rnd(16));
  s_lane(0, 0, exit_ftq, 1'b0, make_pc(way_blk[1], 4), 1'b0, 1'b1, 1'b1);
  mode_write_end(removed);
  if (acc_req) s_pos[0] = (s_pos[0] + 1) % LOG_DEPTH;
  else err("quota_flush ages: the prediction of the write cycle was not accepted");
  if (acc_obs[0].live == 0) err("quota_flush ages: model did not retire the exit as live");
  figure($sformatf("quota_flush ages set=%0d removed=%0d", set, removed));
  if (removed != 4) err($sformatf("quota_flush ages: model removed %0d ways on the write, not 4", removed));
  quiet_check();
  idle(2);
  s_lane(0, 0, hit_ftq, 1'b0, make_pc(way_blk[2], 4), 1'b0, 1'b1, 1'b0);
  step();
  quiet_check();
  void'(quota_violations("ages"));
endtask

task test_quota_flush();
  int lags [3][2] = '{'{0, 0}, '{1, 1}, '{1, 0}};
  for (int by_quota = 0; by_quota < 2; by_quota++)
    for (int rewind = 0; rewind < 2; rewind++)
      foreach (lags[i]) quota_flush_case(1'(by_quota), lags[i][0], lags[i][1], 1'(rewind));
  quota_flush_case(1'b0, 1, 0, 1'b0, 1'b1);
  quota_flush_case(1'b1, 1, 0, 1'b0, 1'b1);
  quota_flush_ages();
  debug_all();
endtask
