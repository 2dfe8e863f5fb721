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
// retires a record again, except with leave_free set. Stale records then
// pile up at the head and fall more than 48 positions behind a redirect
// point, where the pointer order finds them younger than the point. A head
// record can also fall a full 96 positions behind. A commit under the same
// pointer and slot then retires it, and kx_top_chk flags record_set when its
// entry lies in another set.
//
// The model gives no pointers of its records, so the test keeps them from
// the model's responses, commit results and occupancy, and checks every
// model commit result against them. A commit accepted in the cycle of a
// redirect of its thread, or while obs_busy stays high after it, is counted
// when its head record lies 48 to 95 positions before the redirect point and
// at most 48 before the commit. leave_free fails without one, because its
// seeds are kept to reach that corner.
int       leave_permille;
bit       leave_free;
kx_fblock left_block [2];
int       left_slot [2];
bit       left_open [2];
int       left_out;
int       orphans_removed [2];
int       wrong_set_retires;
bit       prev_busy;
bit [1:0] prev_orphan;
bit [1:0] prev_p2_record;
bit [1:0] prev_redirected;
bit [1:0] redirected;
int       rewind_ends;
int       ends_with_orphan;
int       ends_with_other;
int       ends_with_other_record;

typedef struct {
  int     ftq;
  bit     slot;
  longint accepted;
} kx_log_point_t;

kx_log_point_t model_log [2][$];
bit            model_log_lost;
bit            held_valid [2];
int            held_ftq [2];
bit            held_slot [2];
int            far_head_commits;
string         far_head_first;

// Distance in positions from earlier to later, modulo LOG_DEPTH
function int positions_after(int later, int earlier);
  return (pos_of_ftq(later) - pos_of_ftq(earlier) + LOG_DEPTH) % LOG_DEPTH;
endfunction

function bit point_after(int ftq_a, bit slot_a, int ftq_b, bit slot_b);
  int distance = positions_after(ftq_a, ftq_b);
  return (distance >= 1 && distance <= FTQ_DEPTH) || (distance == 0 && slot_a && !slot_b);
endfunction

function void clear_model_log();
  for (int t = 0; t < 2; t++) begin
    model_log[t].delete();
    held_valid[t] = 1'b0;
  end
  model_log_lost   = 1'b0;
  far_head_commits = 0;
  far_head_first   = "none";
endfunction

