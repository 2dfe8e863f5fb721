// ==========================================================================
// kx_tests_toggle.svh : Directed tests for rarely driven control nets
// ==========================================================================

// --------------------------------------------------------------------------
// Scripted helpers
// --------------------------------------------------------------------------

// Blocks of one slot on one branch, committed in pairs on both lanes
task s_touch_pairs(int t, longint unsigned blk, int blocks);
  int ftq [$];
  for (int i = 0; i < blocks; i++) begin
    int f;
    s_fetch(t, blk, 2'b01, 8'h04, 2'b00, f);
    ftq.push_back(f);
  end
  idle(3);
  while (ftq.size() > 0) begin
    s_lane(0, t, ftq.pop_front(), 1'b0, make_pc(blk, 4), 1'b0, 1'b1, 1'b0);
    if (ftq.size() > 0) s_lane(1, t, ftq.pop_front(), 1'b0, make_pc(blk, 4), 1'b0, 1'b1, 1'b0);
    step();
  end
endtask

// --------------------------------------------------------------------------
// Every domain value
// --------------------------------------------------------------------------

// Round d gives thread 0 domain d and thread 1 domain 15 - d, and each
// thread allocates two ways of one set, the threads taking turns at ways 0
// and 1. Each thread then fills every FTQ index with blocks that hit, commits
// them on both lanes and squashes two blocks with a mispredicting redirect.
// A thread flush then kills the two records of a block in P1, a flush of
// both domains ends the round, and the last round returns to the domains of
// the first.
task test_toggle_domains();
  kx_obs_t         o;
  longint unsigned way_blk [4];
  int              f [4];

  fresh_start();
  apb_write(REG_TOKEN, 32'h0000_010F);
  for (int d = 0; d <= 16; d++) begin
    int dom [2] = '{d % 16, 15 - d % 16};
    int first = (d / SETS) % 2;
    set_domains(dom[0], dom[1]);
    distinct_ways(d % SETS, 4, way_blk);
    for (int k = 0; k < 4; k++) begin
      int t = (k < 2) ? first : 1 - first;
      s_alloc(t, make_pc(way_blk[k], 4), o);
      expect_alloc(o, $sformatf("domain %0d of thread %0d", dom[t], t));
      idle(3);
    end
    for (int k = 0; k < 4; k += 2) begin
      int t = (k < 2) ? first : 1 - first;
      longint unsigned pc = make_pc(way_blk[k], 4);
      s_touch_pairs(t, way_blk[k], FTQ_DEPTH);

      for (int i = 0; i < 4; i++) s_fetch(t, way_blk[k], 2'b01, 8'h04, 2'b00, f[i]);
      idle(3);
      s_redirect(t, f[1], 1'b0, 1'b1, 1'b1);
      step();
      s_pos[t] = (pos_of_ftq(f[1]) + 1) % LOG_DEPTH;
      wait_ready();
      s_lane(0, t, f[0], 1'b0, pc, 1'b0, 1'b1, 1'b0);
      s_lane(1, t, f[1], 1'b0, pc, 1'b1, 1'b1, 1'b0);
      step();
      idle(4);
    end

    // Records of both slots die in a flush while their block is in P1
    s_fetch(first, way_blk[0], 2'b11, 8'h54, 2'b00, f[0]);
    s_flush(0, first, 0);
    step();
    idle(3);
    s_lane(0, first, f[0], 1'b0, make_pc(way_blk[0], 4), 1'b0, 1'b1, 1'b0);
    s_lane(1, first, f[0], 1'b1, make_pc(way_blk[0], 5), 1'b0, 1'b1, 1'b0);
    step();
    idle(4);
    quiet_check();
    s_flush(1, 0, dom[0]);
    step();
    s_flush(1, 0, dom[1]);
    step();
    idle(4);
    quiet_check();
  end
  debug_all();
endtask

// --------------------------------------------------------------------------
// Confidence limits 0 and 7
// --------------------------------------------------------------------------

// A confident loop runs under CONF_LIMIT 0, where no slot may override, and
// under 7, where every confident hit does.
task test_toggle_limits();
  kx_program p = new(64'({2'(rnd(4)), 32'(rnd32())}));
  int l = p.add_loop(rnd_range(6, 12));
  int k = p.add_block();
  int earlier;
  p.add_branch(k, 5, BR_LOOP, k, l, 0);
  make_front_end(0, p);
  fe[0].fetch_permille   = 1000;
  fe[0].commit_permille  = 1000;
  fe[0].commit_delay_max = 4;
  fresh_start();
  apb_write(REG_QUOTA, 32'h0000_0722);
  traffic(1500, 750);
  if (cnt_override == 0) err("corner not reached: no override under CONF_LIMIT 7");
  apb_write(REG_QUOTA, 32'h0000_0022);
  idle(3);
  earlier = cnt_override;
  traffic(1500, 750);
  if (cnt_override != earlier) err("the model overrode under CONF_LIMIT 0");
  apb_write(REG_QUOTA, 32'h0000_0722);
  traffic(500, 0);
  finish_test();
  figure($sformatf("overrides=%0d", cnt_override));
endtask

// --------------------------------------------------------------------------
// One thread owns every entry
// --------------------------------------------------------------------------

// With one thread active, that thread fills every way of every set, which
// brings its occupancy to ENTRIES, and then loses the entries to a flush.
// Each thread then runs its refill counter through 255 commits per token,
// committing in pairs on both lanes, so the pair at a count of 254 passes
// the refill value.
task test_toggle_owner();
  kx_obs_t         o;
  longint unsigned way_blk [4];

  fresh_start();
  apb_write(REG_TOKEN, 32'h0000_010F);
  for (int t = 0; t < 2; t++) begin
    apb_write(REG_CTRL, 32'h0000_000F | (1 << (4 + t)));
    idle(4);
    for (int s = 0; s < SETS; s++) begin
      distinct_ways(s, 4, way_blk);
      for (int w = 0; w < 4; w++) begin
        s_alloc(t, make_pc(way_blk[w], 4), o);
        expect_alloc(o, $sformatf("way %0d of set %0d for thread %0d", w, s, t));
        idle(3);
      end
    end
    quiet_check();
    if (kx_model_reg_read(REG_OCCUPANCY) != (ENTRIES << (16 * t)))
      err($sformatf("corner not reached: model OCCUPANCY 0x%08x, every entry expected for thread %0d",
                    kx_model_reg_read(REG_OCCUPANCY), t));
    s_flush(0, t, 0);
    step();
    idle(4);
    quiet_check();
  end

  apb_write(REG_CTRL, 32'h0000_003F);
  apb_write(REG_TOKEN, 32'h0000_FF04);
  for (int t = 0; t < 2; t++) begin
    int commits = 0;
    while (commits < 300) begin
      s_touch_pairs(t, fresh_blk(), FTQ_DEPTH / 2);
      commits += FTQ_DEPTH / 2;
    end
  end
  quiet_check();
  debug_all();
endtask

// --------------------------------------------------------------------------
// Overflows on one lane and on both
// --------------------------------------------------------------------------

// Each thread has branch B in slot 0, whose entry was inverted to continue
// on not taken, and branch A in slot 1, which continues on taken, in another
// set. Every block commits both slots in one cycle, and the blocks of the two
// threads take turns. The counts of thread 0 stand level, so both of its
// lanes overflow in one cycle, while B of thread 1 leads A by one, so lane 0
// overflows alone and lane 1 alone one block later.
task test_toggle_overflow_pair();
  longint unsigned blk [2];
  longint unsigned pc_a [2];
  longint unsigned pc_b [2];
  kx_obs_t         o;
  kx_rsp_t         r;
  int              ftq [$];
  int              owner [$];
  int              f;
  int              both = 0;
  int              lane0_only = 0;
  int              lane1_only = 0;

  fresh_start();
  apb_write(REG_TOKEN, 32'h0000_010F);

  // Offsets 2 and 6 fold into different sets at every size
  for (int t = 0; t < 2; t++) begin
    blk[t]  = fresh_blk();
    pc_b[t] = make_pc(blk[t], 2);
    pc_a[t] = make_pc(blk[t], 6);
    if (set_of(pc_a[t]) == set_of(pc_b[t])) err("branches A and B share a set");
    s_alloc(t, pc_a[t], o);
    expect_alloc(o, $sformatf("branch A of thread %0d", t));
    idle(3);
    s_alloc(t, pc_b[t], o);
    expect_alloc(o, $sformatf("branch B of thread %0d", t));
    idle(3);
    s_branch_rsp(t, pc_b[t], 1'b0, 1'b0, r);
    idle(3);
    if (model_dir_of(t, pc_b[t]) != 0) err($sformatf("branch B of thread %0d was not inverted in the model", t));
  end

  // A of thread 0 alone once, so that both of its counts stand at 1
  s_fetch(0, blk[0], 2'b10, 8'h60, 2'b10, f, 400, 0);
  idle(3);
  s_lane(0, 0, f, 1'b1, pc_a[0], 1'b1, 1'b1, 1'b1);
  step();
  idle(3);

  for (int k = 0; k < 2 * (COUNT_MAX + 4); k++) begin
    if (ftq.size() == 3) begin
      int t = owner.pop_front();
      f = ftq.pop_front();
      s_lane(0, t, f, 1'b0, pc_b[t], 1'b0, 1'b1, 1'b0);
      s_lane(1, t, f, 1'b1, pc_a[t], 1'b1, 1'b1, 1'b1);
    end
    s_fetch(k % 2, blk[k%2], 2'b11, 8'h62, 2'b10, f, 400, 0);
    ftq.push_back(f);
    owner.push_back(k % 2);
    if (acc_obs[0].inval != 0 && acc_obs[1].inval != 0) both++;
    if (acc_obs[0].inval != 0 && acc_obs[1].valid && acc_obs[1].inval == 0) lane0_only++;
    if (acc_obs[1].inval != 0 && acc_obs[0].valid && acc_obs[0].inval == 0) lane1_only++;
  end
  idle(3);
  while (ftq.size() > 0) begin
    int t = owner.pop_front();
    s_lane(0, t, ftq[0], 1'b0, pc_b[t], 1'b0, 1'b1, 1'b0);
    s_lane(1, t, ftq.pop_front(), 1'b1, pc_a[t], 1'b1, 1'b1, 1'b1);
    step();
  end
  idle(4);

  // Lane 0 then commits an entry whose count is not full
  begin
    longint unsigned next_blk = fresh_blk();
    s_alloc(0, make_pc(next_blk, 4), o);
    expect_alloc(o, "entry after the overflows");
    idle(3);
    s_touch(0, next_blk, 2);
  end
  idle(4);
  quiet_check();
  debug_all();
  figure($sformatf("overflow_pair both_lanes=%0d lane0_only=%0d lane1_only=%0d", both, lane0_only, lane1_only));
  if (both == 0) err("corner not reached: the two lanes never overflowed in one cycle");
  if (lane0_only == 0 || lane1_only == 0) err("corner not reached: no overflow of one lane alone");
endtask

// --------------------------------------------------------------------------
// Age above 3 in the last way
// --------------------------------------------------------------------------

// Thread 0 alone fills the four ways of set 0, the last one with a confident
// entry. One correct override against a wrong main prediction raises its age
// from 3 to 4, and an allocation attempt into the full set ages every way
// down, bringing it back to 3.
task test_toggle_age();
  longint unsigned way_blk [4];
  longint unsigned extra;
  kx_obs_t         o;
  kx_rsp_t         r;
  int              e;

  fresh_start();
  apb_write(REG_TOKEN, 32'h0000_010F);
  apb_write(REG_CTRL, 32'h0000_001F);
  idle(4);
  distinct_ways(0, 4, way_blk);
  for (int w = 0; w < 3; w++) begin
    s_alloc(0, make_pc(way_blk[w], 4), o);
    expect_alloc(o, $sformatf("way %0d of set 0", w));
    idle(3);
  end
  s_confident(0, make_pc(way_blk[3], 4), 1'b1, 3);
  e = model_entry_of(0, make_pc(way_blk[3], 4));
  s_branch_rsp(0, make_pc(way_blk[3], 4), 1'b1, 1'b0, r);
  idle(3);
  if (model_age_of(e) != 4) err($sformatf("corner not reached: model age %0d after a correct override", model_age_of(e)));

  do extra = blk_in_set(0); while (model_entry_of(0, make_pc(extra, 4)) >= 0);
  s_alloc(0, make_pc(extra, 4), o);
  idle(3);
  if (o.attempt == 0 || o.alloc != 0) err("corner not reached: the attempt into the full set did not age it down");
  if (model_age_of(e) != 3) err($sformatf("model age %0d after ageing down, 3 expected", model_age_of(e)));
  apb_write(REG_CTRL, 32'h0000_003F);
  quiet_check();
  debug_all();
endtask

function int model_age_of(int e);
  int v, th, d, tg, tr, cf, ag, g, sp, cm;
  kx_model_get_entry(e, v, th, d, tg, tr, cf, ag, g, sp, cm);
  return ag;
endfunction
