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
bit              stream_exit      [$];
bit              stream_entry     [$];
bit              stream_new_trip  [$];
bit              stream_over      [$];
int              stream_site      [$];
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

// At most limit branches are read when limit is positive
function bit stream_load(string path, int limit);
  int fd;
  int line_no = 0;
  int after_taken [longint unsigned];
  int after_not   [longint unsigned];
  int site_of     [longint unsigned];

  fd = $fopen(path, "r");
  if (fd == 0) begin
    err($sformatf("cannot open branch stream %s", path));
    return 1'b0;
  end

  // One line per branch: hex byte PC, taken, backward, exit, entry. A line
  // must read back exactly as it was parsed, so trailing text or a
  // malformed field fails.
  forever begin
    string           line;
    longint unsigned pc;
    int              taken;
    int              back;
    int              leave;
    int              enter;
    int              items;
    if (limit > 0 && stream_pc.size() >= limit) break;
    if ($fgets(line, fd) == 0) break;
    line_no++;
    items = $sscanf(line, "%h %d %d %d %d", pc, taken, back, leave, enter);
    if (items != 5 || line != $sformatf("%0h %0d %0d %0d %0d\n", pc, taken, back, leave, enter) ||
        !(taken inside {0, 1}) || !(back inside {0, 1}) || !(leave inside {0, 1}) || !(enter inside {0, 1}) ||
        (back == 0 && (leave != 0 || enter != 0)) || pc[0] || pc >= 64'h80_0000_0000) begin
      err($sformatf("%s line %0d: cannot parse \"%s\"", path, line_no, line.substr(0, line.len() - 2)));
      $fclose(fd);
      return 1'b0;
    end
    stream_pc.push_back(pc >> 1);
    stream_taken.push_back(1'(taken));
    stream_back.push_back(1'(back));
    stream_exit.push_back(1'(leave));
    stream_entry.push_back(1'(enter));
    if (back != 0 && !site_of.exists(pc >> 1)) begin
      site_of[pc >> 1] = site_pc.size();
      site_pc.push_back(pc >> 1);
    end
    stream_site.push_back(back != 0 ? site_of[pc >> 1] : -1);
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
// Loop sites and miss causes
// --------------------------------------------------------------------------

localparam int CAUSE_NO_ENTRY      = 0;
localparam int CAUSE_TRAINING      = 1;
localparam int CAUSE_TRIP_CHANGED  = 2;
localparam int CAUSE_REPLACED      = 3;
localparam int CAUSE_OVERFLOW      = 4;
localparam int CAUSE_NO_TOKEN      = 5;
localparam int CAUSE_NO_CANDIDATE  = 6;
localparam int CAUSE_GATED_USEFUL  = 7;
localparam int CAUSE_GATED_CONF    = 8;
localparam int CAUSE_GATED_ENABLE  = 9;
localparam int CAUSE_WRONG_DIR     = 10;
localparam int CAUSES              = 11;

// Exits after which a constant-trip site must override, one more than the
// allocation and eight identical trips that full confidence takes
localparam int SITE_SETTLE_EXITS   = 10;

string cause_key [CAUSES] = '{"no_entry", "training", "trip_changed", "replaced", "overflow", "no_token",
                              "no_candidate", "gated_useful", "gated_conf", "gated_enable", "wrong_dir"};

typedef int cause_count_t [CAUSES];

longint unsigned site_pc           [$];
int              site_entries      [];
int              site_exits        [];
int              site_miss_gshare  [];
int              site_miss_loop    [];
int              site_settled_miss [];
int              site_exits_seen   [];
int              site_trip_lo      [];
int              site_trip_hi      [];
int              site_run          [];
int              site_all_entries  [];
int              site_all_exits    [];
bit              site_dir          [];
int              site_entry_now    [];
int              site_cause_last   [];
cause_count_t    site_cause        [];
cause_count_t    kernel_cause;

int              entry_site        [ENTRIES];

// Trips seen in the stream, counted in loop-direction executions per entry.
// The count that an entry learns runs from one exit to the next, also across
// an early break. An exit whose count differs from the site's previous one
// has a new trip, and one whose count passes the limit cannot be predicted.
function void sites_from_stream();
  int n = site_pc.size();
  int since [] = new[n];
  int last  [] = new[n];
  site_entries      = new[n];
  site_exits        = new[n];
  site_miss_gshare  = new[n];
  site_miss_loop    = new[n];
  site_settled_miss = new[n];
  site_exits_seen   = new[n];
  site_trip_lo      = new[n];
  site_trip_hi      = new[n];
  site_run          = new[n];
  site_all_entries  = new[n];
  site_all_exits    = new[n];
  site_dir          = new[n];
  site_entry_now    = new[n];
  site_cause_last   = new[n];
  site_cause        = new[n];
  for (int s = 0; s < n; s++) begin
    site_trip_lo[s] = -1;
    site_trip_hi[s] = -1;
    site_dir[s]     = 1'b1;
    last[s]         = -1;
  end
  foreach (stream_pc[i]) begin
    int s = stream_site[i];
    stream_new_trip.push_back(1'b0);
    stream_over.push_back(1'b0);
    if (s < 0) continue;
    if (stream_entry[i]) begin
      site_run[s] = 0;
      site_all_entries[s]++;
    end
    if (stream_exit[i]) begin
      if (site_trip_lo[s] < 0 || site_run[s] < site_trip_lo[s]) site_trip_lo[s] = site_run[s];
      if (site_run[s] > site_trip_hi[s]) site_trip_hi[s] = site_run[s];
      site_all_exits[s]++;
      site_dir[s] = !stream_taken[i];
      stream_new_trip[i] = last[s] >= 0 && since[s] != last[s];
      stream_over[i]     = since[s] > COUNT_MAX;
      last[s]  = since[s];
      since[s] = 0;
    end else begin
      site_run[s]++;
      since[s]++;
      site_dir[s] = stream_taken[i];
    end
  end
endfunction

function void sites_reset();
  foreach (site_pc[s]) begin
    site_entries[s]      = 0;
    site_exits[s]        = 0;
    site_miss_gshare[s]  = 0;
    site_miss_loop[s]    = 0;
    site_settled_miss[s] = 0;
    site_exits_seen[s]   = 0;
    site_entry_now[s]    = -1;
    site_cause_last[s]   = CAUSE_NO_ENTRY;
    site_cause[s]        = '{default: 0};
  end
  kernel_cause = '{default: 0};
  for (int e = 0; e < ENTRIES; e++) entry_site[e] = -1;
endfunction

// Entry of thread 0, domain 0 that a prediction of pc hits in the model
function int site_lookup(longint unsigned pc, output int conf);
  int set = set_of(pc);
  int tag = tag_of(pc);
  conf = 0;
  for (int w = 0; w < 4; w++) begin
    int v, t, d, tg, tr, cf, ag, g, sp, cm;
    kx_model_get_entry(set * 4 + w, v, t, d, tg, tr, cf, ag, g, sp, cm);
    if (v != 0 && t == 0 && d == 0 && tg == tag) begin
      conf = cf;
      return set * 4 + w;
    end
  end
  return -1;
endfunction

// Owner of each entry and last table event of each site, from the model's
// commit results in lane order
function void sites_commit(kx_obs_t o, int k);
  int s = stream_site[k];

  if (o.retire != 0 && o.live != 0 && o.inval != 0) begin
    int e = o.entry;
    if (entry_site[e] >= 0) begin
      site_entry_now[entry_site[e]]  = -1;
      site_cause_last[entry_site[e]] = CAUSE_OVERFLOW;
    end
    entry_site[e] = -1;
  end

  if (s < 0 || stream_main_dir[k] == stream_taken[k] || site_entry_now[s] >= 0) return;
  if (o.attempt == 0) site_cause_last[s] = CAUSE_NO_TOKEN;
  else if (o.alloc == 0) site_cause_last[s] = CAUSE_NO_CANDIDATE;
  else begin
    int e = o.alloc_entry;
    if (entry_site[e] >= 0 && entry_site[e] != s) begin
      site_entry_now[entry_site[e]]  = -1;
      site_cause_last[entry_site[e]] = CAUSE_REPLACED;
    end
    entry_site[e]     = s;
    site_entry_now[s] = e;
  end
endfunction

// Cause of a missed exit, from the state that its prediction saw
function int sites_cause(bit override_, int entry, int conf, int useful, int main_conf, int cause_last, bit new_trip,
                         bit over);
  if (override_) return CAUSE_WRONG_DIR;
  if (over) return CAUSE_OVERFLOW;
  if (entry < 0) return cause_last;
  if (conf < 7) return new_trip ? CAUSE_TRIP_CHANGED : CAUSE_TRAINING;
  if (useful < 0) return CAUSE_GATED_USEFUL;
  if (main_conf >= int'(kx_model_reg_read(REG_QUOTA) >> 8 & 7)) return CAUSE_GATED_CONF;
  return CAUSE_GATED_ENABLE;
endfunction

function string site_trip_text(int s);
  string text = "none";
  if (site_trip_lo[s] >= 0 && site_trip_lo[s] == site_trip_hi[s]) text = $sformatf("%0d", site_trip_lo[s]);
  else if (site_trip_lo[s] >= 0) text = $sformatf("%0d..%0d", site_trip_lo[s], site_trip_hi[s]);
  return text;
endfunction

// A site whose every entry ends at its own exit with one trip
function bit site_constant(int s);
  return site_trip_lo[s] >= 0 && site_trip_lo[s] == site_trip_hi[s] && site_all_exits[s] == site_all_entries[s];
endfunction

function void sites_report();
  foreach (site_pc[s]) begin
    string causes = "";
    for (int c = 0; c < CAUSES; c++) causes = {causes, $sformatf(" %s=%0d", cause_key[c], site_cause[s][c])};
    $display("SITE %s pc=%0h dir=%s trip=%s constant=%0d entries=%0d exits=%0d gshare=%0d loop=%0d settled=%0d%s",
             name, site_pc[s] << 1, site_dir[s] ? "T" : "N", site_trip_text(s), site_constant(s), site_entries[s],
             site_exits[s], site_miss_gshare[s], site_miss_loop[s], site_settled_miss[s], causes);
  end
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
  int       seen_entry [2];
  int       seen_conf [2];
  int       seen_useful;
  int       seen_cause [2];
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

// State that the block's prediction sees, taken before the cycle in which it
// may be accepted. The replay drives no flush, so nothing ahead of the
// prediction in that cycle changes it.
function void replay_snapshot();
  replay_cand.seen_useful = kx_model_useful(0);
  for (int s = 0; s < replay_cand.count; s++) begin
    int k    = replay_cand.first + s;
    int site = stream_site[k];
    replay_cand.seen_entry[s]   = -1;
    replay_cand.seen_conf[s]    = 0;
    replay_cand.seen_cause[s]   = CAUSE_NO_ENTRY;
    if (site < 0) continue;
    replay_cand.seen_entry[s] = site_lookup(stream_pc[k], replay_cand.seen_conf[s]);
    replay_cand.seen_cause[s] = site_cause_last[site];
  end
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

function replay_count_t replay_count(replay_count_t c, bit override_, bit loop_dir, bit final_dir, int k);
  c.branches++;
  if (override_) c.overrides++;
  if (override_ && loop_dir == stream_taken[k]) c.correct++;
  if (final_dir != stream_taken[k]) c.mispredicts++;
  if (stream_exit[k]) begin
    c.exits++;
    if (final_dir != stream_taken[k]) c.exit_mispredicts++;
  end
  return c;
endfunction

// Loop-site figures of one committed branch, in program order
function void replay_site(int i, int s, int k, bit override_, bit final_dir, int warmup);
  int site = stream_site[k];
  bit miss = final_dir != stream_taken[k];
  int cause;
  if (site < 0) return;
  if (stream_exit[k]) site_exits_seen[site]++;
  if (k < warmup) return;
  if (stream_entry[k]) site_entries[site]++;
  if (!stream_exit[k]) return;
  site_exits[site]++;
  if (stream_main_dir[k] != stream_taken[k]) site_miss_gshare[site]++;
  if (!miss) return;
  site_miss_loop[site]++;
  if (site_exits_seen[site] > SITE_SETTLE_EXITS) site_settled_miss[site]++;
  cause = sites_cause(override_, replay_q[i].seen_entry[s], replay_q[i].seen_conf[s], replay_q[i].seen_useful,
                      int'(replay_q[i].main_conf[2*s +: 2]), replay_q[i].seen_cause[s], stream_new_trip[k],
                      stream_over[k]);
  site_cause[site][cause]++;
  kernel_cause[cause]++;
endfunction

function void replay_committed(int i, int s, int warmup, longint cycle);
  int k         = replay_q[i].first + s;
  bit override_ = replay_q[i].override_[s];
  bit loop_dir  = replay_q[i].loop_dir[s];
  bit final_dir = override_ ? loop_dir : replay_q[i].main_dir[s];
  if (k != replay_next_commit) err($sformatf("replay committed stream branch %0d, expected %0d", k, replay_next_commit));
  replay_next_commit = k + 1;
  replay_all = replay_count(replay_all, override_, loop_dir, final_dir, k);
  if (k >= warmup) replay_measured = replay_count(replay_measured, override_, loop_dir, final_dir, k);
  replay_site(i, s, k, override_, final_dir, warmup);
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
  sites_reset();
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
      if (!replay_cand.doomed) replay_snapshot();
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
    for (int l = 0; l < picks; l++) begin
      sites_commit(acc_obs[l], replay_q[pick_block[l]].first + pick_slot[l]);
      replay_committed(pick_block[l], pick_slot[l], warmup, cycle);
    end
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

// gshare alone, straight from the stream. gshare learns in program order and
// never sees the loop predictor, so no design run is needed for it.
function replay_count_t replay_gshare(int warmup);
  replay_count_t c = '{default: 0};
  for (int k = warmup; k < stream_pc.size(); k++) c = replay_count(c, 1'b0, 1'b0, stream_main_dir[k], k);
  return c;
endfunction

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

// Warm-up is the first tenth of the kernel's branches unless +warmup_permille
// says otherwise. +limit replays only the first branches of the stream.
task test_workload();
  string         path;
  int            warmup_permille = 100;
  int            limit = 0;
  int            warmup;
  int            causes = 0;
  string         cause_text = "";
  longint        cycles;
  replay_count_t loop_run;
  replay_count_t main_run;
  real           accuracy;
  real           reduction;

  if (!$value$plusargs("stream=%s", path)) begin
    err("workload: no branch stream given (+stream=path)");
    return;
  end
  void'($value$plusargs("warmup_permille=%d", warmup_permille));
  void'($value$plusargs("limit=%d", limit));
  name     = $sformatf("workload_%s_s%0d", stream_kernel(path), seed);
  run_name = name;
  if (!stream_load(path, limit)) return;
  sites_from_stream();
  warmup      = int'((longint'(stream_pc.size()) * warmup_permille) / 1000);
  cycle_limit = 40 * longint'(stream_pc.size()) + 200000;

  // With the loop predictor, then gshare alone
  replay_pass(1'b1, warmup, cycles);
  loop_run = replay_measured;
  replay_figure("loop", loop_run, warmup, cycles);
  main_run = replay_gshare(warmup);
  replay_figure("gshare", main_run, warmup, 0);

  // Every missed exit has exactly one cause
  for (int c = 0; c < CAUSES; c++) begin
    causes += kernel_cause[c];
    cause_text = {cause_text, $sformatf(" %s=%0d", cause_key[c], kernel_cause[c])};
  end
  figure($sformatf("pass=causes exit_mispredicts=%0d%s", loop_run.exit_mispredicts, cause_text));
  if (causes != loop_run.exit_mispredicts)
    err($sformatf("%0d missed exits but %0d causes counted", loop_run.exit_mispredicts, causes));
  sites_report();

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
