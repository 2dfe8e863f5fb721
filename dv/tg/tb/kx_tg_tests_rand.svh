  // ==========================================================================
  // kx_tg_tests_rand.svh : Kalix-TG random, reset and workload tests
  // ==========================================================================

  // Every register once, against the model
  task automatic read_all();
    int unsigned value;
    for (int a = 0; a < 'h10; a += 4) reg_read(a, value);
    for (int k = 0; k < 5; k++) reg_read(reg_prov(k), value);
    for (int t = 0; t < 2; t++)
      for (int k = 0; k < 7; k++) reg_read(reg_cnt(t, 4 * k), value);
  endtask

  task automatic finish_traffic();
    drain_all();
    read_all();
  endtask

  // --------------------------------------------------------------------------
  // Random traffic
  // --------------------------------------------------------------------------

  task automatic t_random();
    run_traffic(length);
    finish_traffic();
  endtask

  // Requests every cycle and slow commits, so the queues fill and the
  // allocation stalls meet the repairs
  task automatic t_random_backpressure();
    p_req          = 1000;
    p_cmt          = 350;
    cmt_delay_max  = 30;
    cmt_delay_long = 120;
    p_miss         = 120;
    run_traffic(length);
    finish_traffic();
  endtask

  task automatic t_random_redirect();
    p_rdr  = 150;
    p_fix  = 700;
    p_miss = 200;
    run_traffic(length);
    finish_traffic();
  endtask

  // Commits held until both queues are full, then each thread is repaired
  // to its oldest block
  task automatic t_random_full();
    longint stop = now + length;
    p_req  = 1000;
    p_miss = 0;
    p_hist_any = 0;
    p_slot_none = 0;
    traffic = 1'b1;
    while (now < stop) begin
      hold_commits = 100000;
      for (int i = 0; i < 4 * size.ftq_depth + 20; i++) step();
      for (int t = 0; t < 2; t++) begin
        if (front.fq[t].size() == 0) continue;
        if (front.fq[t].size() >= size.ftq_depth) cov.sample_redirect(3, 4);
        stage_rdr(t, front.fq[t][0].ftq);
      end
      step();
      hold_commits = 0;
      for (int i = 0; i < 60 + rnd(200); i++) traffic_step();
    end
    traffic = 1'b0;
    finish_traffic();
  endtask

  task automatic t_random_reset();
    p_reset = 2;
    run_traffic(length);
    finish_traffic();
  endtask

  // Register traffic with CTRL.EN toggles and counter clears
  task automatic t_random_regs();
    p_apb    = 300;
    p_write  = 250;
    p_en_off = 350;
    p_clr    = 150;
    run_traffic(length);
    reg_write(REG_CTRL, CTRL_EN);
    finish_traffic();
  endtask

  // A front end that picks its thread from the ready bits, with thread 1
  // redirected often
  task automatic t_random_ready();
    ready_aware = 1'b1;
    p_req       = 1000;
    traffic     = 1'b1;
    for (longint i = 0; i < length; i++) begin
      if (chance(40)) begin
        int point = pick_point(1, rnd(4), -1);
        if (point >= 0) stage_rdr(1, front.fq[1][point].ftq);
      end
      traffic_step();
    end
    traffic = 1'b0;
    finish_traffic();
  endtask

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  // Reset in every phase of a block: accepted, looked up, responding,
  // committed, repairing, stalled
  task automatic t_reset_traffic();
    for (int round = 0; round < 12; round++) begin
      run_traffic(200 + rnd(300));
      traffic = 1'b1;
      reset_dut(1 + round % 3);
      traffic = 1'b0;
      read_all();
    end
    finish_traffic();
  endtask

  // Random inputs in reset and in cycle 0 are ignored
  task automatic t_reset_ignore();
    for (int round = 0; round < 6; round++) begin
      run_traffic(150);
      reset_dut(2 + round);
      reset_noise(1'b1);
      cy.apb_psel    = 1'b0;
      cy.apb_penable = 1'b0;
      step();
      read_all();
    end
    finish_traffic();
  endtask

  // --------------------------------------------------------------------------
  // Workload replay
  // --------------------------------------------------------------------------

`ifdef KX_TG_TB_REPLAY
  function void replay_cycle();
    int req_valid, req_thread, req_ftq, req_slot_valid, req_slot_off, req_hist_count;
    int req_hist_dir, cmt_valid, cmt_thread, cmt_ftq, cmt_slot_valid, cmt_slot_off;
    int cmt_taken, rdr_valid, rdr_ftq;
    longint req_pc, cmt_pc;

    kx_tg_replay_observe(bus.s_req_ready, bus.m_rsp_valid, bus.m_rsp_thread, bus.m_rsp_ftq,
                         bus.m_rsp_dir, bus.m_rsp_conf, bus.m_rsp_provider, bus.m_rsp_alt);
    kx_tg_replay_drive(req_valid, req_thread, req_ftq, req_pc, req_slot_valid, req_slot_off,
                       req_hist_count, req_hist_dir, cmt_valid, cmt_thread, cmt_ftq, cmt_pc,
                       cmt_slot_valid, cmt_slot_off, cmt_taken, rdr_valid, rdr_ftq);
    cy.req_valid      = req_valid[0];
    cy.req_thread     = req_thread[0];
    cy.req_ftq        = req_ftq[6:0];
    cy.req_pc         = req_pc[33:0];
    cy.req_slot_valid = req_slot_valid[1:0];
    cy.req_slot_off   = req_slot_off[7:0];
    cy.req_hist_count = req_hist_count[1:0];
    cy.req_hist_dir   = req_hist_dir[0];
    cy.cmt_valid      = cmt_valid[0];
    cy.cmt_thread     = cmt_thread[0];
    cy.cmt_ftq        = cmt_ftq[6:0];
    cy.cmt_pc         = cmt_pc[33:0];
    cy.cmt_slot_valid = cmt_slot_valid[1:0];
    cy.cmt_slot_off   = cmt_slot_off[7:0];
    cy.cmt_taken      = cmt_taken[1:0];
    cy.rdr_valid      = rdr_valid[1:0];
    cy.rdr_ftq        = rdr_ftq[13:0];
  endfunction
`endif

  task automatic t_workload();
`ifdef KX_TG_TB_REPLAY
    string stream;
    string kernel;
    int    limit = 0;
    int    failed;
    if (!$value$plusargs("stream=%s", stream)) begin
      verdict(1'b0, "no +stream given");
      return;
    end
    kernel = stream;
    void'($value$plusargs("kernel=%s", kernel));
    void'($value$plusargs("limit=%d", limit));
    if (!$test$plusargs("max_cycles=")) cycle_limit = limit > 0 ? 200 * longint'(limit) + 1000000 : 64'd1 << 40;
    if (kx_tg_replay_open(stream, limit, int'(seed)) != 0) begin
      verdict(1'b0, {"stream cannot be opened: ", stream});
      return;
    end
    replay = 1'b1;
    while (!kx_tg_replay_done()) step();
    replay = 1'b0;
    read_all();
    failed = kx_tg_replay_report(kernel);
    expect_that(failed == 0, $sformatf("%0d workload checks failed", failed));
`else
    verdict(1'b0, "workload mode not built, the replay source is missing");
`endif
  endtask
