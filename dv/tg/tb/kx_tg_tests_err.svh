  // ==========================================================================
  // kx_tg_tests_err.svh : Kalix-TG protocol error tests
  // ==========================================================================

  // A count of 3 inserts two bits, as a count of 2 does
  task automatic t_err_hist_count();
    announce(PROTO_HIST_COUNT);
    warm_loops();
    loop_run(500);
    for (int i = 0, sent = 0; i < 4000 && sent < 10; i++) begin
      int t = i % 2;
      if (front.fq[t].size() < size.ftq_depth && front.carry_count[t] == 2) begin
        stage_loop(t);
        cy.req_hist_count = 3;
      end
      loop_cycle();
      if (front.accepted && front.accepted_block.hist_count == 3) begin
        sent++;
        loop_run(10 + rnd(20));
      end
    end
    drain_all();
  endtask

  // A request with an index of FTQ_DEPTH or above responds and writes no
  // checkpoint and no record. It is sent with the queue full, so a write
  // that aliased onto a legal index would reach a block in flight.
  task automatic t_err_req_index();
    announce(PROTO_REQ_INDEX);
    warm_loops();
    loop_run(500);
    for (int round = 0; round < 8; round++) begin
      int t = round % 2;
      for (int i = 0; i < 3 * size.ftq_depth; i++) loop_cycle(2'b11, 2'(2 - t));
      for (int k = 0; k < 3; k++) begin
        int keep = front.next_ftq[t];
        int bad  = (rnd(2) << 6) | rnd_range(size.ftq_depth, 63);
        int pos  = loop_pos[t] % loop_len[t];
        int ftq;
        send_at(t, loop_pc[t][pos], loop_valid[t][pos], loop_off[t][pos], front.carry_count[t],
                front.carry_dir[t], bad, ftq);
        wait_response(t, bad);
        for (int i = front.fq[t].size() - 1; i >= 0; i--)
          if (front.fq[t][i].ftq == bad) front.fq[t].delete(i);
        front.next_ftq[t] = keep;
      end
      begin
        int point = responded_block(t);
        if (point >= 0) stage_rdr(t, front.fq[t][point].ftq);
      end
      loop_cycle();
      loop_run(200);
    end
    drain_all();
  endtask

  // A request of the index of the youngest block in flight overwrites its
  // checkpoint and its record. A redirect to that index restores the new
  // checkpoint, which two further lookups show. A redirect to the oldest
  // block then makes both blocks of the index dead, so neither commits.
  task automatic t_err_req_live();
    kx_tg_block_t b;
    announce(PROTO_REQ_LIVE);
    warm_loops();
    loop_run(500);
    for (int round = 0; round < 8; round++) begin
      int t = round % 2;
      int ftq;
      loop_run(20, 2'(1 << t), 2'b00);
      idle(3);
      b = front.fq[t][$];
      send_at(t, b.pc, b.slot_valid, b.slot_off, 1, rnd(2), b.ftq, ftq);
      wait_response(t, b.ftq);
      void'(front.fq[t].pop_back());
      stage_rdr(t, b.ftq);
      loop_cycle(2'b00, 2'b00);
      idle(2);
      loop_run(4, 2'(1 << t), 2'b00);
      idle(2);
      stage_rdr(t, front.fq[t][0].ftq);
      loop_cycle();
      loop_run(200);
    end
    drain_all();
  endtask

  // Redirects to points that are still in the pipeline, committed, dead,
  // never requested since reset, or out of range. Which blocks in flight
  // such a point makes dead is not defined, so requests and commits after
  // it may be flagged as well, and are compared as usual.
  task automatic t_err_rdr_point();
    kx_tg_block_t b, p;
    int           ftq;
    announce(PROTO_RDR_POINT);
    allow(PROTO_REQ_LIVE);
    allow(PROTO_CMT_RECORD);
    allow(PROTO_CMT_FIELDS);

    // Never requested, with nothing in flight
    for (int t = 0; t < 2; t++) begin
      for (int k = 0; k < 3; k++) send(t, pool[t][k], 2'b11, 8'h21, 1, k % 2, ftq);
      idle(3);
      drain(t);
      stage_rdr(t, front.next_ftq[t]);
      step();
      idle(4);
    end
    warm_loops();
    loop_run(500);

    for (int round = 0; round < 4; round++) begin
      int t = round % 2;
      int older;

      // In P1 and in P0
      loop_run(8, 2'(1 << t), 2'b00);
      make_room(t, 1);
      loop_until_accept(t, b, 2'(1 << t));
      stage_rdr(t, b.ftq);
      loop_cycle(2'(1 << t), 2'b00);
      idle(2);
      older = responded_block(t, 1'b1);
      if (older >= 0) stage_rdr(t, front.fq[t][older].ftq);
      loop_cycle();
      loop_run(8, 2'(1 << t), 2'b00);
      make_room(t, 1);
      stage_loop(t);
      stage_rdr(t, front.next_ftq[t]);
      loop_cycle(2'(1 << t), 2'b00);
      idle(2);
      older = responded_block(t, 1'b1);
      if (older >= 0) stage_rdr(t, front.fq[t][older].ftq);
      loop_cycle();
      loop_run(100);

      // Dead: younger than a later point
      loop_run(12, 2'(1 << t), 2'b00);
      idle(3);
      p = front.fq[t][0];
      b = front.fq[t][$];
      stage_rdr(t, p.ftq);
      step();
      idle(2);
      stage_rdr(t, b.ftq);
      step();
      idle(2);
      stage_rdr(t, p.ftq);
      loop_cycle();
      loop_run(100);

      // Committed and out of range, with the thread drained
      drain(t);
      stage_rdr(t, front.committed_block.ftq);
      step();
      idle(2);
      stage_rdr(t, (rnd(2) << 6) | rnd_range(size.ftq_depth, 63));
      step();
      idle(2);
      loop_run(200);
    end
    drain_all();
  endtask

  // Commits in the response cycle, before the response, of a squashed
  // block, of a dead block, and with an index out of range
  task automatic t_err_cmt_record();
    kx_tg_block_t b, p;
    announce(PROTO_CMT_RECORD);
    warm_loops();
    loop_run(500);
    for (int round = 0; round < 6; round++) begin
      int t = round % 2;
      int ftq;

      // In the response cycle, then one cycle before it
      for (int early = 0; early < 2; early++) begin
        drain(t);
        loop_until_accept(t, b, 2'(1 << t));
        if (early == 0) step();
        stage_cmt(t, b.ftq, b.taken);
        step();
        idle(3);
        loop_run(60);
      end

      // Squashed in the redirect cycle
      loop_run(10, 2'(1 << t), 2'b00);
      make_room(t, 1);
      idle(3);
      p = front.fq[t][$];
      stage_loop(t);
      stage_rdr(t, p.ftq);
      ftq = cy.req_ftq;
      step();
      idle(2);
      stage_cmt(t, ftq, 2'b01);
      step();
      loop_run(60);

      // Dead
      loop_run(10, 2'(1 << t), 2'b00);
      idle(3);
      p = front.fq[t][0];
      b = front.fq[t][$];
      stage_rdr(t, p.ftq);
      step();
      idle(2);
      retire(t, p.taken);
      stage_cmt(t, b.ftq, b.taken);
      step();
      loop_run(60);

      // Out of range
      cy.cmt_valid      = 1'b1;
      cy.cmt_thread     = t;
      cy.cmt_ftq        = (rnd(2) << 6) | rnd_range(size.ftq_depth, 63);
      cy.cmt_pc         = loop_pc[t][0];
      cy.cmt_slot_valid = 2'b11;
      cy.cmt_slot_off   = loop_off[t][0];
      cy.cmt_taken      = 2'b10;
      step();
      loop_run(60);
    end
    drain_all();
  endtask

  // Commits with another block address or other offsets than the request,
  // or with a slot valid that the request left clear, train with the
  // commit's fields and the stored record
  task automatic t_err_cmt_fields();
    announce(PROTO_CMT_FIELDS);
    warm_loops();
    loop_run(500);
    for (int round = 0; round < 18; round++) begin
      int t = round % 2;
      for (int i = 0; i < 200; i++) begin
        if (front.fq[t].size() > 0 && can_commit(front.fq[t][0])) break;
        loop_cycle(2'b11, 2'(2 - t));
      end
      if (front.fq[t].size() == 0 || !can_commit(front.fq[t][0])) continue;
      stage_cmt(t, front.fq[t][0].ftq, front.fq[t][0].taken);
      case (round / 2 % 3)
        0: cy.cmt_pc = cy.cmt_pc ^ (34'(1) << rnd(34));
        1: begin
          if (cy.cmt_slot_valid == 2'b11) cy.cmt_pc = cy.cmt_pc ^ 34'h1;
          cy.cmt_slot_valid = 2'b11;
        end
        default: cy.cmt_slot_off = {cy.cmt_slot_off[3:0] ^ 4'h5, cy.cmt_slot_off[7:4] ^ 4'h5};
      endcase
      if (cy.cmt_slot_valid == 2'b11 && cy.cmt_slot_off[3:0] == cy.cmt_slot_off[7:4])
        cy.cmt_slot_off[7:4] = cy.cmt_slot_off[7:4] + 1;
      loop_cycle();
      loop_run(30 + rnd(30));
    end
    drain_all();
  endtask

  // Both slots valid at one offset: both are looked up and trained, and the
  // base counter takes slot 1's result
  task automatic t_err_slot_off();
    kx_tg_block_t b;
    bit [33:0]    x;
    announce(PROTO_SLOT_OFF);
    for (int round = 0; round < 12; round++) begin
      int t = round % 2;
      int off = rnd(16);
      x = fresh_pc(t, off);
      for (int k = 0; k < 4; k++) begin
        look(t, x, 2'b11, {4'(off), 4'(off)}, b);
        retire(t, {1'(k % 2 == 0), 1'b0});
        idle(3);
      end
      look(t, x, 2'b11, {4'(off), 4'(off)}, b);
      retire(t, 2'b10);
      idle(3);
      look(t, x, 2'b01, {4'(off + 1), 4'(off)}, b);
      retire(t, 2'b00);
    end
    drain_all();
  endtask
