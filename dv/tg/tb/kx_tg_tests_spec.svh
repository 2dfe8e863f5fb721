  // ==========================================================================
  // kx_tg_tests_spec.svh : Kalix-TG tests of the specification review
  // ==========================================================================

  // --------------------------------------------------------------------------
  // Commit cycle
  // --------------------------------------------------------------------------

  // A full queue commits its oldest block in the cycle in which the next
  // request reuses that index, and a later round redirects to the oldest
  // block in its own commit cycle. Both are legal, so any protocol flag
  // fails the test.
  task automatic t_cmt_cycle_reuse();
    make_loop(0, 5, 1'b1);
    make_loop(1, 3, 1'b1);
    loop_run(600);
    for (int round = 0; round < 8; round++) begin
      int t = round % 2;
      kx_tg_block_t oldest;
      for (int i = 0; i < 3 * size.ftq_depth; i++) loop_cycle(2'b11, 2'(2 - t));
      idle(3);
      expect_that(front.fq[t].size() == size.ftq_depth,
                  $sformatf("thread %0d holds %0d blocks, not a full queue", t,
                            front.fq[t].size()));
      oldest = front.fq[t][0];
      stage_cmt(t, oldest.ftq, oldest.taken);
      if (round < 4) begin
        stage_loop(t);
        expect_that((cy.req_ftq & 7'h3F) == (oldest.ftq & 7'h3F),
                    "the request does not reuse the committed index");
      end else begin
        stage_rdr(t, oldest.ftq);
      end
      step();
      loop_run(300);
    end
    drain_all();
  endtask

  // --------------------------------------------------------------------------
  // Cleared slot
  // --------------------------------------------------------------------------

  // Blocks of two slots commit with slot 1 cleared, as a front end does for
  // a block that a redirect ended at slot 0. The cleared slot trains
  // nothing, which the model follows, and no flag is raised.
  task automatic t_cmt_slot_cleared();
    int cleared = 0;
    make_loop(0, 6, 1'b1);
    make_loop(1, 4, 1'b1);
    loop_run(400);
    for (int round = 0; round < 400 && cleared < 40; round++) begin
      int t = round % 2;
      for (int i = 0; i < 100; i++) begin
        if (front.fq[t].size() > 0 && can_commit(front.fq[t][0])) break;
        loop_cycle(2'b11, 2'(2 - t));
      end
      if (front.fq[t].size() == 0 || !can_commit(front.fq[t][0])) continue;
      stage_cmt(t, front.fq[t][0].ftq, front.fq[t][0].taken);
      if (cy.cmt_slot_valid == 2'b11) begin
        cy.cmt_slot_valid = 2'b01;
        cy.cmt_taken      = cy.cmt_taken & 2'b01;
        cleared++;
      end
      loop_cycle();
      loop_run(rnd(8));
    end
    expect_that(cleared >= 40, $sformatf("only %0d commits cleared slot 1", cleared));
    drain_all();
  endtask
