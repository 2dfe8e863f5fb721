// ==========================================================================
// kx_tests_work.svh : loop-kernel branch stream replay
// ==========================================================================

// --------------------------------------------------------------------------
// Branch stream
// --------------------------------------------------------------------------

// stream_pc holds PC bits 38:1, as on the commit port
longint unsigned stream_pc        [$];
bit              stream_taken     [$];
bit              stream_back      [$];
int              stream_alt       [$];
bit              stream_main_dir  [$];
bit [1:0]        stream_main_conf [$];

function string stream_kernel(string path);
  int first = 0;
  int last  = path.len() - 1;
  for (int i = 0; i < path.len(); i++) if (path[i] == "/") first = i + 1;
  for (int i = path.len() - 1; i > first; i--) if (path[i] == ".") begin
    last = i - 1;
    break;
  end
  return path.substr(first, last);
endfunction

function bit stream_load(string path);
  int fd;
  int line_no = 0;
  int after_taken [longint unsigned];
  int after_not   [longint unsigned];

  fd = $fopen(path, "r");
  if (fd == 0) begin
    err($sformatf("cannot open branch stream %s", path));
    return 1'b0;
  end

  // One line per branch: hex byte PC, taken, backward. A line must read back
  // exactly as it was parsed, so trailing text or a malformed field fails.
  forever begin
    string           line;
    longint unsigned pc;
    int              taken;
    int              back;
    int              items;
    if ($fgets(line, fd) == 0) break;
    line_no++;
    items = $sscanf(line, "%h %d %d", pc, taken, back);
    if (items != 3 || line != $sformatf("%0h %0d %0d\n", pc, taken, back) || !(taken inside {0, 1}) ||
        !(back inside {0, 1}) || pc[0] || pc >= 64'h80_0000_0000) begin
      err($sformatf("%s line %0d: cannot parse \"%s\"", path, line_no, line.substr(0, line.len() - 2)));
      $fclose(fd);
      return 1'b0;
    end
    stream_pc.push_back(pc >> 1);
    stream_taken.push_back(1'(taken));
    stream_back.push_back(1'(back));
  end
  $fclose(fd);
  if (stream_pc.size() == 0) begin
    err($sformatf("branch stream %s holds no branch", path));
    return 1'b0;
  end

  // Wrong-path successor: where the stream went after this branch last took the other direction
  foreach (stream_pc[i]) begin
    longint unsigned pc = stream_pc[i];
    if (stream_taken[i]) stream_alt.push_back(after_not.exists(pc) ? after_not[pc] : -1);
    else stream_alt.push_back(after_taken.exists(pc) ? after_taken[pc] : -1);
    if (stream_taken[i]) after_taken[pc] = i + 1;
    else after_not[pc] = i + 1;
  end

  // gshare runs over the stream in program order, so every branch sees the
  // exact global history that a front end with repaired speculative history
  // holds. Its counters learn without the commit delay.
  kx_gshare_reset();
  foreach (stream_pc[i]) begin
    int dir;
    int conf;
    kx_gshare_predict(0, stream_pc[i], dir, conf);
    stream_main_dir.push_back(dir[0]);
    stream_main_conf.push_back(conf[1:0]);
    kx_gshare_update(0, stream_pc[i], 32'(stream_taken[i]));
  end
  return 1'b1;
endfunction

// --------------------------------------------------------------------------
// Replay front end
// --------------------------------------------------------------------------

typedef struct {
  int       pos;
  int       first;
  int       count;
  bit       doomed;
  bit       has_rsp;
  bit [1:0] main_dir;
  bit [3:0] main_conf;
  bit [1:0] override_;
  bit [1:0] loop_dir;
  int       ncommit;
  int       committed;
  bit       mispredicted;
  int       mp_slot;
  bit       redirected;
  longint   commit_after;
  longint   done_cycle;
} replay_block_t;

typedef struct {
  int branches;
  int overrides;
  int correct;
  int mispredicts;
  int exits;
  int exit_mispredicts;
} replay_count_t;

replay_block_t replay_q [$];
replay_block_t replay_cand;
bit            replay_cand_valid;
int            replay_cursor;
bit            replay_wrong;
int            replay_next_pos;
int            replay_next_commit;
bit            replay_rdr_pending;
int            replay_rdr_pos;
longint        replay_rdr_due;
replay_count_t replay_all;
replay_count_t replay_measured;

// Timing knobs, in cycles and per mille
int            replay_fetch_permille  = 950;
int            replay_dual_permille   = 800;
int            replay_commit_min      = 2;
int            replay_commit_max      = 14;
int            replay_resolve_max     = 6;
int            replay_quiet_period    = 25000;

function int replay_find(int pos);
  foreach (replay_q[i]) if (replay_q[i].pos == pos) return i;
  return -1;
endfunction

// Branches of one fetch block from stream index i, at most two, ending at a taken one
function replay_block_t replay_build(int i);
  replay_block_t b = '{default: 0};
  b.first      = i;
  b.count      = 1;
  b.doomed     = replay_wrong;
  b.mp_slot    = -1;
  b.done_cycle = -1;
  if (!stream_taken[i] && i + 1 < stream_pc.size() && (stream_pc[i + 1] >> 4) == (stream_pc[i] >> 4) &&
      stream_pc[i + 1] > stream_pc[i])
    b.count = 2;
  for (int s = 0; s < b.count; s++) begin
    b.main_dir[s]         = stream_main_dir[i + s];
    b.main_conf[2*s +: 2] = stream_main_conf[i + s];
  end
  return b;
endfunction

function void replay_response(int i, kx_rsp_t r, longint cycle);
  int n = 0;
  replay_q[i].has_rsp      = 1'b1;
  replay_q[i].override_    = r.override_;
  replay_q[i].loop_dir     = r.loop_dir;
  replay_q[i].commit_after = cycle + longint'(rnd_range(replay_commit_min, replay_commit_max));
  if (replay_q[i].doomed) return;

  // Block end and first wrong slot
  for (int s = 0; s < replay_q[i].count; s++) begin
    int k = replay_q[i].first + s;
    bit final_dir = r.override_[s] ? r.loop_dir[s] : replay_q[i].main_dir[s];
    n = s + 1;
    if (final_dir != stream_taken[k]) begin
      replay_q[i].mispredicted = 1'b1;
      replay_q[i].mp_slot      = s;
      break;
    end
  end
  replay_q[i].ncommit = n;
  if (!replay_q[i].mispredicted) return;

  // Younger blocks are squashed, and fetch follows the predicted direction
  begin
    int k = replay_q[i].first + replay_q[i].mp_slot;
    for (int j = i + 1; j < replay_q.size(); j++) replay_q[j].doomed = 1'b1;
    replay_wrong       = 1'b1;
    replay_cursor      = stream_alt[k] >= 0 ? stream_alt[k] : k + 1;
    replay_cand_valid  = 1'b0;
    replay_rdr_pending = 1'b1;
    replay_rdr_pos     = replay_q[i].pos;
    replay_rdr_due     = cycle + 1 + longint'(rnd(replay_resolve_max + 1));
  end
endfunction

function void replay_redirected();
  int i = replay_find(replay_rdr_pos);
  int k;
  if (i < 0) begin
    err($sformatf("replay redirect names position %0d, which is not in flight", replay_rdr_pos));
    replay_rdr_pending = 1'b0;
    return;
  end
  k = replay_q[i].first + replay_q[i].mp_slot;
  while (replay_q.size() > i + 1) void'(replay_q.pop_back());
  replay_q[i].redirected = 1'b1;
  replay_next_pos        = (replay_rdr_pos + 1) % LOG_DEPTH;
  replay_cursor          = k + 1;
  replay_wrong           = 1'b0;
  replay_cand_valid      = 1'b0;
  replay_rdr_pending     = 1'b0;
endfunction

function replay_count_t replay_count(replay_count_t c, bit override_, bit loop_dir, bit final_dir, bit taken, bit back);
  c.branches++;
  if (override_) c.overrides++;
  if (override_ && loop_dir == taken) c.correct++;
  if (final_dir != taken) c.mispredicts++;
  if (back && !taken) begin
    c.exits++;
    if (final_dir) c.exit_mispredicts++;
  end
  return c;
endfunction

function void replay_committed(int i, int s, int warmup, longint cycle);
  int k         = replay_q[i].first + s;
  bit override_ = replay_q[i].override_[s];
  bit loop_dir  = replay_q[i].loop_dir[s];
  bit final_dir = override_ ? loop_dir : replay_q[i].main_dir[s];
  if (k != replay_next_commit) err($sformatf("replay committed stream branch %0d, expected %0d", k, replay_next_commit));
  replay_next_commit = k + 1;
  replay_all = replay_count(replay_all, override_, loop_dir, final_dir, stream_taken[k], stream_back[k]);
  if (k >= warmup) replay_measured = replay_count(replay_measured, override_, loop_dir, final_dir, stream_taken[k],
                                                  stream_back[k]);
  replay_q[i].committed = s + 1;
  if (replay_q[i].committed >= replay_q[i].ncommit) replay_q[i].done_cycle = cycle;
endfunction

// --------------------------------------------------------------------------
// One replay of the whole stream on thread 0
// --------------------------------------------------------------------------

task replay_pass(bit overrides_on, int warmup, output longint cycles);
  longint start;
  longint last_commit;
  longint next_quiet;
  int     size = stream_pc.size();

  fresh_start();
  apb_write(REG_CTRL, overrides_on ? 32'h0000_001F : 32'h0000_001D);
  replay_q.delete();
  replay_cand_valid  = 1'b0;
  replay_cursor      = 0;
  replay_wrong       = 1'b0;
  replay_next_pos    = 0;
  replay_next_commit = 0;
  replay_rdr_pending = 1'b0;
  replay_all         = '{default: 0};
  replay_measured    = '{default: 0};
  start       = now;
  last_commit = now;
  next_quiet  = now + longint'(replay_quiet_period);

  while (replay_wrong || replay_cursor < size || replay_q.size() > 0) begin
    bit     fetch = 1'b0;
    bit     redirect = 1'b0;
    int     picks = 0;
    int     pick_block [2];
    int     pick_slot [2];
    longint cycle = now;

    // Redirect
    if (replay_rdr_pending && now >= replay_rdr_due) begin
      int i = replay_find(replay_rdr_pos);
      int k = replay_q[i].first + replay_q[i].mp_slot;
      s_redirect(0, ftq_of_pos(replay_rdr_pos), 1'(replay_q[i].mp_slot), 1'b1, stream_taken[k]);
      redirect = 1'b1;
    end

    // Fetch
    if (!replay_cand_valid && replay_cursor < size && replay_q.size() < FTQ_DEPTH) begin
      replay_cand       = replay_build(replay_cursor);
      replay_cand_valid = 1'b1;
    end
    if (replay_cand_valid && replay_q.size() < FTQ_DEPTH && chance(replay_fetch_permille)) begin
      int k = replay_cand.first;
      cy.req_valid      = 1'b1;
      cy.req_thread     = 1'b0;
      cy.req_ftq        = ftq_of_pos(replay_next_pos);
      cy.req_blk        = stream_pc[k] >> 4;
      cy.req_slot_valid = replay_cand.count == 2 ? 2'b11 : 2'b01;
      cy.req_slot_off   = {replay_cand.count == 2 ? stream_pc[k + 1][3:0] : 4'h0, stream_pc[k][3:0]};
      cy.req_main_dir   = replay_cand.main_dir;
      cy.req_main_conf  = replay_cand.main_conf;
      fetch = 1'b1;
    end

    // Commits in program order, stopping at an unresolved misprediction
    begin
      int lanes = chance(replay_dual_permille) ? 2 : 1;
      foreach (replay_q[i]) begin
        bit stop = 1'b0;
        int here = 0;
        if (picks == lanes) break;
        if (replay_q[i].done_cycle >= 0) continue;
        if (replay_q[i].doomed || !replay_q[i].has_rsp || now < replay_q[i].commit_after) break;
        for (int s = replay_q[i].committed; s < replay_q[i].ncommit; s++) begin
          if (picks == lanes) break;
          if (replay_q[i].mispredicted && s == replay_q[i].mp_slot && !replay_q[i].redirected) begin
            stop = 1'b1;
            break;
          end
          pick_block[picks] = i;
          pick_slot[picks]  = s;
          picks++;
          here++;
        end
        if (stop || replay_q[i].committed + here < replay_q[i].ncommit) break;
      end
      for (int l = 0; l < picks; l++) begin
        int i = pick_block[l];
        int k = replay_q[i].first + pick_slot[l];
        s_lane(l, 0, ftq_of_pos(replay_q[i].pos), 1'(pick_slot[l]), stream_pc[k], stream_taken[k], stream_back[k],
               replay_q[i].main_dir[pick_slot[l]]);
      end
    end

    step();

    // The block accepted in this cycle is younger than any response of the cycle
    if (fetch && acc_req) begin
      replay_cand.pos = replay_next_pos;
      last_rsp[0][replay_next_pos].valid = 1'b0;
      replay_q.push_back(replay_cand);
      replay_cursor     = replay_cand.first + replay_cand.count;
      replay_next_pos   = (replay_next_pos + 1) % LOG_DEPTH;
      replay_cand_valid = 1'b0;
    end

    // Responses, redirect and commits
    foreach (replay_q[i]) begin
      kx_rsp_t r = last_rsp[0][replay_q[i].pos];
      if (!replay_q[i].has_rsp && r.valid && r.ftq == ftq_of_pos(replay_q[i].pos)) replay_response(i, r, cycle);
    end
    if (redirect) replay_redirected();
    for (int l = 0; l < picks; l++) replay_committed(pick_block[l], pick_slot[l], warmup, cycle);
    if (picks > 0) last_commit = now;
    while (replay_q.size() > 0 && replay_q[0].done_cycle >= 0 && now >= replay_q[0].done_cycle + 2)
      void'(replay_q.pop_front());

    if (now - last_commit > 5000) begin
      err($sformatf("replay: no commit for 5000 cycles at stream branch %0d", replay_next_commit));
      break;
    end
    if (now >= next_quiet) begin
      quiet_check();
      next_quiet = now + longint'(replay_quiet_period);
    end
    if (errors > 100) break;
  end

  quiet_check();
  cycles = now - start;
  if (errors == 0 && replay_next_commit != size)
    err($sformatf("replay committed %0d of %0d stream branches", replay_next_commit, size));

  // The model's own override counters must agree with the replay's
  if (kx_model_reg_read(REG_OVR_CNT0) != replay_all.overrides || kx_model_reg_read(REG_OVR_OK0) != replay_all.correct)
    err($sformatf("replay counted %0d overrides, %0d correct, the model %0d and %0d", replay_all.overrides,
                  replay_all.correct, kx_model_reg_read(REG_OVR_CNT0), kx_model_reg_read(REG_OVR_OK0)));
endtask

function string replay_ratio(int num, int den);
  string text = "none";
  if (den > 0) text = $sformatf("%.4f", real'(num) / real'(den));
  return text;
endfunction

function string replay_verdict(bit met);
  string text = "missed";
  if (met) text = "met";
  return text;
endfunction

function void replay_figure(string pass, replay_count_t c, int warmup, longint cycles);
  figure($sformatf("pass=%s branches=%0d warmup=%0d measured=%0d overrides=%0d correct=%0d mispredicts=%0d exits=%0d exit_mispredicts=%0d cycles=%0d",
                   pass, stream_pc.size(), warmup, c.branches, c.overrides, c.correct, c.mispredicts, c.exits,
                   c.exit_mispredicts, cycles));
endfunction

// --------------------------------------------------------------------------
// Test
// --------------------------------------------------------------------------

// Warm-up is the first tenth of the kernel's branches unless +warmup_permille says otherwise.
task test_workload();
  string         path;
  int            warmup_permille = 100;
  int            warmup;
  longint        cycles [2];
  replay_count_t loop_run;
  replay_count_t main_run;
  real           accuracy;
  real           reduction;

  if (!$value$plusargs("stream=%s", path)) begin
    err("workload: no branch stream given (+stream=path)");
    return;
  end
  void'($value$plusargs("warmup_permille=%d", warmup_permille));
  name     = $sformatf("workload_%s_s%0d", stream_kernel(path), seed);
  run_name = name;
  if (!stream_load(path)) return;
  warmup      = int'((longint'(stream_pc.size()) * warmup_permille) / 1000);
  cycle_limit = 40 * longint'(stream_pc.size()) + 200000;

  // With the loop predictor, then with gshare alone
  replay_pass(1'b1, warmup, cycles[0]);
  loop_run = replay_measured;
  replay_figure("loop", loop_run, warmup, cycles[0]);
  replay_pass(1'b0, warmup, cycles[1]);
  main_run = replay_measured;
  replay_figure("gshare", main_run, warmup, cycles[1]);
  if (main_run.overrides != 0) err($sformatf("%0d overrides with thread 0 overrides disabled", main_run.overrides));

  accuracy  = loop_run.overrides > 0 ? real'(loop_run.correct) / real'(loop_run.overrides) : 0.0;
  reduction = main_run.exit_mispredicts > 0 ? 1.0 - real'(loop_run.exit_mispredicts) / real'(main_run.exit_mispredicts)
                                            : 0.0;
  figure($sformatf("override_accuracy=%s target=0.9950 %s", replay_ratio(loop_run.correct, loop_run.overrides),
                   replay_verdict(loop_run.overrides > 0 && accuracy >= 0.995)));
  figure($sformatf("exit_mispredict_reduction=%s target=0.9000 %s exit_mispredicts_loop=%0d exit_mispredicts_gshare=%0d",
                   replay_ratio(main_run.exit_mispredicts - loop_run.exit_mispredicts, main_run.exit_mispredicts),
                   replay_verdict(main_run.exit_mispredicts > 0 && reduction >= 0.90), loop_run.exit_mispredicts,
                   main_run.exit_mispredicts));
endtask
