  // ==========================================================================
  // kx_tg_tests_mut.svh : Kalix-TG tests of coverage holes and mutants
  // ==========================================================================

  // --------------------------------------------------------------------------
  // Every base counter
  // --------------------------------------------------------------------------

  // Block k holds slot 0 on base counter k and slot 1 on counter k ^ 8. The
  // address bits above the base index are zero, so the second address term
  // of the hash is zero and the index is {pc, offset} itself. Every counter
  // starts at 1 and predicts not taken, so a not-taken commit is right and
  // steps the counter to 0 without an allocation.
  task automatic t_base_sweep();
    kx_tg_block_t b;
    int           counters = 1 << size.base_w;
    int unsigned  train_prior, train_later, misp_prior, misp_later;
    reg_read(reg_cnt(0, CNT_TRAIN), train_prior);
    reg_read(reg_cnt(0, CNT_MISP), misp_prior);
    for (int k = 0; k < counters; k++) begin
      bit [33:0] pc = 34'(k >> 4);
      bit [3:0]  low = 4'(k);
      look(0, pc, 2'b11, {low ^ 4'h8, low}, b);
      expect_that(b.rsp_provider == 6'd0 && b.rsp_dir == 2'b00,
                  $sformatf("block %0d providers %0d and %0d, directions %b", k,
                            b.rsp_provider[2:0], b.rsp_provider[5:3], b.rsp_dir));
      retire(0, 2'b00);
    end
    idle(4);
    reg_read(reg_cnt(0, CNT_TRAIN), train_later);
    reg_read(reg_cnt(0, CNT_MISP), misp_later);
    expect_that(train_later - train_prior == 2 * counters,
                $sformatf("TRAIN[0] rose by %0d for %0d blocks", train_later - train_prior, counters));
    expect_that(misp_later == misp_prior, "a sweep commit was counted as mispredicted");
    for (int k = 0; k < counters; k++)
      expect_that(kx_tg_model_base(k) == 0, $sformatf("base counter %0d not trained", k));
    drain_all();
  endtask

  // --------------------------------------------------------------------------
  // T4 providers in both slots of one response
  // --------------------------------------------------------------------------

  // A block address whose offsets off0 and off1 find no tagged entry in
  // their banks under the thread's history
  function bit [33:0] clean_pair(int t, int off0, int off1);
    bit [33:0] pc;
    for (int k = 0; k < 4000; k++) begin
      bit clean = 1'b1;
      pc = {rnd32(), rnd32()};
      for (int i = 1; i <= 4; i++) begin
        if (entry(i, 0, index_of(t, pc, off0, i), 0) != 0) clean = 1'b0;
        if (entry(i, 1, index_of(t, pc, off1, i), 0) != 0) clean = 1'b0;
      end
      if (clean) return pc;
    end
    expect_that(1'b0, "no block address without tagged entries found");
    return pc;
  endfunction

  // Slot s of x alone mispredicts until its provider is T4
  task automatic climb_slot(int t, bit [33:0] x, int s, bit [7:0] off);
    kx_tg_block_t b;
    for (int i = 0; i < 12; i++) begin
      look(t, x, 2'(1 << s), off, b);
      if (b.rsp_provider[3*s+:3] == 4) begin
        drain(t);
        return;
      end
      retire(t, 2'(!b.rsp_dir[s]) << s);
      idle(3);
    end
    expect_that(1'b0, $sformatf("provider of slot %0d never reached T4", s));
  endtask

  // Each slot is trained up to T4 on its own, and the block with both slots
  // then counts two PROV[4] events in one response
  task automatic t_both_t4();
    kx_tg_block_t b;
    bit [33:0]    x;
    int unsigned  prior, later;
    for (int t = 0; t < 2; t++) begin
      x = clean_pair(t, 3, 11);
      climb_slot(t, x, 0, 8'hB3);
      climb_slot(t, x, 1, 8'hB3);
      reg_read(reg_prov(4), prior);
      look(t, x, 2'b11, 8'hB3, b);
      expect_that(b.rsp_provider == {3'd4, 3'd4},
                  $sformatf("providers %0d and %0d", b.rsp_provider[2:0], b.rsp_provider[5:3]));
      idle(2);
      reg_read(reg_prov(4), later);
      expect_that(later - prior == 2, $sformatf("PROV[4] rose by %0d", later - prior));
      drain(t);
    end
    drain_all();
  endtask
