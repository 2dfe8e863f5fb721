// ==========================================================================
// kx_uc_tests_rand.svh : Kalix-UC random traffic and partition tests
// ==========================================================================

  task automatic random_body(int cycles);
    // +cycles=N sets another length for longer runs by hand
    void'($value$plusargs("cycles=%d", cycles));
    for (int n = 0; n < cycles; n++) step();
    random_summary();
  endtask

  task automatic random_summary();
    $display("FIGURE %s responses %0d hits %0d installs %0d/%0d stale %0d replace %0d evict %0d", name,
             sb.responses, sb.hits, kx_uc_model_step_count(STEP_COMMIT), kx_uc_model_step_count(STEP_PLACE),
             kx_uc_model_step_count(STEP_STALE), kx_uc_model_step_count(STEP_REPLACE),
             kx_uc_model_step_count(STEP_EVICT));
    $display("FIGURE %s squashed %0d inv_in_flight %0d replace_held %0d drops t0 %0d %0d %0d %0d %0d %0d %0d %0d",
             name, sb.squashed, sb.inv_in_flight, kx_uc_model_step_count(STEP_REPLACE_HELD),
             sb.drop_causes[0][0], sb.drop_causes[0][1], sb.drop_causes[0][2], sb.drop_causes[0][3],
             sb.drop_causes[0][4], sb.drop_causes[0][5], sb.drop_causes[0][6], sb.drop_causes[0][7]);
    expect_that(sb.hits > 0 && kx_uc_model_step_count(STEP_COMMIT) > 0, "random traffic made no hit or install");
  endtask

  // ------------------------------------------------------------------------
  // random: both threads, fills on misses, kills, redirects, reads
  // ------------------------------------------------------------------------

  task automatic t_random();
    traffic_defaults();
    random_body(20000);
    traffic = 1'b0;
    wait_quiet();
    read_all();
  endtask

  // ------------------------------------------------------------------------
  // random_bp: long response stalls
  // ------------------------------------------------------------------------

  task automatic t_random_bp();
    traffic_defaults();
    ready_permille = 250;
    stall_max      = 24;
    p_req          = 600;
    random_body(15000);
  endtask

  // ------------------------------------------------------------------------
  // random_mode: mode changes and FILL_WAIT writes under traffic
  // ------------------------------------------------------------------------

  task automatic t_random_mode();
    traffic_defaults();
    p_mode = 4;
    p_wait = 4;
    random_body(20000);
  endtask

  // ------------------------------------------------------------------------
  // random_small_set: one pair of sets, so installs meet held ways
  // ------------------------------------------------------------------------

  task automatic t_random_small_set();
    make_pool(1, 6);
    traffic_defaults();
    p_req  = 700;
    p_fill = 80;
    p_inv  = 2;
    random_body(15000);
    expect_that(kx_uc_model_step_count(STEP_EVICT) > 0, "no eviction in one set");
  endtask

  // ------------------------------------------------------------------------
  // partition: thread 0 identical whichever stream thread 1 runs
  // ------------------------------------------------------------------------

  // Thread 0 runs a fixed plan: phases of fills 120 cycles apart, a wait
  // of 400 cycles, then requests. No invalidation, no flush of thread 0 and
  // no redirect of thread 0 are made, so its epoch stays 0 and every run of
  // thread 0 has installed long before its next request of that window.
  // With both threads active its ways, its fill buffer share and its
  // pseudo-LRU nodes are its own, so its responses depend on its own
  // plan only, while the cycles of its acceptances move with thread 1.
  typedef struct {
    longint          at;
    bit              is_fill;
    longint unsigned addr;
    int              entry;
    int              exit_off;
  } kx_uc_action_t;

  task automatic t_partition();
    kx_uc_action_t   plan [$];
    kx_uc_beat_t     plan_beats [$];
    longint unsigned t0_pool [$];
    longint unsigned reference [$];
    longint          t = 20;
    int              phases = 5;
    bit              fixed = test_name == "partition_t1";

    // Thread 0 plan, drawn once
    for (int g = 0; g < 4; g++)
      for (int s = 0; s < 2; s++) t0_pool.push_back(window(64'h500 + g, 10 + s));
    for (int p = 0; p < phases; p++) begin
      for (int f = 0; f < 4; f++) begin
        kx_uc_action_t a;
        a.at      = t;
        a.is_fill = 1'b1;
        a.addr    = t0_pool[rnd(t0_pool.size())];
        a.entry   = 4 * rnd(3);
        plan.push_back(a);
        gen_run(fixed, a.addr, a.entry, 0, rnd_range(1, 18), 6);
        foreach (run_beats[i]) begin
          run_beats[i].not_before = t + 2 * i;
          plan_beats.push_back(run_beats[i]);
        end
        t += 120;
      end
      t += 400;
      for (int r = 0; r < 40; r++) begin
        kx_uc_action_t a;
        int pick = plan.size() - 1 - r - rnd(4);
        a.at       = t;
        a.is_fill  = 1'b0;
        a.addr     = t0_pool[rnd(t0_pool.size())];
        a.entry    = 4 * rnd(3);
        // Mostly the windows of this phase's fills
        if (chance(700)) begin
          a.addr  = plan[pick].addr;
          a.entry = plan[pick].entry;
        end
        a.exit_off = chance(500) ? 31 : rnd_range(a.entry, 31);
        plan.push_back(a);
        t += rnd_range(3, 10);
      end
      t += 300;
    end

    for (int pass = 0; pass < 3; pass++) begin
      longint          start;
      int              next = 0;
      int              beat = 0;
      longint unsigned seen [$];

      reset(3);
      sb.rsp_log.delete();
      rng_seed(seed * 1000 + 17 * pass + 1);
      make_pool(3, 5);
      traffic_defaults();
      recent.delete();
      traffic_thread[fixed]    = 1'b0;
      rdr_thread_mask[fixed]   = 1'b0;
      flush_thread_mask[fixed] = 1'b0;
      p_inv                = 0;
      p_mode               = 0;
      p_wait               = 0;
      p_flush              = pass == 0 ? 0 : 3;
      p_req                = pass == 0 ? 100 : 500;
      stall_max            = 4;
      ready_permille       = pass == 2 ? 600 : 900;
      start                = now;
      while (next < plan.size() || beat < plan_beats.size()) begin
        while (beat < plan_beats.size() && plan_beats[beat].not_before + start <= now) begin
          kx_uc_beat_t b = plan_beats[beat];
          b.not_before = now;
          if (fixed) beat_q1.push_back(b);
          else beat_q0.push_back(b);
          beat++;
        end
        while (next < plan.size() && plan[next].at + start <= now) begin
          if (!plan[next].is_fill) request(fixed, plan[next].addr, plan[next].entry, plan[next].exit_off);
          next++;
        end
        step();
      end
      traffic = 1'b0;
      wait_quiet();
      for (int i = 0; i < sb.rsp_log.size(); i++)
        if (sb.rsp_log[i].thread == fixed)
          seen.push_back(sb.rsp_log[i].digest ^ (64'(sb.rsp_log[i].hit) << 63) ^ (64'(sb.rsp_log[i].end_off) << 56) ^
                         (64'(sb.rsp_log[i].last) << 55));
      for (int k = 0; k < 8; k++)
        expect_that(model_reg(reg_drop(fixed, k)) == 0,
                    $sformatf("pass %0d: thread %0d run dropped with cause %0d", pass, fixed, k));
      $display("FIGURE %s pass %0d fixed_thread %0d responses %0d hits %0d other_responses %0d", name, pass, fixed,
               seen.size(), log_hits(0, fixed), sb.rsp_log.size() - seen.size());
      if (pass == 0) reference = seen;
      else begin
        bit same = seen.size() == reference.size();
        for (int i = 0; same && i < seen.size(); i++) same = seen[i] == reference[i];
        expect_that(same, $sformatf("pass %0d: thread %0d responses differ from pass 0", pass, fixed));
      end
      read_all();
    end
  endtask

  // ------------------------------------------------------------------------
  // random_err: protocol errors and abandoned runs inside random traffic
  // ------------------------------------------------------------------------

  task automatic t_random_err();
    string flags [6] = '{"exit_before_entry", "fill_count", "offset_decrease", "first_offset", "end_offset",
                         "orphan_beat"};
    int cycles = 20000;
    foreach (flags[i]) announce_protocol(flags[i]);
    traffic_defaults();
    p_err      = 80;
    p_truncate = 30;
    void'($value$plusargs("cycles=%d", cycles));
    for (int n = 0; n < cycles; n++) begin
      // Now and then a request with its exit below its entry
      if (chance(3) && req_q.size() < 2) request(1'(rnd(2)), pool[rnd(pool.size())], 20, rnd(20));
      step();
    end
    random_summary();
    // Close any run left open so the block can drain
    traffic = 1'b0;
    wait_beats();
    for (int t = 0; t < 2; t++) begin
      gen_run(1'(t), pool[0], 0, epoch_of(1'(t)), 3, 6);
      schedule(1'(t), now, 0);
    end
    wait_installed();
  endtask

  // ------------------------------------------------------------------------
  // random_storm: every kind of traffic at high rates on few sets
  // ------------------------------------------------------------------------

  task automatic t_random_storm();
    string flags [6] = '{"exit_before_entry", "fill_count", "offset_decrease", "first_offset", "end_offset",
                         "orphan_beat"};
    int cycles = 20000;
    foreach (flags[i]) announce_protocol(flags[i]);
    make_pool(2, 4);
    traffic_defaults();
    p_req          = 800;
    p_fill         = 150;
    p_inv          = 30;
    p_flush        = 8;
    p_rdr          = 40;
    p_read         = 40;
    p_mode         = 6;
    p_wait         = 6;
    p_clear        = 4;
    p_err          = 40;
    p_truncate     = 20;
    ready_permille = 500;
    stall_max      = 10;
    void'($value$plusargs("cycles=%d", cycles));
    for (int n = 0; n < cycles; n++) begin
      if (chance(2) && req_q.size() < 2) request(1'(rnd(2)), pool[rnd(pool.size())], 20, rnd(20));
      step();
    end
    random_summary();
    traffic = 1'b0;
    wait_beats();
    for (int t = 0; t < 2; t++) begin
      gen_run(1'(t), pool[0], 0, epoch_of(1'(t)), 3, 6);
      schedule(1'(t), now, 0);
    end
    wait_installed();
  endtask

  // ------------------------------------------------------------------------
  // mode_back_to_back: CTRL writes in every other cycle under traffic
  // ------------------------------------------------------------------------

  task automatic t_mode_back_to_back();
    traffic_defaults();
    p_mode = 0;
    for (int round = 0; round < 40; round++) begin
      int writes = rnd_range(2, 6);
      idle(rnd_range(20, 200));
      for (int k = 0; k < writes; k++) begin
        kx_uc_apb_t op;
        op.write = 1'b1;
        op.addr  = REG_CTRL;
        mode_cur = (mode_cur + 1 + rnd(3)) & 3;
        op.data  = (mode_cur << 1) | (chance(900) ? 1 : 0) | (chance(100) ? 'h100 : 0);
        apb_q.push_back(op);
      end
      while (apb_q.size() > 0 || apb_phase != 0) step();
      // Enabled again before the next round
      begin
        kx_uc_apb_t op;
        op.write = 1'b1;
        op.addr  = REG_CTRL;
        op.data  = (mode_cur << 1) | 1;
        apb_q.push_back(op);
      end
    end
    random_summary();
  endtask
