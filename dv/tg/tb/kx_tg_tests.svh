  // ==========================================================================
  // kx_tg_tests.svh : Kalix-TG directed tests of repair and training
  // ==========================================================================

  // --------------------------------------------------------------------------
  // Loop programs
  // --------------------------------------------------------------------------

  // A fixed loop of blocks per thread. After warm-up every position of the
  // loop sees the same history each lap, so the tagged entries that the loop
  // allocates hit again, and a wrong repair shows as a changed provider.
  bit [33:0] loop_pc [2][16];
  bit [1:0]  loop_valid [2][16];
  bit [7:0]  loop_off [2][16];
  bit [1:0]  loop_taken [2][16];
  int        loop_len [2];
  int        loop_pos [2];

  // The second half of the loop repeats the block addresses of the first
  // half with other outcomes, so that the base counters cannot predict the
  // loop and the tagged entries, whose history tells the halves apart, must.
  function void make_loop(int t, int n, bit two_bits);
    int half = (n + 1) / 2;
    loop_len[t] = n;
    loop_pos[t] = 0;
    for (int i = 0; i < n; i++) begin
      int off0 = rnd(15);
      if (i >= half) begin
        loop_pc[t][i]    = loop_pc[t][i-half];
        loop_off[t][i]   = loop_off[t][i-half];
        loop_valid[t][i] = loop_valid[t][i-half];
        loop_taken[t][i] = (two_bits ? 2'b10 : 2'b11) ^ loop_taken[t][i-half];
      end else begin
        loop_pc[t][i]    = {rnd32(), rnd32()};
        loop_off[t][i]   = {4'(off0 + 1 + rnd(15 - off0)), 4'(off0)};
        loop_valid[t][i] = two_bits ? 2'b11 : 2'(1 + rnd(3));
        loop_taken[t][i] = two_bits ? {1'(rnd(2)), 1'b0} : 2'(rnd(4));
      end
      loop_taken[t][i] &= loop_valid[t][i];
    end
  endfunction

  function void stage_loop(int t);
    int pos = loop_pos[t] % loop_len[t];
    kx_tg_block_t b = '{default: 0};
    stage_req(t, loop_pc[t][pos], loop_valid[t][pos], loop_off[t][pos], front.carry_count[t],
              front.carry_dir[t]);
    b.thread       = t;
    b.taken        = loop_taken[t][pos];
    b.guess        = loop_taken[t][pos];
    b.mark         = pos;
    b.commit_delay = 1 + rnd(6);
    offered        = b;
  endfunction

  // One cycle of the loops: a request of one thread with room, a commit of
  // the oldest block that may go, then the loop positions after the cycle
  task loop_cycle(bit [1:0] req_on = 2'b11, bit [1:0] cmt_on = 2'b11);
    if (!cy.req_valid) begin
      int cand [$];
      for (int t = 0; t < 2; t++)
        if (req_on[t] && loop_len[t] > 0 && front.fq[t].size() < size.ftq_depth)
          cand.push_back(t);
      if (cand.size() > 0) stage_loop(cand[rnd(cand.size())]);
    end
    if (!cy.cmt_valid) begin
      int first = rnd(2);
      for (int k = 0; k < 2; k++) begin
        int t = first ^ k;
        if (!cmt_on[t] || front.fq[t].size() == 0 || !can_commit(front.fq[t][0])) continue;
        if (cy.rdr_valid[t] && cy.rdr_ftq[7*t+:7] == front.fq[t][0].ftq) continue;
        stage_cmt(t, front.fq[t][0].ftq, front.fq[t][0].taken);
        break;
      end
    end
    step();
    for (int t = 0; t < 2; t++) begin
      if (front.rdr_taken[t] && front.fq[t].size() > 0)
        loop_pos[t] = (front.fq[t][$].mark + 1) % loop_len[t];
      else if (front.accepted && front.accepted_block.thread == t)
        loop_pos[t] = (front.accepted_block.mark + 1) % loop_len[t];
    end
  endtask

  task loop_run(int cycles, bit [1:0] req_on = 2'b11, bit [1:0] cmt_on = 2'b11);
    repeat (cycles) loop_cycle(req_on, cmt_on);
  endtask

  // Waits for a request of thread t to be accepted by the loops
  task loop_until_accept(int t, output kx_tg_block_t b, input bit [1:0] req_on = 2'b11);
    for (int i = 0; i < 200; i++) begin
      loop_cycle(req_on);
      if (front.accepted && front.accepted_block.thread == t) begin
        b = front.accepted_block;
        return;
      end
    end
    expect_that(1'b0, $sformatf("no request of thread %0d accepted", t));
    verdict(1'b0, failure());
  endtask

  // Commits blocks of thread t until free entries of its queue are left
  task make_room(int t, int free);
    while (front.fq[t].size() > size.ftq_depth - free) loop_cycle(2'b00, 2'(1 << t));
  endtask

  // Index in the queue of a random block that has responded, or -1
  function int responded_block(int t, bit oldest_half = 1'b0);
    int cand [$];
    foreach (front.fq[t][i])
      if (front.by_ptr[t][front.fq[t][i].ftq].responded >= 0) cand.push_back(i);
    if (cand.size() == 0) return -1;
    if (oldest_half) return cand[rnd((cand.size() + 1) / 2)];
    return cand[rnd(cand.size())];
  endfunction

  function void warm_loops();
    make_loop(0, 7, 1'b0);
    make_loop(1, 5, 1'b0);
  endfunction

  // --------------------------------------------------------------------------
  // Redirect stages
  // --------------------------------------------------------------------------

  // The point is the block in P2, redirected in its response cycle, so the
  // two younger requests are squashed and its response is delivered
  task automatic t_rdr_p2_point();
    kx_tg_block_t b;
    warm_loops();
    loop_run(800);
    for (int round = 0; round < 12; round++) begin
      int t = round % 2;
      loop_until_accept(t, b);
      loop_cycle();
      stage_rdr(t, b.ftq);
      loop_cycle();
      expect_that(front.responded && front.responded_block.ftq == b.ftq &&
                  front.responded_block.thread == t,
                  $sformatf("response of the point t%0d ftq %02h not in the redirect cycle", t,
                            b.ftq));
      loop_run(20 + rnd(60));
    end
    drain_all();
  endtask

  // Redirects in consecutive cycles, to the same point or an older one
  task automatic t_rdr_back_to_back();
    warm_loops();
    loop_run(600);
    for (int round = 0; round < 16; round++) begin
      int t = round % 2;
      int count = 2 + (round / 2) % 2;
      for (int k = 0; k < count; k++) begin
        int point = responded_block(t, k > 0);
        if (point >= 0) stage_rdr(t, front.fq[t][point].ftq);
        loop_cycle();
      end
      loop_run(30 + rnd(50));
    end
    drain_all();
  endtask

  // Both threads redirected in one cycle, at the same or different stages,
  // beside a commit
  task automatic t_rdr_both_threads();
    kx_tg_block_t b;
    warm_loops();
    loop_run(600);
    for (int round = 0; round < 16; round++) begin
      int other;
      loop_until_accept(round % 2, b);
      loop_cycle();
      stage_rdr(b.thread, b.ftq);
      other = responded_block(1 - b.thread, round % 4 >= 2);
      if (other >= 0) stage_rdr(1 - b.thread, front.fq[1-b.thread][other].ftq);
      expect_that(other >= 0, "no point for the second thread");
      loop_cycle();
      loop_run(20 + rnd(60));
    end
    drain_all();
  endtask

  // A second redirect of the thread during its repair, in r + 2, and one in
  // r + 3 that squashes the first request after the repair
  task automatic t_rdr_in_repair();
    warm_loops();
    loop_run(600);
    for (int round = 0; round < 16; round++) begin
      int t = round % 2;
      int gap = 2 + (round / 2) % 2;
      int point = responded_block(t);
      if (point >= 0) stage_rdr(t, front.fq[t][point].ftq);
      loop_cycle();
      repeat (gap - 1) loop_cycle();
      point = responded_block(t, 1'b1);
      if (point >= 0) stage_rdr(t, front.fq[t][point].ftq);
      loop_cycle();
      loop_run(30 + rnd(40));
    end
    drain_all();
  endtask

  // Every block in flight carries two history bits. With commits held the
  // queue fills, and the repair to its oldest block reaches back over all of
  // them.
  task automatic t_rdr_full_ftq();
    make_loop(0, 5, 1'b1);
    make_loop(1, 3, 1'b1);
    loop_run(1000);
    for (int round = 0; round < 6; round++) begin
      bit [1:0] threads = round < 4 ? 2'(1 << (round % 2)) : 2'b11;
      for (int i = 0; i < 3 * size.ftq_depth; i++) loop_cycle(2'b11, ~threads);
      idle(3);
      for (int t = 0; t < 2; t++) begin
        if (!threads[t]) continue;
        expect_that(front.fq[t].size() == size.ftq_depth,
                    $sformatf("thread %0d holds %0d blocks, not a full queue", t,
                              front.fq[t].size()));
        foreach (front.fq[t][i])
          if (i > 0)
            expect_that(front.fq[t][i].hist_count == 2, "block without two history bits");
        cov.sample_redirect(3, 4);
        stage_rdr(t, front.fq[t][0].ftq);
      end
      loop_cycle();
      loop_run(400);
    end
    drain_all();
  endtask

  // The history buffer wraps many times, and redirects restore heads from
  // the last few bits before the wrap while the current head is past it
  task automatic t_hist_wrap();
    int crossings = 0;
    int limit;
    make_loop(0, 6, 1'b1);
    make_loop(1, 4, 1'b1);
    limit = 40 * front.buffer_bits + 4000;
    for (int i = 0; i < limit && crossings < 12; i++) begin
      for (int t = 0; t < 2; t++) begin
        if (front.head[t] >= 16 || front.in_repair(now, t)) continue;
        foreach (front.fq[t][k]) begin
          kx_tg_block_t b = front.fq[t][k];
          if (front.by_ptr[t][b.ftq].responded < 0) continue;
          if (b.head_after >= front.buffer_bits - 12 && chance(500)) begin
            stage_rdr(t, b.ftq);
            crossings++;
            break;
          end
        end
      end
      loop_cycle();
    end
    expect_that(crossings >= 12, $sformatf("%0d redirects across the wrap", crossings));
    drain_all();
  endtask

  // --------------------------------------------------------------------------
  // Commit and lookup of one entry
  // --------------------------------------------------------------------------

  // A block without branches, kept as a point that kills the probes after it
  task automatic anchor(int t, output int ftq);
    send(t, 34'h2_F000_0000 | 34'(rnd(4096) << 8), 2'b00, 8'h00, 0, 0, ftq);
    wait_response(t, ftq);
  endtask

  task automatic kill_to(int t, int ftq);
    while (front.by_ptr[t][ftq].responded < 0) step();
    stage_rdr(t, ftq);
    step();
    idle(2);
  endtask

  // Commits block b of thread t in cycle c and offers a probe of pc in every
  // cycle from c to c + n - 1. Probes that the block accepts are returned
  // with their acceptance cycle.
  task automatic commit_with_probes(int t, int ftq, bit [1:0] taken, bit [33:0] pc,
                                    bit [1:0] valid, bit [7:0] off, int n,
                                    output kx_tg_block_t probes [$], output longint c);
    int probe_ftq [$];
    while (front.by_ptr[t][ftq].responded < 0 || front.by_ptr[t][ftq].responded >= now) step();
    c = now;
    for (int k = 0; k < n; k++) begin
      stage_req(t, pc, valid, off, 0, 0);
      if (k == 0) stage_cmt(t, ftq, taken);
      step();
      if (front.accepted) probe_ftq.push_back(front.accepted_block.ftq);
    end
    foreach (probe_ftq[i]) begin
      wait_response(t, probe_ftq[i]);
      probes.push_back(front.by_ptr[t][probe_ftq[i]]);
    end
  endtask

  // Requests accepted in c, c + 1 and c + 2 see the state before a commit
  // in c, and those from c + 3 on see it
  task automatic t_cmt_req_boundary();
    kx_tg_block_t b, probes [$];
    int           a;
    longint       c;
    bit [33:0]    x, y, z;
    int           t;

    for (int round = 0; round < 2; round++) begin
      t = round;
      x = pool[t][0] ^ 34'(round);
      y = pool[t][1] ^ 34'(round);
      z = pool[t][2] ^ 34'(round);

      // Counter step: the provider stops being new, so the alternate stops
      // deciding
      look(t, x, 2'b01, 8'h03, b);
      retire(t, 2'b01);
      idle(3);
      look(t, x, 2'b01, 8'h03, b);
      expect_that(b.rsp_provider[2:0] == 1 && b.rsp_alt[0], "new T1 provider not deferring");
      anchor(t, a);
      probes.delete();
      commit_with_probes(t, b.ftq, 2'b01, x, 2'b01, 8'h03, 4, probes, c);
      expect_that(probes.size() == 4, $sformatf("%0d of 4 probes accepted", probes.size()));
      foreach (probes[i])
        expect_that(probes[i].rsp_alt[0] == (probes[i].accepted < c + 3),
                    $sformatf("probe accepted in c + %0d alt %b", probes[i].accepted - c,
                              probes[i].rsp_alt[0]));
      kill_to(t, a);
      drain(t);

      // Allocation: the stall holds the request of c + 2 until c + 3
      look(t, y, 2'b01, 8'h05, b);
      anchor(t, a);
      probes.delete();
      commit_with_probes(t, b.ftq, 2'b01, y, 2'b01, 8'h05, 5, probes, c);
      foreach (probes[i]) begin
        expect_that(probes[i].accepted != c + 2, "request accepted in the stall cycle");
        expect_that((probes[i].rsp_provider[2:0] == 1) == (probes[i].accepted >= c + 3),
                    $sformatf("probe accepted in c + %0d provider %0d", probes[i].accepted - c,
                              probes[i].rsp_provider[2:0]));
      end
      kill_to(t, a);
      drain(t);

      // Base counter: 1 to 0 raises the confidence
      look(t, z, 2'b01, 8'h07, b);
      anchor(t, a);
      probes.delete();
      commit_with_probes(t, b.ftq, 2'b00, z, 2'b01, 8'h07, 4, probes, c);
      foreach (probes[i])
        expect_that(probes[i].rsp_conf[1:0] == (probes[i].accepted >= c + 3 ? 1 : 0),
                    $sformatf("probe accepted in c + %0d confidence %0d",
                              probes[i].accepted - c, probes[i].rsp_conf[1:0]));
      kill_to(t, a);
      drain(t);
    end
  endtask

  // The second of two commits in a row to one entry sees the first
  task automatic t_cmt_back_to_back();
    kx_tg_block_t b, b1, b2;
    bit [33:0]    x, y;
    int           index;

    // Two counter steps, 4 to 5 to 6
    x = pool[0][3];
    look(0, x, 2'b01, 8'h02, b);
    retire(0, 2'b01);
    idle(3);
    look(0, x, 2'b01, 8'h02, b1);
    look(0, x, 2'b01, 8'h02, b2);
    index = index_of(0, x, 2, 1);
    retire(0, 2'b01);
    retire(0, 2'b01);
    idle(3);
    expect_that(entry(1, 0, index, 2) == 6, $sformatf("T1 counter %0d after two steps",
                                                      entry(1, 0, index, 2)));
    look(0, x, 2'b01, 8'h02, b);
    expect_that(b.rsp_conf[1:0] == 2, $sformatf("confidence %0d after two steps",
                                                b.rsp_conf[1:0]));
    drain(0);

    // Two allocations into one entry, so the generation advances twice
    y = pool[0][4];
    look(0, y, 2'b01, 8'h09, b1);
    look(0, y, 2'b01, 8'h09, b2);
    index = index_of(0, y, 9, 1);
    retire(0, 2'b01);
    retire(0, 2'b01);
    idle(3);
    expect_that(entry(1, 0, index, 4) == 2, $sformatf("generation %0d after two allocations",
                                                      entry(1, 0, index, 4)));

    // The same on thread 1 with both slots
    look(1, pool[1][3], 2'b11, 8'h41, b1);
    look(1, pool[1][3], 2'b11, 8'h41, b2);
    retire(1, 2'b10);
    retire(1, 2'b10);
    idle(3);
    look(1, pool[1][3], 2'b11, 8'h41, b);
    drain_all();
  endtask

  // Both slots of one commit allocate, one in each bank
  task automatic t_alloc_both_banks();
    kx_tg_block_t b;
    bit [33:0]    x;
    int unsigned  prior, later;
    for (int t = 0; t < 2; t++) begin
      x = pool[t][5];

      // Slot 0 taken moves its base counter to 2 under one history
      look(t, x, 2'b11, 8'h61, b);
      retire(t, 2'b01);
      push_history(t, 64'h5, 3);
      drain(t);

      // Under another history slot 0 predicts taken and falls through,
      // and slot 1 is live and taken
      look(t, x, 2'b11, 8'h61, b);
      expect_that(b.rsp_dir == 2'b01, $sformatf("directions %b before the double allocation",
                                                b.rsp_dir));
      reg_read(reg_cnt(t, CNT_ALLOC), prior);
      retire(t, 2'b10);
      idle(3);
      reg_read(reg_cnt(t, CNT_ALLOC), later);
      expect_that(later == prior + 2, $sformatf("ALLOC[%0d] rose by %0d", t, later - prior));
      expect_that(hits(t, x, 1, 1), "slot 0 entry not in T1");
      look(t, x, 2'b11, 8'h61, b);
      expect_that(b.rsp_provider == {3'd1, 3'd1}, $sformatf("providers %0d and %0d",
                                                            b.rsp_provider[2:0],
                                                            b.rsp_provider[5:3]));
      drain(t);
    end
  endtask

  // --------------------------------------------------------------------------
  // Useful bits and allocation failure
  // --------------------------------------------------------------------------

  // Direction of the alternate of slot 0 below table tbl
  function bit alt_dir(int t, bit [33:0] pc, int off, int tbl);
    for (int k = tbl - 1; k >= 1; k--)
      if (hits(t, pc, off, k)) return entry(k, 0, index_of(t, pc, off, k), 2) >= 4;
    return kx_tg_model_base(index_of(t, pc, off, 0)) >= 2;
  endfunction

  // Trains slot 0 of pc until its T4 entry is valid and useful
  task automatic useful_t4(int t, bit [33:0] pc, int off);
    kx_tg_block_t b;
    int           index = index_of(t, pc, off, 4);
    for (int i = 0; i < 40; i++) begin
      bit o;
      if (hits(t, pc, off, 4) && entry(4, 0, index, 3) != 0) return;
      look(t, pc, 2'b01, 8'(off), b);
      o = !b.rsp_dir[0];
      if (hits(t, pc, off, 4)) begin
        bit p4 = entry(4, 0, index, 2) >= 4;
        o = p4 != alt_dir(t, pc, off, 4) ? p4 : !p4;
      end
      retire(t, {1'b0, o});
      idle(3);
    end
    expect_that(1'b0, "T4 entry never became useful");
  endtask

  // A block address whose T4 entry is the one of pc and whose shorter
  // entries are not
  function bit [33:0] t4_alias(int t, bit [33:0] pc, int off);
    int index = index_of(t, pc, off, 4);
    int tag   = tag_of(t, pc, off, 4);
    for (int k = 1; k < 400000; k++) begin
      bit [33:0] other = pc ^ (34'(k) << 2);
      bit        apart = 1'b1;
      if (index_of(t, other, off, 4) != index || tag_of(t, other, off, 4) == tag) continue;
      for (int i = 1; i < 4; i++)
        if (index_of(t, other, off, i) == index_of(t, pc, off, i)) apart = 1'b0;
      if (index_of(t, other, off, 0) == index_of(t, pc, off, 0)) apart = 1'b0;
      if (apart) return other;
    end
    expect_that(1'b0, "no T4 alias found");
    return pc;
  endfunction

  // Useful entry y in T4 at x's index; x mispredicts until its rule 3 finds
  // no entry to take, which clears y's useful bit
  task automatic t_alloc_fail();
    kx_tg_block_t b;
    bit [33:0]    x, y;
    int           index;
    int unsigned  prior, later;
    bit           cleared = 1'b0;
    x     = pool[0][6];
    y     = t4_alias(0, x, 4);
    index = index_of(0, x, 4, 4);
    useful_t4(0, y, 4);
    reg_read(reg_cnt(0, CNT_FAIL), prior);
    for (int i = 0; i < 10 && !cleared; i++) begin
      look(0, x, 2'b01, 8'h04, b);
      retire(0, {1'b0, !b.rsp_dir[0]});
      idle(3);
      cleared = entry(4, 0, index, 3) == 0;
    end
    reg_read(reg_cnt(0, CNT_FAIL), later);
    expect_that(cleared, "useful bit of the T4 entry never cleared");
    expect_that(later > prior, "FAIL[0] did not count the failure");
    look(0, x, 2'b01, 8'h04, b);
    retire(0, {1'b0, !b.rsp_dir[0]});
    idle(3);
    drain_all();
  endtask

  // --------------------------------------------------------------------------
  // Reallocation of a provider in flight
  // --------------------------------------------------------------------------

  // Block b of thread 0 is looked up with its T1 entry as provider. Thread 1
  // then allocates that entry n times, and b commits. Whether b stepped the
  // counter of the entry's new owner is returned.
  task automatic realloc_case(int n, bit [33:0] x, output bit trained, output bit useful_set);
    kx_tg_block_t b, probe;
    bit [33:0]    other [2];
    int           index, ctr, useful;
    int           off = 2;

    look(0, x, 2'b01, 8'(off), b);
    if (!hits(0, x, off, 1)) begin
      retire(0, {1'b0, !b.rsp_dir[0]});
      idle(3);
      look(0, x, 2'b01, 8'(off), b);
    end
    drain(0);
    look(0, x, 2'b01, 8'(off), b);
    index = index_of(0, x, off, 1);
    expect_that(b.rsp_provider[2:0] == 1, "block not looked up with its T1 entry");

    other[0] = alias_pc(1, off, 1, index, tag_of(0, x, off, 1), pool[1][7] ^ x);
    other[1] = alias_pc(1, off, 1, index, tag_of(1, other[0], off, 1), other[0]);
    for (int k = 0; k < n; k++) begin
      bit [33:0] pc = other[k%2];
      look(1, pc, 2'b01, 8'(off), probe);
      expect_that(probe.rsp_provider[2:0] == 0, "thread 1 block hit the entry before taking it");
      retire(1, {1'b0, !probe.rsp_dir[0]});
      idle(3);
      expect_that(entry(1, 0, index, 1) == tag_of(1, pc, off, 1), "entry not reallocated");
    end

    ctr    = entry(1, 0, index, 2);
    useful = entry(1, 0, index, 3);
    retire(0, {1'b0, ctr < 4});
    idle(3);
    trained    = entry(1, 0, index, 2) != ctr;
    useful_set = entry(1, 0, index, 3) != useful;
    look(1, other[(n+1)%2], 2'b01, 8'(off), probe);
    drain_all();
  endtask

  task automatic t_realloc_in_flight();
    bit trained, useful_set;
    for (int n = 1; n <= 3; n++) begin
      realloc_case(n, pool[0][8+n] ^ 34'h2A5, trained, useful_set);
      expect_that(!trained, $sformatf("old block trained the entry after %0d reallocations", n));
    end
  endtask

  // Four reallocations bring the generation back, and the old block then
  // trains the new owner
  task automatic t_generation_alias();
    bit trained, useful_set;
    realloc_case(4, pool[0][12] ^ 34'h1C3, trained, useful_set);
    expect_that(trained, "old block did not train the entry after four reallocations");
    realloc_case(5, pool[0][13] ^ 34'h3C1, trained, useful_set);
    expect_that(!trained, "old block trained the entry after five reallocations");
  endtask

  // --------------------------------------------------------------------------
  // Use-alternate counter
  // --------------------------------------------------------------------------

  // A block address sharing the base counter of slot 0 of pc and none of
  // its tagged entries
  function void base_alias(int t, bit [33:0] pc, int off, output bit [33:0] other,
                           output int other_off);
    int base = index_of(t, pc, off, 0);
    for (int k = 1; k < 65536; k++) begin
      other     = pc ^ 34'(k >> 4);
      other_off = off ^ (k & 15);
      if (index_of(t, other, other_off, 0) != base) continue;
      if (index_of(t, other, other_off, 1) == index_of(t, pc, off, 1)) continue;
      return;
    end
    expect_that(1'b0, "no base alias found");
  endfunction

  // Slot 0 of x gets a new T1 entry predicting taken over a base counter
  // predicting not taken. The alias takes the base counter back to not
  // taken and keeps a new T1 entry of its own, which serves as the probe.
  task automatic split_entry(int t, bit [33:0] x, int off, output bit [33:0] probe,
                             output int probe_off);
    kx_tg_block_t b;
    base_alias(t, x, off, probe, probe_off);
    look(t, x, 2'b01, 8'(off), b);
    retire(t, 2'b01);
    idle(3);
    look(t, probe, 2'b01, 8'(probe_off), b);
    retire(t, 2'b00);
    idle(3);
    drain(t);
  endtask

  // Down from 8 to 7 by a commit in c, then up to 8 by a commit in c',
  // with probes in the cycles around each boundary
  task automatic t_use_alt_boundary();
    kx_tg_block_t b1, b2, probes [$];
    bit [33:0]    x1, x2, p1, p2;
    int           o1, o2, a;
    longint       c;
    int           t = 0;

    x1 = pool[t][14];
    x2 = pool[t][15];
    split_entry(t, x1, 3, p1, o1);
    split_entry(t, x2, 6, p2, o2);
    expect_that(kx_tg_model_use_alt(t) == 8, "use-alternate counter not at 8");

    look(t, x1, 2'b01, 8'h03, b1);
    look(t, x2, 2'b01, 8'h06, b2);
    expect_that(b1.rsp_alt[0] && b2.rsp_alt[0], "new providers not deferring at 8");
    anchor(t, a);

    commit_with_probes(t, b1.ftq, 2'b01, p1, 2'b01, 8'(o1), 5, probes, c);
    expect_that(kx_tg_model_use_alt(t) == 7, "use-alternate counter not down to 7");
    foreach (probes[i])
      expect_that(probes[i].rsp_alt[0] == (probes[i].accepted < c + 3),
                  $sformatf("probe accepted in c + %0d alt %b going down",
                            probes[i].accepted - c, probes[i].rsp_alt[0]));
    kill_to(t, a);

    probes.delete();
    commit_with_probes(t, b2.ftq, 2'b00, p1, 2'b01, 8'(o1), 5, probes, c);
    expect_that(kx_tg_model_use_alt(t) == 8, "use-alternate counter not back at 8");
    foreach (probes[i])
      expect_that(probes[i].rsp_alt[0] == (probes[i].accepted >= c + 3),
                  $sformatf("probe accepted in c + %0d alt %b going up",
                            probes[i].accepted - c, probes[i].rsp_alt[0]));
    kill_to(t, a);
    drain_all();
  endtask

  // --------------------------------------------------------------------------
  // Stall and repair
  // --------------------------------------------------------------------------

  // A mispredicting commit in c stalls both threads in c + 2 while either
  // thread is redirected in a cycle from c - 1 to c + 2. A STATUS read is
  // placed in one of the cycles c + 1 to c + 3.
  task automatic t_stall_beside_repair();
    kx_tg_block_t b;
    bit [33:0]    x;
    warm_loops();
    loop_run(300, 2'b10, 2'b10);
    for (int round = 0; round < 24; round++) begin
      int     t = round % 2;
      int     shift = (round / 2) % 4 - 1;
      int     read_at = 1 + round % 3;
      longint c;
      x = pool[0][16 + round % 8] ^ 34'(round << 12);
      look(0, x, 2'b01, 8'(round % 16), b);
      while (front.by_ptr[0][b.ftq].responded >= now) loop_cycle(2'b10, 2'b10);
      c = now + (shift < 0 ? 1 : 0);
      for (longint k = now; k <= c + 4; k++) begin
        if (k == c) stage_cmt(0, b.ftq, {1'b0, !b.rsp_dir[0]});
        if (k == c + shift) begin
          int point = responded_block(t);
          if (t == 0) point = -1;
          if (point >= 0) stage_rdr(t, front.fq[t][point].ftq);
        end
        if (k == c + read_at - 1) stage_setup(REG_STATUS, 1'b0);
        if (k == c + read_at) stage_read(REG_STATUS);
        loop_cycle(2'b10, 2'b10);
        if (k == c + 2)
          expect_that(exp.req_ready == 2'b00, "ready high in the stall cycle");
      end
      loop_run(10 + rnd(20), 2'b10, 2'b10);
    end
    drain_all();
  endtask
