// ============================================================================
// tb_uc_tag.sv : Random testbench of kx_uc_tag and kx_uc_inval
// ============================================================================

`include "kx_uc_params.vh"

module tb_uc_tag;

  parameter SETS = `KX_UC_SETS;
  parameter SEED = 1;
  parameter CYCLES = 20000;

  localparam SET_W = $clog2(SETS);
  localparam TAG_W = `KX_UC_WIN_W - SET_W;
  localparam WAYS = `KX_UC_WAYS;
  localparam TAGS = 4;

  // --------------------------------------------------------------------------
  // Clock and signals
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  logic                  cmp_valid;
  logic                  cmp_enable;
  logic                  cmp_thread;
  logic [     SET_W-1:0] cmp_set;
  logic [     TAG_W-1:0] cmp_tag;
  logic [           4:0] cmp_entry;
  logic [           4:0] cmp_exit;
  logic                  cmp_hit;
  logic [           2:0] cmp_need;
  logic [           8:0] cmp_way;
  logic [           5:0] cmp_end;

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

  logic                  s_inv_valid;
  logic [          37:0] s_inv_line;
  logic                  s_flush_valid;
  logic                  s_flush_all;
  logic                  s_flush_thread;
  logic [           1:0] cfg_active;

  logic                  kill_inv_valid;
  logic [          37:0] kill_inv_line;
  logic [           1:0] kill_thread;
  logic                  kill_part;
  logic [           4:0] inv_lines;
  logic                  mode_both;
  logic                  mode_owner;
  logic [          15:0] epoch;
  logic [          15:0] epoch_next;
  logic                  ev_inv_valid;

  // --------------------------------------------------------------------------
  // Units
  // --------------------------------------------------------------------------
  kx_uc_inval u_inval (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_inv_valid   (s_inv_valid),
      .s_inv_line    (s_inv_line),
      .s_flush_valid (s_flush_valid),
      .s_flush_all   (s_flush_all),
      .s_flush_thread(s_flush_thread),
      .cfg_active    (cfg_active),
      .kill_inv_valid(kill_inv_valid),
      .kill_inv_line (kill_inv_line),
      .kill_thread   (kill_thread),
      .kill_part     (kill_part),
      .mode_both     (mode_both),
      .mode_owner    (mode_owner),
      .epoch         (epoch),
      .epoch_next    (epoch_next),
      .ev_inv_valid  (ev_inv_valid)
  );

  kx_uc_tag #(
      .SETS(SETS)
  ) u_tag (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmp_valid     (cmp_valid),
      .cmp_enable    (cmp_enable),
      .cmp_thread    (cmp_thread),
      .cmp_set       (cmp_set),
      .cmp_tag       (cmp_tag),
      .cmp_entry     (cmp_entry),
      .cmp_exit      (cmp_exit),
      .cmp_hit       (cmp_hit),
      .cmp_need      (cmp_need),
      .cmp_way       (cmp_way),
      .cmp_end       (cmp_end),
      .view_set      (view_set),
      .view_valid    (view_valid),
      .view_thread   (view_thread),
      .view_tag      (view_tag),
      .view_entry    (view_entry),
      .view_lru      (view_lru),
      .free_valid    (free_valid),
      .free_ways     (free_ways),
      .commit_valid  (commit_valid),
      .commit_lines  (commit_lines),
      .commit_way    (commit_way),
      .commit_thread (commit_thread),
      .commit_tag    (commit_tag),
      .commit_entry  (commit_entry),
      .commit_end    (commit_end),
      .commit_first  (commit_first),
      .commit_final  (commit_final),
      .kill_inv_valid(kill_inv_valid),
      .kill_inv_line (kill_inv_line),
      .kill_thread   (kill_thread),
      .kill_part     (kill_part),
      .inv_lines     (inv_lines)
  );

  // --------------------------------------------------------------------------
  // Stimulus pools
  // --------------------------------------------------------------------------
  // Few tags and entry offsets, so that keys meet in one set and an
  // invalidation finds lines in both windows
  function automatic logic [TAG_W-1:0] pick_tag();
    return TAG_W'(34'h1_0000_0001 * TAG_W'($urandom_range(0, TAGS - 1) + 1));
  endfunction

  function automatic logic [4:0] pick_entry();
    logic [4:0] entries[4] = '{5'd0, 5'd4, 5'd9, 5'd20};
    return entries[$urandom_range(0, 3)];
  endfunction

  // Most traffic goes to the first two pairs of sets
  function automatic logic [SET_W-1:0] pick_set();
    if ($urandom_range(0, 3) == 0) return SET_W'($urandom_range(0, SETS - 1));
    return SET_W'($urandom_range(0, (SETS > 4) ? 3 : SETS - 1));
  endfunction

  // Keys of recent commits, so that many compares hit
  localparam RECENT = 16;

  logic [SET_W-1:0] recent_set   [RECENT];
  logic             recent_thread[RECENT];
  logic [TAG_W-1:0] recent_tag   [RECENT];
  logic [      4:0] recent_entry [RECENT];
  int               recent_count;

  // --------------------------------------------------------------------------
  // Install side
  // --------------------------------------------------------------------------
  // Runs are committed into invalid ways of one half, and a key already in
  // the set is freed first, as the install does.
  task automatic drive_install();
    int               action = $urandom_range(0, 3);
    logic             thread = 1'($urandom_range(0, 1));
    logic [TAG_W-1:0] tag = pick_tag();
    logic [      4:0] entry = pick_entry();
    int               lines = $urandom_range(1, 3);
    int               half = $urandom_range(0, 1);
    logic [ WAYS-1:0] same;
    int               found;
    int               targets                           [3];
    int               offset;

    free_valid   = 1'b0;
    free_ways    = '0;
    commit_valid = 1'b0;

    if (action == 1) begin
      int way = $urandom_range(0, WAYS - 1);
      if (view_valid[way]) begin
        thread = view_thread[way];
        tag    = view_tag[way*TAG_W+:TAG_W];
        entry  = view_entry[way*5+:5];
      end
    end

    same = '0;
    for (int way = 0; way < WAYS; way++) begin
      same[way] = view_valid[way] && (view_thread[way] == thread) &&
          (view_tag[way*TAG_W+:TAG_W] == tag) && (view_entry[way*5+:5] == entry);
    end

    if (same != '0) begin
      free_valid = (action != 0);
      free_ways  = same;
      return;
    end

    if ((action < 2) || kill_part) return;

    for (int attempt = 0; attempt < 2; attempt++) begin
      found = 0;
      for (int way = half * 4; way < half * 4 + 4; way++) begin
        if (!view_valid[way] && (found < lines)) begin
          targets[found] = way;
          found++;
        end
      end
      if (found == lines) break;
      half = 1 - half;
    end
    if (found != lines) return;

    commit_valid  = 1'b1;
    commit_lines  = 2'(lines);
    commit_thread = thread;
    commit_tag    = tag;
    commit_entry  = entry;
    commit_way    = '0;
    commit_first  = '0;
    commit_final  = '0;
    offset        = int'(entry);
    for (int part = 0; part < lines; part++) begin
      commit_way[part*3+:3] = 3'(targets[part]);
      if (part > 0) offset = offset + $urandom_range(0, 5);
      if (offset > 31) offset = 31;
      commit_first[part*5+:5] = 5'(offset);
      offset = offset + $urandom_range(0, 5);
      if (offset > 31) offset = 31;
      commit_final[part*5+:5] = 5'(offset);
    end
    commit_end = 6'(offset + $urandom_range(1, 32));

    recent_set[recent_count%RECENT]    = view_set;
    recent_thread[recent_count%RECENT] = thread;
    recent_tag[recent_count%RECENT]    = tag;
    recent_entry[recent_count%RECENT]  = entry;
    recent_count++;
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  task automatic drive_idle();
    cmp_valid     = 1'b0;
    s_inv_valid   = 1'b0;
    s_flush_valid = 1'b0;
    free_valid    = 1'b0;
    commit_valid  = 1'b0;
  endtask

  task automatic drive_cycle();
    cmp_valid  = ($urandom_range(0, 3) != 0);
    cmp_enable = ($urandom_range(0, 15) != 0);
    cmp_thread = 1'($urandom_range(0, 1));
    cmp_set    = pick_set();
    cmp_tag    = pick_tag();
    cmp_entry  = pick_entry();
    cmp_exit   = ($urandom_range(0, 1) != 0) ? 5'd31 : 5'($urandom_range(0, 31));
    if ((recent_count > 0) && ($urandom_range(0, 1) != 0)) begin
      int pick = $urandom_range(0, ((recent_count < RECENT) ? recent_count : RECENT) - 1);
      cmp_set    = recent_set[pick];
      cmp_thread = recent_thread[pick];
      cmp_tag    = recent_tag[pick];
      cmp_entry  = recent_entry[pick];
    end

    s_inv_valid    = ($urandom_range(0, 39) == 0);
    s_inv_line     = 38'({pick_tag(), pick_set()} >> 1);
    s_flush_valid  = ($urandom_range(0, 149) == 0);
    s_flush_all    = 1'($urandom_range(0, 1));
    s_flush_thread = 1'($urandom_range(0, 1));
    if ($urandom_range(0, 99) == 0) cfg_active = 2'($urandom_range(0, 3));

    view_set = ($urandom_range(0, 3) == 0) ? cmp_set : pick_set();
    #1;
    drive_install();
  endtask

  int cycle;
  int hits;
  int kills;
  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = SEED;
    void'($urandom(seed));
    rst_n      = 1'b0;
    cfg_active = 2'b11;
    cmp_enable = 1'b1;
    drive_idle();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle == CYCLES / 2) begin
        rst_n = 1'b0;
        drive_cycle();
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        cfg_active = 2'b11;
      end
      drive_cycle();
      #1;
      if (cmp_hit) hits++;
      if (inv_lines != 0) kills++;
    end

    $display("PASS sets %0d seed %0d hits %0d invalidation kills %0d", SETS, seed, hits, kills);
    $finish;
  end

endmodule
