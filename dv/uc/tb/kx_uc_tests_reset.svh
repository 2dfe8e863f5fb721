// ==========================================================================
// kx_uc_tests_reset.svh : Kalix-UC outputs and ignored inputs in reset
// ==========================================================================

  // ------------------------------------------------------------------------
  // Checked reset
  // ------------------------------------------------------------------------

  bit              reset_forced;
  int              reset_rounds;
  int              reset_samples;
  bit              live_ftq [128];
  kx_uc_req_t      garbage_keys [$];

  // Reset coverage: response valid, responses pending, install queued, run
  // open and epoch advanced in the cycle before reset
  int              reset_seen [5];

  // Tests whose power-on reset is the checked one
  function bit reset_checked_test(string t);
    return t == "reset_outputs" || t == "reset_ignore";
  endfunction

  function void reset_fault(string text);
    sb.err($sformatf("reset round %0d: %s", reset_rounds, text));
  endfunction

  // Outputs of the sample just taken. m_rsp_valid and m_epoch are checked
  // only once a clock edge with rst_n low has passed.
  function void check_reset_outputs(bit after_edge, string where);
    reset_samples++;
    if (smp.req_ready) reset_fault($sformatf("s_req_ready high %s", where));
    if (!after_edge) return;
    if (smp.rsp_valid)
      reset_fault($sformatf("m_rsp_valid high %s (thread %0d ftq 0x%02x)", where, smp.rsp_thread, smp.rsp_ftq));
    if (smp.epoch != 0) reset_fault($sformatf("m_epoch 0x%04x %s, 0x0000 expected", smp.epoch, where));
  endfunction

  // Keys of the pool, or random ones before the pool exists at power-on
  function longint unsigned garbage_window();
    return pool.size() > 0 ? pool[rnd(pool.size())] : rnd64() & 64'h7F_FFFF_FFFF;
  endfunction

  function int garbage_entry();
    return entries.size() > 0 ? entries[rnd(entries.size())] : 4 * rnd(8);
  endfunction

  // A single-beat run of a key of the pool, well formed, with the ticket of
  // the epoch after reset, so a block that took it would install it
  function void garbage_run(output kx_uc_beat_t b);
    kx_uc_req_t key;
    key.thread   = 1'(rnd(2));
    key.addr     = garbage_window();
    key.entry    = garbage_entry();
    key.ftq      = 0;
    key.exit_off = 31;
    gen_run(key.thread, key.addr, key.entry, chance(800) ? 0 : epoch_of(key.thread), rnd_range(1, 6), 6);
    b = run_beats[0];
    b.first = 1'b1;
    b.last  = 1'b1;
    if (garbage_keys.size() < 16) garbage_keys.push_back(key);
  endfunction

  // Every input of one reset cycle at random. With forced set, the last
  // cycle carries a flush of both threads, an invalidation, a request, a
  // complete run and the access phase of a CTRL write that would clear EN.
  function void reset_garbage(bit last, bit setup);
    cy.req_valid       = chance(600);
    cy.req.thread      = 1'(rnd(2));
    cy.req.ftq         = rnd(64);
    cy.req.addr        = chance(500) ? garbage_window() : rnd64();
    cy.req.entry       = rnd(32);
    cy.req.exit_off    = rnd(32);

    cy.fill_valid      = chance(600);
    if (chance(500)) garbage_run(cy.beat);
    else begin
      cy.beat.thread  = 1'(rnd(2));
      cy.beat.first   = 1'(rnd(2));
      cy.beat.last    = 1'(rnd(2));
      cy.beat.addr    = rnd64();
      cy.beat.entry   = rnd(32);
      cy.beat.ticket  = rnd(256);
      cy.beat.count   = rnd(8);
      cy.beat.end_off = rnd(64);
      for (int i = 0; i < 6; i++) begin
        cy.beat.uop[i] = rnd64();
        cy.beat.off[i] = rnd(32);
      end
    end

    cy.inv_valid       = chance(300);
    cy.inv_line        = chance(500) ? line_of(garbage_window()) : rnd64();
    cy.flush_valid     = chance(300);
    cy.flush_all       = 1'(rnd(2));
    cy.flush_thread    = 1'(rnd(2));
    cy.rdr_valid       = chance(300);
    cy.rdr_thread      = 1'(rnd(2));

    cy.apb_psel        = chance(500);
    cy.apb_penable     = chance(500);
    cy.apb.write       = 1'(rnd(2));
    cy.apb.addr        = chance(700) ? 4 * rnd(8) : rnd(4096);
    cy.apb.data        = chance(500) ? (rnd32() & 'h106) : rnd32();

    if (reset_forced && (last || setup)) begin
      cy.apb_psel    = 1'b1;
      cy.apb_penable = last;
      cy.apb.write   = 1'b1;
      cy.apb.addr    = REG_CTRL;
      cy.apb.data    = 'h102;
    end
    if (reset_forced && last) begin
      cy.fill_valid   = 1'b1;
      garbage_run(cy.beat);
      cy.inv_valid    = 1'b1;
      cy.inv_line     = line_of(garbage_window());
      cy.flush_valid  = 1'b1;
      cy.flush_all    = 1'b1;
      cy.req_valid    = 1'b1;
      cy.req.addr     = garbage_window();
      cy.req.entry    = 0;
      cy.req.exit_off = 31;
    end
  endfunction

  // Reset of the given length with random inputs. low_edges counts the
  // clock edges with rst_n low before the first sample, 1 at power-on.
  task automatic reset_checked(int cycles, int low_edges = 0);
    bit keep = traffic;

    // Coverage of the state that reset meets
    if (smp.rsp_valid) reset_seen[0]++;
    if (kx_uc_model_pending() > 0) reset_seen[1]++;
    if (kx_uc_model_installs_queued() > 0) reset_seen[2]++;
    if (kx_uc_model_open_state(0) != 0 || kx_uc_model_open_state(1) != 0) reset_seen[3]++;
    if (smp.epoch != 0) reset_seen[4]++;

    traffic = 1'b0;
    req_q.delete();
    beat_q0.delete();
    beat_q1.delete();
    apb_q.delete();
    apb_phase = 0;
    rst_n     = 1'b0;
    for (int n = 0; n < cycles; n++) begin
      reset_garbage(n == cycles - 1, n == cycles - 2);
      step();
      check_reset_outputs(low_edges > 0, $sformatf("in reset cycle %0d of %0d", n, cycles));
      low_edges++;
    end

    // Under traffic the first cycle after reset carries a request, which
    // meets s_req_ready low, and kills that take effect
    if (keep) begin
      cy.req_valid    = 1'b1;
      cy.req.thread   = 1'(rnd(2));
      cy.req.ftq      = rnd(64);
      cy.req.addr     = garbage_window();
      cy.req.entry    = 0;
      cy.req.exit_off = 31;
      cy.inv_valid    = chance(300);
      cy.inv_line     = line_of(garbage_window());
      cy.flush_valid  = chance(300);
      cy.flush_all    = 1'(rnd(2));
      cy.flush_thread = 1'(rnd(2));
    end
    rst_n    = 1'b1;
    mode_cur = 3;
    step();
    check_reset_outputs(1'b1, "in the first cycle after reset");

    // New requests take FTQ pointers away from those in flight at reset
    for (int t = 0; t < 2; t++) ftq_next[t] = (ftq_next[t] + 32) % 64;
    reset_rounds++;
    traffic = keep;
  endtask

  // Every response presented must belong to a request accepted since the
  // last reset. The monitor is started 1 ns after a rising edge and samples
  // 7 ns after each edge, so it runs beside the cycle runner and sees every
  // cycle from the current one on.
  task automatic watch_responses();
    fork
      forever begin
        #6;
        if (bus.s_apb_pready !== 1'b1) reset_fault("s_apb_pready low");
        if (bus.rst_n !== 1'b1) foreach (live_ftq[i]) live_ftq[i] = 1'b0;
        else begin
          if (bus.s_req_valid && bus.s_req_ready) live_ftq[64*bus.s_req_thread+bus.s_req_ftq] = 1'b1;
          if (bus.m_rsp_valid && !live_ftq[64*bus.m_rsp_thread+bus.m_rsp_ftq])
            reset_fault($sformatf("response of thread %0d ftq 0x%02x presented, no such request since reset",
                                  bus.m_rsp_thread, bus.m_rsp_ftq));
        end
        @(posedge bus.clk);
        #1;
      end
    join_none
  endtask

  // Traffic until the state chosen for the next reset is reached
  task automatic traffic_until(int kind, int limit);
    for (int n = 0; n < limit; n++) begin
      case (kind)
        0: if (smp.rsp_valid && !last_cy.rsp_ready) return;
        1: if (kx_uc_model_installs_queued() > 0) return;
        2: if (kx_uc_model_open_state(0) != 0 || kx_uc_model_open_state(1) != 0) return;
        default: if (smp.rsp_valid && kx_uc_model_installs_queued() > 0) return;
      endcase
      step();
    end
  endtask

  // ------------------------------------------------------------------------
  // reset_outputs: outputs in and after resets under traffic
  // ------------------------------------------------------------------------

  // Resets of 1 to 16 cycles meet responses waiting for their handshake,
  // queued installs and open runs, with m_rsp_ready random and epochs
  // advanced. Traffic resumes in the second cycle after reset.
  task automatic t_reset_outputs();
    int lengths [$] = '{1, 2, 1, 3, 1, 2};
    int rounds = 16;

    watch_responses();
    traffic_defaults();
    p_inv   = 12;
    p_flush = 3;
    p_mode  = 2;
    while (lengths.size() < rounds) lengths.push_back(rnd_range(1, 16));
    foreach (lengths[i]) begin
      ready_permille = rnd_range(200, 1000);
      idle(rnd_range(30, 400));
      traffic_until(i % 4, 600);
      reset_checked(lengths[i]);
      idle(rnd_range(60, 300));
      if (i % 4 == 3) read_all();
    end
    idle(500);

    $display("FIGURE %s resets %0d samples %0d rsp_valid %0d pending %0d install %0d open %0d epoch %0d", name,
             reset_rounds, reset_samples, reset_seen[0], reset_seen[1], reset_seen[2], reset_seen[3],
             reset_seen[4]);
    expect_that(reset_seen[0] > 0 && reset_seen[1] > 0, "no reset met a pending response");
    expect_that(reset_seen[2] > 0, "no reset met a queued install");
    expect_that(reset_seen[3] > 0, "no reset met an open run");
    expect_that(reset_seen[4] > 0, "no reset met an advanced epoch");
  endtask

  // ------------------------------------------------------------------------
  // reset_ignore: inputs during reset leave no trace
  // ------------------------------------------------------------------------

  function int unsigned reset_value(int addr);
    case (addr)
      REG_ID:        return 'h4B55_0100;
      REG_CTRL:      return 'h0000_0007;
      REG_FILL_WAIT: return 'h0000_0004;
      default:       return 0;
    endcase
  endfunction

  // After each reset, with no traffic: epochs 0, no response, every
  // register at its reset value, every key filled during reset missing,
  // then fills and hits of both threads and traffic against the model.
  task automatic t_reset_ignore();
    int lengths [] = '{1, 2, 1, 3, 5, 12};

    watch_responses();
    traffic_defaults();
    p_inv        = 12;
    p_flush      = 3;
    p_mode       = 2;
    reset_forced = 1'b1;
    foreach (lengths[i]) begin
      int unsigned v;
      int mark;

      ready_permille = rnd_range(200, 1000);
      garbage_keys.delete();
      idle(rnd_range(100, 600));
      traffic_until(i % 4, 600);
      traffic = 1'b0;
      reset_checked(lengths[i]);

      // Quiet cycles
      for (int n = 0; n < 8; n++) begin
        step();
        if (smp.rsp_valid) reset_fault($sformatf("m_rsp_valid high %0d cycles after reset", n + 2));
        if (smp.epoch != 0) reset_fault($sformatf("m_epoch 0x%04x %0d cycles after reset", smp.epoch, n + 2));
      end

      // Registers at their reset values
      for (int a = 0; a <= REG_INV_LINES; a += 4) begin
        reg_read(a, v);
        if (v != reset_value(a))
          reset_fault($sformatf("register 0x%03x reads 0x%08x, reset value 0x%08x", a, v, reset_value(a)));
      end
      for (int t = 0; t < 2; t++)
        for (int a = REG_REQ; a <= reg_drop(0, DROP_STALE); a += 4) begin
          reg_read(a + 'h40 * t, v);
          if (v != 0) reset_fault($sformatf("counter 0x%03x reads 0x%08x after reset", a + 'h40 * t, v));
        end

      // Keys filled during reset and before it miss
      mark = log_mark();
      foreach (garbage_keys[k]) request(garbage_keys[k].thread, garbage_keys[k].addr, garbage_keys[k].entry, 31);
      while (req_q.size() > 0 || kx_uc_model_pending() > 0) step();
      if (log_hits(mark, 0) + log_hits(mark, 1) != 0)
        reset_fault($sformatf("%0d hit responses for keys filled before or during reset",
                              log_hits(mark, 0) + log_hits(mark, 1)));

      sane_after(0, pool[rnd(pool.size())]);
      sane_after(1, pool[rnd(pool.size())]);
      traffic = 1'b1;
      idle(rnd_range(100, 400));
    end
    idle(500);
  endtask
