// ==========================================================================
// kx_tests_chain.svh : redirect chains over far head records
// ==========================================================================

// --------------------------------------------------------------------------
// Round state
// --------------------------------------------------------------------------

localparam int CHAIN_FILL  = 0;
localparam int CHAIN_FAR   = 1;
localparam int CHAIN_NEAR  = 2;
localparam int CHAIN_ALLOC = 3;

typedef struct {
  longint unsigned blk;
  bit [1:0]        slot_valid;
  bit [7:0]        slot_off;
  bit [1:0]        main_dir;
  bit [1:0]        final_dir;
  bit [1:0]        logged;
  int              group;
} kx_chain_block_t;

typedef struct {
  int position;
  bit slot;
} kx_chain_slot_t;

typedef struct {
  int position;
  bit slot;
  int cycle;
  bit mispredict;
  bit taken;
} kx_chain_point_t;

// Positions count the requests of the chain thread since reset, without
// the wrap, so distances back from the latest request are exact.
int              chain_thread;
kx_chain_block_t chain_block [$];
kx_chain_slot_t  chain_log [$];
kx_chain_point_t chain_points [$];
string           chain_notes [$];
int              chain_latest;
int              chain_orphans;
bit              chain_log_lost;

// Round coverage
bit              chain_far_removed;
bit              chain_cleared;
bit              chain_older_in_bound;

// Run totals
int              chain_rounds_far_removed;
int              chain_rounds_cleared;
int              chain_rounds_older_in_bound;
int              chain_rounds_waiting;
int              chain_near_commits;
int              chain_far_commits;
int              chain_far_records;
int              chain_max_distance;

function int chain_ftq(int position);
  return ftq_of_pos(position % LOG_DEPTH);
endfunction

function int chain_distance(int position);
  return chain_latest - position;
endfunction

// Point a younger than point b by the pointer order of the design
function bit chain_rule_younger(int position_a, bit slot_a, int position_b, bit slot_b);
  return point_after(chain_ftq(position_a), slot_a, chain_ftq(position_b), slot_b);
endfunction

// Point a younger than point b by position
function bit chain_later(int position_a, bit slot_a, int position_b, bit slot_b);
  return position_a > position_b || (position_a == position_b && slot_a && !slot_b);
endfunction

function string chain_cycle_name(int k);
  return $sformatf(k < 0 ? "%0d" : "+%0d", k);
endfunction

function void chain_note(string text);
  chain_notes.push_back(text);
endfunction

function string chain_point_name(int position, bit slot);
  return $sformatf("d%0d/%0d (0x%02x)", chain_distance(position), slot, chain_ftq(position));
endfunction

// Slots that the front end commits, in order
function void chain_commit_slots(int position, ref kx_chain_slot_t slots [$]);
  kx_chain_block_t b = chain_block[position];
  kx_chain_slot_t  s;
  s.position = position;
  if (b.slot_valid[0]) begin
    s.slot = 1'b0;
    slots.push_back(s);
  end
  if (b.slot_valid[1] && (!b.slot_valid[0] || !b.final_dir[0])) begin
    s.slot = 1'b1;
    slots.push_back(s);
  end
endfunction

function longint unsigned chain_slot_pc(kx_chain_slot_t s);
  kx_chain_block_t b = chain_block[s.position];
  return make_pc(b.blk, s.slot ? int'(b.slot_off[7:4]) : int'(b.slot_off[3:0]));
endfunction

// --------------------------------------------------------------------------
// Log copy of the chain thread
// --------------------------------------------------------------------------

function void chain_copy_redirect(int position, bit slot, output int removed, output int far_removed);
  removed     = 0;
  far_removed = 0;
  while (chain_log.size() > 0 &&
         chain_rule_younger(chain_log[$].position, chain_log[$].slot, position, slot)) begin
    if (chain_block[chain_log[$].position].group == CHAIN_FAR) far_removed++;
    void'(chain_log.pop_back());
    removed++;
  end
