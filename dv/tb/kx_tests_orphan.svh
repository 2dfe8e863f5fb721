// ==========================================================================
// kx_tests_orphan.svh : orphan records beside rewinds and predictions
// ==========================================================================

// --------------------------------------------------------------------------
// Rewind end, orphan and P2 record in one cycle
// --------------------------------------------------------------------------

// Thread y owns entry E with committed count 2. Record A predicts the exit
// at count 2, so E.spec is 0, and A is never committed. Block B misses, and
// its commit on the given lane in cycle 2 removes A as an orphan. The
// rewinding thread redirects in cycle lead and removes the given number of
// records of its own entry F. The variants are:
//
//   0  thread x rewinds, and block C of thread y, requested in cycle 0,
//      continues on E in its P2 cycle, so E.spec is 1 against commit 2
//   1  thread x rewinds, with no request
//   2  thread y rewinds, with no request
//
// The round is aligned when the last cycle with obs_busy high is the commit
// cycle of B.
task orphan_rewind_round(int variant, int y, int lane, int removed, int lead, output bit aligned, output int orphans);
  int              x = 1 - y;
  int              r = variant == 2 ? y : x;
  kx_obs_t         o;
  longint unsigned blk_e = fresh_blk();
  longint unsigned pc_e = make_pc(blk_e, 4);
  longint unsigned blk_f = blk_off_set(set_of(pc_e));
  longint unsigned blk_b = blk_off_set(set_of(pc_e));
  int              entry;
  int              ftq;
  int              ftq_b;
  int              ftq_c;
  int              first_r;
  int              blocks_r = removed / 2 + 1;
  bit              point_slot = (removed % 2) == 0;
  int              spec_after = variant == 0 ? 1 : 0;
  longint          start;
  longint          commit_cycle;
  longint          last_busy = -1;
  kx_rsp_t         p2;
  int              v, t, d, tg, tr, cf, ag, g, sp, cm;
  string           what = $sformatf("orphan_rewind_end variant %0d y%0d lane %0d removed %0d lead %0d", variant, y,
                                    lane, removed, lead);

  aligned = 1'b0;
  orphans = 0;
  fresh_start();
  s_alloc(y, pc_e, o);
  expect_alloc(o, $sformatf("%s entry E", what));
  entry = o.alloc_entry;
  s_alloc(r, make_pc(blk_f, 4), o);
  expect_alloc(o, $sformatf("%s entry F", what));

  // Committed count 2 on E
  for (int i = 0; i < 2; i++) begin
    s_fetch(y, blk_e, 2'b01, 8'h04, 2'b01, ftq);
    idle(3);
    s_lane(0, y, ftq, 1'b0, pc_e, 1'b1, 1'b1, 1'b1);
    step();
  end

  // Record A, block B and the records to rewind
  s_fetch(y, blk_e, 2'b01, 8'h04, 2'b00, ftq);
  s_fetch(y, blk_b, 2'b01, 8'h04, 2'b00, ftq_b);
  first_r = s_pos[r];
  for (int i = 0; i < blocks_r; i++) s_fetch(r, blk_f, 2'b11, 8'h54, 2'b00, ftq);
  idle(3);
  kx_model_get_entry(entry, v, t, d, tg, tr, cf, ag, g, sp, cm);
  if (v == 0 || sp != 0 || cm != 2)
    err($sformatf("%s setup: model entry %0d valid %0d spec %0d commit %0d, expected spec 0 commit 2", what, entry, v,
                  sp, cm));

  // Request of C in cycle 0, redirect in cycle lead, commit of B in cycle 2
  start = now;
  ftq_c = ftq_of_pos(s_pos[y]);
  for (int k = 0; k <= 2; k++) begin
    if (k == 0 && variant == 0) begin
      cy.req_valid      = 1'b1;
      cy.req_thread     = 1'(y);
      cy.req_ftq        = ftq_c;
      cy.req_blk        = blk_e;
      cy.req_slot_valid = 2'b01;
      cy.req_slot_off   = 8'h04;
      cy.req_main_dir   = 2'b01;
      cy.req_main_conf  = 4'(rnd(16));
    end
    if (k == lead) s_redirect(r, ftq_of_pos(first_r), point_slot, 1'b0, 1'b0);
    if (k == 2) s_lane(lane, y, ftq_b, 1'b0, make_pc(blk_b, 4), 1'b0, 1'b0, 1'b0);
    step();
    if (sampled_busy) last_busy = now - 1;
    if (k == 0 && variant == 0 && !acc_req) err($sformatf("%s: request of block C refused", what));
  end
  commit_cycle = now - 1;
  p2 = rsp_pipe[2'(commit_cycle)];
  orphans = acc_obs[lane].orphan;
  if (acc_obs[lane].orphan == 0) err($sformatf("%s: model removed no orphan", what));
  if (variant == 0 && (!p2.valid || p2.squashed || p2.thread != 1'(y) || p2.records != 1))
    err($sformatf("%s: no record of thread %0d in the P2 cycle of the commit", what, y));
  kx_model_get_entry(entry, v, t, d, tg, tr, cf, ag, g, sp, cm);
  if (sp != spec_after || cm != 2)
    err($sformatf("%s: model entry %0d spec %0d commit %0d after the orphan, expected %0d and 2", what, entry, sp, cm,
                  spec_after));
  if (variant == 0) s_pos[y] = (s_pos[y] + 1) % LOG_DEPTH;

  // End of the rewind on obs_busy
  for (int guard = 0; guard < 40; guard++) begin
    step();
    if (sampled_busy) last_busy = now - 1;
    else if (sampled_ready) break;
  end
  if (sampled_busy || !sampled_ready) err($sformatf("%s: rewind of thread %0d still running after 40 cycles", what, r));
  aligned = last_busy == commit_cycle;
  if (trace)
    $display("TRACE %0d %s: commit at +%0d, last busy cycle at +%0d", now, what, commit_cycle - start,
             last_busy - start);

  // C retires behind the orphan
  if (variant == 0) begin
    s_lane(0, y, ftq_c, 1'b0, pc_e, 1'b1, 1'b1, 1'b1);
    step();
    if (acc_obs[0].retire == 0) err($sformatf("%s: commit of block C retired no record", what));
  end
  quiet_check();
endtask

task test_orphan_rewind_end();
  int removed [5] = '{0, 1, 2, 8, 9};
  int orphans = 0;

  if (obs_missing("orphan_rewind_end")) return;
  for (int variant = 0; variant < 3; variant++) begin
    for (int y = 0; y < 2; y++) begin
      for (int lane = 0; lane < 2; lane++) begin
        int    hits = 0;
        string list = "";
        foreach (removed[i]) begin
          if (removed[i] > 2 * (FTQ_DEPTH - 4)) continue;
          for (int lead = 0; lead <= 2; lead++) begin
            bit aligned;
            int n;
            orphan_rewind_round(variant, y, lane, removed[i], lead, aligned, n);
            orphans += n;
            if (aligned) begin
              hits++;
              list = {list, $sformatf(" %0d/%0d", removed[i], lead)};
            end
          end
        end
        figure($sformatf("orphan_rewind_end variant%0d thread%0d lane%0d aligned=%0d removed/lead:%s", variant, y,
                         lane, hits, list));
        if (hits == 0)
          err($sformatf("corner not reached: variant %0d, no rewind end in the cycle of an orphan of thread %0d lane %0d",
                        variant, y, lane));
      end
    end
  end
  expect_protocol("orphan", orphans);
  debug_all();
endtask

// --------------------------------------------------------------------------
// Random traffic with commits left out
// --------------------------------------------------------------------------

// The front end leaves out the commit at the head of a thread with the
// given chance, once per slot, so the next commit of that thread removes the
// record as an orphan. A commit that removes an orphan leaves its own record
// to the commit after it, so the orphans go on until a commit without a
// record. A thread leaves out no further commit until one of its commits
// retires a record again. Otherwise stale records pile up at the head and
// fall more than 48 positions behind the redirect points, where the pointer
// order no longer holds.
int       leave_permille;
kx_fblock left_block [2];
int       left_slot [2];
bit       left_open [2];
int       left_out;
int       orphans_removed [2];
bit       prev_busy;
bit [1:0] prev_orphan;
bit [1:0] prev_p2_record;
bit [1:0] prev_redirected;
bit [1:0] redirected;
int       rewind_ends;
int       ends_with_orphan;
int       ends_with_other;
int       ends_with_other_record;

task orphan_step();
  kx_rsp_t  p2;
  bit [1:0] orphan;
  bit [1:0] p2_record;

  // Commits left out
  for (int t = 0; t < 2; t++) begin
    int       s;
    kx_fblock b;
    if (!fe_on[t] || paused || leave_permille == 0 || left_open[t]) continue;
    b = fe[t].next_commit(now, 0, s);
    if (b == null || (b == left_block[t] && s == left_slot[t])) continue;
    left_block[t] = b;
    left_slot[t]  = s;
    if (chance(leave_permille)) begin
      fe[t].on_commit(b, s, now);
      left_open[t] = 1'b1;
      left_out++;
    end
  end

  step();

  orphan = 2'b00;
  for (int l = 0; l < 2; l++) begin
    if (acc_obs[l].orphan != 0) begin
      orphan[acc_obs[l].thread] = 1'b1;
      orphans_removed[l]++;
    end
    if (acc_obs[l].retire != 0) left_open[acc_obs[l].thread] = 1'b0;
  end
  p2 = rsp_pipe[2'(now - 1)];
  p2_record = 2'b00;
  if (p2.valid && !p2.squashed && p2.records > 0) p2_record[p2.thread] = 1'b1;

  // Rewind ends, seen as the last cycle with obs_busy high
  if (prev_busy && !sampled_busy) begin
    rewind_ends++;
    if (prev_orphan != 0) ends_with_orphan++;
    if ((prev_orphan & ~prev_redirected) != 0) ends_with_other++;
    if ((prev_orphan & ~prev_redirected & prev_p2_record) != 0) ends_with_other_record++;
  end
  if (last_cycle.rdr_valid) redirected[last_cycle.rdr_thread] = 1'b1;
  prev_busy       = sampled_busy;
  prev_orphan     = orphan;
  prev_p2_record  = p2_record;
  prev_redirected = redirected;
  if (!sampled_busy && !last_cycle.rdr_valid) redirected = 2'b00;
endtask

task test_orphan_traffic(int cycles);
  longint start;
  longint last_progress;
  int     commits;
  int     orphans;
  int     leave;

  if (obs_missing("orphan_traffic")) return;
  for (int t = 0; t < 2; t++) begin
    make_front_end(t, random_program(rnd_range(4, 8), 3, 40, 0, 0));
    random_knobs(t);
    fe[t].fetch_permille     = rnd_range(700, 1000);
    fe[t].plain_rdr_permille = rnd_range(4, 10);
    fe[t].inflight_limit     = FTQ_DEPTH - 4;
  end
  fresh_start();

  // Traffic
  leave_permille = 50;
  start          = now;
  last_progress  = now;
  commits        = total_commits();
  while (now - start < longint'(cycles) && errors == 0) begin
    orphan_step();
    if (total_commits() != commits) begin
      commits = total_commits();
      last_progress = now;
    end else if (now - last_progress > 5000 && !fe_idle()) begin
      err("no commit for 5000 cycles with blocks in flight");
      break;
    end
    if ((now - start) % 2500 == 0) quiet_check();
  end

  // Drain with every commit sent
  leave = left_out;
  leave_permille = 0;
  for (int t = 0; t < 2; t++) fe[t].fetch_enable = 1'b0;
  for (int guard = 0; !fe_idle() && guard < 20000; guard++) orphan_step();
  if (!fe_idle()) err("blocks still in flight after 20000 drain cycles");
  quiet_check();
  debug_all();

  orphans = orphans_removed[0] + orphans_removed[1];
  expect_protocol("orphan", orphans);
  for (int t = 0; t < 2; t++)
    figure($sformatf("thread%0d blocks=%0d commits=%0d mispredicts=%0d redirects=%0d", t, fe[t].blocks_fetched,
                     fe[t].commits_done, fe[t].mispredicts, fe[t].redirects_done));
  figure($sformatf("cycles=%0d overrides=%0d redirects=%0d squashed=%0d quiet_checks=%0d", now, cnt_override,
                   cnt_redirect, cnt_squashed, quiet_checks));
  figure($sformatf("orphan_traffic commits=%0d left_out=%0d orphans=%0d lane0=%0d lane1=%0d", total_commits() - leave,
                   leave, orphans, orphans_removed[0], orphans_removed[1]));
  figure($sformatf("orphan_traffic rewind_ends=%0d with_orphan=%0d of_other_thread=%0d with_p2_record=%0d",
                   rewind_ends, ends_with_orphan, ends_with_other, ends_with_other_record));
  if (orphans_removed[0] == 0 || orphans_removed[1] == 0) err("corner not reached: no orphan on one of the lanes");
  if (ends_with_other == 0)
    err("corner not reached: no rewind ended in the cycle of an orphan of the other thread");
endtask

