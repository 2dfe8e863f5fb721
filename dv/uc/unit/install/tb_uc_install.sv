// ============================================================================
// tb_uc_install.sv : Fill and install unit testbench with a run model
// ============================================================================

`timescale 1ns / 1ps

`include "kx_uc_params.vh"

module tb_uc_install;

  parameter SETS = `KX_UC_SETS;
  parameter FILL_LINES = `KX_UC_FILL_LINES;
  parameter FILL_RUNS = `KX_UC_FILL_RUNS;

  localparam SET_W = $clog2(SETS);
  localparam TAG_W = `KX_UC_WIN_W - SET_W;
  localparam WAYS = `KX_UC_WAYS;
  localparam WORD_W = `KX_UC_WORD_W;
  localparam ADDR_W = SET_W + 3;
  localparam WATCHDOG = 4000;

  // Tag pool of the generated runs
  localparam TAGS = 3;

  // ==========================================================================
  // Signals
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  logic                  s_fill_valid;
  logic                  s_fill_thread;
  logic                  s_fill_first;
  logic                  s_fill_last;
  logic [          38:0] s_fill_addr;
  logic [           4:0] s_fill_entry;
  logic [           7:0] s_fill_ticket;
  logic [           2:0] s_fill_count;
  logic [         383:0] s_fill_uop;
  logic [          29:0] s_fill_uop_off;
  logic [           5:0] s_fill_end;

  logic                  cfg_en;
  logic                  mode_both;
  logic                  mode_owner;
  logic [          15:0] epoch;
  logic [          15:0] epoch_next;
  logic [           3:0] cfg_fill_wait;

  logic                  queue_valid;
  logic                  queue_thread;
  logic [     SET_W-1:0] queue_set;
  logic [     TAG_W-1:0] queue_tag;
  logic [           4:0] queue_entry;
  logic [           7:0] queue_ticket;
  logic                  queue_stale;
  logic [           1:0] queue_lines;
  logic [           5:0] queue_end;
  logic [          14:0] queue_first;
  logic [          14:0] queue_final;
  logic [           1:0] queue_part;
  logic [    WORD_W-1:0] queue_word;
  logic                  queue_release;
  logic [          15:0] ev_drop;
  logic [           1:0] open;

  logic [     SET_W-1:0] view_set;
  logic [      WAYS-1:0] view_valid;
  logic [      WAYS-1:0] view_thread;
  logic [WAYS*TAG_W-1:0] view_tag;
  logic [    WAYS*5-1:0] view_entry;
  logic [           6:0] view_lru;
  logic                  free_valid;
  logic [      WAYS-1:0] free_ways;
  logic                  commit_valid;
  logic [           1:0] commit_lines;
  logic [           8:0] commit_way;
  logic                  commit_thread;
  logic [     TAG_W-1:0] commit_tag;
  logic [           4:0] commit_entry;
  logic [           5:0] commit_end;
  logic [          14:0] commit_first;
  logic [          14:0] commit_final;
  logic [     SET_W-1:0] held_set;
  logic [      WAYS-1:0] lookup_held;
  logic [      WAYS-1:0] rsp_held;
  logic                  l1_valid;
  logic [     SET_W-1:0] l1_set;
  logic                  rd_request;
  logic [    ADDR_W-1:0] rd_addr;
  logic                  rd_grant;
  logic                  ram_ce;
  logic                  ram_we;
  logic [    ADDR_W-1:0] ram_addr;
  logic [    WORD_W-1:0] ram_wdata;
  logic                  ev_install_valid;
  logic                  ev_stale_valid;
  logic                  ev_end_thread;
  logic                  busy;
  logic                  obs_evict_valid;
  logic [           4:0] obs_evict_set;
  logic [      WAYS-1:0] obs_evict_ways;
  logic                  obs_place_valid;
  logic [      WAYS-1:0] obs_place_ways;
  logic                  obs_end_valid;
  logic                  obs_end_commit;

  // ==========================================================================
  // Units under test
  // ==========================================================================
  kx_uc_fill #(
      .SETS      (SETS),
      .FILL_LINES(FILL_LINES),
      .FILL_RUNS (FILL_RUNS)
  ) u_fill (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_fill_valid  (s_fill_valid),
      .s_fill_thread (s_fill_thread),
      .s_fill_first  (s_fill_first),
      .s_fill_last   (s_fill_last),
      .s_fill_addr   (s_fill_addr),
      .s_fill_entry  (s_fill_entry),
      .s_fill_ticket (s_fill_ticket),
      .s_fill_count  (s_fill_count),
      .s_fill_uop    (s_fill_uop),
      .s_fill_uop_off(s_fill_uop_off),
      .s_fill_end    (s_fill_end),
      .cfg_en        (cfg_en),
      .mode_both     (mode_both),
      .mode_owner    (mode_owner),
      .epoch_next    (epoch_next),
      .queue_valid   (queue_valid),
      .queue_thread  (queue_thread),
      .queue_set     (queue_set),
      .queue_tag     (queue_tag),
      .queue_entry   (queue_entry),
      .queue_ticket  (queue_ticket),
      .queue_stale   (queue_stale),
      .queue_lines   (queue_lines),
      .queue_end     (queue_end),
      .queue_first   (queue_first),
      .queue_final   (queue_final),
      .queue_part    (queue_part),
      .queue_word    (queue_word),
      .queue_release (queue_release),
      .ev_drop       (ev_drop),
      .open          (open)
  );

  kx_uc_install #(
      .SETS(SETS)
  ) u_install (
      .clk             (clk),
      .rst_n           (rst_n),
      .queue_valid     (queue_valid),
      .queue_thread    (queue_thread),
      .queue_set       (queue_set),
      .queue_tag       (queue_tag),
      .queue_entry     (queue_entry),
      .queue_ticket    (queue_ticket),
      .queue_stale     (queue_stale),
      .queue_lines     (queue_lines),
      .queue_end       (queue_end),
      .queue_first     (queue_first),
      .queue_final     (queue_final),
      .queue_part      (queue_part),
      .queue_word      (queue_word),
      .queue_release   (queue_release),
      .view_set        (view_set),
      .view_valid      (view_valid),
      .view_thread     (view_thread),
      .view_tag        (view_tag),
      .view_entry      (view_entry),
      .view_lru        (view_lru),
      .free_valid      (free_valid),
      .free_ways       (free_ways),
      .commit_valid    (commit_valid),
      .commit_lines    (commit_lines),
      .commit_way      (commit_way),
      .commit_thread   (commit_thread),
      .commit_tag      (commit_tag),
      .commit_entry    (commit_entry),
      .commit_end      (commit_end),
      .commit_first    (commit_first),
      .commit_final    (commit_final),
      .held_set        (held_set),
      .lookup_held     (lookup_held),
      .rsp_held        (rsp_held),
      .mode_both       (mode_both),
      .mode_owner      (mode_owner),
      .epoch_next      (epoch_next),
      .cfg_fill_wait   (cfg_fill_wait),
      .rd_request      (rd_request),
      .rd_addr         (rd_addr),
      .rd_grant        (rd_grant),
      .ram_ce          (ram_ce),
      .ram_we          (ram_we),
      .ram_addr        (ram_addr),
      .ram_wdata       (ram_wdata),
      .ev_install_valid(ev_install_valid),
      .ev_stale_valid  (ev_stale_valid),
      .ev_end_thread   (ev_end_thread),
      .busy            (busy),
      .obs_evict_valid (obs_evict_valid),
      .obs_evict_set   (obs_evict_set),
      .obs_evict_ways  (obs_evict_ways),
      .obs_place_valid (obs_place_valid),
      .obs_place_ways  (obs_place_ways),
      .obs_end_valid   (obs_end_valid),
      .obs_end_commit  (obs_end_commit)
  );

  // ==========================================================================
  // Test knobs
  // ==========================================================================
  string test_name;
  int    seed;
  int    cycles;
  int    p_fill;
  int    p_error;
  int    p_l1;
  int    p_l1_same;
  int    p_hit;
  int    hold_max;
  int    p_rd;
  int    p_kill;
  int    p_mode;
  int    p_en_off;
  int    p_old_ticket;
  int    p_reset;
  int    p_wait_change;
  int    set_pool;
  int    errors;

  function automatic int chance(int percent);
    return ($urandom_range(99) < percent) ? 1 : 0;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR %0t %s", $time, what);
  endtask

  // ==========================================================================
  // Tag stand-in
  // ==========================================================================
  // Line metadata and trees of every set, with holds that start only on
  // ways a stand-in request hit, as the lookup does.
  logic             t_valid  [SETS] [WAYS];
  logic             t_thread [SETS] [WAYS];
  logic [TAG_W-1:0] t_tag    [SETS] [WAYS];
  logic [      4:0] t_entry  [SETS] [WAYS];
  logic [      6:0] t_lru    [SETS];
  int               hold_left[SETS] [WAYS];
  logic             hold_rsp [SETS] [WAYS];

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      view_valid[w]            = t_valid[view_set][w];
      view_thread[w]           = t_thread[view_set][w];
      view_tag[w*TAG_W+:TAG_W] = t_tag[view_set][w];
      view_entry[w*5+:5]       = t_entry[view_set][w];
      lookup_held[w]           = (hold_left[held_set][w] > 0) && !hold_rsp[held_set][w];
      rsp_held[w]              = (hold_left[held_set][w] > 0) && hold_rsp[held_set][w];
    end
    view_lru = t_lru[view_set];
  end

  // Run touch: a node with lines of the run below it points to its side
  // with fewer of them, the lower side on a tie
  function automatic logic [6:0] lru_touch(logic [6:0] tree, bit [WAYS-1:0] ways);
    logic [6:0] t;
    int low;
    int high;
    t = tree;
    low = $countones(ways[3:0]);
    high = $countones(ways[7:4]);
    if (low + high > 0) t[0] = (low > high);
    for (int h = 0; h < 2; h++) begin
      low  = $countones(ways[h*4+:2]);
      high = $countones(ways[h*4+2+:2]);
      if (low + high > 0) t[1+h] = (low > high);
    end
    for (int l = 0; l < 4; l++) begin
      if (ways[2*l] || ways[2*l+1]) t[3+l] = ways[2*l] && !ways[2*l+1];
    end
    return t;
  endfunction

  // ==========================================================================
  // Run model
  // ==========================================================================
  typedef struct {
    bit thread;
    bit [38:0] addr;
    bit [4:0] entry;
    bit [7:0] ticket;
    bit stale;
    int lines;
    bit [5:0] end_off;
    bit [4:0] first[3];
    bit [4:0] final_off[3];
    bit [WORD_W-1:0] word[3];
  } run_t;

  typedef struct {
    bit first;
    bit last;
    bit [38:0] addr;
    bit [4:0] entry;
    bit [7:0] ticket;
    bit [2:0] count;
    bit [383:0] uop;
    bit [29:0] uop_off;
    bit [5:0] end_off;
  } beat_t;

  localparam ASM_IDLE = 0;
  localparam ASM_OPEN = 1;
  localparam ASM_DROP = 2;

  int    asm_state[2];
  run_t  open_run [2];
  int    prev_off [2];
  run_t  queue    [$];
  beat_t script   [2] [$];

  function automatic int used_lines(int t);
    int n = 0;
    if (asm_state[t] == ASM_OPEN) n += open_run[t].lines;
    foreach (queue[i]) if (queue[i].thread == t) n += queue[i].lines;
    return n;
  endfunction

  function automatic int used_headers(int t);
    int n = 0;
    if (asm_state[t] == ASM_OPEN) n++;
    foreach (queue[i]) if (queue[i].thread == t) n++;
    return n;
  endfunction

  function automatic bit [WORD_W-1:0] beat_word(beat_t b);
    bit [WORD_W-1:0] w = '0;
    for (int i = 0; i < 6; i++) begin
      if (i < b.count) w[i*69+:69] = {b.uop_off[i*5+:5], b.uop[i*64+:64]};
    end
    w[416:414] = b.count;
    return w;
  endfunction

  // Coverage tallies
  int drop_seen      [2] [8];
  int n_complete;
  int n_commit;
  int n_stale_end;
  int n_early_stale;
  int n_replace;
  int n_replace_held;
  int n_place;
  int n_evict;
  int n_evict_wait;
  int n_take;
  int n_restart_drop;

  // ==========================================================================
  // Install model
  // ==========================================================================
  bit placed;
  int target         [3];
  int writes;
  bit wrote_last;
  int line_wait;
  int since_end;

  // ==========================================================================
  // Beat scripts
  // ==========================================================================
  function automatic void new_script(int t);
    int kind;
    int n;
    int off;
    int set;
    int tag;
    bit upper;
    beat_t b;
    bit [38:0] addr;
    bit [4:0] entry;
    bit [7:0] ticket;
    int cut;

    kind = chance(p_error) ? $urandom_range(1, 9) : 0;
    if (kind == 9) begin
      b = '{default: '0};
      b.first = 1'b0;
      b.last = $urandom_range(1);
      b.count = $urandom_range(1, 6);
      script[t].push_back(b);
      return;
    end

    n = (kind == 5) ? 4 : $urandom_range(1, 3);
    set = $urandom_range(set_pool - 1);
    tag = $urandom_range(TAGS - 1);
    upper = $urandom_range(1);
    entry = 5'($urandom_range(2) * 8);
    addr = {39'(tag) << SET_W} | 39'(set);
    addr[0] = upper;
    ticket = epoch[t*8+:8];
    if (kind == 7 || chance(p_old_ticket)) ticket = ticket - 8'($urandom_range(1, 3));
    cut = (kind == 8 && n > 1) ? 1 : 0;
    off = entry;

    for (int i = 0; i < n - cut; i++) begin
      b = '{default: '0};
      b.first = (i == 0);
      b.last = (i == n - 1);
      b.addr = b.first ? addr : 39'({$urandom, $urandom});
      b.entry = b.first ? entry : 5'($urandom);
      b.ticket = b.first ? ticket : 8'($urandom);
      b.count = $urandom_range(1, 6);
      for (int s = 0; s < 6; s++) begin
        b.uop[s*64+:64] = {$urandom, $urandom};
        if (s > 0 || i > 0) off = off + $urandom_range(0, 2);
        if (off > 31) off = 31;
        b.uop_off[s*5+:5] = (s < b.count) ? 5'(off) : 5'($urandom);
      end
      if (kind == 2 && i == n - 1 - cut) begin
        if (b.count > 1) begin
          if (b.uop_off[0+:5] == 5'd0) b.uop_off[0+:5] = 5'd1;
          b.uop_off[5+:5] = b.uop_off[0+:5] - 5'd1;
        end else begin
          b.uop_off[0+:5] = (b.uop_off[0+:5] == 5'd0) ? 5'd1 : 5'd0;
        end
      end
      if (kind == 3 && i == 0) b.uop_off[0+:5] = entry + 5'd1;
      off = b.uop_off[(b.count-1)*5+:5];
      if (kind == 1 && i == n - 1 - cut) b.count = chance(50) ? 3'd0 : 3'd7;
      if (b.last) begin
        if (kind == 4) begin
          b.end_off = 6'(off) - 6'($urandom_range(0, 1));
        end else if (kind == 6) begin
          b.end_off = 6'($urandom_range(33, 63));
        end else if (upper) begin
          b.end_off = 6'($urandom_range(off + 1, 32));
        end else begin
          b.end_off = 6'($urandom_range(off + 1, (off + 4 > 63) ? 63 : off + 4));
        end
      end else begin
        b.end_off = 6'($urandom);
      end
      script[t].push_back(b);
    end
  endfunction

  // ==========================================================================
  // Drive, at the falling edge
  // ==========================================================================
  logic [     15:0] epoch_reg;
  bit               kill_flush     [2];
  bit               kill_inv;
  int               kill_inv_set;
  logic [TAG_W-1:0] kill_inv_tag;
  bit               mode_change;
  bit               mode_both_new;
  bit               mode_owner_new;
  bit               reset_now;

  assign epoch = epoch_reg;

  task automatic drive();
    int t;
    beat_t b;
    bit [1:0] adv;

    reset_now = chance(p_reset) && rst_n;
    if (!reset_now) rst_n = 1'b1;

    // Fill beat
    s_fill_valid = 1'b0;
    s_fill_thread = $urandom_range(1);
    s_fill_first = $urandom_range(1);
    s_fill_last = $urandom_range(1);
    s_fill_addr = {$urandom, $urandom};
    s_fill_entry = $urandom;
    s_fill_ticket = $urandom;
    s_fill_count = $urandom;
    s_fill_uop = {12{$urandom}};
    s_fill_uop_off = $urandom;
    s_fill_end = $urandom;
    if (chance(p_fill)) begin
      t = $urandom_range(1);
      if (script[t].size() == 0) new_script(t);
      b = script[t].pop_front();
      s_fill_valid = 1'b1;
      s_fill_thread = t;
      s_fill_first = b.first;
      s_fill_last = b.last;
      s_fill_addr = b.addr;
      s_fill_entry = b.entry;
      s_fill_ticket = b.ticket;
      s_fill_count = b.count;
      s_fill_uop = b.uop;
      s_fill_uop_off = b.uop_off;
      s_fill_end = b.end_off;
    end

    // Control
    if (chance(p_en_off)) cfg_en = !cfg_en;
    else if (!cfg_en && chance(20)) cfg_en = 1'b1;
    if (chance(p_wait_change)) cfg_fill_wait = $urandom_range(0, 6);

    // Lookup stand-in
    l1_valid = chance(p_l1);
    l1_set = chance(p_l1_same) ? view_set : SET_W'($urandom_range(SETS - 1));
    rd_request = chance(p_rd);
    rd_addr = $urandom;

    // Kills and epoch advances
    kill_flush[0] = 1'b0;
    kill_flush[1] = 1'b0;
    kill_inv = 1'b0;
    mode_change = 1'b0;
    adv = 2'b00;
    if (chance(p_kill)) begin
      case ($urandom_range(
          2
      ))
        0: begin
          kill_flush[0] = 1'b1;
          adv[0] = 1'b1;
        end
        1: begin
          kill_flush[1] = 1'b1;
          adv[1] = 1'b1;
        end
        default: begin
          kill_inv = 1'b1;
          kill_inv_set = $urandom_range(set_pool - 1);
          kill_inv_tag = TAG_W'($urandom_range(TAGS - 1));
          adv = 2'b11;
        end
      endcase
    end
    if (chance(p_mode)) begin
      mode_change = 1'b1;
      if (mode_both) begin
        mode_both_new = 1'b0;
        mode_owner_new = $urandom_range(1);
        adv[!mode_owner_new] = 1'b1;
      end else begin
        mode_both_new = 1'b1;
        mode_owner_new = 1'b0;
        adv = 2'b11;
      end
    end
    epoch_next[7:0]  = epoch_reg[7:0] + 8'(adv[0]);
    epoch_next[15:8] = epoch_reg[15:8] + 8'(adv[1]);
    if (reset_now) rst_n = 1'b0;
  endtask

  // ==========================================================================
  // Check and model update, at the rising edge
  // ==========================================================================
  // Every DUT output is read here as it settled in the cycle, and every
  // stand-in array changes by non-blocking assignment.
  function automatic bit [WAYS-1:0] key_mask(int set, bit thread, logic [TAG_W-1:0] tag,
                                             logic [4:0] entry);
    bit [WAYS-1:0] m = '0;
    for (int w = 0; w < WAYS; w++) begin
      m[w] = t_valid[set][w] && (t_thread[set][w] == thread) && (t_tag[set][w] == tag) &&
             (t_entry[set][w] == entry);
    end
    return m;
  endfunction

  function automatic bit [WAYS-1:0] held_mask(int set);
    bit [WAYS-1:0] m = '0;
    for (int w = 0; w < WAYS; w++) m[w] = hold_left[set][w] > 0;
    return m;
  endfunction

  task automatic check_fill(output bit [15:0] exp_drop, output bit push, output run_t pushed);
    int t;
    int st;
    int cause;
    bit first;
    bit last;
    bit [4:0] off[6];
    bit [4:0] fin;
    bit room_line;
    bit room_hdr;
    bit upper;
    bit [7:0] ticket;
    int lines_t;
    int lines_all;
    int hdrs_all;
    run_t r;
    beat_t beat;

    exp_drop = '0;
    push = 1'b0;
    pushed = '{default: '0};
    if (!s_fill_valid) return;

    t = s_fill_thread;
    st = asm_state[t];
    first = s_fill_first;
    last = s_fill_last;
    for (int i = 0; i < 6; i++) off[i] = s_fill_uop_off[i*5+:5];
    fin = (s_fill_count >= 1 && s_fill_count <= 6) ? off[s_fill_count-1] : off[0];

    // Space at the start of the cycle
    lines_all = used_lines(0) + used_lines(1);
    hdrs_all = used_headers(0) + used_headers(1);
    room_line = (lines_all < FILL_LINES) && (!mode_both || used_lines(t) < FILL_LINES / 2);
    room_hdr = (hdrs_all < FILL_RUNS) && (!mode_both || used_headers(t) < FILL_RUNS / 2);

    if (first && st == ASM_OPEN) begin
      exp_drop[8*t+5] = 1'b1;
      st = ASM_IDLE;
    end else if (first && st == ASM_DROP) begin
      st = ASM_IDLE;
    end

    if (!first && st == ASM_IDLE) begin
      exp_drop[8*t+1] = 1'b1;
      asm_state[t] = ASM_IDLE;
      return;
    end
    if (!first && st == ASM_DROP) begin
      asm_state[t] = last ? ASM_IDLE : ASM_DROP;
      return;
    end

    cause   = -1;
    upper   = first ? s_fill_addr[0] : open_run[t].addr[0];
    ticket  = first ? s_fill_ticket : open_run[t].ticket;
    lines_t = first ? 0 : open_run[t].lines;
    if (!cfg_en || (!mode_both && mode_owner != t)) cause = 0;
    else begin
      bit bad = (s_fill_count == 0) || (s_fill_count > 6);
      if (!bad) begin
        for (int i = 1; i < s_fill_count; i++) if (off[i] < off[i-1]) bad = 1'b1;
        if (first && off[0] != s_fill_entry) bad = 1'b1;
        if (!first && off[0] < prev_off[t]) bad = 1'b1;
        if (last && s_fill_end <= {1'b0, fin}) bad = 1'b1;
      end
      if (bad) cause = 2;
      else if (lines_t == 3) cause = 3;
      else if (!room_line || (first && !room_hdr)) cause = 4;
      else if (last && upper && s_fill_end > 32) cause = 6;
      else if (last && ticket != epoch_next[t*8+:8]) cause = 7;
    end

    if (cause >= 0) begin
      exp_drop[8*t+cause] = 1'b1;
      asm_state[t] = last ? ASM_IDLE : ASM_DROP;
      return;
    end

    if (first) begin
      r = '{default: '0};
      r.thread = t;
      r.addr = s_fill_addr;
      r.entry = s_fill_entry;
      r.ticket = s_fill_ticket;
    end else begin
      r = open_run[t];
    end
    r.first[r.lines] = off[0];
    r.final_off[r.lines] = fin;
    beat.count = s_fill_count;
    beat.uop = s_fill_uop;
    beat.uop_off = s_fill_uop_off;
    r.word[r.lines] = beat_word(beat);
    r.lines++;
    prev_off[t] = fin;
    if (last) begin
      r.end_off = s_fill_end;
      push = 1'b1;
      pushed = r;
      asm_state[t] = ASM_IDLE;
    end else begin
      open_run[t]  = r;
      asm_state[t] = ASM_OPEN;
    end
  endtask

  task automatic model_reset();
    asm_state[0] = ASM_IDLE;
    asm_state[1] = ASM_IDLE;
    queue.delete();
    script[0].delete();
    script[1].delete();
    placed = 1'b0;
    writes = 0;
    wrote_last = 1'b0;
    line_wait = 0;
    since_end = 0;
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        t_valid[s][w]   <= 1'b0;
        hold_left[s][w] <= 0;
      end
      t_lru[s] <= '0;
    end
    epoch_reg  <= '0;
    mode_both  <= 1'b1;
    mode_owner <= 1'b0;
  endtask

  always @(posedge clk) begin
    bit   [     15:0] exp_drop;
    bit               push;
    run_t             pushed;
    run_t             head;
    bit               has_head;
    bit   [ WAYS-1:0] kmask;
    bit   [ WAYS-1:0] held;
    bit   [ WAYS-1:0] exp_ways;
    int               exp_kind;
    bit               step_seen;
    bit               exp_commit;
    int               set;
    bit   [      7:0] run_epoch_next;
    logic             n_valid        [SETS] [WAYS];
    logic             n_thread       [SETS] [WAYS];
    logic [TAG_W-1:0] n_tag          [SETS] [WAYS];
    logic [      4:0] n_entry        [SETS] [WAYS];
    logic [      6:0] n_lru          [SETS];
    int               n_hold         [SETS] [WAYS];
    logic             n_rsp          [SETS] [WAYS];

    if (!rst_n) begin
      model_reset();
    end else begin
      has_head = (queue.size() > 0);
      if (has_head) head = queue[0];
      set = has_head ? int'(head.addr[SET_W-1:0]) : 0;
      held = held_mask(set);
      run_epoch_next = has_head ? epoch_next[head.thread*8+:8] : 8'h0;

      // Queue head
      if (queue_valid != has_head)
        fail($sformatf("queue_valid %0d, model %0d", queue_valid, has_head));
      if (busy != has_head) fail("busy differs from the queue");
      if (has_head && queue_valid) begin
        if (queue_thread != head.thread || queue_set != head.addr[SET_W-1:0] ||
            queue_tag != head.addr[38:SET_W] || queue_entry != head.entry ||
            queue_ticket != head.ticket || queue_stale != head.stale ||
            queue_lines != 2'(head.lines) ||
            queue_end != head.end_off)
          fail("queue head fields differ");
        for (int p = 0; p < head.lines; p++) begin
          if (queue_first[p*5+:5] != head.first[p] || queue_final[p*5+:5] != head.final_off[p])
            fail($sformatf("queue head offsets of part %0d differ", p));
        end
        if (queue_part < head.lines && queue_word != head.word[queue_part])
          fail($sformatf("queue word of part %0d differs", queue_part));
      end

      // Steps, expected from the state at the start of the cycle
      step_seen = obs_evict_valid || obs_place_valid;
      if (free_valid != obs_evict_valid || free_ways != obs_evict_ways)
        fail("free nets differ from the observation nets");
      if (obs_evict_valid && obs_place_valid) fail("two steps in one cycle");
      exp_kind = -1;
      exp_ways = '0;
      if (has_head && !placed) begin
        bit [WAYS-1:0] free_now;
        bit [1:0] allowed;
        bit own_all;
        bit place_ok;
        bit [WAYS-1:0] place_ways;

        kmask = key_mask(set, head.thread, head.addr[38:SET_W], head.entry);
        own_all = !mode_both && (mode_owner == head.thread);
        allowed[0] = own_all || (mode_both && !head.thread);
        allowed[1] = own_all || (mode_both && head.thread);
        place_ok = 1'b0;
        place_ways = '0;
        for (int w = 0; w < WAYS; w++) free_now[w] = !t_valid[set][w] && !held[w];
        for (int h = 0; h < 2 && !place_ok; h++) begin
          if (allowed[h] && $countones(free_now[h*4+:4]) >= head.lines) begin
            int got;
            got = 0;
            place_ok = 1'b1;
            for (int w = h * 4; w < h * 4 + 4; w++) begin
              if (free_now[w] && got < head.lines) begin
                target[got]   = w;
                place_ways[w] = 1'b1;
                got++;
              end
            end
          end
        end

        if (kmask != '0) begin
          exp_kind = 0;
          exp_ways = kmask;
        end else if (place_ok) begin
          exp_kind = 1;
          exp_ways = place_ways;
        end else begin
          int h;
          int lw;
          int cw;
          logic [6:0] tree;
          tree = t_lru[set];
          h = mode_both ? int'(head.thread) : int'(tree[0]);
          lw = h * 4 + (h ? (tree[2] ? 2 + tree[6] : tree[5]) : (tree[1] ? 2 + tree[4] : tree[3]));
          cw = -1;
          for (int w = h * 4 + 3; w >= h * 4; w--) begin
            if (t_valid[set][w] && (key_mask(
                    set, t_thread[set][w], t_tag[set][w], t_entry[set][w]
                ) & held) == '0)
              cw = w;
          end
          if (t_valid[set][lw] && (key_mask(
                  set, t_thread[set][lw], t_tag[set][lw], t_entry[set][lw]
              ) & held) == '0)
            cw = lw;
          exp_kind = 3;
          if (cw >= 0) begin
            exp_ways = key_mask(set, t_thread[set][cw], t_tag[set][cw], t_entry[set][cw]);
            exp_kind = 2;
          end
        end
      end

      if (step_seen) begin
        if (!has_head) fail("step without a run");
        if (placed) fail("step after the place step");
        if (obs_evict_valid && obs_evict_set != 5'(set)) fail("evict set differs");
        case (exp_kind)
          0: begin
            if (!obs_evict_valid || obs_evict_ways != exp_ways) fail("replace step differs");
            n_replace++;
            if ((exp_ways & held) != '0) n_replace_held++;
          end
          1: begin
            if (!obs_place_valid || obs_place_ways != exp_ways)
              fail($sformatf("place step differs, ways %02h, model %02h", obs_place_ways, exp_ways
                   ));
            n_place++;
          end
          2: begin
            if (!obs_evict_valid || obs_evict_ways != exp_ways) fail("evict step differs");
            n_evict++;
          end
          default: fail("step taken where the install must wait");
        endcase
      end else if (exp_kind == 3) begin
        n_evict_wait++;
      end

      // RAM port
      if (rd_grant && !rd_request) fail("grant without a request");
      if (rd_grant && ram_we) fail("grant and write in one cycle");
      if (rd_request && !rd_grant && !ram_we) fail("port taken without a write");
      if (ram_ce != (rd_grant || ram_we)) fail("ram_ce differs");
      if (rd_grant && ram_addr != rd_addr) fail("read address not passed");
      if (ram_we) begin
        if (!has_head || !placed || writes >= head.lines) fail("write outside a placed run");
        else begin
          if (ram_addr != ADDR_W'({set, 3'(target[writes])}))
            fail($sformatf(
                 "write address %0h of part %0d differs, model %0h",
                 ram_addr,
                 writes,
                 {
                   set, 3'(target[writes])
                 }
                 ));
          if (ram_wdata != head.word[writes])
            fail($sformatf("write word of part %0d differs", writes));
        end
        if (rd_request) n_take++;
      end
      if (has_head && placed && writes < head.lines && !ram_we && !obs_end_valid) begin
        if (rd_request) line_wait++;
        if (line_wait > cfg_fill_wait)
          fail($sformatf("line waited %0d cycles at FILL_WAIT %0d", line_wait, cfg_fill_wait));
      end

      // End
      if (queue_release != obs_end_valid) fail("release differs from the end");
      if (commit_valid != (obs_end_valid && obs_end_commit)) fail("commit differs from the end");
      if (ev_install_valid != commit_valid) fail("install event differs");
      if (ev_stale_valid != (obs_end_valid && !obs_end_commit)) fail("stale event differs");
      if (obs_end_valid) begin
        if (!has_head) fail("end without a run");
        else begin
          if (ev_end_thread != head.thread) fail("end thread differs");
          if (wrote_last) begin
            exp_commit = !head.stale && (run_epoch_next == head.ticket);
            if (obs_end_commit != exp_commit)
              fail($sformatf("end commit %0d, model %0d", obs_end_commit, exp_commit));
          end else begin
            if (obs_end_commit) fail("commit before the last write");
            if (!head.stale && run_epoch_next == head.ticket)
              fail("early stale end without an advance");
          end
          if (obs_end_commit) begin
            n_commit++;
            if (commit_lines != 2'(head.lines) || commit_thread != head.thread ||
                commit_tag != head.addr[38:SET_W] || commit_entry != head.entry || commit_end != head.end_off)
              fail("commit fields differ");
            for (int p = 0; p < head.lines; p++) begin
              if (commit_way[p*3+:3] != 3'(target[p])) fail("commit way differs");
              if (commit_first[p*5+:5] != head.first[p] || commit_final[p*5+:5] != head.final_off[p])
                fail("commit offsets differ");
            end
          end else if (wrote_last) n_stale_end++;
          else n_early_stale++;
        end
      end else if (wrote_last) begin
        fail("no end in the cycle after the last write");
      end

      // Progress
      if (has_head && !obs_end_valid) since_end++;
      else since_end = 0;
      if (since_end > WATCHDOG) begin
        fail("install made no progress");
        since_end = 0;
      end

      // Fill beat, then the release and the push of this cycle
      check_fill(exp_drop, push, pushed);
      if (ev_drop != exp_drop) fail($sformatf("ev_drop %04h, model %04h", ev_drop, exp_drop));
      for (int t = 0; t < 2; t++) begin
        for (int k = 0; k < 8; k++) if (exp_drop[8*t+k]) drop_seen[t][k]++;
      end
      if (exp_drop[5] && (exp_drop[7:0] & ~8'h20) != 0) n_restart_drop++;
      if (exp_drop[13] && (exp_drop[15:8] & ~8'h20) != 0) n_restart_drop++;
      if (queue_release && has_head) void'(queue.pop_front());
      for (int q = 0; q < queue.size(); q++) begin
        if (epoch_next[queue[q].thread*8+:8] != epoch_reg[queue[q].thread*8+:8])
          queue[q].stale = 1'b1;
      end
      if (push) begin
        queue.push_back(pushed);
        n_complete++;
      end

      // Install tracking
      wrote_last = 1'b0;
      if (obs_end_valid) begin
        placed = 1'b0;
        writes = 0;
        line_wait = 0;
      end else begin
        if (obs_place_valid) begin
          placed = 1'b1;
          writes = 0;
          line_wait = 0;
        end
        if (ram_we) begin
          writes++;
          line_wait  = 0;
          wrote_last = has_head && (writes == head.lines);
        end
      end

      // Stand-in next state
      n_valid = t_valid;
      n_thread = t_thread;
      n_tag = t_tag;
      n_entry = t_entry;
      n_lru = t_lru;
      n_hold = hold_left;
      n_rsp = hold_rsp;
      for (int s = 0; s < SETS; s++)
      for (int w = 0; w < WAYS; w++) if (n_hold[s][w] > 0) n_hold[s][w]--;

      // Request compares in L1 and holds its ways from the next cycle
      if (l1_valid && chance(p_hit)) begin
        int w;
        w = $urandom_range(WAYS - 1);
        if (t_valid[l1_set][w]) begin
          bit [WAYS-1:0] m;
          int len;
          bit kind;
          m = key_mask(l1_set, t_thread[l1_set][w], t_tag[l1_set][w], t_entry[l1_set][w]);
          len = $urandom_range(1, hold_max);
          kind = $urandom_range(1);
          for (int v = 0; v < WAYS; v++) begin
            if (m[v]) begin
              if (n_hold[l1_set][v] < len) n_hold[l1_set][v] = len;
              n_rsp[l1_set][v] = kind;
            end
          end
          n_lru[l1_set] = lru_touch(n_lru[l1_set], m);
        end
      end

      // Kills
      for (int s = 0; s < SETS; s++) begin
        for (int w = 0; w < WAYS; w++) begin
          if (kill_flush[t_thread[s][w]]) n_valid[s][w] = 1'b0;
          if (kill_inv && (s == kill_inv_set || s == (kill_inv_set ^ 1)) && t_tag[s][w] == kill_inv_tag)
            n_valid[s][w] = 1'b0;
          if (mode_change && mode_both_new && !mode_both && (t_thread[s][w] != (w >= 4)))
            n_valid[s][w] = 1'b0;
        end
      end

      // Frees and commit
      for (int w = 0; w < WAYS; w++) if (free_valid && free_ways[w]) n_valid[view_set][w] = 1'b0;
      if (commit_valid) begin
        bit [WAYS-1:0] cm;
        cm = '0;
        for (int p = 0; p < commit_lines; p++) begin
          int w;
          w = commit_way[p*3+:3];
          cm[w] = 1'b1;
          n_valid[view_set][w] = 1'b1;
          n_thread[view_set][w] = commit_thread;
          n_tag[view_set][w] = commit_tag;
          n_entry[view_set][w] = commit_entry;
        end
        n_lru[view_set] = lru_touch(n_lru[view_set], cm);
      end

      t_valid <= n_valid;
      t_thread <= n_thread;
      t_tag <= n_tag;
      t_entry <= n_entry;
      t_lru <= n_lru;
      hold_left <= n_hold;
      hold_rsp <= n_rsp;
      epoch_reg <= epoch_next;
      if (mode_change) begin
        mode_both  <= mode_both_new;
        mode_owner <= mode_owner_new;
      end
    end
  end

  // Open bits after the update of the cycle before
  always @(negedge clk) begin
    if (rst_n && $time > 20) begin
      if (open[0] != (asm_state[0] != ASM_IDLE) || open[1] != (asm_state[1] != ASM_IDLE))
        fail("open bits differ");
    end
  end

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  task automatic set_knobs();
    p_fill = 60;
    p_error = 20;
    p_l1 = 30;
    p_l1_same = 30;
    p_hit = 70;
    hold_max = 8;
    p_rd = 40;
    p_kill = 2;
    p_mode = 0;
    p_en_off = 0;
    p_old_ticket = 5;
    p_reset = 0;
    p_wait_change = 0;
    set_pool = (SETS < 4) ? SETS : 4;
    cfg_fill_wait = 4'd4;
    case (test_name)
      "rules": begin
        p_error  = 60;
        p_en_off = 2;
        p_mode   = 1;
      end
      "port": begin
        p_rd = 95;
        p_wait_change = 2;
        cfg_fill_wait = 4'd2;
      end
      "held": begin
        p_l1 = 70;
        p_l1_same = 70;
        hold_max = 30;
        set_pool = (SETS < 2) ? SETS : 2;
        p_error = 5;
      end
      "mode": begin
        p_mode = 3;
        p_kill = 4;
      end
      "reset": begin
        p_reset = 1;
        p_mode  = 1;
      end
      default: begin
        p_wait_change = 1;
        p_mode = 1;
        p_en_off = 1;
      end
    endcase
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
    void'($urandom(seed));
    errors = 0;
    set_knobs();
    cfg_en = 1'b1;
    rst_n = 1'b0;
    l1_valid = 1'b0;
    l1_set = '0;
    rd_request = 1'b0;
    rd_addr = '0;
    s_fill_valid = 1'b0;
    epoch_next = '0;
    kill_flush[0] = 1'b0;
    kill_flush[1] = 1'b0;
    kill_inv = 1'b0;
    mode_change = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < cycles && errors < 20; c++) begin
      @(negedge clk);
      drive();
    end
    @(negedge clk);
    s_fill_valid = 1'b0;
    $display("FIGURE drops t0 %p", drop_seen[0]);
    $display("FIGURE drops t1 %p", drop_seen[1]);
    $display("FIGURE runs %0d completed, %0d committed, %0d stale at end, %0d early stale",
             n_complete, n_commit, n_stale_end, n_early_stale);
    $display(
        "FIGURE steps %0d replace (%0d held), %0d place, %0d evict, %0d wait cycles, %0d takes",
        n_replace, n_replace_held, n_place, n_evict, n_evict_wait, n_take);
    if (n_commit == 0) fail("no run committed");
    if (test_name == "rules") begin
      for (int k = 0; k < 8; k++)
      if (drop_seen[0][k] + drop_seen[1][k] == 0) fail($sformatf("drop cause %0d not seen", k));
    end
    if (test_name == "port" && n_take == 0) fail("no forced take");
    if (test_name == "held" && (n_replace_held == 0 || n_evict_wait == 0))
      fail("no held replace or wait");
    if (errors == 0) $display("PASS %s seed %0d", test_name, seed);
    else $display("FAIL %s seed %0d, %0d errors", test_name, seed, errors);
    $finish;
  end

endmodule