endfunction

// 0 no record, 1 orphan, 2 retire
function int chain_copy_commit(kx_chain_slot_t s);
  kx_chain_slot_t head;
  if (chain_log.size() == 0) return 0;
  head = chain_log[0];
  if (positions_after(chain_ftq(s.position), chain_ftq(head.position)) == 0 && s.slot == head.slot) begin
    void'(chain_log.pop_front());
    return 2;
  end
  if (chain_rule_younger(s.position, s.slot, head.position, head.slot)) begin
    void'(chain_log.pop_front());
    return 1;
  end
  return 0;
endfunction

function void chain_copy_check(string when);
  int t_occupancy;
  if (chain_log_lost) return;
  t_occupancy = kx_model_log_occupancy(chain_thread);
  if (t_occupancy != chain_log.size()) begin
    err($sformatf("orphan_far_chain: log copy of thread %0d holds %0d records %s, model %0d", chain_thread,
                  chain_log.size(), when, t_occupancy));
    chain_log_lost = 1'b1;
  end
endfunction

// --------------------------------------------------------------------------
// Drive helpers
// --------------------------------------------------------------------------

task chain_step();
  step();
  for (int l = 0; l < 2; l++)
    if (acc_obs[l].valid && acc_obs[l].orphan != 0) chain_orphans++;
endtask

