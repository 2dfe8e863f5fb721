  // ==========================================================================
  // kx_tg_tests_review.svh : Kalix-TG tests of the plan review findings
  // ==========================================================================

  // Commits the oldest block of t with the given outcome and returns the
  // model's ready bits of c + 2
  task automatic commit_watch(int t, bit [1:0] taken, output bit [1:0] ready_c2);
    retire(t, taken);
    step();
    step();
    ready_c2 = exp.req_ready;
    idle(2);
  endtask

  // A block address whose slot 0 at off has no tagged entry and a base
  // counter at its reset value, so the directed steps start from known state
  function bit [33:0] fresh_pc(int t, int off);
    bit [33:0] pc;
    for (int k = 0; k < 2000; k++) begin
      bit clean = 1'b1;
      pc = {rnd32(), rnd32()};
      if (kx_tg_model_base(index_of(t, pc, off, 0)) != 1) continue;
      for (int i = 1; i <= 4; i++) if (entry(i, 0, index_of(t, pc, off, i), 0) != 0) clean = 1'b0;
      if (clean) return pc;
    end
    return pc;
  endfunction

  // Slot 0 of x mispredicts until its provider is T4
  task automatic climb_to_t4(int t, bit [33:0] x, int off);
    kx_tg_block_t b;
    for (int i = 0; i < 12; i++) begin
      look(t, x, 2'b01, 8'(off), b);
      if (b.rsp_provider[2:0] == 4) begin
        drain(t);
        return;
      end
      retire(t, {1'b0, !b.rsp_dir[0]});
      idle(3);
    end
    expect_that(1'b0, "provider never reached T4");
  endtask

  // 1: the stall comes from the record and the outcome alone, also when the
  // allocation then fails, and never for a T4 provider or a right direction
  task automatic t_stall_from_record();
    kx_tg_block_t b;
    bit [1:0]     ready;
    bit [33:0]    x, y;
    for (int t = 0; t < 2; t++) begin
      // Base provider, wrong direction
      x = fresh_pc(t, 5);
      look(t, x, 2'b01, 8'h05, b);
      commit_watch(t, {1'b0, !b.rsp_dir[0]}, ready);
      expect_that(ready == 2'b00, "no stall after a wrong base prediction");

      // Right direction
      look(t, x, 2'b01, 8'h05, b);
      commit_watch(t, {1'b0, b.rsp_dir[0]}, ready);
      expect_that(ready == 2'b11, "stall after a right prediction");

      // Wrong direction of slot 1 behind a taken slot 0 trains nothing
      look(t, x, 2'b11, 8'hA5, b);
      commit_watch(t, {!b.rsp_dir[1], 1'b1}, ready);
      look(t, x, 2'b11, 8'hA5, b);
      commit_watch(t, {!b.rsp_dir[1], b.rsp_dir[0]}, ready);
      expect_that(ready == (b.rsp_dir[0] ? 2'b11 : 2'b00), "stall of a slot behind a taken one");

      // T4 provider, wrong direction
      climb_to_t4(t, x, 5);
      look(t, x, 2'b01, 8'h05, b);
      expect_that(b.rsp_provider[2:0] == 4, "provider not T4");
      commit_watch(t, {1'b0, !b.rsp_dir[0]}, ready);
      expect_that(ready == 2'b11, "stall after a wrong T4 prediction");
    end

    // Failing allocation
    x = fresh_pc(0, 4);
    y = t4_alias(0, x, 4);
    useful_t4(0, y, 4);
    for (int i = 0; i < 6; i++) begin
      int unsigned prior, later;
      reg_read(reg_cnt(0, CNT_FAIL), prior);
      look(0, x, 2'b01, 8'h04, b);
      commit_watch(0, {1'b0, !b.rsp_dir[0]}, ready);
      reg_read(reg_cnt(0, CNT_FAIL), later);
      if (later != prior) begin
        expect_that(ready == 2'b00, "no stall beside a failing allocation");
        break;
      end
      expect_that(i < 5, "no allocation failure reached");
    end

    // Training disabled
    reg_write(REG_CTRL, 0);
    x = fresh_pc(1, 9);
    look(1, x, 2'b01, 8'h09, b);
    commit_watch(1, {1'b0, !b.rsp_dir[0]}, ready);
    expect_that(ready == 2'b11, "stall with CTRL.EN clear");
    reg_write(REG_CTRL, CTRL_EN);
    drain_all();
  endtask

  // 2: a commit in c moves the use-alternate counter from 7 to 8. The
  // request accepted in c + 1 uses the provider in every field, and the
  // counter of the other thread stays where it is.
  task automatic t_use_alt_sampled_p1();
    kx_tg_block_t b1, b2, probes [$], other;
    bit [33:0]    x1, x2, p1, q;
    int           o1, o2, a, oq;
    longint       c;
    x1 = fresh_pc(0, 3);
    x2 = fresh_pc(0, 6);
    split_entry(0, x1, 3, p1, o1);
    split_entry(0, x2, 6, q, o2);
    split_entry(1, fresh_pc(1, 8), 8, q, oq);

    // Down to 7 first
    look(0, x1, 2'b01, 8'h03, b1);
    retire(0, 2'b01);
    idle(3);
    expect_that(kx_tg_model_use_alt(0) == 7, "use-alternate counter of thread 0 not at 7");

    // The commit of b2 takes it back to 8
    look(0, x2, 2'b01, 8'h06, b2);
    expect_that(!b2.rsp_alt[0], "provider deferred at 7");
    anchor(0, a);
    commit_with_probes(0, b2.ftq, 2'b00, p1, 2'b01, 8'(o1), 4, probes, c);
    foreach (probes[i]) begin
      expect_that(probes[i].rsp_alt[0] == (probes[i].accepted >= c + 3),
                  $sformatf("probe accepted in c + %0d alt %b", probes[i].accepted - c,
                            probes[i].rsp_alt[0]));
      if (probes[i].accepted == c + 1) begin
        look(1, q, 2'b01, 8'(oq), other);
        expect_that(other.rsp_alt[0], "thread 1 provider not deferring at 8");
      end
    end
    kill_to(0, a);
    drain_all();
  endtask

  // 3: both threads redirected in r and one of them again in r + 1 or
  // r + 2. Each repair runs on its own, and the first request of each
  // thread after its repair is looked up with the restored history.
  task automatic t_repair_both_threads();
    warm_loops();
    loop_run(800);
    for (int round = 0; round < 20; round++) begin
      int again = round % 2;
      int gap = 1 + (round / 2) % 2;
      for (int t = 0; t < 2; t++) begin
        int point = responded_block(t);
        if (point >= 0) stage_rdr(t, front.fq[t][point].ftq);
      end
      loop_cycle();
      repeat (gap - 1) loop_cycle();
      begin
        int point = responded_block(again, 1'b1);
        if (point >= 0) stage_rdr(again, front.fq[again][point].ftq);
      end
      for (int k = 0; k < 6; k++) begin
        loop_cycle();
        if (front.accepted)
          expect_that(!front.in_repair(now - 1, front.accepted_block.thread),
                      "request accepted during its thread's repair");
      end
      loop_run(20 + rnd(40));
    end
    drain_all();
  endtask

  // 4: the generation has two bits, so a block whose provider was
  // reallocated twice trains neither its counter nor its useful bit
  task automatic t_generation_two_bits();
    kx_tg_block_t b, probe;
    bit [33:0]    x, p, other [2];
    int           off = 3, p_off, index, ctr, useful;

    x = fresh_pc(0, off);
    split_entry(0, x, off, p, p_off);
    look(0, x, 2'b01, 8'(off), b);
    index = index_of(0, x, off, 1);
    expect_that(b.rsp_provider[2:0] == 1 && b.rsp_alt[0] && b.rsp_dir[0] == 0,
                "provider and alternate directions do not differ");

    other[0] = alias_pc(1, off, 1, index, tag_of(0, x, off, 1), fresh_pc(1, off));
    other[1] = alias_pc(1, off, 1, index, tag_of(1, other[0], off, 1), other[0]);
    for (int k = 0; k < 2; k++) begin
      look(1, other[k], 2'b01, 8'(off), probe);
      retire(1, {1'b0, !probe.rsp_dir[0]});
      idle(3);
    end
    ctr    = entry(1, 0, index, 2);
    useful = entry(1, 0, index, 3);

    // The provider direction (taken) is right, so a matching generation
    // would set the useful bit and step the counter
    retire(0, 2'b01);
    idle(3);
    expect_that(entry(1, 0, index, 2) == ctr, "counter of the new owner stepped");
    expect_that(entry(1, 0, index, 3) == useful, "useful bit of the new owner changed");
    look(1, other[1], 2'b01, 8'(off), probe);
    drain_all();
  endtask

  // 5: a redirect in r squashes the requests of r - 1 and r, delivers the
  // response of r, and holds ready low in r + 1 and r + 2. A point still in
  // P1 is a protocol error.
  task automatic t_squash_window();
    kx_tg_block_t b;
    warm_loops();
    loop_run(600);
    for (int round = 0; round < 8; round++) begin
      int t = round % 2;
      kx_tg_block_t p1;
      make_room(t, 3);
      loop_until_accept(t, b, 2'(1 << t));
      loop_until_accept(t, p1, 2'(1 << t));
      if (p1.accepted != b.accepted + 1) begin
        loop_run(10);
        continue;
      end
      stage_loop(t);
      stage_rdr(t, b.ftq);
      loop_cycle();
      expect_that(front.responded && front.responded_block.ftq == b.ftq,
                  "response of the point not delivered in r");
      expect_that(front.accepted, "request of the redirect cycle not accepted");
      loop_cycle();
      expect_that(!front.responded, "squashed request of r - 1 responded");
      loop_cycle();
      expect_that(!front.responded, "squashed request of r responded");
      loop_run(20 + rnd(20));
    end

    // A point in P1
    announce(PROTO_RDR_POINT);
    for (int round = 0; round < 4; round++) begin
      int t = round % 2;
      int older;
      loop_run(8, 2'(1 << t), 2'b00);
      make_room(t, 1);
      loop_until_accept(t, b, 2'(1 << t));
      stage_rdr(t, b.ftq);
      loop_cycle();
      expect_that(!front.responded || front.responded_block.ftq != b.ftq,
                  "point in P1 responded");
      idle(2);
      older = responded_block(t, 1'b1);
      if (older >= 0) stage_rdr(t, front.fq[t][older].ftq);
      loop_cycle();
      loop_run(20);
    end
    drain_all();
  endtask

  // 6: each thread has its own ready. A request held for a repairing
  // thread may be withdrawn for the other thread, which is accepted in r + 1
  // and r + 2.
  task automatic t_ready_per_thread();
    warm_loops();
    loop_run(400);
    for (int round = 0; round < 12; round++) begin
      int t = round % 2;
      int point = responded_block(t);
      if (point < 0) begin
        loop_run(10);
        continue;
      end
      stage_rdr(t, front.fq[t][point].ftq);
      loop_cycle(2'(1 << t));
      stage_loop(t);
      loop_cycle();
      expect_that(!front.accepted, "request of the repairing thread accepted in r + 1");
      if (front.fq[1-t].size() < size.ftq_depth) begin
        stage_loop(1 - t);
        loop_cycle();
        expect_that(front.accepted && front.accepted_block.thread == 1 - t || !exp.req_ready[1-t],
                    "other thread not accepted in r + 2");
      end else loop_cycle();
      loop_run(20 + rnd(20));
    end
    ready_aware = 1'b1;
    traffic = 1'b1;
    build_pool(6, 2);
    for (int i = 0; i < 2000; i++) begin
      if (chance(60)) begin
        int point = pick_point(i % 2, rnd(4), -1);
        if (point >= 0) stage_rdr(i % 2, front.fq[i%2][point].ftq);
      end
      step();
    end
    traffic = 1'b0;
    drain_all();
  endtask

  // 7: a block younger than a later point is dead until its index is
  // requested again. Its commit is flagged and trains from its record.
  task automatic t_dead_record_commit();
    kx_tg_block_t young;
    int           point;
    announce(PROTO_CMT_RECORD);
    warm_loops();
    loop_run(300);
    for (int round = 0; round < 4; round++) begin
      int t = round % 2;
      loop_run(40, 2'(1 << t), 2'b00);
      idle(3);
      point = 0;
      young = front.fq[t][$];
      stage_rdr(t, front.fq[t][point].ftq);
      step();
      idle(2);
      retire(t, front.fq[t][0].taken);
      idle(2);
      stage_cmt(t, young.ftq, ~young.taken);
      step();
      idle(3);
      loop_run(200);
    end
    drain_all();
  endtask