// Called after the step of a cycle, with the model's occupancy before it.
// Within a cycle the model appends the request's records, removes the
// youngest for the redirect and its squashes, and then removes the oldest
// for each commit lane. After a loss of step the copy is no longer
// followed, to avoid an error in every later cycle.
function void follow_model_log(int occupancy [2]);
  kx_cycle_t c = last_cycle;
  longint    cycle = now - 1;
  int        appended [2] = '{0, 0};
  int        taken_out [2] = '{0, 0};

  if (model_log_lost) return;

  // Records of the request
  if (acc_req) begin
    kx_rsp_t       r = rsp_pipe[2'(now + 1)];
    int            t = int'(r.thread);
    kx_log_point_t record;
    if (!r.valid) err($sformatf("orphan_traffic: no model response for the request of cycle %0d", cycle));
    record.ftq      = r.ftq;
    record.accepted = cycle;
    for (int s = 0; s < 2; s++)
      if (s == 0 ? r.hit[0] : r.records == 2 || (r.records == 1 && !r.hit[0])) begin
        record.slot = 1'(s);
        model_log[t].push_back(record);
      end
    appended[t] = r.records;
  end

  // Redirect and squash
  for (int l = 0; l < 2; l++)
    if (acc_obs[l].valid && (acc_obs[l].retire != 0 || acc_obs[l].orphan != 0)) taken_out[acc_obs[l].thread]++;
  for (int t = 0; t < 2; t++) begin
    int youngest = occupancy[t] + appended[t] - taken_out[t] - kx_model_log_occupancy(t);
    bit redirect = c.rdr_valid && int'(c.rdr_thread) == t;
    if (youngest < 0 || youngest > model_log[t].size() || (youngest > 0 && !redirect)) begin
      err($sformatf("orphan_traffic: thread %0d log copy lost in cycle %0d (%0d records, model %0d before, %0d after)",
                    t, cycle, model_log[t].size(), occupancy[t], kx_model_log_occupancy(t)));
      model_log_lost = 1'b1;
      return;
    end
    repeat (youngest) void'(model_log[t].pop_back());
    if (redirect) begin
      held_valid[t] = 1'b1;
      held_ftq[t]   = c.rdr_ftq;
      held_slot[t]  = c.rdr_slot;
    end
  end

  // Commit lanes against the head record
  for (int l = 0; l < 2; l++) begin
    int            t;
    int            expected = 0;
    int            seen;
    kx_log_point_t head;
    if (!c.cmt_valid[l]) continue;
    t = int'(c.cmt_thread[l]);

    // A record is out of reach of commits up to its response cycle
    if (model_log[t].size() > 0 && model_log[t][0].accepted + 2 < cycle) begin
      head = model_log[t][0];
      if (positions_after(c.cmt_ftq[l], head.ftq) == 0 && c.cmt_slot[l] == head.slot) expected = 2;
      else if (point_after(c.cmt_ftq[l], c.cmt_slot[l], head.ftq, head.slot)) expected = 1;
    end
    seen = acc_obs[l].retire != 0 ? 2 : acc_obs[l].orphan != 0 ? 1 : 0;
    if (seen != expected) begin
      model_log_lost = 1'b1;
      err($sformatf("orphan_traffic: model %s for the lane %0d commit of thread %0d at (0x%02x, %0d) in cycle %0d, %s by %s",
                    far_head_name(seen), l, t, c.cmt_ftq[l], c.cmt_slot[l], cycle, far_head_name(expected),
                    model_log[t].size() == 0 ? "an empty log" :
                    $sformatf("head (0x%02x, %0d)", model_log[t][0].ftq, model_log[t][0].slot)));
      return;
    end

    // Far head in a rewind
    if (expected == 1 && held_valid[t] && (sampled_busy || (c.rdr_valid && int'(c.rdr_thread) == t)) &&
        positions_after(held_ftq[t], head.ftq) >= FTQ_DEPTH &&
        positions_after(c.cmt_ftq[l], head.ftq) <= FTQ_DEPTH) begin
      if (far_head_commits == 0)
        far_head_first = $sformatf("cycle %0d thread %0d lane %0d point (0x%02x, %0d) head (0x%02x, %0d) commit (0x%02x, %0d)",
                                   cycle, t, l, held_ftq[t], held_slot[t], head.ftq, head.slot, c.cmt_ftq[l],
                                   c.cmt_slot[l]);
      far_head_commits++;
    end

    if (seen != 0 && model_log[t].size() > 0) void'(model_log[t].pop_front());
  end

  // The held point lasts while obs_busy stays high
  for (int t = 0; t < 2; t++)
    if (!sampled_busy && !(c.rdr_valid && int'(c.rdr_thread) == t)) held_valid[t] = 1'b0;
endfunction

task orphan_step();
  kx_rsp_t  p2;
  bit [1:0] orphan;
  bit [1:0] p2_record;
  int       occupancy [2];

  // Commits left out
  for (int t = 0; t < 2; t++) begin
    int       s;
    kx_fblock b;
    if (!fe_on[t] || paused || leave_permille == 0 || (left_open[t] && !leave_free)) continue;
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

  for (int t = 0; t < 2; t++) begin
    occupancy[t] = kx_model_log_occupancy(t);
    if (!model_log_lost && model_log[t].size() != occupancy[t]) begin
      err($sformatf("orphan_traffic: thread %0d log copy holds %0d records, model %0d", t, model_log[t].size(),
                    occupancy[t]));
      model_log_lost = 1'b1;
    end
  end
  step();
  follow_model_log(occupancy);

  orphan = 2'b00;
  for (int l = 0; l < 2; l++) begin
    if (acc_obs[l].orphan != 0) begin
      orphan[acc_obs[l].thread] = 1'b1;
      orphans_removed[l]++;
    end
    if (acc_obs[l].retire != 0) left_open[acc_obs[l].thread] = 1'b0;
    if (acc_obs[l].retire != 0 && acc_obs[l].entry / 4 != set_of(acc_obs[l].pc)) wrong_set_retires++;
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

task test_orphan_traffic(int cycles, bit free = 1'b0);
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
  clear_model_log();

  // Traffic
  leave_permille = 50;
  leave_free     = free;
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
  expect_protocol("record_set", wrong_set_retires);
  for (int t = 0; t < 2; t++)
    figure($sformatf("thread%0d blocks=%0d commits=%0d mispredicts=%0d redirects=%0d", t, fe[t].blocks_fetched,
                     fe[t].commits_done, fe[t].mispredicts, fe[t].redirects_done));
  figure($sformatf("cycles=%0d overrides=%0d redirects=%0d squashed=%0d quiet_checks=%0d", now, cnt_override,
                   cnt_redirect, cnt_squashed, quiet_checks));
  figure($sformatf("orphan_traffic commits=%0d left_out=%0d orphans=%0d lane0=%0d lane1=%0d", total_commits() - leave,
                   leave, orphans, orphans_removed[0], orphans_removed[1]));
  figure($sformatf("orphan_traffic rewind_ends=%0d with_orphan=%0d of_other_thread=%0d with_p2_record=%0d",
                   rewind_ends, ends_with_orphan, ends_with_other, ends_with_other_record));
  figure($sformatf("orphan_traffic far_head_commits=%0d first: %s", far_head_commits, far_head_first));
  if (orphans_removed[0] == 0 || orphans_removed[1] == 0) err("corner not reached: no orphan on one of the lanes");
  if (ends_with_other == 0)
    err("corner not reached: no rewind ended in the cycle of an orphan of the other thread");
  if (free && far_head_commits == 0)
    err($sformatf({"corner not reached: no commit in a rewind of its thread with the head record %0d to %0d ",
                   "positions before the point and at most %0d before the commit"}, FTQ_DEPTH, LOG_DEPTH - 1, FTQ_DEPTH));
endtask

// --------------------------------------------------------------------------
// Head record far behind a commit and a redirect
// --------------------------------------------------------------------------

// Outcome of a commit at (C, 0) whose thread holds the record (H, 0) at its
// head, distance positions before C, by the pointer order alone: 0 no record,
// 1 orphan, 2 retire
function int far_head_rule(int distance);
  int diff = distance % LOG_DEPTH;
  if (diff == 0) return 2;
  return diff <= FTQ_DEPTH ? 1 : 0;
endfunction

function string far_head_name(int outcome);
  case (outcome)
    1:       return "orphan";
    2:       return "retire";
    default: return "no-record";
  endcase
endfunction

// Record H on entry E is never committed, and blocks without a branch take
// the thread distance - gap positions on to block C, which logs a record on E.
// Block P, gap positions after C, and the given number of blocks after P
// log one record each. With redirect set, a redirect at (P, 0) removes the
// records after P, and the commit of (C, 0), or of (H, 0) with at_head set,
// comes offset cycles after it on the given lane (before it when offset is
// negative).
task far_head_round(int t, int lane, int distance, int gap, int removed, bit redirect, int offset, bit at_head,
                    output int orphans, output bit differs);
  kx_obs_t         o;
  longint unsigned blk_e = fresh_blk();
  longint unsigned pc_e = make_pc(blk_e, 4);
  longint unsigned blk_n = fresh_blk();
  int              ftq;
  int              ftq_h;
  int              ftq_c;
  int              ftq_p;
  int              records;
  int              rule;
  int              occ;
  int              orphan_before;
  int              model_outcome = 0;
  int              design_outcome = 0;
  int              commit_k = redirect ? offset : 0;
  int              first_k = commit_k < 0 ? commit_k : 0;
  bit              busy = 1'b0;
  int unsigned     status;
  string           when = "none";
  string           mark = "";
  string           what;

  if (redirect) when = $sformatf(offset < 0 ? "%0d removing %0d" : "+%0d removing %0d", offset, removed);
  what = $sformatf("orphan_far_head t%0d lane %0d commit %s point %0d redirect %s", t, lane,
                   at_head ? "H" : $sformatf("%0d", distance - gap), distance, when);

  orphans = 0;
  differs = 1'b0;
  fresh_start();
  s_alloc(t, pc_e, o);
  expect_alloc(o, $sformatf("%s entry E", what));

  // Head, blocks without a branch, C, P and the records after P
  s_fetch(t, blk_e, 2'b01, 8'h04, 2'b00, ftq_h);
  for (int i = 1; i < distance - gap; i++) s_fetch(t, blk_n, 2'b00, 8'h00, 2'b00, ftq);
  s_fetch(t, blk_e, 2'b01, 8'h04, 2'b00, ftq_c);
  ftq_p = ftq_c;
  if (gap > 0) begin
    for (int i = 1; i < gap; i++) s_fetch(t, blk_n, 2'b00, 8'h00, 2'b00, ftq);
    s_fetch(t, blk_e, 2'b01, 8'h04, 2'b00, ftq_p);
  end
  for (int i = 0; i < removed; i++) s_fetch(t, blk_e, 2'b01, 8'h04, 2'b00, ftq);
  idle(3);
  records = (gap > 0 ? 3 : 2) + removed;
  if (kx_model_log_occupancy(t) != records)
    err($sformatf("%s setup: model log holds %0d records, not %0d", what, kx_model_log_occupancy(t), records));
  orphan_before = int'(kx_model_reg_read(REG_STATUS) >> 24);

  // Redirect in cycle 0, commit in cycle commit_k, its result two cycles on
  for (int k = first_k; k <= commit_k + 2; k++) begin
    if (redirect && k == 0) s_redirect(t, ftq_p, 1'b0, 1'b0, 1'b0);
    if (k == commit_k) s_lane(lane, t, at_head ? ftq_h : ftq_c, 1'b0, pc_e, 1'b0, 1'b1, 1'b0);
    step();
    if (k == commit_k) begin
      busy = sampled_busy;
      model_outcome = acc_obs[lane].retire != 0 ? 2 : acc_obs[lane].orphan != 0 ? 1 : 0;
      orphans = acc_obs[lane].orphan;
    end
    if (k == commit_k + 2) design_outcome = seen_retire[lane] ? 2 : seen_orphan[lane] ? 1 : 0;
  end

  // The model must follow the pointer order here, so that a failing round
  // points at the design. The walk stops at P, so H stays.
  rule = far_head_rule(at_head ? 0 : distance - gap);
  if (model_outcome != rule)
    err($sformatf("%s: model outcome %0d, pointer order gives %0d", what, model_outcome, rule));

  wait_ready();
  quiet_check();
  apb_read(REG_STATUS, 1'b1, status);
  occ = t == 0 ? int'(status[14:8]) : int'(status[22:16]);
  differs = design_outcome != model_outcome || occ != kx_model_log_occupancy(t) ||
            int'(status[31:24]) != int'(kx_model_reg_read(REG_STATUS) >> 24);
  if (differs) mark = " DIFFERS";
  figure($sformatf("%s busy %0d: model %s occ %0d orphans +%0d, design %s occ %0d orphans +%0d%s", what, busy,
                   far_head_name(model_outcome), kx_model_log_occupancy(t),
                   int'(kx_model_reg_read(REG_STATUS) >> 24) - orphan_before, far_head_name(design_outcome), occ,
                   int'(status[31:24]) - orphan_before, mark));
endtask

// Record R lies one position after a point P that is more than FTQ_DEPTH
// positions before the youngest request, whose record T the pointer order
// finds older than P. The removal stops at T at once, so R stays, and the
// commit of (R, 0) comes offset cycles after the redirect. Section 12 leaves
// the outcome of that commit open, and the design is held to the model's,
// which retires R by the rules of sections 6.2 and 6.3. The rule squashes R,
// so a commit after the redirect cycle is flagged early_commit.
task far_point_round(int t, int lane, int offset, output bit differs);
  kx_obs_t         o;
  longint unsigned blk_e = fresh_blk();
  longint unsigned pc_e = make_pc(blk_e, 4);
  longint unsigned blk_n = fresh_blk();
  int              ftq;
  int              ftq_p;
  int              ftq_r;
  int              occ;
  int              model_outcome = 0;
  int              design_outcome = 0;
  int unsigned     status;
  string           mark = "";
  string           what = $sformatf("orphan_far_head far point t%0d lane %0d commit +%0d", t, lane, offset);

  differs = 1'b0;
  fresh_start();
  s_alloc(t, pc_e, o);
  expect_alloc(o, $sformatf("%s entry E", what));
  s_fetch(t, blk_n, 2'b00, 8'h00, 2'b00, ftq_p);
  s_fetch(t, blk_e, 2'b01, 8'h04, 2'b00, ftq_r);
  for (int i = 0; i < FTQ_DEPTH + 2; i++) s_fetch(t, blk_n, 2'b00, 8'h00, 2'b00, ftq);
  s_fetch(t, blk_e, 2'b01, 8'h04, 2'b00, ftq);
  idle(3);

  for (int k = 0; k <= offset + 2; k++) begin
    if (k == 0) s_redirect(t, ftq_p, 1'b0, 1'b0, 1'b0);
    if (k == offset) s_lane(lane, t, ftq_r, 1'b0, pc_e, 1'b0, 1'b1, 1'b0);
    step();
    if (k == offset) model_outcome = acc_obs[lane].retire != 0 ? 2 : acc_obs[lane].orphan != 0 ? 1 : 0;
    if (k == offset + 2) design_outcome = seen_retire[lane] ? 2 : seen_orphan[lane] ? 1 : 0;
  end
  if (model_outcome != 2) err($sformatf("%s: model outcome %0d, the removal stops at T", what, model_outcome));

  wait_ready();
  quiet_check();
  apb_read(REG_STATUS, 1'b1, status);
  occ = t == 0 ? int'(status[14:8]) : int'(status[22:16]);
  differs = design_outcome != model_outcome || occ != kx_model_log_occupancy(t);
  if (differs) mark = " DIFFERS";
  figure($sformatf("%s: model %s occ %0d, design %s occ %0d%s", what, far_head_name(model_outcome),
                   kx_model_log_occupancy(t), far_head_name(design_outcome), occ, mark));
endtask

task test_orphan_far_head();
  int distances [4] = '{FTQ_DEPTH - 1, FTQ_DEPTH, FTQ_DEPTH + 1, FTQ_DEPTH + 4};
  int wraps [3] = '{LOG_DEPTH - 1, LOG_DEPTH, LOG_DEPTH + 1};
  int offsets [8] = '{-1, 0, 1, 2, 3, 4, 5, 6};
  int removed [2];
  int gaps [2];
  int orphans = 0;
  int rounds = 0;
  int differing = 0;
  int far_points = 0;
  int far_differing = 0;
  int early = 0;
  int n;
  bit differs;

  if (obs_missing("orphan_far_head")) return;
  gaps[0] = 0;
  gaps[1] = FTQ_DEPTH / 6 > 0 ? FTQ_DEPTH / 6 : 1;

  // A rewind of more than two banks where the blocks in flight allow it
  removed[0] = 1;
  removed[1] = 2 * LOG_BANKS + 1 < FTQ_DEPTH - 3 ? 2 * LOG_BANKS + 1 : FTQ_DEPTH - 3;
  for (int t = 0; t < 2; t++)
    for (int lane = 0; lane < 2; lane++) begin
      foreach (distances[i])
        foreach (gaps[g]) begin
          far_head_round(t, lane, distances[i], gaps[g], 1, 1'b0, 0, 1'b0, n, differs);
          orphans += n;
          rounds++;
          if (differs) differing++;
          foreach (removed[r])
            foreach (offsets[k]) begin
              far_head_round(t, lane, distances[i], gaps[g], removed[r], 1'b1, offsets[k], 1'b0, n, differs);
              orphans += n;
              rounds++;
              if (differs) differing++;
            end
        end

      // The sequence of section 12's first row: H FTQ_DEPTH positions before
      // the point, C FTQ_DEPTH / 8 before it, and one or 17 records after it
      foreach (removed[r])
        foreach (offsets[k]) begin
          far_head_round(t, lane, FTQ_DEPTH, FTQ_DEPTH / 8 > 0 ? FTQ_DEPTH / 8 : 1, removed[r], 1'b1, offsets[k],
                         1'b0, n, differs);
          orphans += n;
          rounds++;
          if (differs) differing++;
        end

      // A commit of H itself, which the walk leaves at the head
      foreach (distances[i])
        for (int k = 0; k < 4; k++) begin
          far_head_round(t, lane, distances[i], gaps[1], 1, 1'b1, k, 1'b1, n, differs);
          orphans += n;
          rounds++;
          if (differs) differing++;
        end

      foreach (wraps[i]) begin
        far_head_round(t, lane, wraps[i], 0, 1, 1'b0, 0, 1'b0, n, differs);
        orphans += n;
        rounds++;
        if (differs) differing++;
      end

      for (int k = 0; k < 4; k++) begin
        far_point_round(t, lane, k, differs);
        far_points++;
        if (k > 0) early++;
        if (differs) far_differing++;
      end
    end
  expect_protocol("orphan", orphans);
  expect_protocol("redirect_far", far_points);
  expect_protocol("early_commit", early);
  figure($sformatf("orphan_far_head rounds=%0d orphans=%0d differing=%0d", rounds, orphans, differing));
  figure($sformatf("orphan_far_head far_point rounds=%0d differing=%0d", far_points, far_differing));
  if (differing != 0) err($sformatf("%0d of %0d rounds differ from the model", differing, rounds));
endtask

// --------------------------------------------------------------------------
// Second older redirect during a rewind
// --------------------------------------------------------------------------

// STATUS at a quiet point as the model gives it
function int unsigned model_status();
  int unsigned status = kx_model_reg_read(REG_STATUS) & 32'hFF00_0000;
  status[14:8]  = 7'(kx_model_log_occupancy(0));
  status[22:16] = 7'(kx_model_log_occupancy(1));
  return status;
endfunction

// Record H on entry E is never committed. Blocks without a branch take
// thread t on to block B at position FTQ_DEPTH - 1, which misses, and to
// point P one position later, and the given number of records on E follow
// P. The pointer order finds H younger than P, so the redirect at (P, 1)
// removes every record and the redirect at (B, 1), gap cycles later, finds
// none left. With behind set, the other thread redirects one cycle before
// P and removes its own records, so the rewind of t waits. A commit of
// (B, 0) on the given lane then finds no record.
task far_second_round(int t, int records, int gap, bit behind, int lane, output int orphans, output bit differs);
  int              u = 1 - t;
  kx_obs_t         o;
  longint unsigned blk_e = fresh_blk();
  longint unsigned pc_e = make_pc(blk_e, 2);
  longint unsigned blk_b = fresh_blk();
  longint unsigned blk_f = blk_off_set(set_of(pc_e));
  longint unsigned blk_n = fresh_blk();
  longint unsigned pc_b;
  int              blocks_u = 3 * LOG_BANKS / 2 < FTQ_DEPTH - 2 ? 3 * LOG_BANKS / 2 : FTQ_DEPTH - 2;
  int              entry;
  int              ftq;
  int              ftq_b;
  int              ftq_p;
  int              ftq_u;
  int              first_u;
  int              requests = FTQ_DEPTH + 1 + records;
  int              errors_before = errors;
  int              model_outcome = 0;
  int              design_outcome = 0;
  int              spec_rewind;
  int unsigned     status_rewind = 0;
  int unsigned     status_commit = 0;
  int unsigned     expect_rewind = 0;
  int unsigned     expect_commit = 0;
  int unsigned     count = 0;
  int unsigned     data;
  longint          start;
  bit              ok;
  int              v, th, d, tg, tr, cf, ag, g, sp, cm;
  string           mark = "";
  string           what;

  what = $sformatf("orphan_far_second thread %0d records %0d second +%0d%s lane %0d", t, records, gap,
                   behind ? $sformatf(" behind thread %0d", u) : "", lane);
  orphans = 0;
  differs = 1'b0;
  while (set_of(make_pc(blk_b, 2)) == set_of(pc_e)) blk_b = fresh_blk();
  pc_b = make_pc(blk_b, 2);

  // Entry E, and the next pointer of t at 0x00
  fresh_start();
  s_pos[t] = LOG_DEPTH - 1;
  s_alloc(t, pc_e, o);
  expect_alloc(o, $sformatf("%s entry E", what));
  entry = o.alloc_entry;

  // Records of the other thread on its own entry F
  if (behind) begin
    s_pos[u] = LOG_DEPTH - 1;
    s_alloc(u, make_pc(blk_f, 4), o);
    expect_alloc(o, $sformatf("%s entry F", what));
    s_fetch(u, blk_n, 2'b00, 8'h00, 2'b00, ftq_u);
    s_fill(u, blk_f, blocks_u, first_u);
    idle(3);
  end

  // H, blocks without a branch, B, P and the records after P, one per cycle
  start = now;
  s_fetch(t, blk_e, 2'b01, 8'h02, 2'b01, ftq);
  for (int i = 1; i < FTQ_DEPTH - 1; i++) s_fetch(t, blk_n, 2'b00, 8'h00, 2'b00, ftq);
  s_fetch(t, blk_b, 2'b01, 8'h02, 2'b00, ftq_b);
  s_fetch(t, blk_n, 2'b00, 8'h00, 2'b00, ftq_p);
  for (int i = 0; i < records; i++) s_fetch(t, blk_e, 2'b01, 8'h02, 2'b01, ftq);
  if (now - start != longint'(requests))
    err($sformatf("%s setup: %0d requests took %0d cycles", what, requests, now - start));
  kx_model_get_entry(entry, v, th, d, tg, tr, cf, ag, g, sp, cm);
  if (kx_model_log_occupancy(t) != records + 1 || sp != records + 1)
    err($sformatf("%s setup: model log holds %0d records and E.spec is %0d, not %0d and %0d", what,
                  kx_model_log_occupancy(t), sp, records + 1, records + 1));

  // Three idle cycles, the other thread's redirect in the last, then P and B
  idle(2);
  if (behind) s_redirect(u, ftq_u, 1'b1, 1'b0, 1'b0);
  step();
  s_redirect(t, ftq_p, 1'b1, 1'b0, 1'b0);
  step();
  idle(gap - 1);
  s_redirect(t, ftq_b, 1'b1, 1'b0, 1'b0);
  step();

  // The model must remove H with P, so that a failing round points at the
  // design rather than at the model.
  kx_model_get_entry(entry, v, th, d, tg, tr, cf, ag, g, sp, cm);
  if (kx_model_log_occupancy(t) != 0 || sp != 0 || kx_model_log_occupancy(u) != 0)
    err($sformatf("%s: model logs hold %0d and %0d records and E.spec is %0d after the redirects, not 0", what,
                  kx_model_log_occupancy(t), kx_model_log_occupancy(u), sp));

  // Quiet point after the rewind
  wait_quiet(ok);
  if (!ok) return;
  compare_entries();
  expect_rewind = model_status();
  apb_read(REG_STATUS, 1'b1, status_rewind);
  apb_write(REG_DBG_INDEX, entry);
  apb_read(REG_DBG_ENTRY, 1'b1, data);
  apb_read(REG_DBG_COUNT, 1'b1, count);
  spec_rewind = int'(kx_model_reg_read(REG_DBG_COUNT) & 32'h3FFF);

  // Commit of (B, 0), its result two cycles on
  s_lane(lane, t, ftq_b, 1'b0, pc_b, 1'b0, 1'b0, 1'b0);
  step();
  model_outcome = acc_obs[lane].retire != 0 ? 2 : acc_obs[lane].orphan != 0 ? 1 : 0;
  orphans = acc_obs[lane].orphan;
  idle(2);
  design_outcome = seen_retire[lane] ? 2 : seen_orphan[lane] ? 1 : 0;
  if (model_outcome != 0) err($sformatf("%s: model %s for the commit of B", what, far_head_name(model_outcome)));

  wait_quiet(ok);
  if (!ok) return;
  compare_entries();
  expect_commit = model_status();
  apb_read(REG_STATUS, 1'b1, status_commit);

  differs = errors != errors_before || status_rewind != expect_rewind || int'(count[13:0]) != spec_rewind ||
            design_outcome != model_outcome || status_commit != expect_commit;
  if (differs) mark = " DIFFERS";
  figure($sformatf("%s: model STATUS 0x%08x spec %0d %s STATUS 0x%08x, design STATUS 0x%08x spec %0d %s STATUS 0x%08x%s",
                   what, expect_rewind, spec_rewind, far_head_name(model_outcome), expect_commit, status_rewind,
                   count[13:0], far_head_name(design_outcome), status_commit, mark));
endtask

task test_orphan_far_second();
  int counts [2] = '{LOG_BANKS + 1, 2 * LOG_BANKS + 1};
  int orphans = 0;
  int rounds = 0;
  int differing = 0;
  int n;
  bit differs;

  if (obs_missing("orphan_far_second")) return;

  // The second point must lie within FTQ_DEPTH positions of the latest
  // request, and fewer than FTQ_DEPTH blocks with a branch may be in flight,
  // so the reduced size takes 1 and FTQ_DEPTH - 2 records after P.
  if (counts[1] > FTQ_DEPTH - 2) counts = '{1, FTQ_DEPTH - 2};

  for (int t = 0; t < 2; t++)
    foreach (counts[i])
      for (int gap = 1; gap <= 2; gap++)
        for (int behind = 0; behind < 2; behind++)
          for (int lane = 0; lane < 2; lane++) begin
            far_second_round(t, counts[i], gap, 1'(behind), lane, n, differs);
            orphans += n;
            rounds++;
            if (differs) differing++;
          end
  expect_protocol("orphan", orphans);
  figure($sformatf("orphan_far_second rounds=%0d differing=%0d", rounds, differing));
  if (differing != 0) err($sformatf("%0d of %0d rounds differ from the model", differing, rounds));
endtask
