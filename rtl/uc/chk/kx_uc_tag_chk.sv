// ============================================================================
// kx_uc_tag_chk.sv : Line metadata and pseudo-LRU checker
// ============================================================================

`include "kx_uc_params.vh"

module kx_uc_tag_chk #(
    parameter SETS = `KX_UC_SETS
) (
    input logic clk,
    input logic rst_n,

    // Lookup compare
    input logic                                 cmp_valid,
    input logic                                 cmp_enable,
    input logic                                 cmp_thread,
    input logic [             $clog2(SETS)-1:0] cmp_set,
    input logic [`KX_UC_WIN_W-$clog2(SETS)-1:0] cmp_tag,
    input logic [             `KX_UC_OFF_W-1:0] cmp_entry,
    input logic [             `KX_UC_OFF_W-1:0] cmp_exit,
    input logic                                 cmp_hit,
    input logic [             `KX_UC_PARTS-1:0] cmp_need,
    input logic [`KX_UC_PARTS*`KX_UC_WAY_W-1:0] cmp_way,
    input logic [             `KX_UC_END_W-1:0] cmp_end,

    // Install view, frees and commit
    input logic [             $clog2(SETS)-1:0] view_set,
    input logic [              `KX_UC_WAYS-1:0] view_valid,
    input logic [             `KX_UC_LRU_W-1:0] view_lru,
    input logic                                 free_valid,
    input logic [              `KX_UC_WAYS-1:0] free_ways,
    input logic                                 commit_valid,
    input logic [            `KX_UC_PART_W-1:0] commit_lines,
    input logic [`KX_UC_PARTS*`KX_UC_WAY_W-1:0] commit_way,
    input logic                                 commit_thread,
    input logic [`KX_UC_WIN_W-$clog2(SETS)-1:0] commit_tag,
    input logic [             `KX_UC_OFF_W-1:0] commit_entry,
    input logic [             `KX_UC_END_W-1:0] commit_end,
    input logic [`KX_UC_PARTS*`KX_UC_OFF_W-1:0] commit_first,

    // Kills
    input logic                               kill_inv_valid,
    input logic [          `KX_UC_LINE_W-1:0] kill_inv_line,
    input logic [         `KX_UC_THREADS-1:0] kill_thread,
    input logic                               kill_part,
    input logic [$clog2(2*`KX_UC_WAYS+1)-1:0] inv_lines,

    // Entry state
    input logic [                            SETS*`KX_UC_WAYS-1:0] valid_reg,
    input logic [                            SETS*`KX_UC_WAYS-1:0] thread_reg,
    input logic [SETS*`KX_UC_WAYS*(`KX_UC_WIN_W-$clog2(SETS))-1:0] tag_reg,
    input logic [               SETS*`KX_UC_WAYS*`KX_UC_OFF_W-1:0] entry_reg,
    input logic [              SETS*`KX_UC_WAYS*`KX_UC_PART_W-1:0] part_reg,
    input logic [                            SETS*`KX_UC_WAYS-1:0] last_reg,
    input logic [               SETS*`KX_UC_WAYS*`KX_UC_OFF_W-1:0] first_reg,
    input logic [               SETS*`KX_UC_WAYS*`KX_UC_END_W-1:0] end_reg,
    input logic [                           SETS*`KX_UC_LRU_W-1:0] lru_reg
);

  localparam SET_W = $clog2(SETS);
  localparam TAG_W = `KX_UC_WIN_W - SET_W;
  localparam WAYS = `KX_UC_WAYS;
  localparam WAY_W = `KX_UC_WAY_W;
  localparam PARTS = `KX_UC_PARTS;
  localparam PART_W = `KX_UC_PART_W;
  localparam OFF_W = `KX_UC_OFF_W;
  localparam END_W = `KX_UC_END_W;
  localparam LRU_W = `KX_UC_LRU_W;
  localparam ENTRIES = SETS * WAYS;

  // --------------------------------------------------------------------------
  // Entry fields
  // --------------------------------------------------------------------------
  function automatic logic [TAG_W-1:0] tag_of(int index);
    return tag_reg[index*TAG_W+:TAG_W];
  endfunction

  function automatic logic [OFF_W-1:0] entry_of(int index);
    return entry_reg[index*OFF_W+:OFF_W];
  endfunction

  function automatic logic [PART_W-1:0] part_of(int index);
    return part_reg[index*PART_W+:PART_W];
  endfunction

  function automatic logic [OFF_W-1:0] first_of(int index);
    return first_reg[index*OFF_W+:OFF_W];
  endfunction

  function automatic logic [END_W-1:0] end_of(int index);
    return end_reg[index*END_W+:END_W];
  endfunction

  function automatic logic same_key(int a, int b);
    return (thread_reg[a] == thread_reg[b]) && (tag_of(a) == tag_of(b)) &&
        (entry_of(a) == entry_of(b));
  endfunction

  // Reference run touch: a node with lines of the run in its range points
  // to the half of the range with fewer of them, the lower half on a tie
  function automatic logic [LRU_W-1:0] touch_ref(logic [LRU_W-1:0] tree, logic [WAYS-1:0] ways);
    int low[LRU_W] = '{0, 0, 4, 0, 2, 4, 6};
    int size[LRU_W] = '{8, 4, 4, 2, 2, 2, 2};
    logic [LRU_W-1:0] result = tree;
    for (int node = 0; node < LRU_W; node++) begin
      int lower = 0;
      int upper = 0;
      for (int way = low[node]; way < low[node] + size[node]; way++) begin
        if (ways[way]) begin
          if (way < low[node] + size[node] / 2) lower++;
          else upper++;
        end
      end
      if (lower + upper > 0) result[node] = (lower > upper);
    end
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Run structure per set
  // --------------------------------------------------------------------------
  for (genvar set_index = 0; set_index < SETS; set_index++) begin : g_set
    logic duplicate;
    logic part_range;
    logic head_missing;
    logic next_missing;
    logic last_extra;
    logic last_count;
    logic half_split;
    logic outside;

    always_comb begin
      duplicate    = 1'b0;
      part_range   = 1'b0;
      head_missing = 1'b0;
      next_missing = 1'b0;
      last_extra   = 1'b0;
      last_count   = 1'b0;
      half_split   = 1'b0;
      outside      = 1'b0;
      for (int a = 0; a < WAYS; a++) begin
        automatic int   index_a = set_index * WAYS + a;
        automatic logic has_prev = 1'b0;
        automatic logic has_next = 1'b0;
        automatic int   lasts = last_reg[index_a] ? 1 : 0;
        if (valid_reg[index_a]) begin
          if (part_of(index_a) > 2'd2) part_range = 1'b1;
          if (thread_reg[index_a] ? (a < 4) : (a >= 4)) outside = 1'b1;
          for (int b = 0; b < WAYS; b++) begin
            automatic int index_b = set_index * WAYS + b;
            if ((b != a) && valid_reg[index_b] && same_key(index_a, index_b)) begin
              if (part_of(index_b) == part_of(index_a)) duplicate = 1'b1;
              if ({1'b0, part_of(index_b)} + 3'd1 == {1'b0, part_of(index_a)}) has_prev = 1'b1;
              if ({1'b0, part_of(index_b)} == {1'b0, part_of(index_a)} + 3'd1) has_next = 1'b1;
              if ((a / 4) != (b / 4)) half_split = 1'b1;
              if (last_reg[index_b]) lasts++;
            end
          end
          if ((part_of(index_a) != 2'd0) && !has_prev) head_missing = 1'b1;
          if (!last_reg[index_a] && !has_next) next_missing = 1'b1;
          if (last_reg[index_a] && has_next) last_extra = 1'b1;
          if ((part_of(index_a) == 2'd0) && (lasts != 1)) last_count = 1'b1;
        end
      end
    end

    a_unique_key :
    assert property (@(posedge clk) disable iff (!rst_n) !duplicate);

    a_part_range :
    assert property (@(posedge clk) disable iff (!rst_n) !part_range);

    a_run_head :
    assert property (@(posedge clk) disable iff (!rst_n) !head_missing);

    a_run_next :
    assert property (@(posedge clk) disable iff (!rst_n) !next_missing);

    a_run_last :
    assert property (@(posedge clk) disable iff (!rst_n) !last_extra && !last_count);

    a_run_half :
    assert property (@(posedge clk) disable iff (!rst_n) !half_split);

    // The commit of the kill cycle is stale, because the kill advances both
    // epochs, so no exception is made for it
    a_part_kill :
    assert property (@(posedge clk) disable iff (!rst_n) kill_part |=> !outside);

    c_outside_line :
    cover property (@(posedge clk) disable iff (!rst_n) outside && kill_part);
  end

  // --------------------------------------------------------------------------
  // Reference compare
  // --------------------------------------------------------------------------
  logic [PARTS-1:0] ref_need;
  logic [PARTS-1:0] ref_found;
  logic [PARTS-1:0] ref_last;
  int               ref_way     [PARTS];
  logic [END_W-1:0] ref_end;
  logic             ref_key_any;

  always_comb begin
    ref_found   = '0;
    ref_last    = '0;
    ref_key_any = 1'b0;
    for (int part = 0; part < PARTS; part++) ref_way[part] = 0;
    for (int way = 0; way < WAYS; way++) begin
      automatic int index = int'(cmp_set) * WAYS + way;
      if (valid_reg[index] && (thread_reg[index] == cmp_thread) && (tag_of(
              index
          ) == cmp_tag) && (entry_of(
              index
          ) == cmp_entry) && (part_of(
              index
          ) < 2'd3)) begin
        ref_found[part_of(index)] = 1'b1;
        ref_last[part_of(index)]  = last_reg[index];
        ref_way[part_of(index)]   = index;
        if (part_of(index) == 2'd0) ref_key_any = 1'b1;
      end
    end

    ref_need = '0;
    ref_need[0] = cmp_valid && cmp_enable && (cmp_exit >= cmp_entry) && ref_found[0];
    for (int part = 1; part < PARTS; part++) begin
      ref_need[part] = ref_need[part-1] && !ref_last[part-1] && ref_found[part] &&
          (first_of(ref_way[part]) <= cmp_exit);
    end

    ref_end = '0;
    for (int part = 0; part < PARTS; part++) begin
      if (ref_need[part]) begin
        if (ref_last[part] || (part == PARTS - 1)) ref_end = end_of(ref_way[part]);
        else ref_end = {1'b0, first_of(ref_way[part+1])};
      end
    end
  end

  a_cmp_hit :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_hit == ref_need[0]);

  a_cmp_need :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_need == ref_need);

  a_cmp_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!cmp_need[0] || (int'(cmp_way[0+:WAY_W]) == ref_way[0] % WAYS)) &&
      (!cmp_need[1] || (int'(cmp_way[WAY_W+:WAY_W]) == ref_way[1] % WAYS)) &&
      (!cmp_need[2] || (int'(cmp_way[2*WAY_W+:WAY_W]) == ref_way[2] % WAYS)));

  a_cmp_end :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_hit |-> (cmp_end == ref_end));

  a_cmp_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !cmp_valid |-> !cmp_hit);

  c_hit_one :
  cover property (@(posedge clk) disable iff (!rst_n) cmp_hit && (cmp_need == 3'b001) && ref_last[0]);

  c_hit_two :
  cover property (@(posedge clk) disable iff (!rst_n) cmp_hit && (cmp_need == 3'b011));

  c_hit_three :
  cover property (@(posedge clk) disable iff (!rst_n) cmp_hit && (cmp_need == 3'b111));

  c_hit_trimmed :
  cover property (@(posedge clk) disable iff (!rst_n)
      cmp_hit && (((cmp_need == 3'b001) && !ref_last[0]) || ((cmp_need == 3'b011) && !ref_last[1])));

  c_exit_below_entry :
  cover property (@(posedge clk) disable iff (!rst_n)
      cmp_valid && cmp_enable && ref_key_any && (cmp_exit < cmp_entry));

  c_disabled_match :
  cover property (@(posedge clk) disable iff (!rst_n) cmp_valid && !cmp_enable && ref_key_any);

  // --------------------------------------------------------------------------
  // Reference next state
  // --------------------------------------------------------------------------
  logic [   ENTRIES-1:0] ref_valid_next;
  logic [   ENTRIES-1:0] ref_commit;
  logic [   ENTRIES-1:0] ref_killed;
  logic [           4:0] ref_inv_lines;
  logic [SETS*LRU_W-1:0] ref_lru_next;

  always_comb begin
    ref_inv_lines = '0;
    for (int index = 0; index < ENTRIES; index++) begin
      automatic int set = index / WAYS;
      automatic int way = index % WAYS;
      automatic logic [`KX_UC_WIN_W-1:0] window = {kill_inv_line, 1'b0};
      automatic
      logic
      in_line = (set / 2 == int'(window[SET_W-1:0]) / 2) && (tag_of(
          index
      ) == window[`KX_UC_WIN_W-1:SET_W]);
      automatic logic committed = 1'b0;
      for (int part = 0; part < PARTS; part++) begin
        if ((part < commit_lines) && (int'(commit_way[part*WAY_W+:WAY_W]) == way)) begin
          committed = 1'b1;
        end
      end
      ref_commit[index] = commit_valid && (int'(view_set) == set) && committed;
      ref_killed[index] = kill_thread[thread_reg[index]] ||
          (kill_part && (thread_reg[index] ? (way < 4) : (way >= 4))) ||
          (kill_inv_valid && in_line) ||
          (free_valid && (int'(view_set) == set) && free_ways[way]);
      ref_valid_next[index] = (valid_reg[index] && !ref_killed[index]) || ref_commit[index];
      if (kill_inv_valid && in_line && valid_reg[index]) ref_inv_lines++;
    end

    for (int set = 0; set < SETS; set++) begin
      automatic logic [LRU_W-1:0] tree = lru_reg[set*LRU_W+:LRU_W];
      automatic logic [ WAYS-1:0] hit_lines = '0;
      automatic logic [ WAYS-1:0] commit_lines_mask = '0;
      for (int way = 0; way < WAYS; way++) begin
        automatic int index = set * WAYS + way;
        hit_lines[way] = valid_reg[index] && (thread_reg[index] == cmp_thread) &&
            (tag_of(index) == cmp_tag) && (entry_of(index) == cmp_entry) &&
            (int'(part_of(index)) < PARTS);
      end
      for (int part = 0; part < PARTS; part++) begin
        if (part < commit_lines) commit_lines_mask[int'(commit_way[part*WAY_W+:WAY_W])] = 1'b1;
      end
      if (cmp_hit && (int'(cmp_set) == set)) tree = touch_ref(tree, hit_lines);
      if (commit_valid && (int'(view_set) == set)) tree = touch_ref(tree, commit_lines_mask);
      ref_lru_next[set*LRU_W+:LRU_W] = tree;
    end
  end

  a_inv_lines :
  assert property (@(posedge clk) disable iff (!rst_n) inv_lines == ref_inv_lines);

  // Registered copies rather than $past, and the first cycle after reset
  // has no reference
  logic                  live;
  logic [   ENTRIES-1:0] past_ref_valid;
  logic [SETS*LRU_W-1:0] past_ref_lru;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= 1'b0;
    end else begin
      live <= 1'b1;
    end
    past_ref_valid <= ref_valid_next;
    past_ref_lru   <= ref_lru_next;
  end

  a_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      !live |-> (valid_reg == '0) && (lru_reg == '0));

  a_valid_next :
  assert property (@(posedge clk) disable iff (!rst_n) live |-> (valid_reg == past_ref_valid));

  a_lru_next :
  assert property (@(posedge clk) disable iff (!rst_n) live |-> (lru_reg == past_ref_lru));

  a_view :
  assert property (@(posedge clk) disable iff (!rst_n)
      (view_valid == valid_reg[int'(view_set)*WAYS+:WAYS]) &&
      (view_lru == lru_reg[int'(view_set)*LRU_W+:LRU_W]));

  // --------------------------------------------------------------------------
  // Commit fields and held fields
  // --------------------------------------------------------------------------
  logic [       ENTRIES-1:0] commit_seen;
  logic                      commit_field_error;
  logic                      hold_error;

  logic                      past_commit_thread;
  logic [         TAG_W-1:0] past_commit_tag;
  logic [         OFF_W-1:0] past_commit_entry;
  logic [         END_W-1:0] past_commit_end;
  logic [        PART_W-1:0] past_commit_lines;
  logic [   PARTS*WAY_W-1:0] past_commit_way;
  logic [   PARTS*OFF_W-1:0] past_commit_first;
  logic [         SET_W-1:0] past_view_set;
  logic [       ENTRIES-1:0] past_thread;
  logic [ ENTRIES*TAG_W-1:0] past_tag;
  logic [ ENTRIES*OFF_W-1:0] past_entry;
  logic [ENTRIES*PART_W-1:0] past_part;
  logic [       ENTRIES-1:0] past_last;
  logic [ ENTRIES*OFF_W-1:0] past_first;
  logic [ ENTRIES*END_W-1:0] past_end;
  logic [       ENTRIES-1:0] past_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_seen <= '0;
    end else begin
      commit_seen <= ref_commit;
    end
    past_commit_thread <= commit_thread;
    past_commit_tag    <= commit_tag;
    past_commit_entry  <= commit_entry;
    past_commit_end    <= commit_end;
    past_commit_lines  <= commit_lines;
    past_commit_way    <= commit_way;
    past_commit_first  <= commit_first;
    past_view_set      <= view_set;
    past_valid         <= valid_reg;
    past_thread        <= thread_reg;
    past_tag           <= tag_reg;
    past_entry         <= entry_reg;
    past_part          <= part_reg;
    past_last          <= last_reg;
    past_first         <= first_reg;
    past_end           <= end_reg;
  end

  always_comb begin
    commit_field_error = 1'b0;
    hold_error         = 1'b0;
    for (int part = 0; part < PARTS; part++) begin
      automatic int index = int'(past_view_set) * WAYS + int'(past_commit_way[part*WAY_W+:WAY_W]);
      if ((part < past_commit_lines) && commit_seen[index]) begin
        if ((thread_reg[index] != past_commit_thread) || (tag_of(
                index
            ) != past_commit_tag) || (entry_of(
                index
            ) != past_commit_entry) || (int'(part_of(
                index
            )) != part) || (last_reg[index] != (part == int'(past_commit_lines) - 1)) || (first_of(
                index
            ) != past_commit_first[part*OFF_W+:OFF_W]) || (end_of(
                index
            ) != past_commit_end)) begin
          commit_field_error = 1'b1;
        end
      end
    end
    for (int index = 0; index < ENTRIES; index++) begin
      if (past_valid[index] && !commit_seen[index]) begin
        if ((thread_reg[index] != past_thread[index]) ||
            (tag_reg[index*TAG_W+:TAG_W] != past_tag[index*TAG_W+:TAG_W]) ||
            (entry_reg[index*OFF_W+:OFF_W] != past_entry[index*OFF_W+:OFF_W]) ||
            (part_reg[index*PART_W+:PART_W] != past_part[index*PART_W+:PART_W]) ||
            (last_reg[index] != past_last[index]) ||
            (first_reg[index*OFF_W+:OFF_W] != past_first[index*OFF_W+:OFF_W]) ||
            (end_reg[index*END_W+:END_W] != past_end[index*END_W+:END_W])) begin
          hold_error = 1'b1;
        end
      end
    end
  end

  a_commit_fields :
  assert property (@(posedge clk) disable iff (!rst_n) !commit_field_error);

  a_fields_hold :
  assert property (@(posedge clk) disable iff (!rst_n) live |-> !hold_error);

  // --------------------------------------------------------------------------
  // Install inputs
  // --------------------------------------------------------------------------
  logic [WAYS-1:0] commit_mask;
  logic            commit_repeat;
  logic            commit_split;

  always_comb begin
    commit_mask   = '0;
    commit_repeat = 1'b0;
    commit_split  = 1'b0;
    for (int part = 0; part < PARTS; part++) begin
      automatic logic [WAY_W-1:0] target = commit_way[part*WAY_W+:WAY_W];
      if (part < commit_lines) begin
        if (commit_mask[target]) commit_repeat = 1'b1;
        if (target[2] != commit_way[2]) commit_split = 1'b1;
        commit_mask[target] = 1'b1;
      end
    end
  end

  a_commit_lines :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> (commit_lines != 2'd0));

  a_commit_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> !commit_repeat);

  a_commit_half :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> !commit_split);

  a_commit_invalid :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid |-> ((commit_mask & valid_reg[int'(view_set)*WAYS+:WAYS]) == '0));

  // --------------------------------------------------------------------------
  // Kill and tree covers
  // --------------------------------------------------------------------------
  logic [ENTRIES-1:0] inv_killed;

  always_comb begin
    inv_killed = '0;
    for (int index = 0; index < ENTRIES; index++) begin
      automatic logic [`KX_UC_WIN_W-1:0] window = {kill_inv_line, 1'b0};
      inv_killed[index] = kill_inv_valid && valid_reg[index] &&
          (index / WAYS / 2 == int'(window[SET_W-1:0]) / 2) &&
          (tag_of(index) == window[`KX_UC_WIN_W-1:SET_W]);
    end
  end

  function automatic logic both_windows(logic [ENTRIES-1:0] killed);
    logic lower = 1'b0;
    logic upper = 1'b0;
    for (int index = 0; index < ENTRIES; index++) begin
      if (killed[index] && ((index / WAYS) % 2 == 0)) lower = 1'b1;
      if (killed[index] && ((index / WAYS) % 2 == 1)) upper = 1'b1;
    end
    return lower && upper;
  endfunction

  c_inv_both_windows :
  cover property (@(posedge clk) disable iff (!rst_n) both_windows(inv_killed));

  c_inv_many :
  cover property (@(posedge clk) disable iff (!rst_n) inv_lines >= 5'd4);

  c_inv_miss :
  cover property (@(posedge clk) disable iff (!rst_n) kill_inv_valid && (inv_lines == 5'd0));

  c_flush_both :
  cover property (@(posedge clk) disable iff (!rst_n)
      (kill_thread == 2'b11) && ((valid_reg & thread_reg) != '0) && ((valid_reg & ~thread_reg) != '0));

  c_flush_one :
  cover property (@(posedge clk) disable iff (!rst_n)
      (kill_thread == 2'b01) && ((valid_reg & thread_reg) != '0));

  c_hit_commit_same_set :
  cover property (@(posedge clk) disable iff (!rst_n) cmp_hit && commit_valid && (cmp_set == view_set));

  c_commit_three :
  cover property (@(posedge clk) disable iff (!rst_n) commit_valid && (commit_lines == 2'd3));

  c_free_and_kill :
  cover property (@(posedge clk) disable iff (!rst_n)
      free_valid && ((kill_thread != '0) || kill_inv_valid || kill_part));

  c_kill_and_commit :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_valid && ((kill_thread != '0) || kill_inv_valid));

endmodule

bind kx_uc_tag kx_uc_tag_chk #(
    .SETS(SETS)
) u_kx_uc_tag_chk (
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
    .kill_inv_valid(kill_inv_valid),
    .kill_inv_line (kill_inv_line),
    .kill_thread   (kill_thread),
    .kill_part     (kill_part),
    .inv_lines     (inv_lines),
    .valid_reg     (valid_reg),
    .thread_reg    (thread_reg),
    .tag_reg       (tag_reg),
    .entry_reg     (entry_reg),
    .part_reg      (part_reg),
    .last_reg      (last_reg),
    .first_reg     (first_reg),
    .end_reg       (end_reg),
    .lru_reg       (lru_reg)
);
