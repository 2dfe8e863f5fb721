// ==========================================================================
// kx_uc_bench.svh : Kalix-UC cycle runner, stimulus and test dispatch
// ==========================================================================

class kx_uc_bench;
  virtual kx_uc_bus bus;
  kx_uc_driver      drv;
  kx_uc_monitor     mon;
  kx_uc_scoreboard  sb;

  string            test_name;
  string            name;
  int unsigned      seed;
  longint           now;
  bit               rst_n;

  // Inputs of the next cycle, set by tests before step()
  kx_uc_cycle_t     cy;
  kx_uc_cycle_t     last_cy;
  kx_uc_sample_t    smp;

  // Queued stimulus
  kx_uc_req_t       req_q [$];
  kx_uc_beat_t      beat_q0 [$];
  kx_uc_beat_t      beat_q1 [$];
  kx_uc_beat_t      run_beats [$];
  kx_uc_apb_t       apb_q [$];
  kx_uc_apb_t       apb_cur;
  int               apb_phase;
  bit               req_from_q;
  int               ftq_next [2];
  kx_uc_req_t       req_by_ftq [128];

  // Response backpressure
  int               ready_permille;
  int               stall_max;
  int               stall_run;
  bit               hold_ready_low;

  // Random traffic (per mille per cycle)
  bit               traffic;
  bit               traffic_thread [2];
  int               p_req;
  int               p_fill;
  int               p_fill_miss;
  int               p_inv;
  int               p_flush;
  int               p_rdr;
  int               p_read;
  int               p_mode;
  int               p_wait;
  int               p_bad_ticket;
  int               p_cross;
  bit               rdr_thread_mask [2];
  bit               flush_thread_mask [2];
  longint unsigned  pool [$];
  int               entries [$];
  kx_uc_req_t       recent [$];
  int               p_recent;
  int               p_clear;
  int               p_err;
  int               p_truncate;
  int               p_length;
  int               p_odd;
  int               mode_cur;
  longint           last_ctrl_write;

  // Scenario checks of directed tests
  int               scenario_errors;
  string            scenario_first;

  function new(virtual kx_uc_bus b, string t, int unsigned s);
    string suffix;
    bus            = b;
    test_name      = t;
    seed           = s;
    name           = $sformatf("%s_s%0d", t, s);
    // Build tag of the run, for example _macro256
    if ($value$plusargs("suffix=%s", suffix)) name = {name, suffix};
    run_name       = name;
    rng_seed(s);
    drv            = new(b);
    mon            = new(b);
    sb             = new();
    now            = 0;
    rst_n          = 1'b0;
    ready_permille = 1000;
    stall_max      = 6;
    mode_cur       = 3;
    last_ctrl_write = -100;
    for (int t = 0; t < 2; t++) begin
      traffic_thread[t]    = 1'b1;
      rdr_thread_mask[t]   = 1'b1;
      flush_thread_mask[t] = 1'b1;
    end
    clear_cycle();
  endfunction

  function void clear_cycle();
    cy = '{default: 0};
  endfunction

  // ------------------------------------------------------------------------
  // Checks
  // ------------------------------------------------------------------------

  function void expect_that(bit condition, string text);
    if (condition) return;
    scenario_errors++;
    if (scenario_errors == 1) scenario_first = text;
    $display("[%0d] SCENARIO %s", now, text);
  endfunction

  function void announce_protocol(string flag);
    $display("EXPECT_PROTOCOL %s", flag);
  endfunction

  // ------------------------------------------------------------------------
  // One clock cycle
  // ------------------------------------------------------------------------

  function bit beat_ready(ref kx_uc_beat_t q[$]);
    return q.size() > 0 && q[0].not_before <= now;
  endfunction

  task step();
    kx_uc_cycle_t c;

    if (traffic && rst_n) gen_traffic();
    c = cy;

    // Request at the head of the queue, held until accepted
    req_from_q = 1'b0;
    if (!c.req_valid && req_q.size() > 0 && rst_n) begin
      c.req_valid = 1'b1;
      c.req       = req_q[0];
      req_from_q  = 1'b1;
    end

    // One beat per cycle, threads in random order
    if (!c.fill_valid && rst_n) begin
      bit r0 = beat_ready(beat_q0);
      bit r1 = beat_ready(beat_q1);
      if (r0 && (!r1 || chance(500))) begin
        c.fill_valid = 1'b1;
        c.beat       = beat_q0.pop_front();
      end else if (r1) begin
        c.fill_valid = 1'b1;
        c.beat       = beat_q1.pop_front();
      end
    end

    // APB setup and access phases
    if (apb_phase == 0 && apb_q.size() > 0 && rst_n && !c.apb_psel) begin
      apb_cur   = apb_q.pop_front();
      apb_phase = 1;
    end
    if (apb_phase != 0) begin
      c.apb_psel    = 1'b1;
      c.apb_penable = apb_phase == 2;
      c.apb         = apb_cur;
    end

    // Response ready with bounded stalls
    if (hold_ready_low) c.rsp_ready = 1'b0;
    else if (stall_run >= stall_max) c.rsp_ready = 1'b1;
    else c.rsp_ready = chance(ready_permille);
    stall_run = c.rsp_ready ? 0 : stall_run + 1;

    drv.drive(c, rst_n);
    if (probe_ready) begin
      #2;
      probe(c);
      drv.drive(c, rst_n);
      #4;
    end else #7;
    smp = mon.sample();
    sb.process(c, smp);

    if (sb.accepted) begin
      if (req_from_q) void'(req_q.pop_front());
      req_by_ftq[64*c.req.thread+c.req.ftq] = c.req;
    end
    if (apb_phase == 1) apb_phase = 2;
    else if (apb_phase == 2 || !rst_n) apb_phase = 0;
    if (c.apb_psel && c.apb_penable && c.apb.write && (c.apb.addr & 'hFFC) == REG_CTRL)
      last_ctrl_write = now;
    if (traffic && rst_n) traffic_after();

    last_cy = c;
    clear_cycle();
    @(posedge bus.clk);
    #1;
    now++;
  endtask

  task idle(int n);
    repeat (n) step();
  endtask

  // ------------------------------------------------------------------------
  // Reset
  // ------------------------------------------------------------------------

  // Inputs keep random values while rst_n is low, because the block must
  // ignore them.
  task reset(int cycles);
    bit keep = traffic;
    traffic = 1'b0;
    req_q.delete();
    beat_q0.delete();
    beat_q1.delete();
    apb_q.delete();
    apb_phase = 0;
    rst_n     = 1'b0;
    repeat (cycles) begin
      cy.req_valid   = chance(500);
      cy.req.addr    = rnd64();
      cy.fill_valid  = chance(500);
      cy.beat.count  = rnd(8);
      cy.beat.first  = 1'(rnd(2));
      cy.beat.last   = 1'(rnd(2));
      cy.inv_valid   = chance(300);
      cy.flush_valid = chance(300);
      cy.rdr_valid   = chance(300);
      cy.apb_psel    = chance(300);
      cy.apb_penable = cy.apb_psel;
      cy.apb.write   = 1'(rnd(2));
      cy.apb.addr    = REG_CTRL;
      step();
    end
    rst_n    = 1'b1;
    mode_cur = 3;
    step();
    expect_that(!smp.req_ready, "s_req_ready high in the first cycle after reset");
    traffic = keep;
  endtask

  // ------------------------------------------------------------------------
  // Stimulus helpers
  // ------------------------------------------------------------------------

  function int next_ftq(bit thread);
    int f = ftq_next[thread];
    ftq_next[thread] = (f + 1) % 64;
    return f;
  endfunction

  function void request(bit thread, longint unsigned addr, int entry, int exit_off);
    kx_uc_req_t r;
    r.thread   = thread;
    r.ftq      = next_ftq(thread);
    r.addr     = addr;
    r.entry    = entry;
    r.exit_off = exit_off;
    req_q.push_back(r);
  endfunction

  function int epoch_of(bit thread);
    return thread ? int'(bus.m_epoch[15:8]) : int'(bus.m_epoch[7:0]);
  endfunction

  // Micro-ops of one run into run_beats: instructions of 2 or 4 bytes from
  // the entry, 1 to 3 micro-ops each, up to uops micro-ops, split into lines
  // of at most per_line micro-ops. Upper windows keep the end within 32.
  function void gen_run(bit thread, longint unsigned addr, int entry, int ticket, int uops, int per_line);
    longint unsigned pay [$];
    int              offs [$];
    int              off = entry;
    int              end_off = entry + 2;
    bit              upper = addr[0];
    int              counts [$];
    int              n, k;

    bit bytes = chance(p_odd);
    while (pay.size() < uops && off <= 31) begin
      // Instructions of 2 or 4 bytes, or of 1 to 7 bytes at any offset
      int len = bytes ? rnd_range(1, 7) : (chance(400) ? 2 : 4);
      int ops = chance(700) ? 1 : (chance(600) ? 2 : 3);
      int slots = (32 - off) / 4;
      int need = uops - pay.size();
      // More micro-ops per instruction when the window would run out
      if (slots < 1) slots = 1;
      if (need > slots * ops) ops = (need + slots - 1) / slots;
      if (ops > 3) ops = 3;
      if (upper && off + len > 32) begin
        if (off + 2 <= 32) len = 32 - off;
        else if (off + 1 <= 32) len = 1;
        else break;
      end
      for (int j = 0; j < ops && pay.size() < uops; j++) begin
        pay.push_back(rnd64());
        offs.push_back(off);
      end
      end_off = off + len;
      off += len;
    end
    gen_beats(thread, addr, entry, ticket, pay, offs, end_off, per_line);
  endfunction

  function void gen_beats(bit thread, longint unsigned addr, int entry, int ticket, longint unsigned pay[$],
                          int offs[$], int end_off, int per_line);
    int n = pay.size();
    int idx = 0;
    int lines;
    run_beats.delete();
    if (per_line < 1) per_line = 1;
    lines = (n + per_line - 1) / per_line;
    if (lines < 1) lines = 1;
    for (int l = 0; l < lines; l++) begin
      kx_uc_beat_t b;
      b = '{default: 0};
      b.thread  = thread;
      b.first   = l == 0;
      b.last    = l == lines - 1;
      b.addr    = addr;
      b.entry   = entry;
      b.ticket  = ticket;
      b.end_off = end_off;
      b.count   = 0;
      while (b.count < per_line && idx < n) begin
        b.uop[b.count] = pay[idx];
        b.off[b.count] = offs[idx];
        b.count++;
        idx++;
      end
      run_beats.push_back(b);
    end
  endfunction

  // Queue run_beats for a thread, the first at cycle start, the rest after
  // gaps of 0 to max_gap cycles.
  function void schedule(bit thread, longint start, int max_gap);
    longint t = start;
    foreach (run_beats[i]) begin
      run_beats[i].not_before = t;
      if (thread) beat_q1.push_back(run_beats[i]);
      else beat_q0.push_back(run_beats[i]);
      t += 1 + rnd(max_gap + 1);
    end
  endfunction

  // A run of the given size with the current epoch as its ticket
  function void fill(bit thread, longint unsigned addr, int entry, int uops, int per_line = 6, int delay = 0,
                     int max_gap = 0);
    gen_run(thread, addr, entry, epoch_of(thread), uops, per_line);
    schedule(thread, now + delay, max_gap);
  endfunction

  function bit beats_pending();
    return beat_q0.size() > 0 || beat_q1.size() > 0;
  endfunction

  task wait_beats();
    while (beats_pending()) step();
  endtask

  // Until every queued run has installed or dropped
  task wait_installed(int limit = 2000);
    int n = 0;
    while ((beats_pending() || kx_uc_model_installs_queued() > 0) && n < limit) begin
      step();
      n++;
    end
    expect_that(n < limit, "installs did not finish");
  endtask

  task wait_responses(int limit = 2000);
    int n = 0;
    while ((req_q.size() > 0 || kx_uc_model_pending() > 0) && n < limit) begin
      step();
      n++;
    end
    expect_that(n < limit, "responses did not drain");
  endtask

  task wait_quiet(int limit = 4000);
    int n = 0;
    while (!(req_q.size() == 0 && !beats_pending() && apb_phase == 0 && apb_q.size() == 0 &&
             kx_uc_model_quiet()) && n < limit) begin
      step();
      n++;
    end
    if (n >= limit)
      sb.err($sformatf("block did not drain in %0d cycles: %0d responses, %0d installs, open %0d/%0d", limit,
                       kx_uc_model_pending(), kx_uc_model_installs_queued(), kx_uc_model_open_state(0),
                       kx_uc_model_open_state(1)));
  endtask

  task reg_read(int addr, output int unsigned data);
    kx_uc_apb_t op;
    op.write = 1'b0;
    op.addr  = addr;
    op.data  = 0;
    apb_q.push_back(op);
    while (apb_q.size() > 0 || apb_phase != 0) begin
      step();
      if (sb.read_done) data = sb.read_data;
    end
  endtask

  task reg_write(int addr, int unsigned data);
    kx_uc_apb_t op;
    op.write = 1'b1;
    op.addr  = addr;
    op.data  = data;
    apb_q.push_back(op);
    while (apb_q.size() > 0 || apb_phase != 0) step();
    if ((addr & 'hFFC) == REG_CTRL) mode_cur = int'((data >> 1) & 3);
  endtask

  task ctrl(int en, int active, bit clear = 1'b0);
    reg_write(REG_CTRL, (clear ? 'h100 : 0) | (active << 1) | en);
    idle(2);
  endtask

  function int unsigned model_reg(int addr);
    return kx_uc_model_reg(addr);
  endfunction

  task invalidate(longint unsigned line);
    cy.inv_valid = 1'b1;
    cy.inv_line  = line;
    step();
  endtask

  task flush(bit all, bit thread);
    cy.flush_valid  = 1'b1;
    cy.flush_all    = all;
    cy.flush_thread = thread;
    step();
  endtask

  task redirect(bit thread);
    cy.rdr_valid  = 1'b1;
    cy.rdr_thread = thread;
    step();
  endtask

  // Every register, compared with the model by the scoreboard
  task read_all();
    int unsigned v;
    for (int a = 0; a <= REG_INV_LINES; a += 4) reg_read(a, v);
    for (int t = 0; t < 2; t++) for (int a = 'h40; a <= 'h6C; a += 4) reg_read(a + 'h40 * t, v);
  endtask

  // ------------------------------------------------------------------------
  // Random traffic
  // ------------------------------------------------------------------------

  function void make_pool(int sets_used, int tags_used);
    int sets [$];
    pool.delete();
    for (int s = 0; s < sets_used; s++) sets.push_back(rnd(SETS));
    // Both windows of some lines, so that one invalidation meets two sets
    for (int g = 0; g < tags_used; g++) begin
      longint unsigned tag = {rnd32(), rnd32()} & ((64'd1 << (39 - SET_W)) - 1);
      foreach (sets[s]) pool.push_back(window(tag, sets[s]));
      pool.push_back(window(tag, sets[0] ^ 1));
    end
    entries.delete();
    entries.push_back(0);
    entries.push_back(4);
    entries.push_back(8);
    entries.push_back(20);
    if (p_odd > 0) begin
      entries.push_back(3);
      entries.push_back(17);
      entries.push_back(31);
    end
  endfunction

  function void traffic_defaults();
    traffic        = 1'b1;
    p_req          = 400;
    p_fill         = 40;
    p_fill_miss    = 500;
    p_inv          = 4;
    p_flush        = 1;
    p_rdr          = 6;
    p_read         = 10;
    p_mode         = 0;
    p_wait         = 1;
    p_bad_ticket   = 10;
    p_cross        = 20;
    p_recent       = 500;
    p_clear        = 1;
    p_err          = 0;
    p_truncate     = 0;
    p_length       = 5;
    p_odd          = 0;
    ready_permille = 750;
    p_odd          = 300;
    if (pool.size() == 0) make_pool(4, 5);
  endfunction

  function void random_fill(bit thread, longint unsigned addr, int entry);
    int ticket = epoch_of(thread);
    int uops   = chance(200) ? rnd_range(13, 18) : rnd_range(1, 12);
    int per    = chance(700) ? 6 : rnd_range(3, 6);
    if (chance(p_bad_ticket)) ticket = (ticket + 255) & 255;
    // Now and then more than 18 micro-ops, dropped at the fourth beat
    if (chance(p_length)) uops = rnd_range(19, 24);
    gen_run(thread, addr, entry, ticket, uops, per);
    if (run_beats.size() > 3 && uops <= 18) begin
      // Re-split at six per line to stay within three lines
      longint unsigned pay [$];
      int offs [$];
      foreach (run_beats[i]) for (int j = 0; j < run_beats[i].count; j++) begin
        pay.push_back(run_beats[i].uop[j]);
        offs.push_back(run_beats[i].off[j]);
      end
      gen_beats(thread, addr, entry, ticket, pay, offs, run_beats[0].end_off, 6);
    end
    // Now and then a last instruction that crosses the line,
    if (addr[0] && chance(p_cross)) run_beats[run_beats.size()-1].end_off = rnd_range(33, 36);
    // and an end far into the upper window, which a lower window may have
    if (!addr[0] && chance(p_cross))
      run_beats[run_beats.size()-1].end_off = rnd_range(run_beats[run_beats.size()-1].end_off, 63);
    if (chance(p_err)) break_run();
    // A run without its last beat is left open for the next first beat
    if (run_beats.size() > 1 && chance(p_truncate)) void'(run_beats.pop_back());
    schedule(thread, now + rnd(4), 2);
    begin
      kx_uc_req_t r;
      r.thread   = thread;
      r.addr     = addr;
      r.entry    = entry;
      r.ftq      = 0;
      r.exit_off = 31;
      recent.push_back(r);
      if (recent.size() > 12) void'(recent.pop_front());
    end
  endfunction

  // One protocol error of interface section 12 in run_beats
  function void break_run();
    int b = rnd(run_beats.size());
    case (rnd(5))
      0: run_beats[b].count = chance(500) ? 0 : 7;
      1: if (run_beats[b].count > 1) begin
           run_beats[b].off[run_beats[b].count-1] = 0;
           run_beats[b].off[0] = 31;
         end else run_beats[b].count = 0;
      2: run_beats[0].entry = (run_beats[0].entry + 1 + rnd(30)) % 32;
      3: run_beats[run_beats.size()-1].end_off = run_beats[run_beats.size()-1].off[
             run_beats[run_beats.size()-1].count - 1] - rnd(2);
      default: void'(run_beats.pop_front());
    endcase
  endfunction

  function bit thread_beats_empty(bit thread);
    return thread ? beat_q1.size() == 0 : beat_q0.size() == 0;
  endfunction

  function void gen_traffic();
    bit t;

    if (req_q.size() < 2 && chance(p_req)) begin
      t = 1'(rnd(2));
      if (recent.size() > 0 && chance(p_recent)) begin
        // A key filled a short while ago, so that hits meet kills and fills
        kx_uc_req_t r = recent[rnd(recent.size())];
        if (traffic_thread[r.thread])
          request(r.thread, r.addr, r.entry, chance(500) ? 31 : rnd_range(r.entry, 31));
      end else if (traffic_thread[t]) begin
        longint unsigned a = pool[rnd(pool.size())];
        int e = entries[rnd(entries.size())];
        request(t, a, e, chance(500) ? 31 : rnd_range(e, 31));
      end
    end

    t = 1'(rnd(2));
    if (traffic_thread[t] && thread_beats_empty(t) && chance(p_fill))
      random_fill(t, pool[rnd(pool.size())], entries[rnd(entries.size())]);

    if (chance(p_inv)) begin
      cy.inv_valid = 1'b1;
      cy.inv_line  = line_of(pool[rnd(pool.size())]);
    end
    if (chance(p_flush)) begin
      cy.flush_valid  = 1'b1;
      cy.flush_all    = chance(300);
      cy.flush_thread = 1'(rnd(2));
      if (!cy.flush_all && !flush_thread_mask[cy.flush_thread]) cy.flush_valid = 1'b0;
      if (cy.flush_all && !(flush_thread_mask[0] && flush_thread_mask[1])) cy.flush_valid = 1'b0;
    end
    if (chance(p_rdr)) begin
      cy.rdr_valid  = 1'b1;
      cy.rdr_thread = 1'(rnd(2));
      if (!rdr_thread_mask[cy.rdr_thread]) cy.rdr_valid = 1'b0;
    end
    if (apb_q.size() == 0 && apb_phase == 0) begin
      if (chance(p_read)) begin
        kx_uc_apb_t op;
        int regs [] = '{REG_STATUS, REG_INV_COUNT, REG_INV_LINES, REG_CTRL, REG_FILL_WAIT};
        op.write = 1'b0;
        op.data  = 0;
        op.addr  = chance(300) ? regs[rnd(regs.size())] : ('h40 + 'h40 * rnd(2) + 4 * rnd(12));
        apb_q.push_back(op);
      end else if (chance(p_wait)) begin
        kx_uc_apb_t op;
        op.write = 1'b1;
        op.addr  = REG_FILL_WAIT;
        op.data  = rnd(16);
        apb_q.push_back(op);
      end else if (chance(p_clear)) begin
        kx_uc_apb_t op;
        op.write = 1'b1;
        op.addr  = REG_CTRL;
        op.data  = 'h101 | (mode_cur << 1);
        apb_q.push_back(op);
      end else if (chance(p_mode)) begin
        kx_uc_apb_t op;
        // Any other ACTIVE value, 00 acting as both
        int next = (mode_cur + 1 + rnd(3)) & 3;
        op.write = 1'b1;
        op.addr  = REG_CTRL;
        op.data  = (next << 1) | 1;
        mode_cur = next;
        apb_q.push_back(op);
      end
    end
  endfunction

  // A miss of a thread with no fill in flight fetches and fills its run
  function void traffic_after();
    if (sb.handshake && !sb.delivered.hit && chance(p_fill_miss)) begin
      kx_uc_req_t r = req_by_ftq[64*sb.delivered.thread+sb.delivered.ftq];
      if (traffic_thread[r.thread] && thread_beats_empty(r.thread) && r.exit_off >= r.entry)
        random_fill(r.thread, r.addr, r.entry);
    end
  endfunction

  // ------------------------------------------------------------------------
  // Tests
  // ------------------------------------------------------------------------

  `include "kx_uc_tests.svh"
  `include "kx_uc_tests_find.svh"
  `include "kx_uc_tests_err.svh"
  `include "kx_uc_tests_rand.svh"
  `include "kx_uc_tests_review.svh"
  `include "kx_uc_tests_work.svh"
  `include "kx_uc_tests_mut.svh"
  `include "kx_uc_tests_reset.svh"
  `include "kx_uc_tests_toggle.svh"

  // ------------------------------------------------------------------------
  // Entry
  // ------------------------------------------------------------------------

  task verdict();
    if (!verdict_done) begin
      verdict_done = 1'b1;
      if (sb.errors == 0 && scenario_errors == 0)
        $display("PASS %s (%0d cycles, %0d responses, %0d hits)", name, now, sb.responses, sb.hits);
      else if (sb.errors != 0)
        $display("FAIL %s %0d errors, first: %s", name, sb.errors, sb.first_error);
      else $display("FAIL %s scenario not reached: %s", name, scenario_first);
    end
  endtask

  task run();
    bit found;
    kx_uc_model_init(SETS, FILL_LINES, FILL_RUNS);
    bus.rst_n <= 1'b0;
    @(posedge bus.clk);
    #1;
    if (reset_checked_test(test_name)) reset_checked(4, 1);
    else reset(4);
    dispatch_run(test_name, found);
    if (!found) begin
      verdict_done = 1'b1;
      $display("FAIL %s unknown test", name);
      $finish;
    end
    traffic = 1'b0;
    wait_quiet();
    read_all();
    wait_quiet();
    verdict();
    $finish;
  endtask
endclass