// Records of a request of the chain thread accepted in the last step, from
// the model's response
function void chain_accepted(int group, longint unsigned blk, bit [1:0] slot_valid, bit [7:0] slot_off,
                             bit [1:0] main_dir);
  kx_chain_block_t b;
  kx_chain_slot_t  s;
  kx_rsp_t         r = rsp_pipe[2'(now + 1)];
  int              records = 0;

  b.blk        = blk;
  b.slot_valid = slot_valid;
  b.slot_off   = slot_off;
  b.main_dir   = main_dir;
  b.group      = group;
  for (int k = 0; k < 2; k++) b.final_dir[k] = r.override_[k] ? r.loop_dir[k] : main_dir[k];
  b.logged[0] = r.hit[0];
  b.logged[1] = r.hit[1] && (!slot_valid[0] || !b.final_dir[0]);
  s.position = chain_block.size();
  for (int k = 0; k < 2; k++)
    if (b.logged[k]) begin
      s.slot = 1'(k);
      chain_log.push_back(s);
      records++;
    end
  if (!r.valid || records != r.records)
    err($sformatf("orphan_far_chain: request at position %0d logs %0d records by its hits, model %0d", s.position,
                  records, r.records));
  chain_block.push_back(b);
  chain_latest = s.position;
endfunction

task chain_fetch(int group, longint unsigned blk, bit [1:0] slot_valid, bit [7:0] slot_off, bit [1:0] main_dir);
  int ftq;
  s_fetch(chain_thread, blk, slot_valid, slot_off, main_dir, ftq);
  chain_accepted(group, blk, slot_valid, slot_off, main_dir);
endtask

function void chain_pick(int low, int high, int count, ref int picked [$]);
  int pool [$];
  for (int v = low; v <= high; v++) pool.push_back(v);
  for (int i = pool.size() - 1; i > 0; i--) begin
    int j = rnd(i + 1);
    int keep = pool[i];
    pool[i] = pool[j];
    pool[j] = keep;
  end
  for (int i = 0; i < count && i < pool.size(); i++) picked.push_back(pool[i]);
endfunction

// Request of a far or near block on entries A and B (block a) or C (block b)
function void chain_kind(longint unsigned blk_a, longint unsigned blk_b, output longint unsigned blk,
                         output bit [1:0] slot_valid, output bit [7:0] slot_off);
  case (rnd(5))
    0: begin
      blk = blk_a;
      slot_valid = 2'b11;
      slot_off = 8'h64;
    end
    1: begin
      blk = blk_a;
      slot_valid = 2'b01;
      slot_off = 8'h04;
    end
    2: begin
      blk = blk_a;
      slot_valid = 2'b10;
      slot_off = 8'h60;
    end
    3: begin
      blk = blk_b;
      slot_valid = 2'b11;
      slot_off = 8'h54;
    end
    default: begin
      blk = blk_b;
      slot_valid = 2'b01;
      slot_off = 8'h04;
    end
  endcase
endfunction

function bit [1:0] chain_main();
  return {1'(rnd(10) < 6), 1'(rnd(10) < 6)};
endfunction

// --------------------------------------------------------------------------
// Chain plan
// --------------------------------------------------------------------------

// Points lie at most FTQ_DEPTH before the latest request and never before
// the committed slot (floor, floor_slot). A point may name the block of the
// point before it, but no younger block, because the earlier redirect has
// squashed every younger block. The first point is drawn mostly between the
// near records and reach_top, where its walk goes on into the far records.
// A tail request ahead of the chain moves the latest request on by one.
function void chain_plan(int floor, bit floor_slot, int near_span, int reach_top, int count, bit tail);
  kx_chain_point_t p;
  int              low = chain_latest + int'(tail) - FTQ_DEPTH;
  int              cycle = 0;

  if (low < floor) low = floor;
  chain_points.delete();
  for (int i = 0; i < count; i++) begin
    int relation = i == 0 ? -1 : rnd(3);
    if (i > 0) begin
      kx_chain_point_t prev = chain_points[$];
      bit can_older = prev.position > low || (prev.slot && !(prev.position == floor && floor_slot));
      p = prev;
      if (relation == 0 && can_older) begin
        if (prev.slot && (prev.position == low || rnd(4) == 0)) p.slot = 1'b0;
        else begin
          int gap_top = chain_latest - near_span - 1;
          p.position = (rnd(2) == 0 && gap_top >= low && gap_top < prev.position) ? rnd_range(low, gap_top) :
                       rnd_range(low, prev.position - 1);
          p.slot = 1'(rnd(2));
        end
      end else if (relation == 2 && !prev.slot) begin
        p.slot = 1'b1;
      end
      cycle += 1 + rnd(4);
    end else if (reach_top > near_span && rnd(10) < 7) begin
      p.position = chain_latest - rnd_range(near_span + 1, reach_top);
      if (p.position < low) p.position = low;
      p.slot = 1'(rnd(2));
    end else begin
      int gap_top = chain_latest - near_span - 1;
      p.position = (rnd(2) == 0 && gap_top >= low) ? rnd_range(low, gap_top) : rnd_range(low, chain_latest);
      p.slot = 1'(rnd(2));
    end
    if (p.position == floor && floor_slot) p.slot = 1'b1;
    p.cycle      = cycle;
    p.mispredict = 1'(rnd(2));
    p.taken      = 1'(rnd(2));
    chain_points.push_back(p);
  end
endfunction

// A commit in cycle k must survive every point of the chain, and a branch
// that a later redirect names commits no earlier than that redirect.
function bit chain_near_legal(kx_chain_slot_t s, int k);
  foreach (chain_points[i]) begin
    if (chain_later(s.position, s.slot, chain_points[i].position, chain_points[i].slot)) return 1'b0;
    if (s.position == chain_points[i].position && s.slot == chain_points[i].slot && chain_points[i].cycle > k)
      return 1'b0;
  end
  return 1'b1;
endfunction

// A far record that the pointer order finds younger than a point is squashed
// with the blocks after that point, so only the others may commit.
function bit chain_far_legal(kx_chain_slot_t s);
  if (chain_distance(s.position) <= FTQ_DEPTH) return 1'b0;
  foreach (chain_points[i])
    if (chain_rule_younger(s.position, s.slot, chain_points[i].position, chain_points[i].slot)) return 1'b0;
  return 1'b1;
endfunction

// Resolved direction of a committing slot, with the latest correction of a
// redirect at that point up to cycle k
function bit chain_taken(kx_chain_slot_t s, int k);
  bit taken = chain_block[s.position].final_dir[s.slot];
  foreach (chain_points[i])
    if (chain_points[i].mispredict && chain_points[i].cycle <= k && chain_points[i].position == s.position &&
        chain_points[i].slot == s.slot)
      taken = chain_points[i].taken;
  return taken;
endfunction

function void chain_commit_lane(int l, kx_chain_slot_t s, int k);
  kx_chain_block_t b = chain_block[s.position];
  bit              taken = chain_taken(s, k);
  s_lane(l, chain_thread, chain_ftq(s.position), s.slot, chain_slot_pc(s), taken, 1'b1, b.main_dir[s.slot]);
endfunction

// --------------------------------------------------------------------------
// One round
// --------------------------------------------------------------------------

// Thread t owns entries A and B (slots 0 and 1 of block a) and C (both
// slots of one word of block b), and thread u owns D. After the three
// allocations of t come its far blocks, 48 to 95 positions before its
// latest request, blocks without a branch, and its near blocks in the last
// 48 positions. The far commits are left out, and up to two near blocks
// commit. In half of the rounds no near block commits and the near records
// end more than 48 positions ahead of the far ones, so a point between them
// removes every record. Thread u logs up to 24 blocks on D. A redirect of u
// one or two cycles ahead makes the first redirect of t wait, and t then
// sends 2 to 4 redirects with commits of either lane in and after their
// cycles.
task far_chain_round(int round, output bit differs);
  kx_obs_t         o;
  int              t = rnd(2);
  int              u = 1 - t;
  int              allocations = 3;
  int              far_max = (FTQ_DEPTH - 4) / 2 < 5 ? (FTQ_DEPTH - 4) / 2 : 5;
  bit              reach;
  int              far_count;
  int              near_count;
  int              near_span;
  int              setup_blocks;
  int              cap;
  int              far_young;
  int              far_top;
  int              far_old;
  int              far_list [$];
  int              near_list [$];
  int              group_at [$];
  int              u_blocks;
  int              u_left;
  int              t_left;
  int              entries [4];
  int              errors_before = errors;
  int              floor = -1;
  bit              floor_slot = 1'b0;
  kx_chain_point_t u_events [$];
  bit              tail;
  int              tail_cycle = 0;
  longint unsigned tail_blk;
  bit [1:0]        tail_valid;
  bit [7:0]        tail_off;
  bit [1:0]        tail_main;
  int              first_cycle;
  int              last_cycle_k;
  int              next_near;
  int              next_far;
  int              ftq;
  int unsigned     status;
  longint          zero;
  longint unsigned blk_a = fresh_blk();
  longint unsigned blk_b;
  longint unsigned blk_u = fresh_blk();
  longint unsigned blk_n = fresh_blk();
  kx_chain_slot_t  near_seq [$];
  kx_chain_slot_t  far_seq [$];
  string           list;

  chain_thread = t;
  round_error  = "";
  chain_points.delete();
  chain_block.delete();
  chain_log.delete();
  chain_notes.delete();
  chain_log_lost       = 1'b0;
  chain_far_removed    = 1'b0;
  chain_cleared        = 1'b0;
  chain_older_in_bound = 1'b0;
  chain_latest         = -1;

  // Block b on a set and tag apart from A and B
  do blk_b = fresh_blk();
  while ((set_of(make_pc(blk_b, 4)) == set_of(make_pc(blk_a, 4)) || set_of(make_pc(blk_b, 4)) ==
          set_of(make_pc(blk_a, 6))) && tag_of(make_pc(blk_b, 4)) == tag_of(make_pc(blk_a, 4)));

  // Entries
  fresh_start();
  s_alloc(t, make_pc(blk_a, 4), o);
  expect_alloc(o, $sformatf("orphan_far_chain round %0d entry A", round));
  entries[0] = o.alloc_entry;
  s_alloc(t, make_pc(blk_a, 6), o);
  expect_alloc(o, $sformatf("orphan_far_chain round %0d entry B", round));
  entries[1] = o.alloc_entry;
  s_alloc(t, make_pc(blk_b, 4), o);
  expect_alloc(o, $sformatf("orphan_far_chain round %0d entry C", round));
  entries[2] = o.alloc_entry;
  s_alloc(u, make_pc(blk_u, 4), o);
  expect_alloc(o, $sformatf("orphan_far_chain round %0d entry D", round));
  entries[3] = o.alloc_entry;
  for (int i = 0; i < allocations; i++) begin
    kx_chain_block_t b = '{default: 0};
    b.group = CHAIN_ALLOC;
    chain_block.push_back(b);
  end

  // Layout by distance from the latest request of t. Without a near commit
  // the committed allocation blocks would share pointers with the latest
  // requests, so the far records then stop short of them.
  reach        = rnd(2) == 0;
  tail         = rnd(10) < 3;
  far_count    = rnd_range(2, far_max);
  near_count   = rnd_range(1, FTQ_DEPTH - 4 - far_count);
  setup_blocks = reach ? 0 : rnd_range(0, near_count < 2 ? near_count : 2);
  cap          = (setup_blocks > 0 ? LOG_DEPTH - 1 : LOG_DEPTH - 1 - allocations) - int'(tail);
  far_young    = rnd_range(reach ? FTQ_DEPTH + 1 : FTQ_DEPTH, cap - far_count + 1);
  far_top      = far_young + far_count - 1 + rnd(3);
  if (far_top > cap) far_top = cap;
  far_list.push_back(far_young);
  chain_pick(far_young + 1, far_top, far_count - 1, far_list);
  far_old = 0;
  foreach (far_list[i]) if (far_list[i] > far_old) far_old = far_list[i];
  if (reach) begin
    if (near_count > far_young - FTQ_DEPTH) near_count = far_young - FTQ_DEPTH;
    near_span = rnd_range(near_count - 1, far_young - FTQ_DEPTH - 1);
  end else begin
    near_span = rnd_range(near_count - 1, FTQ_DEPTH - 1);
  end
  chain_pick(0, near_span, near_count, near_list);
  for (int d = 0; d <= far_old; d++) group_at.push_back(CHAIN_FILL);
  foreach (far_list[i]) group_at[far_list[i]] = CHAIN_FAR;
  foreach (near_list[i]) group_at[near_list[i]] = CHAIN_NEAR;

  // Requests of both threads, interleaved
  u_blocks = rnd_range(2, FTQ_DEPTH - 4 < 24 ? FTQ_DEPTH - 4 : 24);
  u_left   = u_blocks;
  t_left   = far_old + 1;
  while (u_left + t_left > 0) begin
    if (rnd(u_left + t_left) < u_left) begin
      s_fetch(u, blk_u, 2'b11, 8'h54, chain_main(), ftq);
      u_left--;
    end else begin
      int              d = t_left - 1;
      longint unsigned blk;
      bit [1:0]        slot_valid;
      bit [7:0]        slot_off;
      if (group_at[d] == CHAIN_FILL) chain_fetch(CHAIN_FILL, blk_n, 2'b00, 8'(rnd32()), 2'(rnd32()));
      else begin
        chain_kind(blk_a, blk_b, blk, slot_valid, slot_off);
        chain_fetch(group_at[d], blk, slot_valid, slot_off, chain_main());
      end
      t_left--;
    end
  end
  idle(3);
  chain_copy_check("after the requests");

  // Commit sequences
  for (int p = allocations; p <= chain_latest; p++) begin
    if (chain_block[p].group == CHAIN_NEAR) chain_commit_slots(p, near_seq);
    if (chain_block[p].group == CHAIN_FAR) chain_commit_slots(p, far_seq);
  end
  list = "";
  foreach (chain_log[i]) begin
    int d = chain_distance(chain_log[i].position);
    if (chain_block[chain_log[i].position].group == CHAIN_FAR) chain_far_records++;
    if (d > chain_max_distance) chain_max_distance = d;
    list = {list, " ", chain_point_name(chain_log[i].position, chain_log[i].slot)};
  end
  chain_note($sformatf("round %0d thread %0d, latest request 0x%02x, records of t:%s", round, t,
                       chain_ftq(chain_latest), list));
  chain_note($sformatf("thread %0d logs %0d blocks on entry %0d", u, u_blocks, entries[3]));

  // Near blocks committed ahead of the chain
  next_near = 0;
  for (int b = 0; b < setup_blocks; b++) begin
    int position = near_seq[next_near].position;
    while (next_near < near_seq.size() && near_seq[next_near].position == position) begin
      bit pair = next_near + 1 < near_seq.size() && near_seq[next_near + 1].position == position && rnd(2) == 0;
      int outcome;
      chain_commit_lane(0, near_seq[next_near], -100);
      outcome = chain_copy_commit(near_seq[next_near]);
      chain_note($sformatf("setup commit lane 0 %s: %s", chain_point_name(position, near_seq[next_near].slot),
                           far_head_name(outcome)));
      floor      = position;
      floor_slot = near_seq[next_near].slot;
      next_near++;
      if (pair) begin
        chain_commit_lane(1, near_seq[next_near], -100);
        outcome = chain_copy_commit(near_seq[next_near]);
        chain_note($sformatf("setup commit lane 1 %s: %s", chain_point_name(position, near_seq[next_near].slot),
                             far_head_name(outcome)));
        floor_slot = near_seq[next_near].slot;
        next_near++;
      end
      chain_step();
    end
  end
  idle(2);
  chain_copy_check("after the setup commits");

  // Quiet point ahead of the chain
  quiet_check();
  apb_read(REG_STATUS, 1'b1, status);

  // Plan. A second redirect of u inside the chain names no block younger
  // than its first point.
  chain_plan(floor, floor_slot, near_span, reach ? far_young - FTQ_DEPTH : -1, rnd_range(2, 4), tail);
  first_cycle = 0;
  if (rnd(10) < 6) begin
    kx_chain_point_t e;
    e.cycle    = -1 - rnd(2);
    e.position = rnd_range(1, u_blocks);
    e.slot     = 1'(rnd(2));
    u_events.push_back(e);
    first_cycle = e.cycle;
    chain_rounds_waiting++;
  end
  if (rnd(10) < 3) begin
    kx_chain_point_t e;
    int              cycles [$];
    for (int k = 1; k <= chain_points[$].cycle + 1; k++) begin
      bit taken_cycle = 1'b0;
      foreach (chain_points[i]) if (chain_points[i].cycle == k) taken_cycle = 1'b1;
      if (!taken_cycle) cycles.push_back(k);
    end
    if (cycles.size() > 0) begin
      e.cycle    = cycles[rnd(cycles.size())];
      e.position = rnd_range(1, u_events.size() > 0 ? u_events[0].position : u_blocks);
      e.slot     = 1'(rnd(2));
      u_events.push_back(e);
    end
  end
  foreach (u_events[i]) begin
    u_events[i].mispredict = 1'(rnd(2));
    u_events[i].taken      = 1'(rnd(2));
  end
  if (tail) begin
    tail_cycle = -1 - rnd(2);
    if (tail_cycle < first_cycle) first_cycle = tail_cycle;
    chain_kind(blk_a, blk_b, tail_blk, tail_valid, tail_off);
    tail_main = chain_main();
  end
  last_cycle_k = chain_points[$].cycle + 3;
  next_far     = 0;

  // Chain, with cycle 0 at the first redirect of t
  zero = now - longint'(first_cycle);
  chain_note($sformatf("cycle 0 is simulation cycle %0d", zero));
  for (int k = first_cycle; k <= last_cycle_k; k++) begin
    int             point = -1;
    int             lanes = 0;
    kx_chain_slot_t pick [2];
    bit             pick_far [2];
    bit             in_bound = now <= rewind_end;
    int             removed;
    int             far_removed;

    // Tail request and redirects
    if (tail && k == tail_cycle) begin
      cy.req_valid      = 1'b1;
      cy.req_thread     = 1'(t);
      cy.req_ftq        = chain_ftq(chain_latest + 1);
      cy.req_blk        = tail_blk;
      cy.req_slot_valid = tail_valid;
      cy.req_slot_off   = tail_off;
      cy.req_main_dir   = tail_main;
      cy.req_main_conf  = 4'(rnd(16));
    end
    foreach (u_events[i])
      if (u_events[i].cycle == k) begin
        s_redirect(u, ftq_of_pos(u_events[i].position), u_events[i].slot, u_events[i].mispredict, u_events[i].taken);
        chain_note($sformatf("%s redirect t%0d (0x%02x, %0d) mp %0d taken %0d", chain_cycle_name(k), u,
                             ftq_of_pos(u_events[i].position), u_events[i].slot, u_events[i].mispredict,
                             u_events[i].taken));
      end
    foreach (chain_points[i])
      if (chain_points[i].cycle == k) point = i;
    if (point >= 0)
      s_redirect(t, chain_ftq(chain_points[point].position), chain_points[point].slot, chain_points[point].mispredict,
                 chain_points[point].taken);

    // Commits of t, older on lane 0
    if (k >= 0) begin
      int draw = rnd(20);
      int wanted = draw < 11 ? 0 : draw < 18 ? 1 : 2;
      for (int n = 0; n < wanted; n++) begin
        bit near_ok = next_near < near_seq.size() && chain_near_legal(near_seq[next_near], k);
        int far_index = -1;
        for (int i = next_far; i < far_seq.size(); i++)
          if (chain_far_legal(far_seq[i]) && (far_index < 0 || rnd(3) == 0)) begin
            far_index = i;
            if (rnd(2) == 0) break;
          end
        if (lanes == 1 && !pick_far[0] && !near_ok) break;
        if (lanes == 1 && !pick_far[0]) far_index = -1;
        if (near_ok && (far_index < 0 || rnd(10) < 7)) begin
          pick[lanes]     = near_seq[next_near];
          pick_far[lanes] = 1'b0;
          next_near++;
          lanes++;
        end else if (far_index >= 0) begin
          pick[lanes]     = far_seq[far_index];
          pick_far[lanes] = 1'b1;
          next_far        = far_index + 1;
          lanes++;
        end
      end
    end
    if (lanes == 1 && rnd(2) == 0) chain_commit_lane(1, pick[0], k);
    else for (int l = 0; l < lanes; l++) chain_commit_lane(l, pick[l], k);

    chain_step();

    // Log copy in the order request, redirect, lane 0, lane 1
    if (tail && k == tail_cycle) begin
      if (acc_req) begin
        chain_accepted(CHAIN_NEAR, tail_blk, tail_valid, tail_off, tail_main);
        s_pos[t] = (s_pos[t] + 1) % LOG_DEPTH;
        chain_note($sformatf("%s request t%0d 0x%02x logs %0d records, distances from it on", chain_cycle_name(k), t,
                             chain_ftq(chain_latest), rsp_pipe[2'(now + 1)].records));
      end else begin
        chain_note($sformatf("%s request t%0d refused", chain_cycle_name(k), t));
      end
    end
    if (point >= 0) begin
      kx_chain_point_t p = chain_points[point];
      chain_copy_redirect(p.position, p.slot, removed, far_removed);
      if (far_removed > 0) chain_far_removed = 1'b1;
      if (far_removed > 0 && chain_log.size() == 0) chain_cleared = 1'b1;
      if (point > 0 && in_bound && chain_cleared &&
          chain_later(chain_points[point - 1].position, chain_points[point - 1].slot, p.position, p.slot))
        chain_older_in_bound = 1'b1;
      chain_note($sformatf("%s redirect t%0d %s mp %0d taken %0d: removes %0d (%0d far), %0d left",
                           chain_cycle_name(k), t, chain_point_name(p.position, p.slot), p.mispredict, p.taken,
                           removed, far_removed, chain_log.size()));
    end
    for (int n = 0; n < lanes; n++) begin
      int l = lanes == 1 && last_cycle.cmt_valid[1] ? 1 : n;
      int outcome = chain_copy_commit(pick[n]);
      int model = acc_obs[l].retire != 0 ? 2 : acc_obs[l].orphan != 0 ? 1 : 0;
      string kind = pick_far[n] ? "far" : "near";
      if (pick_far[n]) chain_far_commits++;
      else chain_near_commits++;
      chain_note($sformatf("%s commit lane %0d %s %s taken %0d: %s", chain_cycle_name(k), l, kind,
                           chain_point_name(pick[n].position, pick[n].slot), last_cycle.cmt_taken[l],
                           far_head_name(model)));
      if (!chain_log_lost && outcome != model) begin
        err($sformatf("orphan_far_chain: model %s for the commit at %s, log copy %s", far_head_name(model),
                      chain_point_name(pick[n].position, pick[n].slot), far_head_name(outcome)));
        chain_log_lost = 1'b1;
      end
    end
    chain_copy_check($sformatf("in chain cycle %0d", k));
  end

  // Quiet point after the rewinds, with the entries read back
  wait_ready();
  quiet_check();
  apb_read(REG_STATUS, 1'b1, status);
  foreach (entries[i]) debug_entry(entries[i]);

  if (chain_far_removed) chain_rounds_far_removed++;
  if (chain_cleared) chain_rounds_cleared++;
  if (chain_older_in_bound) chain_rounds_older_in_bound++;
  differs = errors != errors_before;
  if (differs || trace) begin
    string mark = differs ? " DIFFERS" : "";
    figure($sformatf("orphan_far_chain round %0d%s, first error: %s", round, mark, differs ? round_error : "none"));
    foreach (chain_notes[i]) figure($sformatf("orphan_far_chain round %0d   %s", round, chain_notes[i]));
  end
endtask

task test_orphan_far_chain(int rounds);
  int differing = 0;
  int first_differing = -1;
  bit differs;

  if (obs_missing("orphan_far_chain")) return;
  void'($value$plusargs("chain_rounds=%d", rounds));
  chain_orphans = 0;
  for (int round = 0; round < rounds; round++) begin
    far_chain_round(round, differs);
    if (differs) begin
      differing++;
      if (first_differing < 0) first_differing = round;
    end
  end
  expect_protocol("orphan", chain_orphans);
  figure($sformatf("orphan_far_chain rounds=%0d differing=%0d first=%0d cycles=%0d", rounds, differing,
                   first_differing, now));
  figure($sformatf({"orphan_far_chain far_records=%0d max_distance=%0d far_removed=%0d cleared=%0d ",
                    "older_in_bound=%0d waiting=%0d near_commits=%0d far_commits=%0d orphans=%0d"}, chain_far_records,
                   chain_max_distance, chain_rounds_far_removed, chain_rounds_cleared, chain_rounds_older_in_bound,
                   chain_rounds_waiting, chain_near_commits, chain_far_commits, chain_orphans));
  if (chain_rounds_cleared == 0) err("corner not reached: no redirect removed every record down to a far one");
  if (chain_rounds_older_in_bound == 0)
    err("corner not reached: no older redirect within the rewind bound of one that removed a far record");
  if (chain_far_commits == 0) err("corner not reached: no commit of a far record in a chain");
endtask
