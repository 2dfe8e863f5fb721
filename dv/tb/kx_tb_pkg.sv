// ==========================================================================
// kx_tb_pkg.sv : Kalix-LP testbench classes and reference hooks
// ==========================================================================

`ifndef KX_TB_SETS
`define KX_TB_SETS 64
`endif
`ifndef KX_TB_FTQ_DEPTH
`define KX_TB_FTQ_DEPTH 48
`endif
`ifndef KX_TB_LOG_DEPTH
`define KX_TB_LOG_DEPTH 96
`endif
`ifndef KX_TB_LOG_BANKS
`define KX_TB_LOG_BANKS 8
`endif

package kx_tb_pkg;

  // ------------------------------------------------------------------------
  // Reference model and main predictor
  // ------------------------------------------------------------------------

  import "DPI-C" function void kx_model_init(input int sets, input int ftq_depth, input int log_depth);
  import "DPI-C" function void kx_model_reset();
  import "DPI-C" function void kx_model_flush(input int kind, input int thread, input int domain);
  import "DPI-C" function void kx_model_predict(input int thread, input int ftq, input longint unsigned blk,
                                                input int slot_valid, input int slot_off, input int main_dir,
                                                input int main_conf, output int hit, output int override_,
                                                output int loop_dir);
  import "DPI-C" function void kx_model_deliver(input int thread, input int ftq);
  import "DPI-C" function void kx_model_squash(input int thread, input int ftq);
  import "DPI-C" function void kx_model_redirect(input int thread, input int ftq, input int slot,
                                                 input int mispredict, input int taken);
  import "DPI-C" function void kx_model_commit(input int thread, input int ftq, input int slot,
                                               input longint unsigned pc, input int taken, input int backward,
                                               input int main_dir, output int retire, output int orphan,
                                               output int live, output int entry, output int count,
                                               output int inval, output int invert, output int attempt,
                                               output int alloc, output int alloc_entry);
  import "DPI-C" function void kx_model_reg_write(input int addr, input int unsigned data, input int strb);
  import "DPI-C" function int unsigned kx_model_reg_read(input int addr);
  import "DPI-C" function int unsigned kx_model_reg_defined(input int addr);
  import "DPI-C" function int unsigned kx_model_debug_read();
  import "DPI-C" function void kx_model_get_entry(input int entry, output int valid, output int thread,
                                                  output int domain, output int tag, output int trip,
                                                  output int conf, output int age, output int gen,
                                                  output int spec, output int commit);
  import "DPI-C" function int kx_model_entry_dir(input int entry);
  import "DPI-C" function int kx_model_log_occupancy(input int thread);
  import "DPI-C" function int kx_model_useful(input int thread);
  import "DPI-C" function int kx_model_tokens(input int thread);

  import "DPI-C" function void kx_gshare_init(input int index_bits, input int history_bits);
  import "DPI-C" function void kx_gshare_predict(input int thread, input longint unsigned pc,
                                                 output int dir, output int conf);
  import "DPI-C" function void kx_gshare_update(input int thread, input longint unsigned pc, input int taken);
  import "DPI-C" function void kx_gshare_reset();

  // ------------------------------------------------------------------------
  // Sizes and register map
  // ------------------------------------------------------------------------

  localparam int SETS       = `KX_TB_SETS;
  localparam int SET_W      = $clog2(SETS);
  localparam int ENTRIES    = 4 * SETS;
  localparam int ENTRY_W    = SET_W + 2;
  localparam int FTQ_DEPTH  = `KX_TB_FTQ_DEPTH;
  localparam int INDEX_W    = $clog2(FTQ_DEPTH);
  localparam int PTR_W      = INDEX_W + 1;
  localparam int LOG_DEPTH  = `KX_TB_LOG_DEPTH;
  localparam int LOG_BANKS  = `KX_TB_LOG_BANKS;
  localparam int COUNT_MAX  = 16383;
  localparam int DBG_WAIT   = 16;

