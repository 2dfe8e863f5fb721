// ============================================================================
// kx_uc_tag.v : Line metadata, lookup compare, kills and pseudo-LRU
// ============================================================================

`include "kx_uc_params.vh"

module kx_uc_tag #(
    parameter SETS = `KX_UC_SETS
) (
    input wire clk,
    input wire rst_n,

    // Lookup compare (L1)
    input  wire                                 cmp_valid,
    input  wire                                 cmp_enable,
    input  wire                                 cmp_thread,
    input  wire [             $clog2(SETS)-1:0] cmp_set,
    input  wire [`KX_UC_WIN_W-$clog2(SETS)-1:0] cmp_tag,
    input  wire [             `KX_UC_OFF_W-1:0] cmp_entry,
    input  wire [             `KX_UC_OFF_W-1:0] cmp_exit,
    output wire                                 cmp_hit,
    output wire [             `KX_UC_PARTS-1:0] cmp_need,
    output wire [`KX_UC_PARTS*`KX_UC_WAY_W-1:0] cmp_way,
    output wire [             `KX_UC_END_W-1:0] cmp_end,

    // Install view of one set
    input  wire [                           $clog2(SETS)-1:0] view_set,
    output wire [                            `KX_UC_WAYS-1:0] view_valid,
    output wire [                            `KX_UC_WAYS-1:0] view_thread,
    output wire [`KX_UC_WAYS*(`KX_UC_WIN_W-$clog2(SETS))-1:0] view_tag,
    output wire [               `KX_UC_WAYS*`KX_UC_OFF_W-1:0] view_entry,
    output wire [                           `KX_UC_LRU_W-1:0] view_lru,

    // Install frees and commit
    input wire                                 free_valid,
    input wire [              `KX_UC_WAYS-1:0] free_ways,
    input wire                                 commit_valid,
    input wire [            `KX_UC_PART_W-1:0] commit_lines,
    input wire [`KX_UC_PARTS*`KX_UC_WAY_W-1:0] commit_way,
    input wire                                 commit_thread,
    input wire [`KX_UC_WIN_W-$clog2(SETS)-1:0] commit_tag,
    input wire [             `KX_UC_OFF_W-1:0] commit_entry,
    input wire [             `KX_UC_END_W-1:0] commit_end,
    input wire [`KX_UC_PARTS*`KX_UC_OFF_W-1:0] commit_first,
    // Last offsets are not kept, because the lookup trims from the RAM word
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`KX_UC_PARTS*`KX_UC_OFF_W-1:0] commit_final,
    /* verilator lint_on UNUSEDSIGNAL */

    // Kills
    input  wire                               kill_inv_valid,
    input  wire [          `KX_UC_LINE_W-1:0] kill_inv_line,
    input  wire [         `KX_UC_THREADS-1:0] kill_thread,
    input  wire                               kill_part,
    output wire [$clog2(2*`KX_UC_WAYS+1)-1:0] inv_lines
);

  localparam SET_W = $clog2(SETS);
  localparam TAG_W = `KX_UC_WIN_W - SET_W;
  localparam WAYS = `KX_UC_WAYS;
  localparam WAY_W = `KX_UC_WAY_W;
  localparam HALF_WAYS = `KX_UC_HALF_WAYS;
  localparam PARTS = `KX_UC_PARTS;
  localparam PART_W = `KX_UC_PART_W;
  localparam OFF_W = `KX_UC_OFF_W;
  localparam END_W = `KX_UC_END_W;
  localparam LRU_W = `KX_UC_LRU_W;
  localparam ENTRIES = SETS * WAYS;
  localparam PAIRS = SETS / 2;
  localparam PAIR_W = (SET_W > 1) ? SET_W - 1 : 1;
  localparam PAIR_WAYS = 2 * WAYS;
  localparam COUNT_W = $clog2(PAIR_WAYS + 1);

  // Tree nodes: root, the two half nodes, then the four leaf nodes
  localparam LRU_ROOT = 0;
  localparam LRU_LOW = 1;
  localparam LRU_HIGH = 2;
  localparam LRU_LEAF = 3;

  // --------------------------------------------------------------------------
  // Run touch
  // --------------------------------------------------------------------------
  // Every node with a line of the run below it points to its side with fewer
  // of the run's lines, the lower side on a tie. Other nodes keep their value.
  function [LRU_W-1:0] lru_touch;
    input [LRU_W-1:0] tree;
    input [WAYS-1:0] ways;
    reg [2:0] low_count;
    reg [2:0] high_count;
    reg [1:0] side_0;
    reg [1:0] side_1;
    reg [1:0] side_2;
    reg [1:0] side_3;
    integer leaf;
    begin
      lru_touch  = tree;
      low_count  = {2'b00, ways[0]} + {2'b00, ways[1]} + {2'b00, ways[2]} + {2'b00, ways[3]};
      high_count = {2'b00, ways[4]} + {2'b00, ways[5]} + {2'b00, ways[6]} + {2'b00, ways[7]};
      side_0     = {1'b0, ways[0]} + {1'b0, ways[1]};
      side_1     = {1'b0, ways[2]} + {1'b0, ways[3]};
      side_2     = {1'b0, ways[4]} + {1'b0, ways[5]};
      side_3     = {1'b0, ways[6]} + {1'b0, ways[7]};

      if (|ways) begin
        lru_touch[LRU_ROOT] = (low_count > high_count);
      end

      if (|ways[3:0]) begin
        lru_touch[LRU_LOW] = (side_0 > side_1);
      end

      if (|ways[7:4]) begin
        lru_touch[LRU_HIGH] = (side_2 > side_3);
      end

      for (leaf = 0; leaf < WAYS / 2; leaf = leaf + 1) begin
        if (ways[2*leaf] || ways[2*leaf+1]) begin
          lru_touch[LRU_LEAF+leaf] = ways[2*leaf] && !ways[2*leaf+1];
        end
      end
    end
  endfunction

  // Way 0 encodes as zero, so only the upper ways are read
  function [WAY_W-1:0] way_encode;
    input [WAYS-1:1] ways;
    begin
      way_encode[0] = ways[1] | ways[3] | ways[5] | ways[7];
      way_encode[1] = ways[2] | ways[3] | ways[6] | ways[7];
      way_encode[2] = ways[4] | ways[5] | ways[6] | ways[7];
    end
  endfunction

  // --------------------------------------------------------------------------
  // Entry storage
  // --------------------------------------------------------------------------
  // Only the valid bits and the trees are reset. The other fields are
  // written by a commit together with valid and read only under it.
  reg  [        ENTRIES-1:0] valid_reg;
  reg  [        ENTRIES-1:0] thread_reg;
  reg  [  ENTRIES*TAG_W-1:0] tag_reg;
  reg  [  ENTRIES*OFF_W-1:0] entry_reg;
  reg  [ ENTRIES*PART_W-1:0] part_reg;
  reg  [        ENTRIES-1:0] last_reg;
  reg  [  ENTRIES*OFF_W-1:0] first_reg;
  reg  [  ENTRIES*END_W-1:0] end_reg;
  reg  [     SETS*LRU_W-1:0] lru_reg;

  // --------------------------------------------------------------------------
  // Rows per set
  // --------------------------------------------------------------------------
  wire [           WAYS-1:0] valid_row     [ 0:SETS-1];
  wire [           WAYS-1:0] thread_row    [ 0:SETS-1];
  wire [     WAYS*TAG_W-1:0] tag_row       [ 0:SETS-1];
  wire [     WAYS*OFF_W-1:0] entry_row     [ 0:SETS-1];
  wire [    WAYS*PART_W-1:0] part_row      [ 0:SETS-1];
  wire [           WAYS-1:0] last_row      [ 0:SETS-1];
  wire [     WAYS*OFF_W-1:0] first_row     [ 0:SETS-1];
  wire [     WAYS*END_W-1:0] end_row       [ 0:SETS-1];
  wire [          LRU_W-1:0] lru_row       [ 0:SETS-1];

  // Both sets of a line side by side, lower window first
  wire [      PAIR_WAYS-1:0] pair_valid_row[0:PAIRS-1];
  wire [PAIR_WAYS*TAG_W-1:0] pair_tag_row  [0:PAIRS-1];

  genvar set_index;
  generate
    for (set_index = 0; set_index < SETS; set_index = set_index + 1) begin : g_row
      assign valid_row[set_index]  = valid_reg[set_index*WAYS+:WAYS];
      assign thread_row[set_index] = thread_reg[set_index*WAYS+:WAYS];
      assign tag_row[set_index]    = tag_reg[set_index*WAYS*TAG_W+:WAYS*TAG_W];
      assign entry_row[set_index]  = entry_reg[set_index*WAYS*OFF_W+:WAYS*OFF_W];
      assign part_row[set_index]   = part_reg[set_index*WAYS*PART_W+:WAYS*PART_W];
      assign last_row[set_index]   = last_reg[set_index*WAYS+:WAYS];
      assign first_row[set_index]  = first_reg[set_index*WAYS*OFF_W+:WAYS*OFF_W];
      assign end_row[set_index]    = end_reg[set_index*WAYS*END_W+:WAYS*END_W];
      assign lru_row[set_index]    = lru_reg[set_index*LRU_W+:LRU_W];
    end

    for (set_index = 0; set_index < PAIRS; set_index = set_index + 1) begin : g_pair
      assign pair_valid_row[set_index] = valid_reg[set_index*PAIR_WAYS+:PAIR_WAYS];
      assign pair_tag_row[set_index]   = tag_reg[set_index*PAIR_WAYS*TAG_W+:PAIR_WAYS*TAG_W];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Lookup compare
  // --------------------------------------------------------------------------
  // This is the L1 path. The key compare is shared by the three parts, and
  // every per-way term is formed next to it, so the needed parts and the
  // end offset are a few AND-OR levels behind the tag compare.
  wire [       WAYS-1:0] cmp_row_valid = valid_row[cmp_set];
  wire [       WAYS-1:0] cmp_row_thread = thread_row[cmp_set];
  wire [ WAYS*TAG_W-1:0] cmp_row_tag = tag_row[cmp_set];
  wire [ WAYS*OFF_W-1:0] cmp_row_entry = entry_row[cmp_set];
  wire [WAYS*PART_W-1:0] cmp_row_part = part_row[cmp_set];
  wire [       WAYS-1:0] cmp_row_last = last_row[cmp_set];
  wire [ WAYS*OFF_W-1:0] cmp_row_first = first_row[cmp_set];
  wire [ WAYS*END_W-1:0] cmp_row_end = end_row[cmp_set];

  wire [       WAYS-1:0] key_match;
  wire [ PARTS*WAYS-1:0] part_match;
  wire [       WAYS-1:0] first_inside;

  genvar way;
  genvar part;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_cmp_way
      assign key_match[way] = cmp_row_valid[way] &&
                              (cmp_row_thread[way] == cmp_thread) &&
                              (cmp_row_tag[way*TAG_W+:TAG_W] == cmp_tag) &&
                              (cmp_row_entry[way*OFF_W+:OFF_W] == cmp_entry);
      assign first_inside[way] = (cmp_row_first[way*OFF_W+:OFF_W] <= cmp_exit);

      for (part = 0; part < PARTS; part = part + 1) begin : g_part
        localparam [PART_W-1:0] PART_ID = part;

        assign part_match[part*WAYS+way] = key_match[way] &&
                                           (cmp_row_part[way*PART_W+:PART_W] == PART_ID);
      end
    end
  endgenerate

  wire    [ WAYS-1:0] match_0 = part_match[0+:WAYS];
  wire    [ WAYS-1:0] match_1 = part_match[WAYS+:WAYS];
  wire    [ WAYS-1:0] match_2 = part_match[2*WAYS+:WAYS];

  // Selects are AND-OR over the one-hot matches, so an unmatched part reads
  // zero rather than the unreset fields of an invalid way.
  reg     [OFF_W-1:0] first_1;
  reg     [OFF_W-1:0] first_2;
  reg     [END_W-1:0] end_0;
  reg     [END_W-1:0] end_1;
  reg     [END_W-1:0] end_2;
  integer             sel;

  always @(*) begin
    first_1 = {OFF_W{1'b0}};
    first_2 = {OFF_W{1'b0}};
    end_0   = {END_W{1'b0}};
    end_1   = {END_W{1'b0}};
    end_2   = {END_W{1'b0}};
    for (sel = 0; sel < WAYS; sel = sel + 1) begin
      first_1 = first_1 | ({OFF_W{match_1[sel]}} & cmp_row_first[sel*OFF_W+:OFF_W]);
      first_2 = first_2 | ({OFF_W{match_2[sel]}} & cmp_row_first[sel*OFF_W+:OFF_W]);
      end_0   = end_0 | ({END_W{match_0[sel]}} & cmp_row_end[sel*END_W+:END_W]);
      end_1   = end_1 | ({END_W{match_1[sel]}} & cmp_row_end[sel*END_W+:END_W]);
      end_2   = end_2 | ({END_W{match_2[sel]}} & cmp_row_end[sel*END_W+:END_W]);
    end
  end

  wire last_0 = |(match_0 & cmp_row_last);
  wire last_1 = |(match_1 & cmp_row_last);
  wire inside_1 = |(match_1 & first_inside);
  wire inside_2 = |(match_2 & first_inside);

  wire need_0 = cmp_valid && cmp_enable && (cmp_exit >= cmp_entry) && (|match_0);
  wire need_1 = need_0 && !last_0 && inside_1;
  wire need_2 = need_1 && !last_1 && inside_2;

  wire [WAY_W-1:0] way_0 = way_encode(match_0[WAYS-1:1]);
  wire [WAY_W-1:0] way_1 = way_encode(match_1[WAYS-1:1]);
  wire [WAY_W-1:0] way_2 = way_encode(match_2[WAYS-1:1]);

  // A needed part 2 is the last line of its run
  assign cmp_hit = need_0;
  assign cmp_need = {need_2, need_1, need_0};
  assign cmp_way = {way_2, way_1, way_0};
  assign cmp_end  = need_2 ? end_2 :
                    need_1 ? (last_1 ? end_1 : {1'b0, first_2}) :
                             (last_0 ? end_0 : {1'b0, first_1});

  // --------------------------------------------------------------------------
  // Install view
  // --------------------------------------------------------------------------
  assign view_valid = valid_row[view_set];
  assign view_thread = thread_row[view_set];
  assign view_tag = tag_row[view_set];
  assign view_entry = entry_row[view_set];
  assign view_lru = lru_row[view_set];

  // --------------------------------------------------------------------------
  // Invalidation compare
  // --------------------------------------------------------------------------
  // The two windows of a line differ in set bit 0, so their sets form one
  // pair and the line's upper bits select it.
  wire [PAIR_W-1:0] inv_pair;
  wire [ TAG_W-1:0] inv_tag = kill_inv_line[`KX_UC_LINE_W-1:SET_W-1];

  generate
    if (SET_W > 1) begin : g_inv_pair
      assign inv_pair = kill_inv_line[SET_W-2:0];
    end else begin : g_inv_single
      assign inv_pair = 1'b0;
    end
  endgenerate

  wire [      PAIR_WAYS-1:0] inv_row_valid = pair_valid_row[inv_pair];
  wire [PAIR_WAYS*TAG_W-1:0] inv_row_tag = pair_tag_row[inv_pair];
  wire [      PAIR_WAYS-1:0] inv_match;

  genvar pair_way;
  generate
    for (pair_way = 0; pair_way < PAIR_WAYS; pair_way = pair_way + 1) begin : g_inv_way
      assign inv_match[pair_way] = kill_inv_valid && inv_row_valid[pair_way] &&
                                   (inv_row_tag[pair_way*TAG_W+:TAG_W] == inv_tag);
    end
  endgenerate

  reg     [COUNT_W-1:0] inv_count;
  integer               bit_index;

  always @(*) begin
    inv_count = {COUNT_W{1'b0}};
    for (bit_index = 0; bit_index < PAIR_WAYS; bit_index = bit_index + 1) begin
      inv_count = inv_count + {{(COUNT_W - 1) {1'b0}}, inv_match[bit_index]};
    end
  end

  assign inv_lines = inv_count;

  // --------------------------------------------------------------------------
  // Commit decode
  // --------------------------------------------------------------------------
  // The lookup trims a line from the offsets in its RAM word, so the offset
  // of a line's last micro-op is not kept.
  wire [PARTS-1:0] commit_part_valid = {
    commit_lines > 2'd2, commit_lines > 2'd1, commit_lines > 2'd0
  };
  wire [PART_W-1:0] commit_last_part = commit_lines - 2'd1;

  wire [WAYS-1:0] commit_part_ways[0:PARTS-1];
  wire [WAYS-1:0] commit_ways;
  wire [WAYS*PART_W-1:0] commit_way_part;
  wire [WAYS-1:0] commit_way_last;
  wire [WAYS*OFF_W-1:0] commit_way_first;

  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_commit_part
      wire [WAY_W-1:0] target = commit_way[part*WAY_W+:WAY_W];

      for (way = 0; way < WAYS; way = way + 1) begin : g_way
        localparam [WAY_W-1:0] WAY_ID = way;

        assign commit_part_ways[part][way] = commit_part_valid[part] && (target == WAY_ID);
      end
    end

    for (way = 0; way < WAYS; way = way + 1) begin : g_commit_way
      wire [PART_W-1:0] line_part = commit_part_ways[0][way] ? 2'd0 :
                                    commit_part_ways[1][way] ? 2'd1 : 2'd2;

      assign commit_way_part[way*PART_W+:PART_W] = line_part;
      assign commit_way_last[way] = (line_part == commit_last_part);
      assign commit_way_first[way*OFF_W+:OFF_W] = commit_first[line_part*OFF_W+:OFF_W];
    end
  endgenerate

  assign commit_ways = commit_part_ways[0] | commit_part_ways[1] | commit_part_ways[2];

  // --------------------------------------------------------------------------
  // Kills, frees and commit per entry
  // --------------------------------------------------------------------------
  wire [ENTRIES-1:0] entry_kill;
  wire [ENTRIES-1:0] entry_commit;

  generate
    for (set_index = 0; set_index < SETS; set_index = set_index + 1) begin : g_set
      localparam [SET_W-1:0] SET_ID = set_index;
      localparam integer PAIR_NUMBER = set_index / 2;
      localparam [PAIR_W-1:0] PAIR_ID = PAIR_NUMBER[PAIR_W-1:0];

      wire at_view = (view_set == SET_ID);
      wire in_pair = (inv_pair == PAIR_ID);

      for (way = 0; way < WAYS; way = way + 1) begin : g_way
        localparam INDEX = set_index * WAYS + way;
        localparam PAIR_INDEX = (set_index % 2) * WAYS + way;

        wire thread = thread_reg[INDEX];
        wire outside = thread ? (way < HALF_WAYS) : (way >= HALF_WAYS);
        wire flushed = kill_thread[thread];
        wire invalidated = in_pair && inv_match[PAIR_INDEX];
        wire freed = free_valid && at_view && free_ways[way];

        assign entry_kill[INDEX]   = flushed || (kill_part && outside) || invalidated || freed;
        assign entry_commit[INDEX] = commit_valid && at_view && commit_ways[way];
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Valid bits
  // --------------------------------------------------------------------------
  // Kills and frees act on the lines of the start of the cycle, and the
  // commit comes after them.
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {ENTRIES{1'b0}};
    end else begin
      valid_reg <= (valid_reg & ~entry_kill) | entry_commit;
    end
  end

  // --------------------------------------------------------------------------
  // Line fields
  // --------------------------------------------------------------------------
  integer write_index;

  always @(posedge clk) begin
    for (write_index = 0; write_index < ENTRIES; write_index = write_index + 1) begin
      if (entry_commit[write_index]) begin
        thread_reg[write_index] <= commit_thread;
        tag_reg[write_index*TAG_W+:TAG_W] <= commit_tag;
        entry_reg[write_index*OFF_W+:OFF_W] <= commit_entry;
        part_reg[write_index*PART_W+:PART_W] <= commit_way_part[(write_index%WAYS)*PART_W+:PART_W];
        last_reg[write_index] <= commit_way_last[write_index%WAYS];
        first_reg[write_index*OFF_W+:OFF_W] <= commit_way_first[(write_index%WAYS)*OFF_W+:OFF_W];
        end_reg[write_index*END_W+:END_W] <= commit_end;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Pseudo-LRU trees
  // --------------------------------------------------------------------------
  // The hit touch of the compare comes first and the commit touch after it,
  // also when both fall on one set.
  wire [WAYS-1:0] hit_ways = match_0 | match_1 | match_2;
  wire [LRU_W-1:0] hit_tree = lru_touch(lru_row[cmp_set], hit_ways);

  wire hit_at_view = need_0 && (cmp_set == view_set);

  wire [LRU_W-1:0] commit_base = hit_at_view ? hit_tree : lru_row[view_set];
  wire [LRU_W-1:0] commit_tree = lru_touch(commit_base, commit_ways);

  generate
    for (set_index = 0; set_index < SETS; set_index = set_index + 1) begin : g_lru
      localparam [SET_W-1:0] SET_ID = set_index;

      wire commit_here = commit_valid && (view_set == SET_ID);
      wire hit_here = need_0 && (cmp_set == SET_ID);

      always @(posedge clk) begin
        if (!rst_n) begin
          lru_reg[set_index*LRU_W+:LRU_W] <= {LRU_W{1'b0}};
        end else if (commit_here) begin
          lru_reg[set_index*LRU_W+:LRU_W] <= commit_tree;
        end else if (hit_here) begin
          lru_reg[set_index*LRU_W+:LRU_W] <= hit_tree;
        end
      end
    end
  endgenerate

endmodule
