// ==========================================================================
// kx_uc_tests_find.svh : Kalix-UC tests of the plan review findings
// ==========================================================================

  // Run of explicit offsets, one micro-op each
  function automatic void offsets_run(bit thread, longint unsigned addr, int ticket, int offs[$], int end_off);
    longint unsigned pay [$];
    foreach (offs[i]) pay.push_back(rnd64());
    gen_beats(thread, addr, offs[0], ticket, pay, offs, end_off, 6);
  endfunction

  function automatic kx_uc_rsp_log_t last_log();
    return sb.rsp_log[sb.rsp_log.size()-1];
  endfunction

  // ------------------------------------------------------------------------
  // find1_end_offset: a run ends after a 4-byte branch at offset 20
  // ------------------------------------------------------------------------

  task automatic t_find1_end_offset();
    longint unsigned w = window(64'hC1, 24);
    int offs [$] = '{0, 2, 4, 8, 12, 16, 20};
    int exits [6] = '{31, 20, 19, 16, 10, 0};
    int ends [6] = '{24, 24, 20, 20, 12, 2};

    offsets_run(0, w, epoch_of(0), offs, 24);
    schedule(0, now, 0);
    wait_installed();
    foreach (exits[i]) begin
      request(0, w, 0, exits[i]);
      wait_responses();
      expect_that(last_log().hit && last_log().end_off == ends[i],
                  $sformatf("exit %0d: end offset %0d, expected %0d", exits[i], last_log().end_off, ends[i]));
    end

    // A compressed branch at 20 ends the run at 22 with the same starts
    offsets_run(1, w, epoch_of(1), offs, 22);
    schedule(1, now, 0);
    wait_installed();
    request(1, w, 0, 31);
    wait_responses();
    expect_that(last_log().end_off == 22, "compressed branch end not returned");

    // An upper window ending at 32, a lower one ending at 34
    offsets_run(0, window(64'hC2, 25), epoch_of(0), '{20, 24, 28}, 32);
    schedule(0, now, 0);
    wait_installed();
    request(0, window(64'hC2, 25), 20, 31);
    wait_responses();
    expect_that(last_log().end_off == 32, "upper window end 32 not returned");
    offsets_run(0, window(64'hC2, 24), epoch_of(0), '{20, 24, 28, 30}, 34);
    schedule(0, now, 0);
    wait_installed();
    request(0, window(64'hC2, 24), 20, 31);
    wait_responses();
    expect_that(last_log().end_off == 34, "lower window end 34 not returned");
  endtask

  // ------------------------------------------------------------------------
  // find2_stale_ticket: tickets sampled at the instruction-cache read
  // ------------------------------------------------------------------------

  // The instruction cache drops line L at cycle icache_inv and this cache at
  // cycle icache_inv + lag. Bytes read before icache_inv are old; the fill
  // of them arrives at read + latency. No request accepted in or after the
  // invalidation of this cache may hit the old run.
  task automatic stale_case(longint unsigned w, int lag, int read_before, int latency);
    longint t_inv, t_read;
    int ticket;
    int mark;
    bit done_inv = 1'b0;
    bit done_read = 1'b0;
    longint start = now + 10;

    t_inv  = start + lag;
    t_read = start - read_before;
    while (!(done_inv && done_read)) begin
      if (now == t_read) begin
        ticket = epoch_of(0);
        gen_run(0, w, 0, ticket, 8, 6);
        schedule(0, now + latency, 0);
        done_read = 1'b1;
      end
      if (now == t_inv) begin
        cy.inv_valid = 1'b1;
        cy.inv_line  = line_of(w);
        // A request in the cycle of the invalidation
        wait_ready();
        cy.req_valid    = 1'b1;
        cy.req.thread   = 1'b0;
        cy.req.ftq      = next_ftq(0);
        cy.req.addr     = w;
        cy.req.entry    = 0;
        cy.req.exit_off = 31;
        done_inv        = 1'b1;
        mark            = log_mark();
      end
      step();
    end
    wait_installed();
    request(0, w, 0, 31);
    wait_responses();
    expect_that(log_hits(mark, 0) == 0,
                $sformatf("lag %0d read %0d latency %0d: old micro-ops returned after the invalidation", lag,
                          read_before, latency));
  endtask

  task automatic t_find2_stale_ticket();
    longint unsigned w = window(64'hD1, 26);
    int stale_beats = int'(model_reg(reg_drop(0, DROP_STALE)));
    int mark;

    for (int lag = 0; lag <= 4; lag += 2)
      for (int read_before = 1; read_before <= 7; read_before += 3)
        for (int latency = 1; latency <= 12; latency += 3) stale_case(w, lag, read_before, latency);
    expect_that(int'(model_reg(reg_drop(0, DROP_STALE))) > stale_beats, "no fill was dropped as stale");

    // A miss followed by an unrelated invalidation: the read after it
    // samples the new epoch, so the fill installs.
    mark = log_mark();
    request(0, w, 0, 31);
    wait_responses();
    invalidate(line_of(window(64'hD2, 28)));
    idle(2);
    fill(0, w, 0, 8, 6, 3);
    wait_installed();
    request(0, w, 0, 31);
    wait_responses();
    expect_that(log_hits(mark, 0) >= 1, "fill read after the invalidation did not install");
  endtask

  // ------------------------------------------------------------------------
  // find3_cross_line: a run crossing into the next line is dropped
  // ------------------------------------------------------------------------

  task automatic t_find3_cross_line();
    longint unsigned tag = 64'hE1;
    longint unsigned lower = window(tag, 4);
    longint unsigned upper = window(tag, 5);
    int crossed = int'(model_reg(reg_drop(1, DROP_CROSS)));
    int mark;

    offsets_run(1, upper, epoch_of(1), '{20, 24, 28, 30}, 34);
    schedule(1, now, 0);
    wait_installed();
    expect_that(int'(model_reg(reg_drop(1, DROP_CROSS))) == crossed + 1, "crossing run not dropped as CROSS");

    // The bound itself: 33 crosses, 32 stays
    offsets_run(1, upper, epoch_of(1), '{20, 24, 28}, 33);
    schedule(1, now, 0);
    wait_installed();
    expect_that(int'(model_reg(reg_drop(1, DROP_CROSS))) == crossed + 2, "end 33 of an upper window not dropped");

    offsets_run(1, upper, epoch_of(1), '{20, 24, 28}, 32);
    schedule(1, now, 0);
    wait_installed();
    offsets_run(1, lower, epoch_of(1), '{20, 24, 28, 30}, 34);
    schedule(1, now, 0);
    wait_installed();
    mark = log_mark();
    request(1, upper, 20, 31);
    request(1, lower, 20, 31);
    request(1, upper, 20, 28);
    wait_responses();
    expect_that(log_hits(mark, 1) == 3, "runs within their line not installed");

    // The next line's invalidation leaves them, their own removes both
    invalidate(line_of(lower) + 1);
    mark = log_mark();
    request(1, upper, 20, 31);
    request(1, lower, 20, 31);
    wait_responses();
    expect_that(log_hits(mark, 1) == 2, "invalidation of the next line removed a run");
    invalidate(line_of(upper));
    mark = log_mark();
    request(1, upper, 20, 31);
    request(1, lower, 20, 31);
    wait_responses();
    expect_that(log_hits(mark, 1) == 0, "invalidation of the line left a run");
  endtask

  // ------------------------------------------------------------------------
  // find4_halves: single-thread runs never span halves
  // ------------------------------------------------------------------------

  task automatic t_find4_halves();
    int set = 28;
    longint unsigned wins [$];
    bit upper_half_placed = 1'b0;

    ctrl(1, 1);
    fill_wait(0, window(64'hF0, set), 0, 4);
    fill_wait(0, window(64'hF1, set), 0, 4);
    for (int k = 0; k < 10; k++) begin
      longint unsigned w = window(64'hF2 + k, set);
      wins.push_back(w);
      fill(0, w, 0, k % 3 == 2 ? 10 : 15);
      while (beats_pending() || kx_uc_model_installs_queued() > 0) begin
        step();
        if (sb.step_place && (sb.step_ways & 'h0F) == 0 && (sb.step_ways & 'hF0) != 0) upper_half_placed = 1'b1;
        expect_that(!(sb.step_place && (sb.step_ways & 'h0F) != 0 && (sb.step_ways & 'hF0) != 0),
                    "run placed across both halves");
      end
      foreach (wins[i]) request(0, wins[i], 0, 31);
      wait_responses();
    end
    expect_that(upper_half_placed, "no run placed in the upper half");

    // Both threads active: the kill by half leaves whole runs only
    ctrl(1, 3);
    for (int round = 0; round < 2; round++) begin
      int mark = log_mark();
      foreach (wins[i]) request(0, wins[i], 0, 31);
      wait_responses();
      for (int i = mark; i < sb.rsp_log.size(); i++)
        if (sb.rsp_log[i].last)
          expect_that(!sb.rsp_log[i].hit || sb.rsp_log[i].end_off != 0, "hit without an end offset");
      fill_wait(1, window(64'hF2, set), 0, 15);
    end
  endtask

  // ------------------------------------------------------------------------
  // find5_timing: 4-cycle response, registered ready, one line per cycle
  // ------------------------------------------------------------------------

  bit probe_ready;
  int probe_fail;

  // Inputs changed inside a cycle must not move s_req_ready.
  task automatic probe(kx_uc_cycle_t c);
    logic ready_was;
    ready_was = bus.s_req_ready;
    bus.s_req_valid   = ~bus.s_req_valid;
    bus.s_req_thread  = ~bus.s_req_thread;
    bus.s_req_addr    = {rnd32(), rnd32()};
    bus.m_rsp_ready   = ~bus.m_rsp_ready;
    bus.s_fill_valid  = ~bus.s_fill_valid;
    bus.s_inv_valid   = ~bus.s_inv_valid;
    bus.s_rdr_valid   = ~bus.s_rdr_valid;
    bus.s_flush_valid = ~bus.s_flush_valid;
    #1;
    if (bus.s_req_ready !== ready_was) probe_fail++;
  endtask

  task automatic t_find5_timing();
    longint unsigned wins [$];
    longint first_acc, last_acc, first_rsp, last_rsp;
    int min_lat = 1000, max_lat = 0, got = 0, gaps = 0;
    bit low = 1'b0;
    int mark;
    longint prev;

    for (int k = 0; k < 6; k++) begin
      wins.push_back(window(64'h300 + k, k));
      fill_wait(k % 2, wins[k], 0, 6);
    end
    wait_quiet();

    // A request in every cycle, hits and misses, with ready always high
    mark = log_mark();
    probe_ready = 1'b1;
    first_acc = now;
    for (int n = 0; n < 96; n++) begin
      int k = rnd(6);
      bit miss = chance(300);
      cy.req_valid    = 1'b1;
      cy.req.thread   = 1'(k % 2);
      cy.req.ftq      = next_ftq(1'(k % 2));
      cy.req.addr     = miss ? window(64'h380 + k, k) : wins[k];
      cy.req.entry    = 0;
      cy.req.exit_off = 31;
      step();
      if (n > 0 && !sb.accepted) low = 1'b1;
    end
    probe_ready = 1'b0;
    last_acc = now - 1;
    wait_responses();
    prev = -1;
    for (int i = mark; i < sb.rsp_log.size(); i++) begin
      int lat = int'(sb.rsp_log[i].mcycle - sb.rsp_log[i].accepted);
      if (lat < min_lat) min_lat = lat;
      if (lat > max_lat) max_lat = lat;
      if (prev >= 0 && sb.rsp_log[i].cycle != prev + 1) gaps++;
      prev = sb.rsp_log[i].cycle;
      got++;
    end
    $display("FIGURE uc_timing first_response_latency_min %0d max %0d cycles, gaps %0d, ready_low %0d", min_lat,
             max_lat, gaps, low);
    expect_that(!low, "s_req_ready fell in a stream of one-line hits and misses");
    expect_that(got == 96 && gaps == 0, $sformatf("%0d responses with %0d gaps for 96 requests", got, gaps));
    expect_that(min_lat >= 4, "response earlier than 4 cycles after acceptance");
    expect_that(probe_fail == 0, $sformatf("s_req_ready moved with inputs inside %0d cycles", probe_fail));

    // Three-line hits: one line per cycle
    fill_wait(0, window(64'h390, 9), 0, 18);
    wait_quiet();
    mark = log_mark();
    for (int n = 0; n < 8; n++) request(0, window(64'h390, 9), 0, 31);
    wait_responses();
    prev = -1;
    gaps = 0;
    for (int i = mark; i < sb.rsp_log.size(); i++) begin
      if (prev >= 0 && sb.rsp_log[i].cycle != prev + 1) gaps++;
      prev = sb.rsp_log[i].cycle;
    end
    $display("FIGURE uc_timing three_line_hits 24 lines, %0d gaps", gaps);
    expect_that(log_hits(mark, 0) == 24, "three-line hits not returned whole");
  endtask