`ifdef KX_TB_PORTS_ONLY
  localparam bit PORTS_ONLY = 1'b1;
`else
  localparam bit PORTS_ONLY = 1'b0;
`endif

  localparam int REG_ID        = 'h000;
  localparam int REG_CTRL      = 'h004;
  localparam int REG_QUOTA     = 'h008;
  localparam int REG_TOKEN     = 'h00C;
  localparam int REG_DOMAIN    = 'h010;
  localparam int REG_STATUS    = 'h014;
  localparam int REG_USEFUL    = 'h018;
  localparam int REG_OCCUPANCY = 'h01C;
  localparam int REG_OVR_CNT0  = 'h020;
  localparam int REG_OVR_CNT1  = 'h024;
  localparam int REG_OVR_OK0   = 'h028;
  localparam int REG_OVR_OK1   = 'h02C;
  localparam int REG_DBG_INDEX = 'h030;
  localparam int REG_DBG_ENTRY = 'h034;
  localparam int REG_DBG_TRIP  = 'h038;
  localparam int REG_DBG_COUNT = 'h03C;
  localparam int REG_LAST      = 'h03C;

  localparam int unsigned ID_VALUE = 32'h4B58_0100;

  bit     verdict_done = 1'b0;
  string  run_name     = "";
  longint cycle_limit  = 400000;

  // ------------------------------------------------------------------------
  // Stimulus generator
  // ------------------------------------------------------------------------

  // One xorshift stream per run keeps every seed reproducible whatever the
  // order in which classes draw from it.
  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic void rng_seed(int unsigned seed);
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (64'(seed) * 64'hBF58_476D_1CE4_E5B9);
    if (rng_state == 0) rng_state = 1;
    repeat (4) void'(rnd32());
  endfunction

  function automatic int unsigned rnd32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic int rnd(int n);
    if (n <= 1) return 0;
    return int'(rnd32() % n);
  endfunction

  function automatic bit chance(int percent_x10);
    return rnd(1000) < percent_x10;
  endfunction

  function automatic int rnd_range(int lo, int hi);
    return lo + rnd(hi - lo + 1);
  endfunction

  // ------------------------------------------------------------------------
  // Address folds and pointer order
  // ------------------------------------------------------------------------

  // pc holds PC bits 38:1, so PC bit i sits at pc[i - 1]
  function automatic int set_of(longint unsigned pc);
    int s = 0;
    if (SET_W == 0) return 0;
    for (int i = 2; i <= 38; i++) if (pc[i-1]) s ^= 1 << ((i - 2) % SET_W);
    return s;
  endfunction

  function automatic int tag_of(longint unsigned pc);
    int t = 0;
    for (int i = 8; i <= 38; i++) if (pc[i-1]) t ^= 1 << ((i - 8) % 12);
    return t;
  endfunction

  function automatic int ftq_of_pos(int pos);
    int p = pos % LOG_DEPTH;
    return (p >= FTQ_DEPTH) ? ((1 << INDEX_W) + p - FTQ_DEPTH) : p;
  endfunction

  function automatic int pos_of_ftq(int ftq);
    return (ftq & ((1 << INDEX_W) - 1)) + FTQ_DEPTH * ((ftq >> INDEX_W) & 1);
  endfunction

  // ------------------------------------------------------------------------
  // Per-cycle transactions
  // ------------------------------------------------------------------------

  typedef struct {
    bit              req_valid;
    bit              req_thread;
    int              req_ftq;
    longint unsigned req_blk;
    bit [1:0]        req_slot_valid;
    bit [7:0]        req_slot_off;
    bit [1:0]        req_main_dir;
    bit [3:0]        req_main_conf;

    bit              rdr_valid;
    bit              rdr_thread;
    int              rdr_ftq;
    bit              rdr_slot;
    bit              rdr_mispredict;
    bit              rdr_taken;

    bit [1:0]        cmt_valid;
    bit              cmt_thread   [2];
    int              cmt_ftq      [2];
    bit              cmt_slot     [2];
    longint unsigned cmt_pc       [2];
    bit              cmt_taken    [2];
    bit              cmt_backward [2];
    bit              cmt_main_dir [2];

    bit              flush_valid;
    int              flush_kind;
    bit              flush_thread;
    int              flush_domain;
  } kx_cycle_t;

  typedef struct {
    bit       valid;
    bit       thread;
    int       ftq;
    bit [1:0] hit;
    bit [1:0] override_;
    bit [1:0] loop_dir;
    bit [1:0] main_dir;
    bit [3:0] main_conf;
    bit       squashed;
    int       records;
    longint unsigned blk;
  } kx_rsp_t;

  typedef struct {
    bit              valid;
    bit              thread;
    int              ftq;
    bit              slot;
    longint unsigned pc;
    int              retire;
    int              orphan;
    int              live;
    int              entry;
    int              count;
    int              inval;
    int              invert;
    int              attempt;
    int              alloc;
    int              alloc_entry;
  } kx_obs_t;

  typedef struct {
    bit          write;
    int          addr;
    int unsigned data;
    int          strb;
    bit          quiet;
    int          prot;
  } kx_apb_op_t;

  // ------------------------------------------------------------------------
  // Program model
  // ------------------------------------------------------------------------

  localparam int MAX_BLOCKS = 128;
  localparam int MAX_LOOPS  = 24;

  localparam int BR_LOOP  = 0;
  localparam int BR_BREAK = 1;
  localparam int BR_FWD   = 2;
  localparam int BR_EXIT  = 3;

  class kx_pstate;
    int blk_index;
    int start_off;
    int iter  [MAX_LOOPS];
    int visit [MAX_LOOPS];

    function kx_pstate copy();
      kx_pstate c = new();
      c.blk_index = blk_index;
      c.start_off = start_off;
      c.iter      = iter;
      c.visit     = visit;
      return c;
    endfunction
  endclass

  // A fetch block seen from one program position
  class kx_fetch;
    longint unsigned blk;
    bit [1:0]        slot_valid;
    bit [7:0]        slot_off;
    int              branch [2];
  endclass

  class kx_program;
    longint unsigned base;
    int nblocks;
    int nbranch   [MAX_BLOCKS];
    int br_off    [MAX_BLOCKS][2];
    int br_kind   [MAX_BLOCKS][2];
    int br_target [MAX_BLOCKS][2];
    int br_loop   [MAX_BLOCKS][2];
    int br_mod    [MAX_BLOCKS][2];

    int nloops;
    int trip       [MAX_LOOPS];
    int brk_at     [MAX_LOOPS];
    int brk_period [MAX_LOOPS];
    int zero_every [MAX_LOOPS];

    function new(longint unsigned base_blk);
      base    = base_blk;
      nblocks = 0;
      nloops  = 0;
    endfunction

    // Layout helpers
    function int add_block();
      int k = nblocks;
      nblocks++;
      nbranch[k] = 0;
      return k;
    endfunction

    function void add_branch(int k, int off, int kind, int target, int loop, int modulo);
      int b = nbranch[k];
      br_off[k][b]    = off;
      br_kind[k][b]   = kind;
      br_target[k][b] = target;
      br_loop[k][b]   = loop;
      br_mod[k][b]    = modulo;
      nbranch[k]      = b + 1;
    endfunction

    function int add_loop(int trip_count);
      int l = nloops;
      nloops++;
      trip[l]       = trip_count;
      brk_at[l]     = -1;
      brk_period[l] = 1;
      zero_every[l] = 0;
      return l;
    endfunction

    function longint unsigned pc_of(int k, int b);
      return 64'({base[33:0] + 34'(k), 4'(br_off[k][b])});
    endfunction

    function bit backward(int k, int b);
      return br_target[k][b] <= k;
    endfunction

    // Random kernel of nested loops with early breaks
    function void generate_kernel(int loops, int trip_lo, int trip_hi, int big_permille, int big_hi);
      for (int i = 0; i < loops && nloops + 2 < MAX_LOOPS && nblocks + 8 < MAX_BLOCKS; i++) begin
        int outer;
        int start;
        int pre;
        int brk_block = -1;
        int last;
        bit merged = 1'b0;

        if (chance(300)) begin
          int k = add_block();
          if (chance(500)) add_branch(k, rnd(14), BR_FWD, k + 1, 0, rnd_range(3, 9));
        end

        outer = add_loop(draw_trip(trip_lo, trip_hi, big_permille, big_hi));
        start = nblocks;

        // Body head with an optional early break
        if (chance(600)) begin
          pre = add_block();
          if (chance(400)) begin
            brk_block       = pre;
            brk_at[outer]   = rnd(trip[outer] + 1);
            brk_period[outer] = rnd_range(1, 4);
            add_branch(pre, rnd(8), BR_BREAK, 0, outer, 0);
          end
        end

        // Optional inner loop, sometimes sharing a word with the outer branch
        if (chance(400) && trip[outer] <= 400) begin
          int inner = add_loop(rnd_range(3, 12));
          int istart = nblocks;
          int iend;
          if (chance(300)) void'(add_block());
          iend = add_block();
          if (chance(300) && iend == istart) begin
            int off = 2 * rnd(7);
            add_branch(iend, off, BR_LOOP, istart, inner, 0);
            add_branch(iend, off + 1, BR_LOOP, start, outer, 0);
            merged = 1'b1;
          end else begin
            add_branch(iend, rnd_range(2, 15), BR_LOOP, istart, inner, 0);
          end
        end

        // Loop end, optionally with a forward branch ahead of it
        if (!merged) begin
          last = add_block();
          if (chance(300)) begin
            int off = rnd_range(0, 6);
            add_branch(last, off, BR_FWD, last + 1, outer, 0);
            add_branch(last, rnd_range(off + 1, 15), BR_LOOP, start, outer, 0);
          end else begin
            add_branch(last, rnd_range(0, 15), BR_LOOP, start, outer, 0);
          end
        end

        if (brk_block >= 0) br_target[brk_block][0] = nblocks;
      end
      if (nblocks == 0) void'(add_block());
    endfunction

    function int draw_trip(int lo, int hi, int big_permille, int big_hi);
      if (big_hi > hi && chance(big_permille)) return rnd_range(hi, big_hi);
      return rnd_range(lo, hi);
    endfunction

    function kx_pstate start_state();
      kx_pstate s = new();
      s.blk_index = 0;
      s.start_off = 0;
      for (int l = 0; l < MAX_LOOPS; l++) begin
        s.iter[l]  = 0;
        s.visit[l] = 0;
      end
      return s;
    endfunction

    // Fetch block at a position, without advancing
    function kx_fetch fetch(kx_pstate s);
      kx_fetch f = new();
      int n = 0;
      int k = s.blk_index;
      f.blk        = base + longint'(k);
      f.slot_valid = 2'b00;
      f.slot_off   = 8'h00;
      f.branch[0]  = -1;
      f.branch[1]  = -1;
      for (int b = 0; b < nbranch[k]; b++) begin
        if (br_off[k][b] >= s.start_off && n < 2) begin
          f.slot_valid[n]     = 1'b1;
          f.slot_off[4*n +: 4] = 4'(br_off[k][b]);
          f.branch[n]         = b;
          n++;
        end
      end
      return f;
    endfunction

    // Trip of a visit: every zero_every-th visit runs no iteration
    function int visit_trip(int l, int visit);
      if (zero_every[l] > 0 && visit % zero_every[l] == zero_every[l] - 1) return 0;
      return trip[l];
    endfunction

    // Resolve one branch and move the position behind it. A BR_EXIT branch
    // falls through to continue its loop and is taken to leave it.
    function bit exec(kx_pstate s, int b);
      int  k = s.blk_index;
      int  l = br_loop[k][b];
      bit  taken = 1'b0;
      case (br_kind[k][b])
        BR_LOOP, BR_EXIT: begin
          if (s.iter[l] < visit_trip(l, s.visit[l])) begin
            taken = 1'b1;
            s.iter[l]++;
          end else begin
            s.iter[l] = 0;
            s.visit[l]++;
          end
          if (br_kind[k][b] == BR_EXIT) taken = !taken;
        end
        BR_BREAK: begin
          if (brk_at[l] >= 0 && s.iter[l] == brk_at[l] && (s.visit[l] % brk_period[l]) == 0) begin
            taken = 1'b1;
            s.iter[l] = 0;
            s.visit[l]++;
          end
        end
        default: begin
          if (br_mod[k][b] > 0) taken = ((s.iter[l] * 5 + s.visit[l]) % br_mod[k][b]) == 0;
        end
      endcase
      if (taken) begin
        s.blk_index = br_target[k][b] % nblocks;
        s.start_off = 0;
      end else begin
        s.start_off = br_off[k][b] + 1;
      end
      return taken;
    endfunction

    function void next_block(kx_pstate s);
      s.blk_index = (s.blk_index + 1) % nblocks;
      s.start_off = 0;
    endfunction
  endclass

  // ------------------------------------------------------------------------
  // Front-end block
  // ------------------------------------------------------------------------

  class kx_fblock;
    int              ftq;
    int              pos;
    longint unsigned blk;
    bit [1:0]        slot_valid;
    bit [7:0]        slot_off;
    bit [1:0]        main_dir;
    bit [3:0]        main_conf;
    longint unsigned pc       [2];
    bit              backward [2];
    bit              actual   [2];
    int              branch   [2];
    kx_pstate        entry_state;
    kx_pstate        exit_state;
    bit              doomed;
    longint          accept_cycle;
    longint          rsp_cycle;
    int              ncommit;
    int              committed;
    bit              mispredicted;
    int              mp_slot;
    bit              redirected;
    longint          done_cycle;
    longint          commit_after;
  endclass

  // ------------------------------------------------------------------------
  // Front-end model, one per thread
  // ------------------------------------------------------------------------

  class kx_front_end;
    int          thread;
    kx_program   prog;
    kx_pstate    state;
    kx_fblock    ftq_q [$];
    int          next_pos;
    bit          wrong_path;
    kx_fblock    candidate;

    // Pending mispredict redirect
    bit          rdr_pending;
    kx_fblock    rdr_block;
    int          rdr_slot;
    bit          rdr_taken;
    longint      rdr_due;

    // Knobs (per mille)
    bit          fetch_enable   = 1'b1;
    bit          commit_enable  = 1'b1;
    bit          redirect_enable = 1'b1;
    int          fetch_permille = 800;
    int          commit_permille = 700;
    int          commit_delay_min = 1;
    int          commit_delay_max = 12;
    int          resolve_delay_max = 8;
    int          plain_rdr_permille = 2;
    int          inflight_limit = FTQ_DEPTH;

    // Statistics
    int          blocks_fetched;
    int          commits_done;
    int          redirects_done;
    int          mispredicts;

    function new(int t, kx_program p);
      thread = t;
      prog   = p;
      reset();
    endfunction

    function void reset();
      state       = prog.start_state();
      ftq_q.delete();
      next_pos    = 0;
      wrong_path  = 1'b0;
      candidate   = null;
      rdr_pending = 1'b0;
      rdr_block   = null;
    endfunction

    function int inflight();
      return ftq_q.size();
    endfunction

    // Build the next block from the current fetch position
    function kx_fblock make_block();
      kx_fblock b = new();
      kx_fetch  f;
      kx_pstate s = state.copy();
      bit       taken_seen = 1'b0;
      f = prog.fetch(s);
      b.blk        = f.blk;
      b.slot_valid = f.slot_valid;
      b.slot_off   = f.slot_off;
      b.entry_state     = state.copy();
      b.main_dir   = 2'b00;
      b.main_conf  = 4'h0;
      for (int n = 0; n < 2; n++) begin
        b.branch[n]   = f.branch[n];
        b.actual[n]   = 1'b0;
        b.pc[n]       = 64'({f.blk[33:0], f.slot_off[4*n +: 4]});
        b.backward[n] = 1'b0;
        if (f.slot_valid[n]) begin
          int dir;
          int conf;
          b.backward[n] = prog.backward(s.blk_index, f.branch[n]);
          kx_gshare_predict(thread, b.pc[n], dir, conf);
          b.main_dir[n]        = dir[0];
          b.main_conf[2*n +: 2] = conf[1:0];
        end
      end
      for (int n = 0; n < 2; n++) begin
        if (f.slot_valid[n] && !taken_seen) begin
          b.actual[n] = prog.exec(s, f.branch[n]);
          taken_seen  = b.actual[n];
        end
      end
      if (!taken_seen) prog.next_block(s);
      b.exit_state        = s;
      b.doomed       = wrong_path;
      b.rsp_cycle    = -1;
      b.ncommit      = -1;
      b.committed    = 0;
      b.mispredicted = 1'b0;
      b.mp_slot      = -1;
      b.redirected   = 1'b0;
      b.done_cycle   = -1;
      return b;
    endfunction

    function bit want_fetch(bit paused);
      if (paused || !fetch_enable) return 1'b0;
      if (inflight() >= inflight_limit) return 1'b0;
      if (candidate == null) candidate = make_block();
      return 1'b1;
    endfunction

    function void on_accept(longint now);
      kx_fblock b = candidate;
      candidate      = null;
      b.ftq          = ftq_of_pos(next_pos);
      b.pos          = next_pos;
      b.accept_cycle = now;
      b.doomed       = wrong_path;
      next_pos       = (next_pos + 1) % LOG_DEPTH;
      state          = b.exit_state.copy();
      ftq_q.push_back(b);
      blocks_fetched++;
    endfunction

    function kx_fblock find(int ftq);
      foreach (ftq_q[i]) if (ftq_q[i].ftq == ftq) return ftq_q[i];
      return null;
    endfunction

    // Response: work out where the block ends and whether it mispredicted
    function void on_response(int ftq, bit [1:0] hit, bit [1:0] ovr, bit [1:0] loop_dir, longint now);
      kx_fblock b = find(ftq);
      bit [1:0] final_dir;
      int       n = 0;
      if (b == null) return;
      b.rsp_cycle    = now;
      b.commit_after = now + longint'(rnd_range(commit_delay_min, commit_delay_max));
      if (b.doomed) return;
      for (int s = 0; s < 2; s++)
        final_dir[s] = ovr[s] ? loop_dir[s] : b.main_dir[s];
      b.ncommit = 0;
      for (int s = 0; s < 2; s++) begin
        if (!b.slot_valid[s]) break;
        n = s + 1;
        if (final_dir[s] != b.actual[s]) begin
          b.mispredicted = 1'b1;
          b.mp_slot      = s;
          break;
        end
        if (b.actual[s]) break;
      end
      b.ncommit = n;
      if (b.mispredicted) begin
        mispredicts++;
        foreach (ftq_q[i]) if (ftq_q[i].pos != b.pos && younger(ftq_q[i], b)) ftq_q[i].doomed = 1'b1;
        wrong_path = 1'b1;
        if (candidate != null) candidate.doomed = 1'b1;
        if (!rdr_pending) begin
          rdr_pending = 1'b1;
          rdr_block   = b;
          rdr_slot    = b.mp_slot;
          rdr_taken   = b.actual[b.mp_slot];
          rdr_due     = now + 1 + longint'(rnd(resolve_delay_max + 1));
        end
      end
    endfunction

    function bit younger(kx_fblock a, kx_fblock b);
      int d = (a.pos - b.pos + LOG_DEPTH) % LOG_DEPTH;
      return d >= 1 && d <= FTQ_DEPTH;
    endfunction

    // Redirect proposal
    int out_ftq;
    bit out_slot;
    bit out_mispredict;
    bit out_taken;

    function bit want_redirect(longint now, bit paused);
      if (paused || !redirect_enable) return 1'b0;
      if (rdr_pending && now >= rdr_due) begin
        out_ftq        = rdr_block.ftq;
        out_slot       = 1'(rdr_slot);
        out_mispredict = 1'b1;
        out_taken      = rdr_taken;
        return 1'b1;
      end
      if (!rdr_pending && chance(plain_rdr_permille) && ftq_q.size() > 0) begin
        kx_fblock b = ftq_q[rnd(ftq_q.size())];
        if (b.doomed || b.mispredicted || b.rsp_cycle < 0 || b.rsp_cycle >= now || b.done_cycle >= 0) return 1'b0;
        out_ftq        = b.ftq;
        out_slot       = 1'b1;
        out_mispredict = 1'b0;
        out_taken      = 1'b0;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // Squash everything younger than the point and restart fetch behind it
    function void on_redirect(int ftq, bit slot, bit mispredict, bit taken, longint now);
      kx_fblock b = find(ftq);
      kx_fblock keep [$];
      redirects_done++;
      if (b == null) return;
      foreach (ftq_q[i]) if (ftq_q[i].pos == b.pos || !younger(ftq_q[i], b)) keep.push_back(ftq_q[i]);
      ftq_q = keep;
      candidate  = null;
      wrong_path = 1'b0;
      next_pos   = (b.pos + 1) % LOG_DEPTH;
      if (mispredict && b.mispredicted) begin
        kx_pstate s = b.entry_state.copy();
        for (int n = 0; n <= b.mp_slot; n++) void'(prog.exec(s, b.branch[n]));
        if (!b.actual[b.mp_slot] && b.mp_slot == 1) prog.next_block(s);
        if (!b.actual[b.mp_slot] && b.mp_slot == 0 && !b.slot_valid[1]) prog.next_block(s);
        state        = s;
        b.redirected = 1'b1;
      end else begin
        state = b.exit_state.copy();
      end
      if (rdr_pending && (rdr_block == b || younger(rdr_block, b))) begin
        rdr_pending = 1'b0;
        rdr_block   = null;
      end
    endfunction

    // Next commit of this thread, skipping the first 'skip' ready ones
    function kx_fblock next_commit(longint now, int skip, output int slot);
      int seen = 0;
      slot = -1;
      foreach (ftq_q[i]) begin
        kx_fblock b = ftq_q[i];
        if (b.done_cycle >= 0) continue;
        if (b.doomed || b.rsp_cycle < 0 || now < b.commit_after) return null;
        for (int s = b.committed; s < b.ncommit; s++) begin
          if (b.mispredicted && s == b.mp_slot && !b.redirected) return null;
          if (seen == skip) begin
            slot = s;
            return b;
          end
          seen++;
        end
        if (b.ncommit > b.committed) return null;
      end
      return null;
    endfunction

    function void on_commit(kx_fblock b, int slot, longint now);
      kx_gshare_update(thread, b.pc[slot], 32'(b.actual[slot]));
      b.committed = slot + 1;
      commits_done++;
      if (b.committed >= b.ncommit) b.done_cycle = now;
    endfunction

    // Retire finished blocks from the head, including blocks without branches
    function void retire(longint now);
      foreach (ftq_q[i]) begin
        kx_fblock b = ftq_q[i];
        if (b.done_cycle >= 0) continue;
        if (b.doomed || b.rsp_cycle < 0 || now < b.commit_after) break;
        if (b.ncommit == 0) b.done_cycle = now;
        else break;
      end
      while (ftq_q.size() > 0 && ftq_q[0].done_cycle >= 0 && now >= ftq_q[0].done_cycle + 2) void'(ftq_q.pop_front());
    endfunction

    function bit idle();
      return ftq_q.size() == 0 && !rdr_pending;
    endfunction
  endclass

  // ------------------------------------------------------------------------
  // Bench: request driver, control driver, scoreboard
  // ------------------------------------------------------------------------

  `include "kx_bench.svh"

endpackage
