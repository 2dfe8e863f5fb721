  // ==========================================================================
  // kx_tg_tests_regs.svh : Kalix-TG register tests
  // ==========================================================================

  function int unsigned reset_value(int addr);
    case (addr & 'hFFC)
      REG_ID:      return 32'h4B54_0100;
      REG_CTRL:    return 32'h0000_0001;
      REG_USE_ALT: return 32'h0000_0088;
      default:     return 32'h0000_0000;
    endcase
  endfunction

  function void mapped_list(output int list [$]);
    for (int a = 0; a <= REG_PROV + 16; a += 4) list.push_back(a);
    for (int t = 0; t < 2; t++) for (int k = 0; k < 7; k++) list.push_back(reg_cnt(t, 4 * k));
  endfunction

  task automatic check_reset_values(string when);
    int list [$];
    int unsigned value;
    mapped_list(list);
    foreach (list[i]) begin
      reg_read(list[i] | rnd(4), value);
      expect_that(value == reset_value(list[i]),
                  $sformatf("%s: register %03h reads %08h, reset value %08h", when, list[i], value,
                            reset_value(list[i])));
    end
  endtask

  // Reset values, ignored address bits, read-only writes and CTRL fields
  task automatic t_reg_reset();
    int list [$];
    int unsigned value;
    mapped_list(list);
    check_reset_values("after reset");

    foreach (list[i]) begin
      if (list[i] == REG_CTRL) continue;
      reg_write(list[i], 32'hFFFF_FFFF);
    end
    check_reset_values("after writes to read-only registers");

    reg_write(REG_CTRL, 32'h0000_0000);
    reg_read(REG_CTRL, value);
    expect_that(value == 0, $sformatf("CTRL %08h after writing 0", value));
    reg_write(REG_CTRL | 3, 32'hFFFF_FFFD);
    reg_read(REG_CTRL, value);
    expect_that(value == 1, $sformatf("CTRL %08h after writing reserved bits", value));
    reg_write(REG_CTRL, 32'h0000_0003);
    reg_read(REG_CTRL, value);
    expect_that(value == 1, $sformatf("CTRL %08h after writing CLR", value));

    // Counters away from zero, then reset
    run_traffic(600);
    drain_all();
    reg_write(REG_CTRL, 32'h0000_0000);
    reset_dut(2);
    check_reset_values("after a second reset");
  endtask

  // Every unmapped word, with random low address bits, reads zero with an
  // error and takes no write
  task automatic t_reg_unmapped();
    int unsigned value;
    bit          err;
    run_traffic(300);
    drain_all();
    for (int a = 0; a < 4096; a += 4) begin
      if (reg_mapped(a)) continue;
      reg_access(1'b0, a | rnd(4), 0, value, err);
      expect_that(err && value == 0, $sformatf("unmapped read of %03h: %08h error %0d", a, value,
                                               err));
      if (a % 32 == 4) begin
        reg_access(1'b1, a | rnd(4), rnd32(), value, err);
        expect_that(err, $sformatf("unmapped write of %03h without error", a));
      end
    end
    read_all();
  endtask

  // Value of a register read in cycle at, with the cycles before it idle
  // unless the test staged something
  task automatic read_in(int addr, longint at, output int unsigned value);
    access_at(at, 1'b0, addr);
    while (now <= at) step();
    value = sched_value;
  endtask

  task automatic idle_to(longint at);
    while (now < at) step();
  endtask

  // Reads placed in the landing cycle of each event and in the cycle after
  task automatic t_reg_counters();
    kx_tg_block_t b;
    int unsigned  base, seen;
    bit [33:0]    x;
    int           ftq;
    longint       a;

    for (int t = 0; t < 2; t++) begin
      // Response events land in a + 2
      for (int late = 0; late < 2; late++) begin
        reg_read(reg_cnt(t, CNT_PRED), base);
        send(t, pool[t][late], 2'b11, 8'h52, 0, 0, ftq);
        a = now - 1;
        read_in(reg_cnt(t, CNT_PRED), a + 2 + late, seen);
        expect_that(seen == base + (late ? 2 : 0),
                    $sformatf("PRED[%0d] read in a + %0d: %0d after %0d", t, 2 + late, seen, base));
      end
      for (int late = 0; late < 2; late++) begin
        reg_read(reg_prov(0), base);
        send(t, fresh_pc(t, 3), 2'b01, 8'h03, 0, 0, ftq);
        a = now - 1;
        read_in(reg_prov(0), a + 2 + late, seen);
        expect_that(seen == base + late, $sformatf("PROV[0] read in a + %0d: %0d after %0d",
                                                   2 + late, seen, base));
      end

      // Redirect lands in r
      for (int late = 0; late < 2; late++) begin
        idle(3);
        reg_read(reg_cnt(t, CNT_RDR), base);
        a = now + 2;
        access_at(a + late, 1'b0, reg_cnt(t, CNT_RDR));
        idle_to(a);
        stage_rdr(t, front.fq[t][$].ftq);
        read_in(reg_cnt(t, CNT_RDR), a + late, seen);
        expect_that(seen == base + late, $sformatf("RDR[%0d] read in r + %0d: %0d after %0d", t,
                                                   late, seen, base));
      end
      drain(t);

      // Commit events land in c + 3
      for (int late = 0; late < 2; late++) begin
        x = fresh_pc(t, 6);
        look(t, x, 2'b01, 8'h06, b);
        reg_read(reg_cnt(t, CNT_ALLOC), base);
        retire(t, 2'b01);
        a = now - 1;
        read_in(reg_cnt(t, CNT_ALLOC), a + 3 + late, seen);
        expect_that(seen == base + late, $sformatf("ALLOC[%0d] read in c + %0d: %0d after %0d",
                                                   t, 3 + late, seen, base));
        idle(2);

        // The new entry defers to the alternate
        reg_read(reg_cnt(t, CNT_ALT), base);
        send(t, x, 2'b01, 8'h06, 0, 0, ftq);
        a = now - 1;
        read_in(reg_cnt(t, CNT_ALT), a + 2 + late, seen);
        wait_response(t, ftq);
        expect_that(front.by_ptr[t][ftq].rsp_alt[0] || size.idx_w < 8,
                    "new entry not deferring to the alternate");
        expect_that(seen == base + (late ? front.by_ptr[t][ftq].rsp_alt[0] : 0),
                    $sformatf("ALT[%0d] read in a + %0d: %0d after %0d", t, 2 + late, seen, base));
        reg_read(reg_cnt(t, CNT_TRAIN), base);
        retire(t, 2'b01);
        a = now - 1;
        read_in(reg_cnt(t, CNT_TRAIN), a + 3 + late, seen);
        expect_that(seen == base + late, $sformatf("TRAIN[%0d] read in c + %0d: %0d after %0d",
                                                   t, 3 + late, seen, base));
        idle(2);
        look(t, x, 2'b01, 8'h06, b);
        reg_read(reg_cnt(t, CNT_MISP), base);
        retire(t, {1'b0, !b.rsp_dir[0]});
        a = now - 1;
        read_in(reg_cnt(t, CNT_MISP), a + 3 + late, seen);
        expect_that(seen == base + late, $sformatf("MISP[%0d] read in c + %0d: %0d after %0d",
                                                   t, 3 + late, seen, base));
        idle(2);
      end
    end

    // Alternate and failure counters beside the other events
    run_traffic(2000);
    drain_all();
    read_all();
  endtask

  // A clear in the landing cycle of an event loses it, a clear in the
  // cycle before does not
  task automatic t_reg_clr_collision();
    kx_tg_block_t b;
    int unsigned  seen;
    longint       a;
    for (int t = 0; t < 2; t++)
      for (int shift = -1; shift <= 1; shift++) begin
        // Response events in a + 2
        a = now + 2;
        access_at(a + 2 + shift, 1'b1, REG_CTRL, CTRL_EN | CTRL_CLR);
        idle_to(a);
        stage_req(t, pool[t][4], 2'b11, 8'h73, 0, 0);
        step();
        expect_that(front.accepted, "request not accepted");
        idle(4);
        reg_read(reg_cnt(t, CNT_PRED), seen);
        expect_that(seen == (shift < 0 ? 2 : 0),
                    $sformatf("PRED[%0d] %0d after a clear in a + %0d", t, seen, 2 + shift));

        // Redirect in r
        a = now + 2;
        access_at(a + shift, 1'b1, REG_CTRL, CTRL_EN | CTRL_CLR);
        idle_to(a);
        stage_rdr(t, front.fq[t][$].ftq);
        step();
        idle(4);
        reg_read(reg_cnt(t, CNT_RDR), seen);
        expect_that(seen == (shift > 0 ? 0 : (shift < 0 ? 1 : 0)),
                    $sformatf("RDR[%0d] %0d after a clear in r + %0d", t, seen, shift));
        drain(t);

        // Commit events in c + 3
        look(t, fresh_pc(t, 8), 2'b01, 8'h08, b);
        a = now + 2;
        access_at(a + 3 + shift, 1'b1, REG_CTRL, CTRL_EN | CTRL_CLR);
        idle_to(a);
        stage_cmt(t, b.ftq, {1'b0, b.rsp_dir[0]});
        step();
        idle(5);
        reg_read(reg_cnt(t, CNT_TRAIN), seen);
        expect_that(seen == (shift < 0 ? 1 : 0),
                    $sformatf("TRAIN[%0d] %0d after a clear in c + %0d", t, seen, 3 + shift));
      end
    drain_all();
  endtask

  // CTRL.EN seen by requests and commits accepted in the write's access
  // cycle or later
  task automatic t_reg_ctrl_en();
    kx_tg_block_t b, probes [$];
    bit [33:0]    x;
    longint       w;
    int           ftq [$];
    for (int t = 0; t < 2; t++) begin
      x = fresh_pc(t, 2);
      look(t, x, 2'b01, 8'h02, b);
      retire(t, 2'b01);
      idle(3);
      for (int value = 0; value < 2; value++) begin
        ftq.delete();
        w = now + 3;
        access_at(w, 1'b1, REG_CTRL, value ? CTRL_EN : 0);
        for (longint k = now; k <= w + 1; k++) begin
          if (k >= w - 2) stage_req(t, x, 2'b01, 8'h02, 0, 0);
          step();
          if (front.accepted) ftq.push_back(front.accepted_block.ftq);
        end
        foreach (ftq[i]) begin
          wait_response(t, ftq[i]);
          b = front.by_ptr[t][ftq[i]];
          expect_that((b.rsp_provider[2:0] != 0) == ((b.accepted >= w) == value),
                      $sformatf("request in w %0d with EN %0d: provider %0d",
                                b.accepted - w, value, b.rsp_provider[2:0]));
        end
        drain(t);
      end

      // Commits in w - 1 and w
      for (int late = 0; late < 2; late++) begin
        int unsigned prior, later;
        look(t, x, 2'b01, 8'h02, b);
        reg_read(reg_cnt(t, CNT_TRAIN), prior);
        w = now + 3;
        access_at(w, 1'b1, REG_CTRL, 0);
        idle_to(w - 1 + late);
        stage_cmt(t, b.ftq, 2'b01);
        step();
        idle(4);
        reg_read(reg_cnt(t, CNT_TRAIN), later);
        reg_write(REG_CTRL, CTRL_EN);
        expect_that((later != prior) == (late == 0),
                    $sformatf("commit in w %0d with EN cleared: TRAIN %0d to %0d", -1 + late,
                              prior, later));
      end
    end
    drain_all();
  endtask

  // STATUS read in each cycle around a repair and a stall
  task automatic t_reg_status();
    kx_tg_block_t b;
    int unsigned  value;
    longint       r;
    int           ftq;
    for (int t = 0; t < 2; t++)
      for (int at = 0; at < 4; at++) begin
        send(t, pool[t][9], 2'b01, 8'h04, 0, 0, ftq);
        wait_response(t, ftq);
        r = now + 2;
        access_at(r + at, 1'b0, REG_STATUS);
        idle_to(r);
        stage_rdr(t, ftq);
        read_in(REG_STATUS, r + at, value);
        expect_that(value == ((at == 1 || at == 2) ? (1 << t) : 0),
                    $sformatf("STATUS %08h in r + %0d of thread %0d", value, at, t));
        drain(t);
      end
    for (int at = 1; at < 4; at++) begin
      bit [33:0] x = fresh_pc(0, 1);
      look(0, x, 2'b01, 8'h01, b);
      r = now + 2;
      access_at(r + at, 1'b0, REG_STATUS);
      idle_to(r);
      stage_cmt(0, b.ftq, {1'b0, !b.rsp_dir[0]});
      read_in(REG_STATUS, r + at, value);
      expect_that(value == (at == 2 ? 4 : 0), $sformatf("STATUS %08h in c + %0d", value, at));
      idle(3);
    end
    drain_all();
  endtask
