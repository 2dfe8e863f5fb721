// ==========================================================================
// kx_uc_tests.svh : Kalix-UC directed tests of the architecture cases
// ==========================================================================

  // ------------------------------------------------------------------------
  // Dispatch
  // ------------------------------------------------------------------------

  task automatic dispatch_run(string t, output bit found);
    found = 1'b1;
    case (t)
      "smoke":              t_smoke();
      "regs":               t_regs();
      "inv_multiline_hit":  t_inv_multiline_hit();
      "inv_during_install": t_inv_during_install();
      "inv_commit_cycle":   t_inv_commit_cycle();
      "replace_held":       t_replace_held();
      "both_threads_set":   t_both_threads_set();
      "mode_change_install": t_mode_change_install();
      "rsp_full_3line":     t_rsp_full_3line();
      "redirect_stages":    t_redirect_stages();
      "run_18_19":          t_run_18_19();
      "drop_causes":        t_drop_causes();
      "fill_wait_bound":    t_fill_wait_bound();
      "enable_off":         t_enable_off();
      "kill_same_cycle":    t_kill_same_cycle();
      "redirect_release":   t_redirect_release();
      "flush_install":      t_flush_install();
      "commit_request":     t_commit_request();
      "epoch_wrap":         t_epoch_wrap();
      "evict_after_hit":    t_evict_after_hit();
      "space_release":      t_space_release();
      "inv_sixteen":        t_inv_sixteen();
      "find1_end_offset":   t_find1_end_offset();
      "find2_stale_ticket": t_find2_stale_ticket();
      "find3_cross_line":   t_find3_cross_line();
      "find4_halves":       t_find4_halves();
      "find5_timing":       t_find5_timing();
      "err_exit":           t_err_exit();
      "err_count":          t_err_count();
      "err_decrease":       t_err_decrease();
      "err_first_offset":   t_err_first_offset();
      "err_end_offset":     t_err_end_offset();
      "err_orphan":         t_err_orphan();
      "reset_traffic":      t_reset_traffic();
      "reset_outputs":      t_reset_outputs();
      "reset_ignore":       t_reset_ignore();
      "random":             t_random();
      "random_bp":          t_random_bp();
      "random_mode":        t_random_mode();
      "random_small_set":   t_random_small_set();
      "partition":          t_partition();
      "partition_t1":       t_partition();
      "random_err":         t_random_err();
      "random_storm":       t_random_storm();
      "mode_back_to_back":  t_mode_back_to_back();
      "plru_three_line":    t_plru_three_line();
      "evict_hot_run":      t_evict_hot_run();
      "epoch_wrap_queued":  t_epoch_wrap_queued();
      "workload":           t_workload();
      "mut_drop_first":     t_mut_drop_first();
      "install_rate":       t_install_rate();
      "toggle_fill_full":   t_toggle_fill_full();
      default:              found = 1'b0;
    endcase
  endtask

  // ------------------------------------------------------------------------
  // Helpers of the directed tests
  // ------------------------------------------------------------------------

  // Drive one request in the next cycle in which s_req_ready is high and
  // return its acceptance cycle.
  task automatic send_now(bit thread, longint unsigned addr, int entry, int exit_off, output longint at);
    while (bus.s_req_ready !== 1'b1) step();
    cy.req_valid    = 1'b1;
    cy.req.thread   = thread;
    cy.req.ftq      = next_ftq(thread);
    cy.req.addr     = addr;
    cy.req.entry    = entry;
    cy.req.exit_off = exit_off;
    at = now;
    step();
    expect_that(sb.accepted, "request with s_req_ready high not accepted");
  endtask

  task automatic wait_ready();
    while (bus.s_req_ready !== 1'b1) step();
  endtask

  // Log index helpers
  function int log_mark();
    return sb.rsp_log.size();
  endfunction

  function int log_hits(int from, bit thread);
    int n = 0;
    for (int i = from; i < sb.rsp_log.size(); i++) if (sb.rsp_log[i].thread == thread && sb.rsp_log[i].hit) n++;
    return n;
  endfunction

  function int log_count(int from, bit thread);
    int n = 0;
    for (int i = from; i < sb.rsp_log.size(); i++) if (sb.rsp_log[i].thread == thread) n++;
    return n;
  endfunction

  // Fill a run and wait until it has installed or dropped
  task automatic fill_wait(bit thread, longint unsigned addr, int entry, int uops, int per_line = 6);
    fill(thread, addr, entry, uops, per_line);
    wait_installed();
  endtask

  // Step until the next place step of the install, up to limit cycles
  task automatic wait_place(int limit, output bit seen);
    seen = 1'b0;
    for (int n = 0; n < limit && !seen; n++) begin
      step();
      seen = sb.step_place;
    end
  endtask

  // ------------------------------------------------------------------------
  // smoke: fill, install, hit and miss
  // ------------------------------------------------------------------------

  task automatic t_smoke();
    longint unsigned w = window(64'h15, 3);
    int mark;
    fill_wait(0, w, 4, 8);
    fill_wait(1, w, 4, 3);
    mark = log_mark();
    request(0, w, 4, 31);
    request(0, w, 4, 10);
    request(1, w, 4, 31);
    request(1, w, 8, 31);
    wait_responses();
    expect_that(log_hits(mark, 0) >= 2 && log_hits(mark, 1) == 1, "smoke hits not seen");
  endtask

  // ------------------------------------------------------------------------
  // regs: map, access rules, CLEAR and FILL_WAIT
  // ------------------------------------------------------------------------

  task automatic t_regs();
    int unsigned v;
    longint unsigned w = window(64'h44, 9);
    read_all();
    reg_read('h018, v);
    expect_that(sb.read_slverr, "unmapped 0x018 without PSLVERR");
    reg_read('h0B0, v);
    reg_read('h03C, v);
    reg_read('hFFC, v);
    reg_read('h005, v);
    reg_write(REG_ID, 'hFFFF_FFFF);
    reg_write(REG_STATUS, 'hFFFF_FFFF);
    reg_write(REG_REQ, 'h1234);
    reg_write('h200, 'h5);
    reg_write(REG_FILL_WAIT, 'hFFFF_FFF3);
    reg_read(REG_FILL_WAIT, v);
    reg_write(REG_FILL_WAIT, 0);
    reg_write(REG_CTRL, 'hFFFF_FEFF);
    reg_read(REG_CTRL, v);
    ctrl(1, 3);
    fill_wait(0, w, 0, 4);
    fill_wait(1, w, 0, 4);
    request(0, w, 0, 31);
    request(1, w, 0, 31);
    wait_responses();
    read_all();
    // HIT counts in the cycle after acceptance: a read whose access phase
    // is that cycle does not see it, the next read does
    begin
      kx_uc_apb_t op;
      longint at;
      op.write = 1'b0;
      op.addr  = REG_HIT;
      op.data  = 0;
      wait_ready();
      apb_q.push_back(op);
      apb_q.push_back(op);
      send_now(0, w, 0, 31, at);
      while (apb_q.size() > 0 || apb_phase != 0) step();
      wait_responses();
    end
    ctrl(1, 3, 1'b1);
    read_all();
    reg_write(REG_FILL_WAIT, 4);
    read_all();
  endtask

  // ------------------------------------------------------------------------
  // inv_multiline_hit: invalidation of a line during a multi-line hit
  // ------------------------------------------------------------------------

  task automatic t_inv_multiline_hit();
    longint unsigned w = window(64'h21, 6);
    longint at;
    for (int d = -1; d <= 7; d++) begin
      int mark;
      fill_wait(0, w, 0, 18);
      hold_ready_low = d >= 3;
      mark = log_mark();
      if (d < 0) begin
        wait_ready();
        cy.inv_valid = 1'b1;
        cy.inv_line  = line_of(w);
        send_now(0, w, 0, 31, at);
      end else begin
        send_now(0, w, 0, 31, at);
        idle(d);
        invalidate(line_of(w));
      end
      send_now(0, w, 0, 31, at);
      idle(4);
      hold_ready_low = 1'b0;
      wait_responses();
      if (d < 0) expect_that(log_hits(mark, 0) == 0, "request in the invalidation cycle hit");
      else expect_that(log_hits(mark, 0) == 3 && log_count(mark, 0) == 4,
                       $sformatf("delay %0d: old run not returned whole, or the later request hit", d));
    end
  endtask

  // ------------------------------------------------------------------------
  // inv_during_install: invalidation while the run is queued or installing
  // ------------------------------------------------------------------------

  task automatic t_inv_during_install();
    longint unsigned w = window(64'h33, 7);
    for (int d = 0; d < 6; d++) begin
      int  stale = kx_uc_model_step_count(STEP_STALE);
      int  mark;
      bit  seen;
      reg_write(REG_FILL_WAIT, 15);
      // Lookups of another set keep the RAM port busy, so the install waits
      fill_wait(0, window(64'h34, 8), 0, 6);
      for (int k = 0; k < 40; k++) request(0, window(64'h34, 8), 0, 31);
      fill(0, w, 0, 14);
      wait_beats();
      if (d > 0) begin
        wait_place(200, seen);
        expect_that(seen, "no place step");
        idle(d - 1);
      end
      invalidate(line_of(w));
      wait_installed();
      wait_responses();
      expect_that(kx_uc_model_step_count(STEP_STALE) == stale + 1,
                  $sformatf("delay %0d: install did not end as stale", d));
      mark = log_mark();
      request(0, w, 0, 31);
      wait_responses();
      expect_that(log_hits(mark, 0) == 0, "invalidated run hit");
    end
    reg_write(REG_FILL_WAIT, 4);
  endtask

  // ------------------------------------------------------------------------
  // inv_commit_cycle: invalidation in the cycle of the install commit
  // ------------------------------------------------------------------------

  task automatic t_inv_commit_cycle();
    longint unsigned w = window(64'h51, 2);
    longint last_beat, end_at, delay;
    bit hit_cycle = 1'b0;

    // Measure the distance from the last beat to the install end on a run
    // of another tag, so the aimed runs need no replace step
    fill(0, window(64'h52, 2), 0, 10);
    last_beat = run_beats[run_beats.size()-1].not_before;
    end_at = -1;
    for (int n = 0; n < 200 && end_at < 0; n++) begin
      step();
      if (sb.step_end) end_at = now - 1;
    end
    delay = end_at - last_beat;
    wait_installed();

    // Same run again, with the invalidation aimed at its end
    for (int attempt = 0; attempt < 4 && !hit_cycle; attempt++) begin
      int mark;
      int shift [4] = '{0, 1, -1, 2};
      fill(0, w, 0, 10);
      last_beat = run_beats[run_beats.size()-1].not_before;
      while (now < last_beat + delay + shift[attempt]) step();
      cy.inv_valid = 1'b1;
      cy.inv_line  = line_of(w);
      step();
      hit_cycle = sb.step_end;
      wait_installed();
      mark = log_mark();
      request(0, w, 0, 31);
      wait_responses();
      expect_that(log_hits(mark, 0) == 0, "run installed in the invalidation cycle hit");
    end
    expect_that(hit_cycle, "invalidation never met the install end");
  endtask

  // ------------------------------------------------------------------------
  // replace_held: a fill replaces a run that a request holds
  // ------------------------------------------------------------------------

  task automatic t_replace_held();
    longint unsigned w = window(64'h61, 11);
    longint at;
    int held = kx_uc_model_step_count(STEP_REPLACE_HELD);
    fill_wait(0, w, 0, 6);

    // Refill's last beat swept around the acceptance of a request of the
    // run. The request hits when it is accepted before the replace step.
    for (int d = -2; d <= 6; d++) begin
      hold_ready_low = d >= 4;
      fill(0, w, 0, 6, 6, d + 2);
      idle(2);
      send_now(0, w, 0, 31, at);
      idle(6);
      hold_ready_low = 1'b0;
      wait_installed();
      wait_responses();
    end
    expect_that(kx_uc_model_step_count(STEP_REPLACE_HELD) > held, "no replace step met a held run");

    // Two-line run held by a queued response while a replace frees it
    fill_wait(1, w, 0, 12);
    hold_ready_low = 1'b1;
    request(1, w, 0, 31);
    idle(6);
    fill(1, w, 0, 12);
    idle(30);
    hold_ready_low = 1'b0;
    wait_installed();
    wait_responses();
    request(1, w, 0, 31);
    wait_responses();
  endtask

  // ------------------------------------------------------------------------
  // both_threads_set: both threads fill runs of one set back to back
  // ------------------------------------------------------------------------

  task automatic t_both_threads_set();
    int set = 5;
    for (int k = 0; k < 6; k++) begin
      longint unsigned wa = window(64'h100 + k, set);
      longint unsigned wb = window(64'h200 + k, set);
      int mark;
      // Last beats in consecutive cycles, then interleaved beats
      gen_run(0, wa, 0, epoch_of(0), 8, 6);
      schedule(0, now + 1, 0);
      gen_run(1, wb, 0, epoch_of(1), 8, 6);
      schedule(1, now + 3, 0);
      wait_installed();
      gen_run(0, wb, 4, epoch_of(0), 12, 6);
      beat_q0.push_back(run_beats[0]);
      beat_q0[$].not_before = now + 1;
      beat_q0.push_back(run_beats[1]);
      beat_q0[$].not_before = now + 3;
      gen_run(1, wb, 4, epoch_of(1), 12, 6);
      beat_q1.push_back(run_beats[0]);
      beat_q1[$].not_before = now + 2;
      beat_q1.push_back(run_beats[1]);
      beat_q1[$].not_before = now + 4;
      wait_installed();
      mark = log_mark();
      request(0, wa, 0, 31);
      request(1, wb, 0, 31);
      request(0, wb, 4, 31);
      request(1, wb, 4, 31);
      wait_responses();
      expect_that(log_hits(mark, 0) >= 2 && log_hits(mark, 1) >= 2, $sformatf("round %0d: runs not all hit", k));
    end
  endtask

  // ------------------------------------------------------------------------
  // mode_change_install: a mode change during an install
  // ------------------------------------------------------------------------

  task automatic t_mode_change_install();
    longint unsigned busy = window(64'h71, 12);
    bit seen;
    int stale;

    reg_write(REG_FILL_WAIT, 15);
    fill_wait(0, busy, 0, 6);
    fill_wait(1, busy, 0, 6);

    // One thread to both: the install of thread 0 ends as stale
    ctrl(1, 1);
    for (int k = 0; k < 40; k++) request(0, busy, 0, 31);
    stale = kx_uc_model_step_count(STEP_STALE);
    fill(0, window(64'h72, 13), 0, 15);
    wait_place(200, seen);
    expect_that(seen, "no place step before the change to both");
    reg_write(REG_CTRL, 'h7);
    mode_cur = 3;
    wait_installed();
    wait_responses();
    expect_that(kx_uc_model_step_count(STEP_STALE) == stale + 1, "install over the change to both not stale");

    // Both to one: thread 1 loses its install, thread 0 keeps its own
    for (int k = 0; k < 40; k++) request(1, busy, 0, 31);
    stale = kx_uc_model_step_count(STEP_STALE);
    fill(1, window(64'h73, 14), 0, 15);
    wait_place(200, seen);
    expect_that(seen, "no place step before the change to one");
    reg_write(REG_CTRL, 'h3);
    mode_cur = 1;
    fill(0, window(64'h74, 14), 0, 4, 6, 3);
    wait_installed();
    wait_responses();
    expect_that(kx_uc_model_step_count(STEP_STALE) == stale + 1, "install of the deactivated thread not stale");
    ctrl(1, 3);

    // A change while the run waits in the queue
    fill(0, window(64'h75, 15), 0, 6);
    for (int k = 0; k < 40; k++) request(0, busy, 0, 31);
    fill(1, window(64'h76, 15), 0, 6, 6, 1);
    idle(3);
    reg_write(REG_CTRL, 'h5);
    mode_cur = 2;
    wait_installed();
    wait_responses();

    // One owner to the other during an install of the owner that loses
    // its ways, then 01 to 00 (both) and 00 to 11 (no effect)
    ctrl(1, 3);
    fill_wait(1, busy, 0, 6);
    ctrl(1, 1);
    for (int k = 0; k < 40; k++) request(1, busy, 0, 31);
    stale = kx_uc_model_step_count(STEP_STALE);
    fill(0, window(64'h77, 15), 0, 15);
    wait_place(200, seen);
    expect_that(seen, "no place step before the owner change");
    reg_write(REG_CTRL, 'h5);
    wait_installed();
    wait_responses();
    expect_that(kx_uc_model_step_count(STEP_STALE) == stale + 1, "install of the old owner not stale");
    ctrl(1, 1);
    ctrl(1, 0);
    fill_wait(0, window(64'h78, 15), 0, 6);
    fill_wait(1, window(64'h78, 15), 0, 6);
    ctrl(1, 3);
    read_all();
    reg_write(REG_FILL_WAIT, 4);
  endtask

  // ------------------------------------------------------------------------
  // rsp_full_3line: the response queue full with a three-line run in flight
  // ------------------------------------------------------------------------

  task automatic t_rsp_full_3line();
    longint unsigned w3 = window(64'h81, 17);
    longint unsigned w1 = window(64'h82, 18);
    bit low_seen = 1'b0;
    fill_wait(0, w3, 0, 18);
    fill_wait(1, w1, 0, 5);
    for (int round = 0; round < 4; round++) begin
      hold_ready_low = 1'b1;
      request(0, w3, 0, 31);
      request(1, w1, 0, 31);
      request(0, w3, 0, 31);
      request(1, window(64'h83, 18), 0, 31);
      request(0, w3, 0, 9);
      request(0, w3, 0, 31);
      request(1, w1, 0, 31);
      for (int n = 0; n < 40; n++) begin
        step();
        if (smp.req_ready === 1'b0) low_seen = 1'b1;
      end
      hold_ready_low = 1'b0;
      ready_permille = round < 2 ? 1000 : 300;
      wait_responses();
    end
    ready_permille = 1000;
    expect_that(low_seen, "s_req_ready never fell with the response queue full");
  endtask

  // ------------------------------------------------------------------------
  // redirect_stages: a redirect in each lookup stage
  // ------------------------------------------------------------------------

  task automatic t_redirect_stages();
    longint unsigned w3 = window(64'h91, 19);
    longint unsigned w1 = window(64'h92, 19);
    longint at;
    fill_wait(0, w3, 0, 18);
    fill_wait(1, w1, 0, 6);
    for (int bp = 0; bp < 2; bp++)
      for (int d = 0; d <= 10; d++) begin
        int mark = log_mark();
        ready_permille = bp ? 400 : 1000;
        send_now(0, w3, 0, 31, at);
        if (d == 0) begin
          // Redirect in the acceptance cycle of a second request
          wait_ready();
          cy.rdr_valid  = 1'b1;
          cy.rdr_thread = 1'b0;
          send_now(0, w3, 0, 31, at);
        end else begin
          request(1, w1, 0, 31);
          while (now < at + d) step();
          cy.rdr_valid  = 1'b1;
          cy.rdr_thread = 1'b0;
          step();
        end
        wait_responses();
        if (d > 0) expect_that(log_hits(mark, 1) == 1, "request of the other thread lost to a redirect");
        if (d <= 3) expect_that(log_count(mark, 0) == 0, $sformatf("delay %0d: squashed request answered", d));
      end
    ready_permille = 1000;
  endtask

  // ------------------------------------------------------------------------
  // run_18_19: a run of exactly 18 micro-ops and one of 19
  // ------------------------------------------------------------------------

  task automatic t_run_18_19();
    longint unsigned w = window(64'hA1, 20);
    longint unsigned pay [$];
    int offs [$];
    int mark;
    bit length_seen = 1'b0;

    // Six 4-byte instructions of three micro-ops, lines split inside them
    for (int i = 0; i < 18; i++) begin
      pay.push_back(rnd64());
      offs.push_back(4 * (i / 3));
    end
    gen_beats(0, w, 0, epoch_of(0), pay, offs, 24, 6);
    schedule(0, now, 1);
    wait_installed();
    mark = log_mark();
    request(0, w, 0, 31);
    request(0, w, 0, 8);
    request(0, w, 0, 15);
    wait_responses();
    expect_that(log_hits(mark, 0) == 3 + 2 + 2, "18 micro-op run not returned in its needed lines");

    // Nineteen: a fourth beat
    pay.push_back(rnd64());
    offs.push_back(24);
    gen_beats(0, window(64'hA2, 20), 0, epoch_of(0), pay, offs, 28, 6);
    schedule(0, now, 0);
    while (beats_pending()) begin
      step();
      if (sb.drops & (1 << DROP_LENGTH)) length_seen = 1'b1;
    end
    wait_installed();
    expect_that(length_seen, "19 micro-op run not dropped as LENGTH");
    request(0, window(64'hA2, 20), 0, 31);
    wait_responses();
  endtask

  // ------------------------------------------------------------------------
  // drop_causes: every drop cause, both threads
  // ------------------------------------------------------------------------

  int drop_seen [2][8];

  task automatic beat_step();
    step();
    for (int t = 0; t < 2; t++) for (int k = 0; k < 8; k++) if (sb.drops & (1 << (8 * t + k))) drop_seen[t][k]++;
  endtask

  task automatic run_beats_now(bit thread);
    foreach (run_beats[i]) begin
      cy.fill_valid = 1'b1;
      cy.beat       = run_beats[i];
      beat_step();
    end
  endtask

  task automatic t_drop_causes();
    announce_protocol("orphan_beat");
    announce_protocol("fill_count");
    for (int t = 0; t < 2; t++) begin
      longint unsigned lower = window(64'hB0 + t, 22);
      longint unsigned upper = window(64'hB0 + t, 23);

      // OFF: disabled, then the thread inactive
      ctrl(0, 3);
      gen_run(t, lower, 0, epoch_of(t), 8, 6);
      run_beats_now(t);
      ctrl(1, t ? 1 : 2);
      gen_run(t, lower, 0, epoch_of(t), 8, 6);
      run_beats_now(t);
      ctrl(1, 3);

      // ORPHAN
      gen_run(t, lower, 0, epoch_of(t), 8, 6);
      run_beats[1].first = 1'b0;
      cy.fill_valid = 1'b1;
      cy.beat       = run_beats[1];
      beat_step();

      // MALFORM: a count of 7
      gen_run(t, lower, 0, epoch_of(t), 4, 6);
      run_beats[0].count = 7;
      run_beats_now(t);

      // LENGTH
      gen_run(t, lower, 0, epoch_of(t), 16, 4);
      if (run_beats.size() == 4) run_beats_now(t);
      else begin
        gen_run(t, lower, 0, epoch_of(t), 4, 1);
        run_beats_now(t);
      end

      // RESTART
      gen_run(t, lower, 0, epoch_of(t), 12, 6);
      cy.fill_valid = 1'b1;
      cy.beat       = run_beats[0];
      beat_step();
      run_beats_now(t);

      // SPACE: a three-line run then a two-line run back to back
      gen_run(t, lower, 0, epoch_of(t), 18, 6);
      run_beats_now(t);
      gen_run(t, window(64'hB2, 22), 0, epoch_of(t), 12, 6);
      run_beats_now(t);

      // CROSS: last instruction of an upper window ends in the next line
      gen_run(t, upper, 0, epoch_of(t), 6, 6);
      run_beats[$].end_off = 33 + rnd(31);
      run_beats_now(t);

      // STALE at the last beat
      gen_run(t, lower, 4, (epoch_of(t) + 255) & 255, 6, 6);
      run_beats_now(t);

      // STALE at the install end
      gen_run(t, lower, 8, epoch_of(t), 6, 6);
      run_beats_now(t);
      flush(1'b0, 1'(t));
      wait_installed();
    end
    for (int k = 0; k < 8; k++)
      for (int t = 0; t < 2; t++)
        if (k != DROP_STALE) expect_that(drop_seen[t][k] > 0, $sformatf("drop cause %0d of thread %0d not seen", k, t));
    for (int t = 0; t < 2; t++) expect_that(drop_seen[t][DROP_STALE] > 0, "stale beat drop not seen");
    read_all();
  endtask

  // ------------------------------------------------------------------------
  // fill_wait_bound: install writes against lookup reads of the RAM port
  // ------------------------------------------------------------------------

  // Single-line hits of other sets read the RAM port in every cycle, so each
  // install line waits FILL_WAIT cycles and then takes the port. The model
  // checks every end against n * (FILL_WAIT + 1) + 1 cycles after the place
  // step. The second pass adds requests of the installing set.
  task automatic t_fill_wait_bound();
    int waits [5] = '{0, 1, 2, 4, 15};
    longint unsigned hot [4];
    for (int k = 0; k < 4; k++) begin
      hot[k] = window(64'h600 + k, 40 % SETS + k);
      fill_wait(k % 2, hot[k], 0, 6);
    end
    fill_wait(1, window(64'h620, 30), 0, 6);
    for (int same = 0; same < 2; same++)
      foreach (waits[i]) begin
        longint unsigned w = window(64'h610 + i + 8 * same, 30);
        reg_write(REG_FILL_WAIT, waits[i]);
        for (int n = 0; n < 80; n++) begin
          int k = rnd(4);
          if (same && n % 3 == 0) request(1, window(64'h620, 30), 0, 31);
          else request(1'(k % 2), hot[k], 0, 31);
        end
        idle(4);
        fill(0, w, 0, 15 + rnd(4));
        wait_installed();
        wait_responses();
      end
    reg_write(REG_FILL_WAIT, 4);
  endtask

  // ------------------------------------------------------------------------
  // enable_off: CTRL.EN clear and one thread active, lines kept
  // ------------------------------------------------------------------------

  task automatic t_enable_off();
    longint unsigned w0 = window(64'h701, 14);
    longint unsigned w1 = window(64'h702, 14);
    longint at;
    int mark;
    fill_wait(0, w0, 0, 12);
    fill_wait(1, w1, 0, 6);

    // Disabled: requests miss and count, fills drop, lines stay
    ctrl(0, 3);
    mark = log_mark();
    request(0, w0, 0, 31);
    request(1, w1, 0, 31);
    fill(0, window(64'h703, 14), 0, 6);
    wait_installed();
    wait_responses();
    expect_that(log_hits(mark, 0) + log_hits(mark, 1) == 0, "request hit with CTRL.EN clear");
    read_all();

    // A request in the cycle in which the write acts sees the new value
    wait_ready();
    reg_write(REG_CTRL, 'h7);
    mark = log_mark();
    send_now(0, w0, 0, 31, at);
    wait_responses();
    expect_that(log_hits(mark, 0) == 2, "request after CTRL.EN set did not hit the kept run");

    // Thread 1 inactive: its requests still hit its own lines
    ctrl(1, 1);
    mark = log_mark();
    request(1, w1, 0, 31);
    fill(1, window(64'h704, 14), 0, 6);
    wait_installed();
    wait_responses();
    expect_that(log_hits(mark, 1) == 1, "inactive thread lost its lines");

    // Thread 0 owning all ways evicts thread 1's run in time
    for (int k = 0; k < 8; k++) fill_wait(0, window(64'h710 + k, 14), 0, 6);
    mark = log_mark();
    request(1, w1, 0, 31);
    wait_responses();
    ctrl(1, 3);
    read_all();
  endtask

  // ------------------------------------------------------------------------
  // kill_same_cycle: kills and beats that meet in one cycle
  // ------------------------------------------------------------------------

  task automatic t_kill_same_cycle();
    longint unsigned w = window(64'h721, 16);
    for (int k = 0; k < 6; k++) begin
      fill_wait(0, w, 0, 6);
      fill_wait(1, w, 0, 6);
      // Flush and invalidation of the same line in one cycle: one advance
      cy.flush_valid  = 1'b1;
      cy.flush_all    = k[0];
      cy.flush_thread = k[1];
      cy.inv_valid    = 1'b1;
      cy.inv_line     = line_of(w);
      step();
      idle(2);
      read_all();
    end

    // Mode change kill in the cycle of a flush and an invalidation
    ctrl(1, 1);
    fill_wait(0, window(64'h722, 16), 0, 6);
    for (int k = 0; k < 5; k++) fill_wait(0, window(64'h730 + k, 16), 0, 6);
    begin
      kx_uc_apb_t op;
      op.write = 1'b1;
      op.addr  = REG_CTRL;
      op.data  = 'h7;
      apb_q.push_back(op);
      // Setup, access, then the cycle in which the change acts
      step();
      step();
      cy.flush_valid  = 1'b1;
      cy.flush_all    = 1'b0;
      cy.flush_thread = 1'b1;
      cy.inv_valid    = 1'b1;
      cy.inv_line     = line_of(window(64'h730, 16));
      step();
      mode_cur = 3;
    end
    idle(2);
    read_all();

    // A last beat in the cycle of a kill compares the advanced epoch
    for (int k = 0; k < 4; k++) begin
      int stale = int'(model_reg(reg_drop(0, DROP_STALE)));
      gen_run(0, w, 0, epoch_of(0), 6, 6);
      cy.fill_valid = 1'b1;
      cy.beat       = run_beats[0];
      case (k)
        0: begin cy.flush_valid = 1'b1; cy.flush_thread = 1'b0; end
        1: begin cy.flush_valid = 1'b1; cy.flush_thread = 1'b1; end
        2: begin cy.inv_valid = 1'b1; cy.inv_line = line_of(window(64'h7FF, 3)); end
        default: begin cy.flush_valid = 1'b1; cy.flush_all = 1'b1; end
      endcase
      step();
      wait_installed();
      expect_that(int'(model_reg(reg_drop(0, DROP_STALE))) == stale + (k == 1 ? 0 : 1),
                  $sformatf("case %0d: last beat did not see the epoch of its cycle", k));
    end
  endtask

  // ------------------------------------------------------------------------
  // redirect_release: a squashed request frees the ways it held
  // ------------------------------------------------------------------------

  task automatic t_redirect_release();
    int set = 21;
    for (int round = 0; round < 4; round++) begin
      longint unsigned held = window(64'h740, set);
      int evicts = kx_uc_model_step_count(STEP_EVICT);
      for (int k = 0; k < 4; k++) fill_wait(0, window(64'h740 + k, set), 0, 6);
      // Hold all four ways of thread 0 with stalled hits
      hold_ready_low = 1'b1;
      for (int k = 0; k < 4; k++) request(0, window(64'h740 + k, set), 0, 31);
      idle(12);
      fill(0, window(64'h750 + round, set), 0, 6);
      idle(20 + round);
      expect_that(kx_uc_model_step_count(STEP_EVICT) == evicts, "evict while every way is held");
      // The redirect releases them; the evict follows from the next cycle
      if (round < 2) redirect(1'b0);
      else begin
        flush(1'b0, 1'b1);
        redirect(1'b0);
      end
      hold_ready_low = 1'b0;
      wait_installed();
      wait_responses();
      expect_that(kx_uc_model_step_count(STEP_EVICT) == evicts + 1, "no evict after the redirect");
      flush(1'b0, 1'b0);
    end
  endtask

  // ------------------------------------------------------------------------
  // flush_install: flushes of either thread during an install
  // ------------------------------------------------------------------------

  task automatic t_flush_install();
    longint unsigned busy = window(64'h761, 12);
    reg_write(REG_FILL_WAIT, 15);
    fill_wait(1, busy, 0, 6);
    for (int k = 0; k < 4; k++) begin
      int stale = kx_uc_model_step_count(STEP_STALE);
      int done = kx_uc_model_step_count(STEP_COMMIT);
      bit seen;
      for (int n = 0; n < 60; n++) request(1, busy, 0, 31);
      fill(0, window(64'h762 + k, 13), 0, 15);
      wait_place(200, seen);
      expect_that(seen, "no place step");
      // k 0: other thread, 1: own thread, 2: all, 3: other thread twice
      cy.flush_valid  = 1'b1;
      cy.flush_all    = k == 2;
      cy.flush_thread = k != 1;
      step();
      if (k == 3) flush(1'b0, 1'b1);
      wait_installed();
      wait_responses();
      if (k == 0 || k == 3) expect_that(kx_uc_model_step_count(STEP_COMMIT) == done + 1,
                                        "install lost to a flush of the other thread");
      else expect_that(kx_uc_model_step_count(STEP_STALE) == stale + 1, "install not stale after its flush");
      fill_wait(1, busy, 0, 6);
    end
    reg_write(REG_FILL_WAIT, 4);
  endtask

  // ------------------------------------------------------------------------
  // commit_request: requests of a run around its install commit
  // ------------------------------------------------------------------------

  task automatic t_commit_request();
    bit before_seen = 1'b0;
    bit after_seen = 1'b0;
    for (int round = 0; round < 6; round++) begin
      longint unsigned w = window(64'h781 + round, 17);
      bit seen;
      int mark = log_mark();
      fill(round % 2, w, 0, 4 + 2 * round);
      wait_place(100, seen);
      expect_that(seen, "no place step");
      // One request of the run in each cycle from the step on
      for (int n = 0; n < 10; n++) begin
        cy.req_valid    = 1'b1;
        cy.req.thread   = 1'(round % 2);
        cy.req.ftq      = next_ftq(1'(round % 2));
        cy.req.addr     = w;
        cy.req.entry    = 0;
        cy.req.exit_off = 31;
        step();
      end
      wait_installed();
      wait_responses();
      for (int i = mark; i < sb.rsp_log.size(); i++) begin
        if (!sb.rsp_log[i].hit) before_seen = 1'b1;
        else after_seen = 1'b1;
      end
    end
    expect_that(before_seen && after_seen, "requests did not straddle the commit");
  endtask

  // ------------------------------------------------------------------------
  // epoch_wrap: more than 256 advances, fills across the wrap
  // ------------------------------------------------------------------------

  task automatic t_epoch_wrap();
    longint unsigned w = window(64'h791, 18);
    longint unsigned other = window(64'h792, 20);
    int mark;
    for (int k = 0; k < 300; k++) begin
      cy.inv_valid = 1'b1;
      cy.inv_line  = line_of(other);
      if (k % 3 == 0) begin
        cy.flush_valid  = 1'b1;
        cy.flush_thread = 1'(k % 2);
      end
      step();
      if (k % 37 == 0) begin
        fill_wait(k % 2, w, 0, 6);
        mark = log_mark();
        request(1'(k % 2), w, 0, 31);
        wait_responses();
        expect_that(log_hits(mark, 1'(k % 2)) == 1, $sformatf("fill at advance %0d did not install", k));
      end
    end
    read_all();
  endtask

  // ------------------------------------------------------------------------
  // evict_after_hit: a step frees a run hit in the cycle before
  // ------------------------------------------------------------------------

  // A request of the candidate run is swept from 3 cycles before to 6
  // cycles after the last beat of the run that evicts it, on evicts and on
  // replaces. A step in the cycle after the acceptance sees neither its hold
  // nor its touch, so it frees the run, and the request returns it.
  task automatic t_evict_after_hit();
    int set = 26;
    int met = kx_uc_model_step_count(STEP_FREE_NEW_HIT);
    longint at;
    for (int replace = 0; replace < 2; replace++)
      for (int d = -3; d <= 6; d++) begin
        longint unsigned base = window(64'h7A0 + 16 * replace + d + 3, set);
        flush(1'b0, 1'b0);
        for (int k = 0; k < 4; k++) fill_wait(0, window(64'h7C0 + k, set), 0, 6);
        // Way 0 holds the pseudo-LRU way's run after four installs in order
        gen_run(0, replace ? window(64'h7C0, set) : base, 0, epoch_of(0), 6, 6);
        schedule(0, now + 4, 0);
        while (now < run_beats[0].not_before + d) step();
        send_now(0, window(64'h7C0, set), 0, 31, at);
        wait_installed();
        wait_responses();
      end
    $display("FIGURE evict_after_hit steps freeing the run of the last cycle's hit %0d",
             kx_uc_model_step_count(STEP_FREE_NEW_HIT) - met);
    expect_that(kx_uc_model_step_count(STEP_FREE_NEW_HIT) > met, "no step met the hit of the cycle before");
  endtask

  // ------------------------------------------------------------------------
  // space_release: a first beat in the cycle of an install end
  // ------------------------------------------------------------------------

  // Thread 0 holds both headers of its share with two completed runs. A
  // first beat of a third run is swept over the cycles around the end of
  // the first install: in the end cycle it still sees the header taken, so
  // it drops as SPACE, and from the next cycle it is taken.
  task automatic t_space_release();
    bit met = 1'b0;
    bit taken_after = 1'b0;
    for (int d = 1; d <= 10; d++) begin
      longint unsigned a = window(64'h7E0, 27);
      longint unsigned b = window(64'h7E1, 27);
      longint unsigned c = window(64'h7E2 + d, 27);
      bit end_now;
      flush(1'b0, 1'b0);
      gen_run(0, a, 0, epoch_of(0), 6, 6);
      schedule(0, now, 0);
      gen_run(0, b, 0, epoch_of(0), 6, 6);
      schedule(0, now + 1, 0);
      idle(1 + d);
      gen_run(0, c, 0, epoch_of(0), 6, 6);
      cy.fill_valid = 1'b1;
      cy.beat       = run_beats[0];
      step();
      end_now = sb.step_end;
      if (end_now && (sb.drops & (1 << DROP_SPACE))) met = 1'b1;
      if (!(sb.drops & (1 << DROP_SPACE)) && !end_now) taken_after = 1'b1;
      wait_installed();
    end
    expect_that(met, "no first beat met the install end that frees its header");
    expect_that(taken_after, "no first beat was taken after a release");
  endtask

  // ------------------------------------------------------------------------
  // inv_sixteen: one invalidation kills all 16 lines of its two sets
  // ------------------------------------------------------------------------

  task automatic t_inv_sixteen();
    longint unsigned tag = 64'h7F1;
    int lines_before;
    int mark;
    for (int round = 0; round < 2; round++) begin
      for (int half = 0; half < 2; half++)
        for (int t = 0; t < 2; t++)
          for (int e = 0; e < 4; e++) fill_wait(1'(t), window(tag, 2 * 3 + half), 4 * e, 6);
      lines_before = int'(model_reg(REG_INV_LINES));
      expect_that(kx_uc_model_installs_queued() == 0, "installs left");
      invalidate(line_of(window(tag, 6)));
      idle(1);
      expect_that(int'(model_reg(REG_INV_LINES)) == lines_before + 16, "invalidation did not meet 16 lines");
      read_all();
      mark = log_mark();
      for (int half = 0; half < 2; half++)
        for (int t = 0; t < 2; t++)
          for (int e = 0; e < 4; e++) request(1'(t), window(tag, 2 * 3 + half), 4 * e, 31);
      wait_responses();
      expect_that(log_hits(mark, 0) + log_hits(mark, 1) == 0, "a killed line hit");
    end
  endtask

  // ------------------------------------------------------------------------
  // install_rate: install timing with the RAM port free
  // ------------------------------------------------------------------------

  // A run of n lines whose last beat is in cycle b finds the queue empty, so
  // a request of cycle b + n + 1 misses and one of b + n + 2 hits. Four runs
  // of both threads then complete faster than they install, and each queued
  // run commits n + 2 cycles after the end ahead of it.
  task automatic t_install_rate();
    int lines [4] = '{1, 2, 2, 1};
    longint ends [$];
    longint last_beat;
    int mark;
    int ftq [2];
    bit hit [2];
    string outcome [2];

    for (int n = 1; n <= 3; n++) begin
      longint unsigned w = window(64'h900 + n, 12);
      flush(1'b1, 1'b0);
      gen_run(0, w, 0, epoch_of(0), 6 * n, 6);
      schedule(0, now + 2, 0);
      last_beat = run_beats[run_beats.size()-1].not_before;
      mark = log_mark();
      while (now < last_beat + n + 1) step();
      for (int k = 0; k < 2; k++) begin
        expect_that(bus.s_req_ready === 1'b1, "s_req_ready low with the lookup pipeline idle");
        cy.req_valid    = 1'b1;
        cy.req.thread   = 1'b0;
        cy.req.ftq      = next_ftq(1'b0);
        cy.req.addr     = w;
        cy.req.entry    = 0;
        cy.req.exit_off = 31;
        ftq[k]          = cy.req.ftq;
        step();
      end
      wait_responses();
      for (int k = 0; k < 2; k++) begin
        hit[k] = 1'b0;
        for (int i = mark; i < sb.rsp_log.size(); i++)
          if (sb.rsp_log[i].thread == 1'b0 && sb.rsp_log[i].ftq == ftq[k]) hit[k] = sb.rsp_log[i].hit;
      end
      expect_that(!hit[0] && hit[1],
                  $sformatf("%0d-line run not visible from exactly %0d cycles after its last beat", n, n + 2));
      for (int k = 0; k < 2; k++) outcome[k] = hit[k] ? "hits" : "misses";
      $display("FIGURE install_rate lines %0d request %0d cycles after the last beat %s, %0d cycles after %s", n,
               n + 1, outcome[0], n + 2, outcome[1]);
    end

    // Queued runs: thread 0 in sets 10 and 11, then thread 1 in the same sets
    flush(1'b1, 1'b0);
    for (int r = 0; r < 4; r++) begin
      bit t = 1'(r / 2);
      gen_run(t, window(64'h910 + r, 10 + r % 2), 0, epoch_of(t), 6 * lines[r], 6);
      schedule(t, now + 2 + (r == 0 ? 0 : (r == 1 ? 1 : (r == 2 ? 3 : 5))), 0);
    end
    for (int n = 0; n < 100 && ends.size() < 4; n++) begin
      step();
      if (sb.step_end) begin
        expect_that(sb.step_commit, "queued run not installed");
        ends.push_back(now - 1);
      end
    end
    expect_that(ends.size() == 4, "queued runs did not all install");
    for (int r = 1; r < ends.size(); r++) begin
      expect_that(ends[r] - ends[r-1] == lines[r] + 2,
                  $sformatf("queued %0d-line run ended %0d cycles after the run ahead, not %0d", lines[r],
                            ends[r] - ends[r-1], lines[r] + 2));
      $display("FIGURE install_rate queued lines %0d end %0d cycles after the run ahead", lines[r],
               ends[r] - ends[r-1]);
    end
  endtask
