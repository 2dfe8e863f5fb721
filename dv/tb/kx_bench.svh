// ==========================================================================
// kx_bench.svh : Kalix-LP cycle driver, scoreboard and test runner
// ==========================================================================

class kx_bench;
  virtual kx_bus bus;
  string         test_name;
  string         name;
  bit            selftest;
  bit            trace;
  int unsigned   seed;

  kx_program     prog  [2];
  kx_front_end   fe    [2];
  bit            fe_on [2];

  // Cycle state
  longint        now;
  kx_cycle_t     cy;
  bit            paused;
  bit            late_main;
  bit            in_reset;
  longint        reset_release;
  longint        last_activity;

  // Scoreboard pipelines, indexed by cycle modulo 4
  kx_rsp_t       rsp_pipe [4];
  kx_obs_t       obs_pipe [4][2];
  kx_rsp_t       last_rsp [2][LOG_DEPTH];
  int            block_domain_valid;

  // Rewind bound tracking
  longint        rewind_end;
  longint        last_redirect [2];

  // Accepted this cycle, for scripts
  bit            acc_req;
  int            acc_req_ftq;
  kx_obs_t       acc_obs [2];
  bit            sampled_ready;
  bit            sampled_busy;
  bit [1:0]      seen_retire;
  bit [1:0]      seen_orphan;
  kx_cycle_t     last_cycle;

  // Random control traffic (per mille per cycle)
  bit            ctl_random;
  int            flush_permille;
  int            write_permille;
  int            read_permille;
  bit            domain_writes;
  bit            mode_changes;

  // APB
  kx_apb_op_t    apb_q [$];
  int            apb_phase;
  kx_apb_op_t    apb_op;
  bit            apb_done;
  int unsigned   apb_rdata;
  int            apb_wait;
  longint        apb_access_start;
  bit            apb_abort;
  bit            apb_reset_setup;

  // Debug read
  longint        dbg_snap_cycle;
  bit            dbg_exact;
  bit            prev_req_acc;
  bit            prev_l1_acc;
  int            dbg_reads;
  int            dbg_entries_read;
  int            dbg_max_wait;
  int            dbg_held_cycles;
  longint        dbg_last_done;
  int            dbg_snap_entry;
  int            dbg_last_wait;

  // Results
  int            errors;
  string         first_error;
  string         round_error;
  int            ready_low_cycles;
  int            quiet_checks;

  // Corner counters
  int            cnt_rdr_cmt_same;
  int            cnt_both_slots_one_entry;
  int            cnt_both_one_entry_override;
  int            cnt_both_one_entry_slot0_taken;
  int            cnt_slot1_hit_not_live;
  int            cnt_invert;
  int            cnt_invert_two_lanes;

  // Watched branch: exits and iterations after warm-up, and how many of
  // them the response predicted (override in the right direction)
  longint unsigned watch_pc;
  bit            watch_on;
  bit            watch_continue_dir;
  int            watch_exits;
  int            watch_exits_ok;
  int            watch_iters;
  int            watch_iters_ok;
  int            cnt_same_set_alloc;
  int            cnt_inval;
  int            cnt_override;
  int            cnt_redirect;
  int            cnt_squashed;
  int            cnt_ready_stall [2];

  // Flush and register write meetings
  int            cnt_flush_kind [4];
  int            cnt_flush_with_req;
  int            cnt_flush_with_cmt;
  int            cnt_flush_with_rdr;
  int            cnt_flush_in_rewind;
  int            cnt_ctrl_with_req;
  int            cnt_ctrl_with_cmt;
  int            cnt_clear_with_cmt;
  int            cnt_clear_after_ovr;
  longint        last_ovr_commit [2];
  int            flush_rdr_permille;
  int            seen_attempt [2];
  int            cnt_mode_writes;

  function new(virtual kx_bus b, string t, int unsigned s);
    bus       = b;
    selftest  = $test$plusargs("tb_selftest");
    trace     = $test$plusargs("trace");
    test_name = t;
    seed      = s;
    mode_changes = $test$plusargs("mode_changes");
    name      = mode_changes ? $sformatf("%s_mc_s%0d", t, s) : $sformatf("%s_s%0d", t, s);
    run_name  = name;
    rng_seed(s);
    now            = 0;
    paused         = 1'b0;
    late_main      = 1'b0;
    in_reset       = 1'b0;
    ctl_random     = 1'b0;
    flush_permille = 0;
    write_permille = 0;
    read_permille  = 0;
    domain_writes  = 1'b0;
    flush_rdr_permille = 0;
    last_ovr_commit[0] = -100;
    last_ovr_commit[1] = -100;
    apb_phase      = 0;
    apb_wait       = 0;
    apb_abort      = 1'b0;
    apb_reset_setup = 1'b0;
    dbg_snap_cycle = -1;
    dbg_exact      = 1'b1;
    prev_req_acc   = 1'b0;
    prev_l1_acc    = 1'b0;
    dbg_last_done  = -1;
    errors         = 0;
    first_error    = "";
    fe_on[0]       = 1'b0;
    fe_on[1]       = 1'b0;
    clear_cycle();
    clear_pipes();
  endfunction

  // ------------------------------------------------------------------------
  // Reporting
  // ------------------------------------------------------------------------

  function void err(string msg);
    errors++;
    if (first_error == "") first_error = msg;
    if (round_error == "") round_error = msg;
    if (errors <= 25) $display("ERROR cycle %0d: %s", now, msg);
  endfunction

  function void figure(string msg);
    $display("FIGURE %s %s", name, msg);
  endfunction

  // ------------------------------------------------------------------------
  // Protocol errors committed on purpose
  // ------------------------------------------------------------------------

  // The run rule of tb.mk counts the KX_PROTOCOL warnings of kx_top_chk per
  // flag and fails the run unless each count equals the sum of the counts
  // stated on EXPECT_PROTOCOL lines of that flag. Each line states how many
  // errors of the flag the test drove, so an unintended one is caught.
  function void expect_protocol(string flag, int count);
    $display("EXPECT_PROTOCOL %s %0d", flag, count);
  endfunction

  function void verdict();
    if (verdict_done) return;
    verdict_done = 1'b1;
    if (selftest && errors == 0) $display("SELFTEST %s flows completed, design outputs not compared", name);
    else if (errors == 0) $display("PASS %s", name);
    else $display("FAIL %s %0d errors, first at: %s", name, errors, first_error);
  endfunction

  // ------------------------------------------------------------------------
  // Pipelines
  // ------------------------------------------------------------------------

  function void clear_cycle();
    cy = '{default: 0};
    cy.cmt_valid = 2'b00;
  endfunction

  function void clear_pipes();
    reset_release = -1;
    for (int i = 0; i < 4; i++) begin
      rsp_pipe[i] = '{default: 0};
      obs_pipe[i][0] = '{default: 0};
      obs_pipe[i][1] = '{default: 0};
    end
    for (int t = 0; t < 2; t++)
      for (int p = 0; p < LOG_DEPTH; p++) last_rsp[t][p] = '{default: 0};
    rewind_end       = -1;
    last_redirect[0] = -100;
    last_redirect[1] = -100;
  endfunction

  // ------------------------------------------------------------------------
  // Drive
  // ------------------------------------------------------------------------

  function void drive(input kx_cycle_t c);
    kx_rsp_t p2 = rsp_pipe[2'(now)];

    bus.s_req_valid      <= c.req_valid;
    bus.s_req_thread     <= c.req_valid ? c.req_thread : 1'(rnd(2));
    bus.s_req_ftq        <= c.req_valid ? PTR_W'(c.req_ftq) : PTR_W'(rnd32());
    bus.s_req_pc         <= c.req_valid ? c.req_blk[33:0] : {2'(rnd32()), 32'(rnd32())};
    bus.s_req_slot_valid <= c.req_valid ? c.req_slot_valid : 2'(rnd32());
    bus.s_req_slot_off   <= c.req_valid ? c.req_slot_off : 8'(rnd32());

    // Main values mean something only in the P2 cycle of an accepted request
    if (p2.valid && !late_main) begin
      bus.s_main_dir  <= p2.main_dir;
      bus.s_main_conf <= p2.main_conf;
    end else begin
      bus.s_main_dir  <= 2'(rnd32());
      bus.s_main_conf <= 4'(rnd32());
    end

    for (int l = 0; l < 2; l++) begin
      bit v = c.cmt_valid[l];
      bus.s_cmt_valid[l]         <= v;
      bus.s_cmt_thread[l]        <= v ? c.cmt_thread[l] : 1'(rnd(2));
      bus.s_cmt_ftq[PTR_W*l +: PTR_W] <= v ? PTR_W'(c.cmt_ftq[l]) : PTR_W'(rnd32());
      bus.s_cmt_slot[l]          <= v ? c.cmt_slot[l] : 1'(rnd(2));
      bus.s_cmt_pc[38*l +: 38]   <= v ? c.cmt_pc[l][37:0] : {6'(rnd32()), 32'(rnd32())};
      bus.s_cmt_taken[l]         <= v ? c.cmt_taken[l] : 1'(rnd(2));
      bus.s_cmt_backward[l]      <= v ? c.cmt_backward[l] : 1'(rnd(2));
      bus.s_cmt_main_dir[l]      <= v ? c.cmt_main_dir[l] : 1'(rnd(2));
    end

    bus.s_rdr_valid      <= c.rdr_valid;
    bus.s_rdr_thread     <= c.rdr_valid ? c.rdr_thread : 1'(rnd(2));
    bus.s_rdr_ftq        <= c.rdr_valid ? PTR_W'(c.rdr_ftq) : PTR_W'(rnd32());
    bus.s_rdr_slot       <= c.rdr_valid ? c.rdr_slot : 1'(rnd(2));
    bus.s_rdr_mispredict <= c.rdr_valid ? c.rdr_mispredict : 1'(rnd(2));
    bus.s_rdr_taken      <= c.rdr_valid ? c.rdr_taken : 1'(rnd(2));

    bus.s_flush_valid    <= c.flush_valid;
    bus.s_flush_kind     <= c.flush_valid ? 2'(c.flush_kind) : 2'(rnd32());
    bus.s_flush_thread   <= c.flush_valid ? c.flush_thread : 1'(rnd(2));
    bus.s_flush_domain   <= c.flush_valid ? 4'(c.flush_domain) : 4'(rnd32());

    if (apb_phase == 0) begin
      bus.s_apb_pprot   <= 3'(rnd32());
      bus.s_apb_psel    <= 1'b0;
      bus.s_apb_penable <= 1'b0;
      bus.s_apb_pwrite  <= 1'(rnd(2));
      bus.s_apb_paddr   <= 12'(rnd32());
      bus.s_apb_pwdata  <= rnd32();
      bus.s_apb_pstrb   <= 4'(rnd32());
    end else begin
      bus.s_apb_psel    <= 1'b1;
      bus.s_apb_penable <= (apb_phase == 2);
      bus.s_apb_pwrite  <= apb_op.write;
      bus.s_apb_paddr   <= 12'(apb_op.addr);
      bus.s_apb_pwdata  <= apb_op.data;
      bus.s_apb_pstrb   <= apb_op.write ? 4'(apb_op.strb) : 4'h0;
      bus.s_apb_pprot   <= 3'(apb_op.prot);
    end
  endfunction

  // ------------------------------------------------------------------------
  // Front-end and control proposals
  // ------------------------------------------------------------------------

  kx_fblock cmt_block [2];
  int       cmt_slot_index [2];
  int       cmt_owner [2];
  int       req_owner;
  int       rdr_owner;

  function void propose();
    int first = rnd(2);
    int skip [2];

    req_owner = -1;
    rdr_owner = -1;
    cmt_owner[0] = -1;
    cmt_owner[1] = -1;

    if (in_reset) begin
      clear_cycle();
      return;
    end

    // Request
    if (!cy.req_valid) begin
      for (int i = 0; i < 2; i++) begin
        int t = (first + i) % 2;
        if (fe_on[t] && chance(fe[t].fetch_permille) && fe[t].want_fetch(paused)) begin
          kx_fblock b = fe[t].candidate;
          cy.req_valid      = 1'b1;
          cy.req_thread     = 1'(t);
          cy.req_ftq        = ftq_of_pos(fe[t].next_pos);
          cy.req_blk        = b.blk;
          cy.req_slot_valid = b.slot_valid;
          cy.req_slot_off   = b.slot_off;
          cy.req_main_dir   = b.main_dir;
          cy.req_main_conf  = b.main_conf;
          req_owner = t;
          break;
        end
      end
    end

    // Redirect
    if (!cy.rdr_valid) begin
      for (int i = 0; i < 2; i++) begin
        int t = (first + i) % 2;
        if (fe_on[t] && fe[t].want_redirect(now, paused)) begin
          cy.rdr_valid      = 1'b1;
          cy.rdr_thread     = 1'(t);
          cy.rdr_ftq        = fe[t].out_ftq;
          cy.rdr_slot       = fe[t].out_slot;
          cy.rdr_mispredict = fe[t].out_mispredict;
          cy.rdr_taken      = fe[t].out_taken;
          rdr_owner = t;
          break;
        end
      end
    end

    // Commits in program order per thread
    skip[0] = 0;
    skip[1] = 0;
    for (int l = 0; l < 2; l++) begin
      if (cy.cmt_valid[l] || paused) continue;
      for (int i = 0; i < 2; i++) begin
        int t = rnd(2);
        int s;
        kx_fblock b;
        if (!fe_on[t] || !fe[t].commit_enable || !chance(fe[t].commit_permille)) continue;
        if (cy.cmt_valid[0] && l == 1 && cmt_owner[0] < 0 && cy.cmt_thread[0] == 1'(t)) continue;
        b = fe[t].next_commit(now, skip[t], s);
        if (b == null) continue;
        cy.cmt_valid[l]    = 1'b1;
        cy.cmt_thread[l]   = 1'(t);
        cy.cmt_ftq[l]      = b.ftq;
        cy.cmt_slot[l]     = 1'(s);
        cy.cmt_pc[l]       = b.pc[s];
        cy.cmt_taken[l]    = b.actual[s];
        cy.cmt_backward[l] = b.backward[s];
        cy.cmt_main_dir[l] = b.main_dir[s];
        cmt_block[l]       = b;
        cmt_slot_index[l]  = s;
        cmt_owner[l]       = t;
        skip[t]++;
        break;
      end
    end

    // Flush and register traffic
    if (ctl_random && !paused) begin
      if (!cy.flush_valid && chance(flush_permille)) begin
        cy.flush_valid  = 1'b1;
        cy.flush_kind   = rnd(10) == 0 ? 3 : rnd(3);
        cy.flush_thread = 1'(rnd(2));
        cy.flush_domain = rnd(4);
      end
      if (!cy.flush_valid && cy.rdr_valid && chance(flush_rdr_permille)) begin
        cy.flush_valid  = 1'b1;
        cy.flush_kind   = rnd(3);
        cy.flush_thread = rnd(3) == 0 ? ~cy.rdr_thread : cy.rdr_thread;
        cy.flush_domain = rnd(4);
      end
      if (apb_phase == 0 && apb_q.size() == 0) begin
        if (chance(write_permille)) apb_q.push_back(random_write());
        else if (chance(read_permille)) apb_q.push_back('{write: 1'b0, addr: 4 * rnd(16), data: 0, strb: 0, quiet: 1'b0, prot: 0});
      end
    end
  endfunction

  function kx_apb_op_t random_write();
    kx_apb_op_t op;
    int pick = rnd(12);
    op.write = 1'b1;
    op.strb  = rnd(6) == 0 ? rnd(16) : 15;
    op.quiet = 1'b0;
    op.prot  = 0;

    // Quota drops and idle threads, drawn only under +mode_changes so that
    // the plain random runs keep their streams.
    if (mode_changes && rnd(10) == 0) begin
      cnt_mode_writes++;
      op.strb = 15;
      if (rnd(2) == 0) begin
        op.addr = REG_CTRL;
        op.data = 32'h3F & ~(32'h10 << rnd(2));
        if (rnd(8) == 0) op.data = 32'h0F;
      end else begin
        op.addr = REG_QUOTA;
        op.data = {21'd0, 3'd4, 1'b0, 3'(rnd(3)), 1'b0, 3'(rnd(3))};
      end
      return op;
    end

    case (pick)
      0, 1: begin
        // Both ACTIVE bits stay set here, so a thread set idle by a mode
        // change is brought back by the next CTRL write.
        op.addr = REG_CTRL;
        op.data = 32'h3F;
        if (rnd(4) == 0) op.data[1 + rnd(2)] = 1'b0;
        if (rnd(10) == 0) op.data[3] = 1'b0;
        if (rnd(20) == 0) op.data[0] = 1'b0;
      end
      2: begin
        op.addr = REG_QUOTA;
        op.data = {21'd0, 3'(rnd_range(2, 4)), 8'h22};
      end
      3: begin
        op.addr = REG_TOKEN;
        op.data = {16'd0, 8'(rnd(12)), 4'd0, 4'(rnd_range(1, 15))};
      end
      4: begin
        op.addr = domain_writes ? REG_DOMAIN : REG_ID;
        op.data = {24'd0, 4'(rnd(4)), 4'(rnd(4))};
      end
      5, 6, 7, 8: begin
        op.addr = REG_OVR_CNT0 + 4 * rnd(4);
        op.data = rnd32();
      end
      9: begin
        op.addr = REG_STATUS + 4 * rnd(3);
        op.data = rnd32();
      end
      default: begin
        op.addr = 'h030 + 4 * rnd(1000);
        op.data = rnd32();
      end
    endcase
    op.addr = op.addr & 'hFFF;
    return op;
  endfunction

  // ------------------------------------------------------------------------
  // One clock cycle
  // ------------------------------------------------------------------------

  task step();
    kx_cycle_t c;
    kx_rsp_t   p2;

    propose();
    c = cy;
    if (apb_phase == 0 && apb_q.size() > 0 && !in_reset) begin
      apb_op    = apb_q.pop_front();
      apb_phase = 1;
      apb_wait  = 0;
      if (!apb_op.write) apb_op.data = rnd32();
      apb_op.prot = rnd(8);
    end
    drive(c);

    #4;
    p2 = rsp_pipe[2'(now)];
    if (p2.valid && late_main) begin
      bus.s_main_dir  <= p2.main_dir;
      bus.s_main_conf <= p2.main_conf;
    end
    #3;

    sampled_ready = bus.s_req_ready;
    sampled_busy  = PORTS_ONLY ? 1'b0 : bus.obs_busy;
    check_outputs(c);
    accept(c);
    last_cycle = c;

    clear_cycle();
    @(posedge bus.clk);
    #1;
    now++;
  endtask

  task idle(int n);
    repeat (n) step();
  endtask

  // ------------------------------------------------------------------------
  // Output checks
  // ------------------------------------------------------------------------

  function void check_outputs(input kx_cycle_t c);
    kx_rsp_t exp = rsp_pipe[2'(now)];
    bit      window = in_reset || now == reset_release;
    bit      dbg_hold_may;
    bit      dbg_hold_must;

    if (selftest) begin
      if (exp.valid && !exp.squashed && !window) deliver(exp);
      apb_done = apb_phase == 2;
      apb_rdata = 0;
      if (apb_done && is_debug_read(apb_op)) void'(kx_model_debug_read());
      return;
    end

    if (window) begin
      if (bus.s_req_ready !== 1'b0) err("s_req_ready high during reset or the first cycle after it");
      return;
    end

    // Response
    if (exp.valid && !exp.squashed) begin
      string tx = $sformatf("rsp thread %0d ftq 0x%02x blk 0x%09x", exp.thread, exp.ftq, exp.blk);
      if (bus.m_rsp_valid !== 1'b1) err($sformatf("%s: expected m_rsp_valid 1, seen %b", tx, bus.m_rsp_valid));
      else begin
        if (bus.m_rsp_thread !== exp.thread || bus.m_rsp_ftq !== PTR_W'(exp.ftq))
          err($sformatf("%s: expected thread/ftq %0d/0x%02x, seen %0d/0x%02x", tx, exp.thread, exp.ftq,
                        bus.m_rsp_thread, bus.m_rsp_ftq));
        if (bus.m_rsp_hit !== exp.hit || bus.m_rsp_override !== exp.override_ || bus.m_rsp_loop_dir !== exp.loop_dir)
          err($sformatf("%s main %b/%h: expected hit %b override %b loop_dir %b, seen hit %b override %b loop_dir %b",
                        tx, exp.main_dir, exp.main_conf, exp.hit, exp.override_, exp.loop_dir,
                        bus.m_rsp_hit, bus.m_rsp_override, bus.m_rsp_loop_dir));
      end
    end else if (bus.m_rsp_valid !== 1'b0) begin
      if (exp.valid) err($sformatf("squashed request thread %0d ftq 0x%02x: expected no response, seen m_rsp_valid %b",
                                   exp.thread, exp.ftq, bus.m_rsp_valid));
      else err($sformatf("expected no response, seen m_rsp_valid %b (thread %0d ftq 0x%02x)", bus.m_rsp_valid,
                         bus.m_rsp_thread, bus.m_rsp_ftq));
    end
    if (exp.valid && !exp.squashed) deliver(exp);

    // Commit observations
    seen_retire = 2'b00;
    seen_orphan = 2'b00;
    for (int l = 0; l < 2 && !PORTS_ONLY; l++) begin
      kx_obs_t o = obs_pipe[2'(now)][l];
      string   tx = $sformatf("obs lane %0d for commit thread %0d ftq 0x%02x slot %0d pc 0x%010x", l, o.thread,
                              o.ftq, o.slot, o.pc);
      seen_retire[l] = bus.obs_cmt_valid[l] === 1'b1 && bus.obs_cmt_retire[l] === 1'b1;
      seen_orphan[l] = bus.obs_cmt_valid[l] === 1'b1 && bus.obs_cmt_orphan[l] === 1'b1;
      if (bus.obs_cmt_valid[l] !== o.valid) begin
        err($sformatf("%s: expected obs_cmt_valid %b, seen %b", tx, o.valid, bus.obs_cmt_valid[l]));
        continue;
      end
      if (!o.valid) continue;
      if (bus.obs_cmt_attempt[l] === 1'b1) seen_attempt[o.thread]++;
      if (bus.obs_cmt_retire[l] !== 1'(o.retire) || bus.obs_cmt_orphan[l] !== 1'(o.orphan) ||
          bus.obs_cmt_attempt[l] !== 1'(o.attempt))
        err($sformatf("%s: expected retire %0d orphan %0d attempt %0d, seen %b %b %b", tx, o.retire, o.orphan,
                      o.attempt, bus.obs_cmt_retire[l], bus.obs_cmt_orphan[l], bus.obs_cmt_attempt[l]));
      if (o.retire != 0) begin
        if (bus.obs_cmt_live[l] !== 1'(o.live) || bus.obs_cmt_entry[ENTRY_W*l +: ENTRY_W] !== ENTRY_W'(o.entry))
          err($sformatf("%s: expected live %0d entry %0d, seen %b %0d", tx, o.live, o.entry, bus.obs_cmt_live[l],
                        bus.obs_cmt_entry[ENTRY_W*l +: ENTRY_W]));
        if (o.live != 0 && (bus.obs_cmt_inval[l] !== 1'(o.inval) || bus.obs_cmt_invert[l] !== 1'(o.invert) ||
                            (o.inval == 0 && bus.obs_cmt_count[14*l +: 14] !== 14'(o.count))))
          err($sformatf("%s: expected count %0d inval %0d invert %0d, seen %0d %b %b", tx, o.count, o.inval, o.invert,
                        bus.obs_cmt_count[14*l +: 14], bus.obs_cmt_inval[l], bus.obs_cmt_invert[l]));
      end
      if (o.attempt != 0) begin
        if (bus.obs_cmt_alloc[l] !== 1'(o.alloc))
          err($sformatf("%s: expected alloc %0d, seen %b", tx, o.alloc, bus.obs_cmt_alloc[l]));
        else if (o.alloc != 0 && bus.obs_cmt_alloc_entry[ENTRY_W*l +: ENTRY_W] !== ENTRY_W'(o.alloc_entry))
          err($sformatf("%s: expected alloc_entry %0d, seen %0d", tx, o.alloc_entry, bus.obs_cmt_alloc_entry[ENTRY_W*l +: ENTRY_W]));
      end
    end

    // APB access phase, before ready because a waiting debug read holds it
    check_apb(dbg_hold_may, dbg_hold_must);

    // Ready
    if (bus.s_req_ready !== 1'b1) begin
      bit t = bus.s_req_thread;
      if (bus.s_req_ready !== 1'b0) err($sformatf("s_req_ready is %b", bus.s_req_ready));
      else if (!ready_low_allowed(t) && !dbg_hold_may)
        err($sformatf("s_req_ready low for thread %0d with no rewind, log room and no debug read past DBG_WAIT", t));
      ready_low_cycles++;
      if (c.req_valid) cnt_ready_stall[c.req_thread]++;
    end else if (dbg_hold_must) begin
      err($sformatf("s_req_ready high %0d cycles into a waiting read of DBG_ENTRY, past DBG_WAIT",
                    now - apb_access_start));
    end
  endfunction

  function bit is_debug_read(kx_apb_op_t op);
    return !op.write && (op.addr & 'hFFC) == REG_DBG_ENTRY;
  endfunction

  // Every transfer but a read of DBG_ENTRY completes in its first access
  // cycle. That read takes its snapshot in the first access cycle that
  // follows a cycle without an accepted request or lane 1 commit, and
  // completes in the cycle after the snapshot.
  function void check_apb(output bit hold_may, output bit hold_must);
    bit ready_due;
    bit dbg;
    int waited;

    hold_may  = 1'b0;
    hold_must = 1'b0;
    apb_done  = 1'b0;
    apb_abort = 1'b0;
    if (apb_phase != 2) return;

    if (apb_wait == 0) apb_access_start = now;
    waited = int'(now - apb_access_start);
    dbg    = is_debug_read(apb_op);
    if (dbg) begin
      ready_due = dbg_snap_cycle >= 0;
      if (!ready_due && !prev_req_acc && !prev_l1_acc) dbg_snap_cycle = now;
      hold_may  = waited >= DBG_WAIT;
      hold_must = waited >= DBG_WAIT + 1 && !ready_due;
      if (bus.s_apb_pready !== ready_due)
        err($sformatf("read of DBG_ENTRY %0d cycles into its access phase: expected s_apb_pready %b, seen %b", waited,
                      ready_due, bus.s_apb_pready));
      apb_done = bus.s_apb_pready === 1'b1;
    end else begin
      if (bus.s_apb_pready !== 1'b1)
        err($sformatf("APB %s 0x%03x: s_apb_pready %b in access cycle %0d", apb_op.write ? "write" : "read", apb_op.addr,
                      bus.s_apb_pready, waited));
      apb_done = bus.s_apb_pready === 1'b1;
    end

    if (apb_done) begin
      bit unmapped = (apb_op.addr >> 2) > (REG_LAST >> 2);
      apb_rdata = bus.s_apb_prdata;
      if (is_debug_read(apb_op)) begin
        void'(kx_model_debug_read());
        dbg_exact = apb_op.quiet;
        dbg_reads++;
        if (waited > dbg_max_wait) dbg_max_wait = waited;
        dbg_last_done = now;
        dbg_last_wait = waited;
        dbg_snap_entry = int'(kx_model_reg_read(REG_DBG_INDEX));
      end
      if (bus.s_apb_pslverr !== unmapped)
        err($sformatf("APB %s 0x%03x: expected pslverr %b, seen %b", apb_op.write ? "write" : "read", apb_op.addr,
                      unmapped, bus.s_apb_pslverr));
      if (!apb_op.write) check_read(apb_op, bus.s_apb_prdata);
    end else begin
      apb_wait++;
      if (apb_wait > 256) begin
        err($sformatf("APB %s 0x%03x not completed in 256 access cycles", apb_op.write ? "write" : "read", apb_op.addr));
        apb_abort = 1'b1;
      end
    end
  endfunction

  function bit ready_low_allowed(bit t);
    int occ;
    int reserve = 0;
    if (now <= rewind_end) return 1'b1;
    occ = kx_model_log_occupancy(int'(t));
    for (int d = 1; d <= 2; d++) begin
      kx_rsp_t r = rsp_pipe[2'(now + 2 - longint'(d))];
      if (r.valid && r.thread == t) begin
        reserve += 2;
        if (!r.squashed) occ -= r.records;
      end
    end
    return (LOG_DEPTH - occ - reserve) < 2;
  endfunction

  // Registers are compared where the model defines them: the debug snapshot
  // only when it was taken at a quiet point, and under its defined bits.
  function void check_read(kx_apb_op_t op, int unsigned seen);
    int unsigned exp;
    int unsigned mask;
    int          a = op.addr & 'hFFC;
    if ((op.addr >> 2) > (REG_LAST >> 2)) begin
      if (seen !== 0) err($sformatf("APB read of unmapped 0x%03x: expected 0, seen 0x%08x", op.addr, seen));
      return;
    end
    if (a == REG_STATUS) begin
      if (!op.quiet) return;
      exp = kx_model_reg_read(a);
      if (seen[31:24] !== exp[31:24])
        err($sformatf("STATUS.ORPHAN at quiet point: expected %0d, seen %0d", exp[31:24], seen[31:24]));
      if (seen[0] !== 1'b0 || seen[2:1] !== 2'b00) err($sformatf("STATUS busy/pending at quiet point: seen 0x%08x", seen));
      if (seen[14:8] !== 7'(kx_model_log_occupancy(0)) || seen[22:16] !== 7'(kx_model_log_occupancy(1)))
        err($sformatf("STATUS.OCC at quiet point: expected %0d/%0d, seen %0d/%0d", kx_model_log_occupancy(0),
                      kx_model_log_occupancy(1), seen[14:8], seen[22:16]));
      return;
    end
    if (a == REG_DBG_ENTRY || a == REG_DBG_TRIP || a == REG_DBG_COUNT) begin
      if (a == REG_DBG_ENTRY ? !op.quiet : !dbg_exact) return;
      exp  = kx_model_reg_read(a);
      mask = kx_model_reg_defined(a);
      if ((seen & mask) !== (exp & mask))
        err($sformatf("APB read 0x%03x of entry %0d: expected 0x%08x, seen 0x%08x under mask 0x%08x", a,
                      dbg_snap_entry, exp & mask, seen & mask, mask));
      return;
    end
    if (a > REG_DOMAIN && a != REG_DBG_INDEX && !op.quiet) return;
    exp = kx_model_reg_read(a);
    if (seen !== exp) err($sformatf("APB read 0x%03x%s: expected 0x%08x, seen 0x%08x", a, op.quiet ? " at quiet point" : "",
                                    exp, seen));
  endfunction

  // Slots that log a record: a hitting slot 0, and a hitting slot 1 after a
  // not-taken slot 0
  function int live_hits(kx_rsp_t r, bit [1:0] slot_valid);
    bit final0 = r.override_[0] ? r.loop_dir[0] : r.main_dir[0];
    return int'(r.hit[0]) + int'(r.hit[1] && (!slot_valid[0] || !final0));
  endfunction

  function void watch_start(longint unsigned pc, bit continue_dir);
    watch_pc           = pc;
    watch_on           = 1'b1;
    watch_continue_dir = continue_dir;
    watch_exits        = 0;
    watch_exits_ok     = 0;
    watch_iters        = 0;
    watch_iters_ok     = 0;
  endfunction

  function void watch_commit(input kx_cycle_t c, int l, kx_obs_t o);
    kx_rsp_t r;
    bit      predicted;
    if (!watch_on || c.cmt_pc[l] != watch_pc) return;
    r = last_rsp[c.cmt_thread[l]][pos_of_ftq(c.cmt_ftq[l])];
    predicted = r.override_[c.cmt_slot[l]] && r.loop_dir[c.cmt_slot[l]] == c.cmt_taken[l];
    if (c.cmt_taken[l] != watch_continue_dir) begin
      watch_exits++;
      if (predicted) watch_exits_ok++;
    end else begin
      watch_iters++;
      if (predicted) watch_iters_ok++;
    end
  endfunction

  function void deliver(kx_rsp_t r);
    last_rsp[r.thread][pos_of_ftq(r.ftq)] = r;
    if (fe_on[r.thread]) fe[r.thread].on_response(r.ftq, r.hit, r.override_, r.loop_dir, now);
    if (r.override_[0] || (r.override_[1] && r.records > int'(r.hit[0]))) cnt_override++;
  endfunction

  // ------------------------------------------------------------------------
  // Acceptance and reference model, in the transaction order
  // ------------------------------------------------------------------------

  function void accept(input kx_cycle_t c);
    bit req_ok;
    bit in_rewind;
    int hit;
    int ovr;
    int ldir;

    acc_req = 1'b0;
    acc_obs[0] = '{default: 0};
    acc_obs[1] = '{default: 0};
    rsp_pipe[2'(now + 2)] = '{default: 0};
    obs_pipe[2'(now + 2)][0] = '{default: 0};
    obs_pipe[2'(now + 2)][1] = '{default: 0};

    // Every input of the reset and first cycles is ignored. A setup phase
    // placed in the last reset cycle goes on to its access phase, which the
    // design must ignore as well.
    if (in_reset || now == reset_release) begin
      if (apb_phase == 1 && apb_reset_setup) apb_phase = 2;
      else apb_phase = 0;
      apb_reset_setup = 1'b0;
      apb_wait        = 0;
      dbg_snap_cycle  = -1;
      prev_req_acc    = 1'b0;
      prev_l1_acc     = 1'b0;
      return;
    end

    in_rewind = now <= rewind_end;

    // Flush, kind 3 being a protocol error
    if (c.flush_valid) begin
      if (c.flush_kind == 3) expect_protocol("flush_kind", 1);
      kx_model_flush(c.flush_kind, int'(c.flush_thread), c.flush_domain);
      if (trace) $display("TRACE %0d flush kind %0d t%0d d%0d", now, c.flush_kind, c.flush_thread, c.flush_domain);
      last_activity = now;
    end

    // Prediction
    req_ok = c.req_valid && sampled_ready;
    if (req_ok) begin
      kx_rsp_t r;
      kx_model_predict(int'(c.req_thread), c.req_ftq, c.req_blk, int'(c.req_slot_valid), int'(c.req_slot_off),
                       int'(c.req_main_dir), int'(c.req_main_conf), hit, ovr, ldir);
      r.valid     = 1'b1;
      r.thread    = c.req_thread;
      r.ftq       = c.req_ftq;
      r.hit       = 2'(hit);
      r.override_ = 2'(ovr);
      r.loop_dir  = 2'(ldir);
      r.main_dir  = c.req_main_dir;
      r.main_conf = c.req_main_conf;
      r.squashed  = 1'b0;
      r.records   = live_hits(r, c.req_slot_valid);
      r.blk       = c.req_blk;
      rsp_pipe[2'(now + 2)] = r;
      if (trace) $display("TRACE %0d predict t%0d ftq 0x%02x blk 0x%09x slots %b off 0x%02x main %b/%h: hit %b ovr %b dir %b",
                          now, r.thread, r.ftq, c.req_blk, c.req_slot_valid, c.req_slot_off, r.main_dir, r.main_conf,
                          r.hit, r.override_, r.loop_dir);
      if (r.hit == 2'b11 && c.req_slot_off[7:5] == c.req_slot_off[3:1]) begin
        cnt_both_slots_one_entry++;
        if (r.override_ == 2'b11) cnt_both_one_entry_override++;
        if (r.records == 1) cnt_both_one_entry_slot0_taken++;
      end
      if (r.hit[1] && c.req_slot_valid[0] && r.records == int'(r.hit[0])) cnt_slot1_hit_not_live++;
      acc_req     = 1'b1;
      acc_req_ftq = c.req_ftq;
      last_activity = now;
      if (req_owner >= 0) fe[req_owner].on_accept(now);
    end

    // Redirect, squashing the requests of this cycle and the one before
    if (c.rdr_valid) begin
      int occ_before = kx_model_log_occupancy(int'(c.rdr_thread));
      int removed;
      int bound;
      kx_model_redirect(int'(c.rdr_thread), c.rdr_ftq, int'(c.rdr_slot), int'(c.rdr_mispredict), int'(c.rdr_taken));
      removed = occ_before - kx_model_log_occupancy(int'(c.rdr_thread));
      if (trace) $display("TRACE %0d redirect t%0d ftq 0x%02x slot %0d mp %0d taken %0d: %0d records removed", now,
                          c.rdr_thread, c.rdr_ftq, c.rdr_slot, c.rdr_mispredict, c.rdr_taken, removed);
      if (removed < 0) removed = 0;
      bound = (removed + LOG_BANKS - 1) / LOG_BANKS + 2;
      rewind_end = (rewind_end >= now) ? rewind_end + longint'(bound) : now + longint'(bound);
      for (int d = 0; d <= 1; d++) begin
        int i = int'(2'(now + 2 - longint'(d)));
        if (rsp_pipe[i].valid && rsp_pipe[i].thread == c.rdr_thread && !rsp_pipe[i].squashed) begin
          rsp_pipe[i].squashed = 1'b1;
          kx_model_squash(int'(c.rdr_thread), rsp_pipe[i].ftq);
          cnt_squashed++;
        end
      end
      for (int l = 0; l < 2; l++)
        if (c.cmt_valid[l] && c.cmt_thread[l] == c.rdr_thread && (c.cmt_pc[l] >> 1) == rdr_point_pc(c)) cnt_rdr_cmt_same++;
      last_redirect[c.rdr_thread] = now;
      last_activity = now;
      cnt_redirect++;
      if (rdr_owner >= 0) fe[rdr_owner].on_redirect(c.rdr_ftq, c.rdr_slot, c.rdr_mispredict, c.rdr_taken, now);
      else if (fe_on[c.rdr_thread]) fe[c.rdr_thread].on_redirect(c.rdr_ftq, c.rdr_slot, c.rdr_mispredict, c.rdr_taken, now);
    end

    // Commit lanes
    for (int l = 0; l < 2; l++) begin
      kx_obs_t o;
      if (!c.cmt_valid[l]) continue;
      o.valid  = 1'b1;
      o.thread = c.cmt_thread[l];
      o.ftq    = c.cmt_ftq[l];
      o.slot   = c.cmt_slot[l];
      o.pc     = c.cmt_pc[l];
      kx_model_commit(int'(c.cmt_thread[l]), c.cmt_ftq[l], int'(c.cmt_slot[l]), c.cmt_pc[l], int'(c.cmt_taken[l]),
                      int'(c.cmt_backward[l]), int'(c.cmt_main_dir[l]), o.retire, o.orphan, o.live, o.entry, o.count,
                      o.inval, o.invert, o.attempt, o.alloc, o.alloc_entry);
      obs_pipe[2'(now + 2)][l] = o;
      if (trace) $display("%s", $sformatf({"TRACE %0d commit lane %0d t%0d ftq 0x%02x slot %0d pc 0x%010x taken %0d ",
                                         "back %0d main %0d: retire %0d orphan %0d live %0d entry %0d count %0d inval %0d ",
                                         "invert %0d attempt %0d alloc %0d/%0d"}, now, l, o.thread, o.ftq, o.slot, o.pc,
                                        c.cmt_taken[l], c.cmt_backward[l], c.cmt_main_dir[l], o.retire, o.orphan, o.live,
                                        o.entry, o.count, o.inval, o.invert, o.attempt, o.alloc, o.alloc_entry));
      acc_obs[l] = o;
      if (o.retire != 0 && last_rsp[o.thread][pos_of_ftq(o.ftq)].override_[o.slot]) last_ovr_commit[o.thread] = now;
      if (o.live != 0 && o.inval != 0) cnt_inval++;
      if (o.live != 0 && o.invert != 0) begin
        cnt_invert++;
        if (l == 0 && c.cmt_valid[1] && c.cmt_thread[1] == c.cmt_thread[0] && set_of(c.cmt_pc[1]) == o.entry / 4)
          cnt_invert_two_lanes++;
      end
      watch_commit(c, l, o);
      last_activity = now;
      if (cmt_owner[l] >= 0) fe[cmt_owner[l]].on_commit(cmt_block[l], cmt_slot_index[l], now);
    end
    if (acc_obs[0].alloc != 0 && acc_obs[1].alloc != 0 && acc_obs[0].thread != acc_obs[1].thread &&
        acc_obs[0].alloc_entry / 4 == acc_obs[1].alloc_entry / 4) cnt_same_set_alloc++;

    if (c.flush_valid) begin
      cnt_flush_kind[c.flush_kind & 3]++;
      if (req_ok) cnt_flush_with_req++;
      if (c.cmt_valid != 0) cnt_flush_with_cmt++;
      if (c.rdr_valid) cnt_flush_with_rdr++;
      if (in_rewind) cnt_flush_in_rewind++;
    end

    // Register write completing in this cycle
    if (apb_phase == 2 && apb_abort) begin
      apb_phase      = 0;
      apb_wait       = 0;
      dbg_snap_cycle = -1;
    end else if (apb_phase == 2 && apb_done) begin
      if (apb_op_unmapped()) expect_protocol("apb_unmapped", 1);
      if (apb_op.write && !apb_op_unmapped() && (apb_op.addr & 'hFFC) == REG_CTRL) begin
        if (req_ok) cnt_ctrl_with_req++;
        if (c.cmt_valid != 0) cnt_ctrl_with_cmt++;
      end
      if (apb_op.write && apb_op.strb != 0 && (apb_op.addr & 'hFFC) >= REG_OVR_CNT0 && (apb_op.addr & 'hFFC) <= REG_OVR_OK1) begin
        bit t = 1'((apb_op.addr >> 2) & 1);
        if (c.cmt_valid != 0) cnt_clear_with_cmt++;
        if (now - last_ovr_commit[t] <= 2) cnt_clear_after_ovr++;
      end
      // DBG_INDEX changes no state that a quiet point covers, so the
      // scoreboard can step through the entries at one quiet point.
      if (apb_op.write) begin
        kx_model_reg_write(apb_op.addr, apb_op.data, apb_op.strb);
        if (trace) $display("TRACE %0d write 0x%03x data 0x%08x strb %h", now, apb_op.addr, apb_op.data, apb_op.strb);
        if ((apb_op.addr & 'hFFC) != REG_DBG_INDEX) last_activity = now;
      end
      apb_phase      = 0;
      apb_wait       = 0;
      dbg_snap_cycle = -1;
    end else if (apb_phase == 1) begin
      apb_phase = 2;
    end
    // Response of this cycle, after its commits
    if (rsp_pipe[2'(now)].valid && !rsp_pipe[2'(now)].squashed)
      kx_model_deliver(int'(rsp_pipe[2'(now)].thread), rsp_pipe[2'(now)].ftq);

    prev_req_acc = req_ok;
    prev_l1_acc  = c.cmt_valid[1];

    for (int t = 0; t < 2; t++) if (fe_on[t]) fe[t].retire(now);
  endfunction

  function bit apb_op_unmapped();
    return (apb_op.addr >> 2) > (REG_LAST >> 2);
  endfunction

  function longint unsigned rdr_point_pc(input kx_cycle_t c);
    kx_fblock b = fe_on[c.rdr_thread] ? fe[c.rdr_thread].find(c.rdr_ftq) : null;
    if (b == null) return 64'hFFFF_FFFF_FFFF;
    return b.pc[c.rdr_slot] >> 1;
  endfunction

  // ------------------------------------------------------------------------
  // Reset and quiet points
  // ------------------------------------------------------------------------

  // With busy_first_cycle, first_apb starts its setup phase in the last
  // reset cycle and every input of first_cy is driven in the first cycle.
  kx_cycle_t  first_cy;
  kx_apb_op_t first_apb;

  task do_reset(int cycles, bit busy_first_cycle = 1'b0);
    bus.rst_n <= 1'b0;
    in_reset = 1'b1;
    apb_q.delete();
    apb_phase = 0;
    apb_wait  = 0;
    dbg_exact = 1'b1;
    kx_model_reset();
    kx_gshare_reset();
    clear_pipes();
    for (int t = 0; t < 2; t++) if (fe[t] != null) fe[t].reset();
    repeat (cycles - 1) step();
    if (busy_first_cycle) begin
      apb_op          = first_apb;
      apb_phase       = 1;
      apb_reset_setup = 1'b1;
    end
    step();
    bus.rst_n <= 1'b1;
    in_reset = 1'b0;
    reset_release = now;
    if (busy_first_cycle) cy = first_cy;
    step();
  endtask

  task apb_write(int addr, int unsigned data, int strb = 'hF);
    apb_q.push_back('{write: 1'b1, addr: addr, data: data, strb: strb, quiet: 1'b0, prot: 0});
    while (apb_q.size() > 0 || apb_phase != 0) step();
  endtask

  task apb_read(int addr, bit quiet, output int unsigned data);
    apb_q.push_back('{write: 1'b0, addr: addr, data: 0, strb: 0, quiet: quiet, prot: 0});
    while (apb_q.size() > 0 || apb_phase != 0) step();
    data = apb_rdata;
  endtask

  // The ports-only build finds the end of a rewind through STATUS.BUSY,
  // which is the same as obs_busy.
  task wait_quiet(output bit ok);
    int          waited = 0;
    int unsigned status;
    ok = 1'b0;
    while (waited <= 2000) begin
      if (now - last_activity >= 5 && apb_phase == 0 && apb_q.size() == 0) begin
        if (!PORTS_ONLY && bus.obs_busy === 1'b0) begin
          ok = 1'b1;
          return;
        end
        if (PORTS_ONLY) begin
          apb_read(REG_STATUS, 1'b0, status);
          waited += 2;
          if (status[0] === 1'b0 && now - last_activity >= 5) begin
            ok = 1'b1;
            return;
          end
        end
      end
      step();
      waited++;
    end
    err("no quiet point within 2000 cycles (busy stays high)");
  endtask

  task quiet_check();
    int unsigned data;
    bit          was_paused = paused;
    bit          ok;
    paused = 1'b1;
    wait_quiet(ok);
    if (!ok) begin
      paused = was_paused;
      return;
    end
    if (!selftest && !PORTS_ONLY) compare_entries();
    for (int a = 0; a <= REG_LAST; a += 4) apb_read(a, 1'b1, data);
    apb_read('h040 + 4 * rnd(1000), 1'b1, data);
    debug_sample(PORTS_ONLY ? 16 : 4);
    quiet_checks++;
    paused = was_paused;
  endtask

  function void compare_entries();
    int mismatches = 0;
    for (int e = 0; e < ENTRIES; e++) begin
      int v, t, d, tg, tr, cf, ag, g, sp, cm;
      bit ok;
      int dr;
      kx_model_get_entry(e, v, t, d, tg, tr, cf, ag, g, sp, cm);
      dr = kx_model_entry_dir(e);
      ok = bus.obs_valid[e] === 1'(v) && bus.obs_gen[e] === 1'(g);
      if (ok && v != 0)
        ok = bus.obs_thread[e] === 1'(t) && bus.obs_dir[e] === 1'(dr) && bus.obs_domain[4*e +: 4] === 4'(d) &&
             bus.obs_tag[12*e +: 12] === 12'(tg) &&
             bus.obs_trip[14*e +: 14] === 14'(tr) && bus.obs_conf[3*e +: 3] === 3'(cf) &&
             bus.obs_age[3*e +: 3] === 3'(ag) && bus.obs_spec[14*e +: 14] === 14'(sp) &&
             bus.obs_commit[14*e +: 14] === 14'(cm);
      if (!ok) begin
        mismatches++;
        if (mismatches <= 4)
          err($sformatf({"quiet point entry %0d: expected v%0d g%0d t%0d dir %0d d%0d tag 0x%03x trip %0d conf %0d age %0d ",
                         "spec %0d commit %0d, seen v%0b g%0b t%0b dir %0b d%0d tag 0x%03x trip %0d conf %0d age %0d ",
                         "spec %0d commit %0d"}, e, v, g, t, dr, d, tg, tr, cf, ag, sp, cm, bus.obs_valid[e], bus.obs_gen[e],
                        bus.obs_thread[e], bus.obs_dir[e], bus.obs_domain[4*e +: 4], bus.obs_tag[12*e +: 12],
                        bus.obs_trip[14*e +: 14],
                        bus.obs_conf[3*e +: 3], bus.obs_age[3*e +: 3], bus.obs_spec[14*e +: 14],
                        bus.obs_commit[14*e +: 14]));
      end
    end
    if (mismatches > 4) err($sformatf("quiet point: %0d entries differ in all", mismatches));
  endfunction

  // ------------------------------------------------------------------------
  // Entry state through the debug registers, at a quiet point
  // ------------------------------------------------------------------------

  // DBG_TRIP and DBG_COUNT are read only for an entry that the model holds
  // valid, since the other fields of an invalid entry are unspecified.
  task debug_entry(int e);
    int unsigned data;
    int          v, t, d, tg, tr, cf, ag, g, sp, cm;
    apb_write(REG_DBG_INDEX, e);
    apb_read(REG_DBG_ENTRY, 1'b1, data);
    kx_model_get_entry(e, v, t, d, tg, tr, cf, ag, g, sp, cm);
    if (v != 0) begin
      apb_read(REG_DBG_TRIP, 1'b1, data);
      apb_read(REG_DBG_COUNT, 1'b1, data);
    end
    dbg_entries_read++;
  endtask

  task debug_all();
    bit was_paused = paused;
    bit ok;
    if (selftest) return;
    paused = 1'b1;
    wait_quiet(ok);
    for (int e = 0; e < ENTRIES && ok; e++) debug_entry(e);
    paused = was_paused;
  endtask

  // Half of the sample is drawn from the entries that the model holds valid.
  // The draw uses $urandom, so that the stimulus stream of a seed is the same
  // with and without the sample.
  task debug_sample(int n);
    int valid_list [$];
    if (selftest) return;
    for (int e = 0; e < ENTRIES; e++) begin
      int v, t, d, tg, tr, cf, ag, g, sp, cm;
      kx_model_get_entry(e, v, t, d, tg, tr, cf, ag, g, sp, cm);
      if (v != 0) valid_list.push_back(e);
    end
    for (int i = 0; i < n; i++) begin
      if (i % 2 == 0 && valid_list.size() > 0) debug_entry(valid_list[$urandom_range(valid_list.size() - 1)]);
      else debug_entry(int'($urandom_range(ENTRIES - 1)));
    end
  endtask

  // A check that reads the observation nets cannot run in the ports-only
  // build, so it fails there.
  function bit obs_missing(string what);
    if (!PORTS_ONLY) return 1'b0;
    err($sformatf("%s reads the observation nets, which the ports-only build does not have", what));
    return 1'b1;
  endfunction

  // ------------------------------------------------------------------------
  // Front-end setup and traffic loops
  // ------------------------------------------------------------------------

  function void make_front_end(int t, kx_program p);
    prog[t]  = p;
    fe[t]    = new(t, p);
    fe_on[t] = 1'b1;
  endfunction

  function kx_program random_program(int loops, int trip_lo, int trip_hi, int big_permille, int big_hi);
    kx_program p = new(64'({2'(rnd(4)), 32'(rnd32())} & 34'h3_FFFF_FF00));
    p.generate_kernel(loops, trip_lo, trip_hi, big_permille, big_hi);
    return p;
  endfunction

  // Run traffic for a number of cycles, with quiet checks every period
  task traffic(int cycles, int quiet_period);
    longint start = now;
    longint last_progress = now;
    int     commits = total_commits();
    while (now - start < longint'(cycles)) begin
      step();
      if (total_commits() != commits) begin
        commits = total_commits();
        last_progress = now;
      end else if (now - last_progress > 5000 && !fe_idle()) begin
        err("no commit for 5000 cycles with blocks in flight");
        return;
      end
      if (quiet_period > 0 && (now - start) % longint'(quiet_period) == 0) quiet_check();
    end
  endtask

  // Stop fetching and let every block in flight commit
  task drain(int limit);
    bit fetch_was [2];
    int waited = 0;
    for (int t = 0; t < 2; t++) if (fe_on[t]) begin
      fetch_was[t] = fe[t].fetch_enable;
      fe[t].fetch_enable = 1'b0;
    end
    while (!fe_idle()) begin
      step();
      waited++;
      if (waited > limit) begin
        err($sformatf("blocks still in flight after %0d drain cycles", limit));
        break;
      end
    end
    for (int t = 0; t < 2; t++) if (fe_on[t]) fe[t].fetch_enable = fetch_was[t];
  endtask

  function int total_commits();
    int n = 0;
    for (int t = 0; t < 2; t++) if (fe_on[t]) n += fe[t].commits_done;
    return n;
  endfunction

  function bit fe_idle();
    for (int t = 0; t < 2; t++) if (fe_on[t] && !fe[t].idle()) return 1'b0;
    return 1'b1;
  endfunction

  task finish_test();
    drain(20000);
    quiet_check();
    debug_all();
    for (int t = 0; t < 2; t++) if (fe_on[t])
      figure($sformatf("thread%0d blocks=%0d commits=%0d mispredicts=%0d redirects=%0d", t, fe[t].blocks_fetched,
                       fe[t].commits_done, fe[t].mispredicts, fe[t].redirects_done));
    figure($sformatf("cycles=%0d overrides=%0d redirects=%0d squashed=%0d quiet_checks=%0d", now, cnt_override,
                     cnt_redirect, cnt_squashed, quiet_checks));
    figure($sformatf("debug reads=%0d entries_compared=%0d longest_wait=%0d", dbg_reads, dbg_entries_read,
                     dbg_max_wait));
    check_no_orphans();
    if (mode_changes) begin
      figure($sformatf("mode_changes written=%0d", cnt_mode_writes));
      if (cnt_mode_writes == 0) err("corner not reached: +mode_changes given, but no mode change was written");
    end
  endtask

  // The front ends commit in program order, so an orphan in the model means a
  // testbench fault rather than a design fault.
  function void check_no_orphans();
    int unsigned status = kx_model_reg_read(REG_STATUS);
    if (status[31:24] != 0) err($sformatf("testbench made %0d orphan records in the model", status[31:24]));
  endfunction

  `include "kx_tests.svh"
  `include "kx_tests_iso.svh"
  `include "kx_tests_work.svh"
  `include "kx_tests_mut.svh"
  `include "kx_tests_err.svh"
  `include "kx_tests_dir.svh"
  `include "kx_tests_toggle.svh"
  `include "kx_tests_orphan.svh"
  `include "kx_tests_chain.svh"
  `include "kx_tests_count.svh"

  // ------------------------------------------------------------------------
  // Entry
  // ------------------------------------------------------------------------

  task run();
    kx_model_init(SETS, FTQ_DEPTH, LOG_DEPTH);
    kx_gshare_init(12, 10);
    bus.rst_n <= 1'b0;
    @(posedge bus.clk);
    #1;
    dispatch();
    verdict();
    $finish;
  endtask
endclass
