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

  // --------------------------------------------------------------------------
  // Use-alternate counter stepped up by both slots of one commit
  // --------------------------------------------------------------------------

  // A block address as clean_pair gives, whose two base counters are also
  // still at their reset value of 1
  function bit [33:0] fresh_pair(int t, int off0, int off1);
    bit [33:0] pc;
    for (int k = 0; k < 200; k++) begin
      pc = clean_pair(t, off0, off1);
      if (kx_tg_model_base(index_of(t, pc, off0, 0)) == 1 &&
          kx_tg_model_base(index_of(t, pc, off1, 0)) == 1)
        return pc;
    end
    expect_that(1'b0, "no block address with both base counters at 1 found");
    return pc;
  endfunction

  // Both slots get a new T1 entry that predicts taken over a base counter
  // at 1. Slot 1 allocates first, because a taken slot 0 leaves slot 1
  // untrained. Both slots then resolve not taken, the alternate's direction,
  // and the thread's counter rises by two in one commit.
  task automatic t_use_alt_two_up();
    kx_tg_block_t b;
    bit [33:0]    x;
    int unsigned  prior, later, expected;
    for (int t = 0; t < 2; t++) begin
      x = fresh_pair(t, 3, 11);
      look(t, x, 2'b11, 8'hB3, b);
      retire(t, 2'b00);
      look(t, x, 2'b11, 8'hB3, b);
      retire(t, 2'b10);
      look(t, x, 2'b11, 8'hB3, b);
      retire(t, 2'b01);
      idle(3);

      look(t, x, 2'b11, 8'hB3, b);
      expect_that(b.rsp_provider == {3'd1, 3'd1} && b.rsp_alt == 2'b11 && b.rsp_dir == 2'b00,
                  $sformatf("providers %0d and %0d, alternate %b, directions %b",
                            b.rsp_provider[2:0], b.rsp_provider[5:3], b.rsp_alt, b.rsp_dir));
      reg_read(REG_USE_ALT, prior);
      retire(t, 2'b00);
      idle(3);
      reg_read(REG_USE_ALT, later);
      expected = prior[4*t+:4] + 2 > 15 ? 15 : prior[4*t+:4] + 2;
      expect_that(later[4*t+:4] == expected,
                  $sformatf("USE_ALT of thread %0d went from %0d to %0d", t, prior[4*t+:4],
                            later[4*t+:4]));
      drain(t);
    end
    drain_all();
  endtask

  // --------------------------------------------------------------------------
  // Rule 3 failing in both slots of one commit
  // --------------------------------------------------------------------------

  // Whether slot s of pc hits its own entry of table tbl now
  function bit slot_hits(int t, bit [33:0] pc, int off, int tbl, int s);
    int index = index_of(t, pc, off, tbl);
    return entry(tbl, s, index, 0) != 0 && entry(tbl, s, index, 1) == tag_of(t, pc, off, tbl);
  endfunction

  // Direction of the alternate of slot s below table tbl
  function bit slot_alt_dir(int t, bit [33:0] pc, int off, int tbl, int s);
    for (int k = tbl - 1; k >= 1; k--)
      if (slot_hits(t, pc, off, k, s)) return entry(k, s, index_of(t, pc, off, k), 2) >= 4;
    return kx_tg_model_base(index_of(t, pc, off, 0)) >= 2;
  endfunction

  // Slot s of pc alone is trained until its T4 entry is valid and useful
  task automatic useful_t4_slot(int t, bit [33:0] pc, int s, bit [7:0] offsets);
    kx_tg_block_t b;
    int           off = offsets[4*s+:4];
    int           index = index_of(t, pc, off, 4);
    for (int i = 0; i < 40; i++) begin
      bit o;
      if (slot_hits(t, pc, off, 4, s) && entry(4, s, index, 3) != 0) return;
      look(t, pc, 2'(1 << s), offsets, b);
      o = !b.rsp_dir[s];
      if (slot_hits(t, pc, off, 4, s)) begin
        bit p4 = entry(4, s, index, 2) >= 4;
        o = p4 != slot_alt_dir(t, pc, off, 4, s) ? p4 : !p4;
      end
      retire(t, 2'(o) << s);
      idle(3);
    end
    expect_that(1'b0, $sformatf("T4 entry of slot %0d never became useful", s));
  endtask

  // Slot s of x alone mispredicts until its provider is T3, and whether it
  // got there is returned. The last lookup is committed right, so that the
  // T3 entry keeps its direction and no rule 3 runs.
  task automatic climb_to_t3(int t, bit [33:0] x, int s, bit [7:0] offsets, output bit reached);
    kx_tg_block_t b;
    reached = 1'b0;
    for (int i = 0; i < 12; i++) begin
      look(t, x, 2'(1 << s), offsets, b);
      if (b.rsp_provider[3*s+:3] >= 3) begin
        reached = b.rsp_provider[3*s+:3] == 3;
        retire(t, 2'(b.rsp_dir[s]) << s);
        idle(3);
        return;
      end
      retire(t, 2'(!b.rsp_dir[s]) << s);
      idle(3);
    end
  endtask

  // Each slot of x gets a T3 provider, with the T4 entry at its index held
  // useful by another block. Once slot 0 predicts taken, both slots are
  // committed wrong with slot 0 not taken, so both apply rule 3 in one
  // commit, find no entry to take, and FAIL[t] rises by two. A try whose
  // slot 0 predicts not taken starts again from reset with another block.
  task automatic t_alloc_fail_both();
    kx_tg_block_t b;
    bit [7:0]     offsets = 8'h94;
    bit [33:0]    x;
    int unsigned  prior, later;
    bit           reached, found;
    for (int t = 0; t < 2; t++) begin
      found = 1'b0;
      for (int attempt = 0; attempt < 12 && !found; attempt++) begin
        if (attempt > 0) reset_dut(3);
        x = clean_pair(t, offsets[3:0], offsets[7:4]);
        for (int s = 0; s < 2; s++)
          useful_t4_slot(t, t4_alias(t, x, offsets[4*s+:4]), s, offsets);
        climb_to_t3(t, x, 0, offsets, reached);
        if (!reached) continue;
        climb_to_t3(t, x, 1, offsets, reached);
        if (!reached) continue;

        look(t, x, 2'b11, offsets, b);
        if (b.rsp_provider != {3'd3, 3'd3} || !b.rsp_dir[0]) begin
          drain(t);
          continue;
        end
        reg_read(reg_cnt(t, CNT_FAIL), prior);
        retire(t, {!b.rsp_dir[1], 1'b0});
        idle(3);
        reg_read(reg_cnt(t, CNT_FAIL), later);
        expect_that(later == prior + 2, $sformatf("FAIL[%0d] rose by %0d", t, later - prior));
        found = 1'b1;
      end
      expect_that(found, $sformatf("no block of thread %0d reached T3 providers with slot 0 taken",
                                   t));
    end
    drain_all();
  endtask
