// ==========================================================================
// kx_uc_tests_work.svh : Kalix-UC kernel block stream replay
// ==========================================================================

  // ------------------------------------------------------------------------
  // Block streams
  // ------------------------------------------------------------------------

  typedef struct {
    longint unsigned window;
    int              entry;
    int              exit_off;
    int              fill_end;
    int              first;
    int              insns;
    int              uops;
  } wl_shape_t;

  typedef struct {
    int              offset;
    bit              fill;
    int              mark;
    int              count;
    longint unsigned pay [3];
  } wl_insn_t;

  typedef struct {
    bit              inval;
    int              arg;
    longint unsigned line;
    bit              fresh;
  } wl_item_t;

  typedef struct {
    int              shape;
    bit              fresh;
    int              ticket;
    int              delivered;
  } wl_flight_t;

  wl_shape_t  wl_shapes [2][$];
  wl_insn_t   wl_insns  [2][$];
  wl_item_t   wl_trace  [2][$];
  wl_flight_t wl_flight [2][$];
  string      wl_kernel [2];
  bit         wl_has_edge [2];

  // Thread 1 runs from its own physical image 4 GiB above thread 0, so the
  // two kernels never share a line and an invalidation of one thread's
  // code never matches the other thread's lines.
  localparam longint unsigned WL_WINDOW_BASE = 64'h1 << 27;
  localparam longint unsigned WL_LINE_BASE   = 64'h1 << 26;

  function string wl_name(string path);
    int first = 0;
    int last  = path.len() - 1;
    for (int i = 0; i < path.len(); i++) if (path[i] == "/") first = i + 1;
    for (int i = path.len() - 1; i > first; i--)
      if (path[i] == ".") begin
        last = i - 1;
        break;
      end
    return path.substr(first, last);
  endfunction

  // At most limit blocks are read when limit is positive. Every line must
  // parse whole and every block must name a shape already defined.
  function bit wl_load(bit thread, string path, int limit);
    int fd;
    int line_no = 0;
    int blocks  = 0;
    int open_insns = 0;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      sb.err($sformatf("cannot open block stream %s", path));
      return 1'b0;
    end
    forever begin
      string           line;
      string           tag;
      int              items;
      int              a, b, c, d, e;
      longint unsigned w, p0, p1, p2;

      if (limit > 0 && blocks >= limit && open_insns == 0) break;
      if ($fgets(line, fd) == 0) break;
      line_no++;
      tag = line.substr(0, 0);

      if (tag == "s") begin
        wl_shape_t s;
        items = $sscanf(line, "s %d %h %d %d %d %d", a, w, b, c, d, e);
        if (items != 6 || a != wl_shapes[thread].size() || open_insns != 0 || b > 31 || c > 31 || b > c ||
            d > 63 || e < 1 || e > 16) begin
          sb.err($sformatf("%s line %0d: bad shape \"%s\"", path, line_no, line.substr(0, line.len() - 2)));
          $fclose(fd);
          return 1'b0;
        end
        s.window   = w + (thread ? WL_WINDOW_BASE : 64'd0);
        s.entry    = b;
        s.exit_off = c;
        s.fill_end = d;
        s.first    = wl_insns[thread].size();
        s.insns    = e;
        s.uops     = 0;
        wl_shapes[thread].push_back(s);
        open_insns = e;
      end else if (tag == "u") begin
        wl_insn_t u;
        items = $sscanf(line, "u %d %d %d %d %h %h %h", a, b, c, d, p0, p1, p2);
        if (items != 7 || open_insns == 0 || a > 31 || b > 1 || c > 2 || d < 1 || d > 3) begin
          sb.err($sformatf("%s line %0d: bad instruction \"%s\"", path, line_no, line.substr(0, line.len() - 2)));
          $fclose(fd);
          return 1'b0;
        end
        u.offset = a;
        u.fill   = 1'(b);
        u.mark   = c;
        if (c == 2) wl_has_edge[thread] = 1'b1;
        u.count  = d;
        u.pay[0] = p0;
        u.pay[1] = p1;
        u.pay[2] = p2;
        wl_insns[thread].push_back(u);
        wl_shapes[thread][wl_shapes[thread].size()-1].uops += d;
        open_insns--;
      end else if (tag == "b") begin
        wl_item_t it;
        items = $sscanf(line, "b %d %d", a, b);
        if (items != 2 || open_insns != 0 || a < 0 || a >= wl_shapes[thread].size() || b > 1) begin
          sb.err($sformatf("%s line %0d: bad block \"%s\"", path, line_no, line.substr(0, line.len() - 2)));
          $fclose(fd);
          return 1'b0;
        end
        it = '{inval: 1'b0, arg: a, line: 0, fresh: 1'(b)};
        wl_trace[thread].push_back(it);
        blocks++;
      end else if (tag == "i") begin
        wl_item_t it;
        items = $sscanf(line, "i %h", w);
        if (items != 1 || open_insns != 0) begin
          sb.err($sformatf("%s line %0d: bad invalidation \"%s\"", path, line_no, line.substr(0, line.len() - 2)));
          $fclose(fd);
          return 1'b0;
        end
        it = '{inval: 1'b1, arg: 0, line: w + (thread ? WL_LINE_BASE : 64'd0), fresh: 1'b0};
        wl_trace[thread].push_back(it);
      end else begin
        sb.err($sformatf("%s line %0d: cannot parse \"%s\"", path, line_no, line.substr(0, line.len() - 2)));
        $fclose(fd);
        return 1'b0;
      end
    end
    $fclose(fd);
    if (blocks == 0) begin
      sb.err($sformatf("block stream %s holds no block", path));
      return 1'b0;
    end
    wl_kernel[thread] = wl_name(path);
    return 1'b1;
  endfunction

  // ------------------------------------------------------------------------
  // Fills from the decoder model
  // ------------------------------------------------------------------------

  // The run is every filled instruction of the block, six micro-ops a line.
  // A run over 18 micro-ops is sent whole, and the cache drops it.
  function bit wl_fill(bit thread, int shape, int ticket, int delay, int guard);
    wl_shape_t       s = wl_shapes[thread][shape];
    longint unsigned key = {s.window[38:0], s.entry[4:0]};
    longint unsigned pay [$];
    int              offs [$];
    if (wl_filled[thread].exists(key) && now - wl_filled[thread][key] < guard) return 1'b0;
    for (int i = 0; i < s.insns; i++) begin
      wl_insn_t u = wl_insns[thread][s.first+i];
      if (!u.fill) continue;
      for (int k = 0; k < u.count; k++) begin
        pay.push_back(u.pay[k]);
        offs.push_back(u.offset);
      end
    end
    if (pay.size() == 0) return 1'b0;
    gen_beats(thread, s.window, s.entry, ticket, pay, offs, s.fill_end, 6);
    schedule(thread, now + delay, 0);
    wl_filled[thread][key] = now;
    return 1'b1;
  endfunction

  // ------------------------------------------------------------------------
  // Response checks
  // ------------------------------------------------------------------------

  typedef struct {
    longint requests;
    longint hits;
    longint partial;
    longint refills;
    longint fills;
    longint uops_needed;
    longint uops_hit;
    longint checked_uops;
    longint smc_blocks;
    longint smc_responses;
    longint smc_uops;
    longint smc_edge_uops;
    longint smc_misses;
    longint invals;
  } wl_count_t;

  wl_count_t wl_cnt [2];

  // Cycle of the last fill of each thread, window and entry
  longint    wl_filled [2][longint unsigned];

  // Every micro-op of a hit must be the next one of the block's own
  // instructions as the kernel executed them, whatever the model says, so
  // an old encoding after a rewrite fails here even when the model agrees.
  function void wl_check_response(bit thread, inout wl_flight_t f);
    wl_shape_t s   = wl_shapes[thread][f.shape];
    bit        smc = 1'b0;

    for (int slot = 0; slot < smp.rsp_count; slot++) begin
      longint unsigned got_pay = smp.rsp_uop[64*slot+:64];
      int              got_off = int'(smp.rsp_off[5*slot+:5]);
      longint unsigned want_pay = 0;
      int              want_off = -1;
      int              mark = 0;
      int              k = f.delivered;
      for (int i = 0; i < s.insns; i++) begin
        wl_insn_t u = wl_insns[thread][s.first+i];
        if (k < u.count) begin
          want_pay = u.pay[k];
          want_off = u.offset;
          mark     = u.mark;
          break;
        end
        k -= u.count;
      end
      if (want_off < 0 || got_pay != want_pay || got_off != want_off)
        sb.err($sformatf("workload thread %0d window %010x entry %0d exit %0d: micro-op %0d is %016x at offset %0d, the kernel ran %016x at offset %0d",
                         thread, s.window, s.entry, s.exit_off, f.delivered, got_pay, got_off, want_pay, want_off));
      if (mark != 0 && f.fresh) begin
        smc = 1'b1;
        wl_cnt[thread].smc_uops++;
        if (mark == 2) wl_cnt[thread].smc_edge_uops++;
      end
      f.delivered++;
      wl_cnt[thread].checked_uops++;
    end
    if (smc) wl_cnt[thread].smc_responses++;
  endfunction

  // Offset of the block's first micro-op not yet delivered, or -1
  function int wl_next_offset(bit thread, int shape, int delivered);
    wl_shape_t s = wl_shapes[thread][shape];
    int        k = delivered;
    for (int i = 0; i < s.insns; i++) begin
      wl_insn_t u = wl_insns[thread][s.first+i];
      if (k < u.count) return u.offset;
      k -= u.count;
    end
    return -1;
  endfunction

  // Last response of a request: a miss or a hit that ends before the block
  // does is decoded and filled again in full. A window and entry filled
  // less than guard cycles before is not filled again, as a front end that
  // tracks its fills in flight would do.
  function void wl_complete(bit thread, wl_flight_t f, int decode_delay, int guard);
    wl_shape_t s = wl_shapes[thread][f.shape];
    bit        whole;

    if (!sb.delivered.hit) begin
      bit mark = 1'b0;
      for (int i = 0; i < s.insns; i++) mark |= wl_insns[thread][s.first+i].mark != 0;
      if (f.fresh && mark) wl_cnt[thread].smc_misses++;
      if (wl_fill(thread, f.shape, f.ticket, decode_delay, guard)) wl_cnt[thread].fills++;
      return;
    end

    wl_cnt[thread].hits++;
    wl_cnt[thread].uops_hit += f.delivered;
    whole = sb.delivered.end_off > s.exit_off;
    if (whole && f.delivered != s.uops)
      sb.err($sformatf("workload thread %0d window %010x entry %0d exit %0d: hit ends at %0d after %0d of %0d micro-ops",
                       thread, s.window, s.entry, s.exit_off, sb.delivered.end_off, f.delivered, s.uops));
    if (!whole) begin
      int next = wl_next_offset(thread, f.shape, f.delivered);
      wl_cnt[thread].partial++;
      if (next != sb.delivered.end_off)
        sb.err($sformatf("workload thread %0d window %010x entry %0d exit %0d: hit ends at %0d, next instruction at %0d",
                         thread, s.window, s.entry, s.exit_off, sb.delivered.end_off, next));
      if (sb.delivered.end_off < s.fill_end && wl_fill(thread, f.shape, f.ticket, decode_delay, guard))
        wl_cnt[thread].refills++;
    end
  endfunction

  // ------------------------------------------------------------------------
  // workload: two kernels replayed through the cache, one per thread
  // ------------------------------------------------------------------------

  // Each thread fetches its blocks in order with up to inflight requests
  // outstanding. The response port is ready in rsp_ready per mille of the
  // cycles (always by default). The first beat of a miss's fill goes out
  // decode_delay + 1 cycles after the miss response at the earliest, and
  // the thread fetches nothing until its fill beats are sent. Cycles per
  // thread run from the first request to its last response.
  // A store to code reaches the cache inv_delay + 1 cycles after the
  // acceptance of the thread's last earlier request, and the thread fetches
  // again from the cycle after the invalidation, as after its fence.i.
  task automatic t_workload();
    string  path [2];
    int     limit = 0;
    int     inflight = 8;
    int     decode_delay = 2;
    int     inv_delay = 1;
    int     guard = 16;
    int     pos [2];
    int     inv_wait [2];
    bit     presenting;
    bit     present_thread;
    bit     turn = 1'b0;
    longint start;
    longint finish [2];

    if (!$value$plusargs("stream0=%s", path[0]) || !$value$plusargs("stream1=%s", path[1])) begin
      sb.err("workload needs +stream0= and +stream1=");
      return;
    end
    void'($value$plusargs("blocks=%d", limit));
    void'($value$plusargs("inflight=%d", inflight));
    void'($value$plusargs("decode_delay=%d", decode_delay));
    void'($value$plusargs("inv_delay=%d", inv_delay));
    void'($value$plusargs("fill_guard=%d", guard));
    void'($value$plusargs("rsp_ready=%d", ready_permille));
    for (int t = 0; t < 2; t++) begin
      if (!wl_load(1'(t), path[t], limit)) return;
      wl_cnt[t]   = '{default: 0};
      pos[t]      = 0;
      inv_wait[t] = -1;
    end
    cycle_limit = now + 64 * longint'(wl_trace[0].size() + wl_trace[1].size()) + 20000;
    sb.keep_log = 1'b0;

    start      = now;
    finish     = '{now, now};
    presenting = 1'b0;
    while (pos[0] < wl_trace[0].size() || pos[1] < wl_trace[1].size() || wl_flight[0].size() > 0 ||
           wl_flight[1].size() > 0 || beats_pending()) begin
      bit inv_used = 1'b0;
      bit inv_now [2] = '{1'b0, 1'b0};

      // Invalidations once every earlier request of the thread is accepted
      for (int t = 0; t < 2; t++) begin
        if (pos[t] >= wl_trace[t].size() || !wl_trace[t][pos[t]].inval) continue;
        if (presenting && present_thread == 1'(t)) continue;
        if (inv_wait[t] < 0) inv_wait[t] = inv_delay;
        if (inv_wait[t] > 0) inv_wait[t]--;
        else if (!inv_used) begin
          cy.inv_valid = 1'b1;
          cy.inv_line  = wl_trace[t][pos[t]].line;
          inv_used     = 1'b1;
          inv_now[t]   = 1'b1;
          inv_wait[t]  = -1;
          wl_cnt[t].invals++;
          pos[t]++;
        end
      end

      // Next block request, threads in turn
      if (!presenting) begin
        for (int k = 0; k < 2; k++) begin
          bit t = turn ^ 1'(k);
          if (pos[t] < wl_trace[t].size() && !wl_trace[t][pos[t]].inval && wl_flight[t].size() < inflight &&
              thread_beats_empty(t) && !inv_now[t]) begin
            wl_shape_t s = wl_shapes[t][wl_trace[t][pos[t]].arg];
            cy.req.thread   = t;
            cy.req.ftq      = next_ftq(t);
            cy.req.addr     = s.window;
            cy.req.entry    = s.entry;
            cy.req.exit_off = s.exit_off;
            presenting      = 1'b1;
            present_thread  = t;
            turn            = ~t;
            break;
          end
        end
      end
      if (presenting) cy.req_valid = 1'b1;
      step();

      if (presenting && sb.accepted) begin
        bit         t = present_thread;
        wl_item_t   it = wl_trace[t][pos[t]];
        wl_flight_t f;
        f.shape     = it.arg;
        f.fresh     = it.fresh;
        f.ticket    = (smp.epoch >> (8 * t)) & 'hFF;
        f.delivered = 0;
        wl_flight[t].push_back(f);
        wl_cnt[t].requests++;
        wl_cnt[t].uops_needed += wl_shapes[t][it.arg].uops;
        if (it.fresh) wl_cnt[t].smc_blocks++;
        pos[t]++;
        presenting = 1'b0;
      end else if (presenting) cy.req = last_cy.req;

      if (sb.handshake) begin
        bit t = sb.delivered.thread;
        if (wl_flight[t].size() == 0) sb.err($sformatf("workload response of thread %0d with no request", t));
        else begin
          wl_flight_t f = wl_flight[t][0];
          if (sb.delivered.hit) wl_check_response(t, f);
          wl_flight[t][0] = f;
          if (sb.delivered.last) begin
            void'(wl_flight[t].pop_front());
            wl_complete(t, f, decode_delay, guard);
            finish[t] = now;
          end
        end
      end
    end

    // Figures per thread
    for (int t = 0; t < 2; t++) begin
      string       key [8] = '{"off", "orphan", "malform", "length", "space", "restart", "cross", "stale"};
      int unsigned drop [8];
      int unsigned installs;
      string       drops = "";
      longint      cycles = finish[t] - start;
      int unsigned requests, hits, uops;
      reg_read(reg_thread(REG_INSTALL, t), installs);

      // The counters must agree with the responses seen here
      reg_read(reg_thread(REG_REQ, t), requests);
      reg_read(reg_thread(REG_HIT, t), hits);
      reg_read(reg_thread(REG_UOPS, t), uops);
      if (longint'(requests) != wl_cnt[t].requests || longint'(hits) != wl_cnt[t].hits ||
          longint'(uops) != wl_cnt[t].uops_hit)
        sb.err($sformatf("thread %0d: REQ %0d HIT %0d UOPS %0d, the replay saw %0d requests, %0d hits, %0d micro-ops",
                         t, requests, hits, uops, wl_cnt[t].requests, wl_cnt[t].hits, wl_cnt[t].uops_hit));
      for (int k = 0; k < 8; k++) begin
        reg_read(reg_drop(t, k), drop[k]);
        drops = {drops, $sformatf(" drop_%s=%0d", key[k], drop[k])};
      end
      $display("FIGURE %s thread=%0d kernel=%s blocks=%0d requests=%0d hits=%0d hit_rate=%.4f uops_needed=%0d uops_hit=%0d uop_hit_rate=%.4f cycles=%0d uops_per_cycle=%.4f",
               name, t, wl_kernel[t], wl_trace[t].size() - wl_cnt[t].invals, wl_cnt[t].requests, wl_cnt[t].hits,
               wl_cnt[t].requests > 0 ? real'(wl_cnt[t].hits) / real'(wl_cnt[t].requests) : 0.0,
               wl_cnt[t].uops_needed, wl_cnt[t].uops_hit,
               wl_cnt[t].uops_needed > 0 ? real'(wl_cnt[t].uops_hit) / real'(wl_cnt[t].uops_needed) : 0.0,
               cycles, cycles > 0 ? real'(wl_cnt[t].uops_hit) / real'(cycles) : 0.0);
      $display("FIGURE %s thread=%0d kernel=%s fills=%0d refills=%0d partial_hits=%0d installs=%0d%s invalidations=%0d checked_uops=%0d",
               name, t, wl_kernel[t], wl_cnt[t].fills, wl_cnt[t].refills, wl_cnt[t].partial, installs, drops,
               wl_cnt[t].invals, wl_cnt[t].checked_uops);
      if (wl_cnt[t].invals > 0)
        $display("FIGURE %s thread=%0d kernel=%s rewritten_blocks=%0d rewritten_misses=%0d rewritten_responses=%0d rewritten_uops=%0d rewritten_uops_past_window=%0d",
                 name, t, wl_kernel[t], wl_cnt[t].smc_blocks, wl_cnt[t].smc_misses, wl_cnt[t].smc_responses,
                 wl_cnt[t].smc_uops, wl_cnt[t].smc_edge_uops);
    end

    // A rewriting kernel must have hit its new micro-ops, or its check did not run
    for (int t = 0; t < 2; t++)
      if (wl_cnt[t].invals > 0 && wl_cnt[t].smc_responses == 0)
        sb.err($sformatf("thread %0d: no hit returned a rewritten instruction, so its check did not run", t));
    for (int t = 0; t < 2; t++)
      if (wl_cnt[t].invals > 0 && wl_has_edge[t] && wl_cnt[t].smc_edge_uops == 0)
        sb.err($sformatf("thread %0d: no hit returned a rewritten instruction that ends past its window", t));
    for (int t = 0; t < 2; t++)
      if (wl_cnt[t].hits == 0) sb.err($sformatf("thread %0d: no request hit", t));
  endtask
