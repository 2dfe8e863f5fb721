// ============================================================================
// kx_uc_install_victim.v : Replace, place and evict choice of a set
// ============================================================================

`include "kx_uc_params.vh"

module kx_uc_install_victim #(
    parameter SETS = `KX_UC_SETS
) (
    // Set view, start of the cycle
    input wire [                            `KX_UC_WAYS-1:0] view_valid,
    input wire [                            `KX_UC_WAYS-1:0] view_thread,
    input wire [`KX_UC_WAYS*(`KX_UC_WIN_W-$clog2(SETS))-1:0] view_tag,
    input wire [               `KX_UC_WAYS*`KX_UC_OFF_W-1:0] view_entry,
    input wire [                           `KX_UC_LRU_W-1:0] view_lru,
    input wire [                            `KX_UC_WAYS-1:0] held,

    // Run at the head
    input wire                                 run_thread,
    input wire [`KX_UC_WIN_W-$clog2(SETS)-1:0] run_tag,
    input wire [             `KX_UC_OFF_W-1:0] run_entry,
    input wire [            `KX_UC_PART_W-1:0] run_lines,

    // Mode
    input wire mode_both,
    input wire mode_owner,

    // Replace
    output wire                   replace_valid,
    output wire [`KX_UC_WAYS-1:0] replace_ways,

    // Place
    output wire                                 place_valid,
    output wire [              `KX_UC_WAYS-1:0] place_ways,
    output wire [`KX_UC_PARTS*`KX_UC_WAY_W-1:0] place_way,

    // Evict
    output wire                   evict_valid,
    output wire [`KX_UC_WAYS-1:0] evict_ways
);

  localparam SET_W = $clog2(SETS);
  localparam TAG_W = `KX_UC_WIN_W - SET_W;
  localparam OFF_W = `KX_UC_OFF_W;
  localparam WAYS = `KX_UC_WAYS;
  localparam HALF_WAYS = `KX_UC_HALF_WAYS;
  localparam WAY_W = `KX_UC_WAY_W;
  localparam KEY_W = 1 + TAG_W + OFF_W;

  // Tree bits
  localparam ROOT = 0;
  localparam NODE_LOW = 1;
  localparam NODE_HIGH = 2;
  localparam LEAF_0 = 3;
  localparam LEAF_1 = 4;
  localparam LEAF_2 = 5;
  localparam LEAF_3 = 6;

  // --------------------------------------------------------------------------
  // Line keys
  // --------------------------------------------------------------------------
  wire [KEY_W-1:0] way_key[0:WAYS-1];
  wire [KEY_W-1:0] run_key = {run_thread, run_tag, run_entry};

  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_key
      assign way_key[way] = {
        view_thread[way], view_tag[way*TAG_W+:TAG_W], view_entry[way*OFF_W+:OFF_W]
      };
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Replace
  // --------------------------------------------------------------------------
  wire [WAYS-1:0] run_match;

  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_run_match
      assign run_match[way] = view_valid[way] && (way_key[way] == run_key);
    end
  endgenerate

  assign replace_valid = |run_match;
  assign replace_ways  = run_match;

  // --------------------------------------------------------------------------
  // Place
  // --------------------------------------------------------------------------
  wire own_all = !mode_both && (mode_owner == run_thread);
  wire [1:0] half_allowed;

  assign half_allowed[0] = own_all || (mode_both && !run_thread);
  assign half_allowed[1] = own_all || (mode_both && run_thread);

  wire [WAYS-1:0] free_ways = ~view_valid & ~held;
  wire [HALF_WAYS-1:0] free_half[0:1];
  wire [1:0] half_fits;

  assign free_half[0] = free_ways[0+:HALF_WAYS];
  assign free_half[1] = free_ways[HALF_WAYS+:HALF_WAYS];

  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_fit
      wire [HALF_WAYS-1:0] f = free_half[half];
      wire one_free = |f;
      wire two_free = (f[0] && (f[1] || f[2] || f[3])) || (f[1] && (f[2] || f[3])) || (f[2] && f[3]);
      wire three_free = (f[0] && f[1] && (f[2] || f[3])) || (f[2] && f[3] && (f[0] || f[1]));

      assign half_fits[half] = half_allowed[half] &&
          ((run_lines == 2'd1) ? one_free : (run_lines == 2'd2) ? two_free : three_free);
    end
  endgenerate

  wire place_half = !half_fits[0];
  wire [HALF_WAYS-1:0] place_free = place_half ? free_half[1] : free_half[0];

  // Lowest free ways for parts 0 to 2
  wire [HALF_WAYS-1:0] pick_0 = place_free & (~place_free + 1'b1);
  wire [HALF_WAYS-1:0] rest_1 = place_free & ~pick_0;
  wire [HALF_WAYS-1:0] pick_1 = rest_1 & (~rest_1 + 1'b1);
  wire [HALF_WAYS-1:0] rest_2 = rest_1 & ~pick_1;
  wire [HALF_WAYS-1:0] pick_2 = rest_2 & (~rest_2 + 1'b1);

  function [1:0] quarter_index;
    input [HALF_WAYS-1:0] onehot;
    begin
      case (onehot)
        4'b0010: quarter_index = 2'd1;
        4'b0100: quarter_index = 2'd2;
        4'b1000: quarter_index = 2'd3;
        default: quarter_index = 2'd0;
      endcase
    end
  endfunction

  wire [HALF_WAYS-1:0] pick_used_1 = (run_lines >= 2'd2) ? pick_1 : {HALF_WAYS{1'b0}};
  wire [HALF_WAYS-1:0] pick_used_2 = (run_lines == 2'd3) ? pick_2 : {HALF_WAYS{1'b0}};
  wire [HALF_WAYS-1:0] pick_all = pick_0 | pick_used_1 | pick_used_2;

  assign place_valid = |half_fits;
  assign place_ways = place_half ? {pick_all, {HALF_WAYS{1'b0}}} : {{HALF_WAYS{1'b0}}, pick_all};
  assign place_way[0*WAY_W+:WAY_W] = {place_half, quarter_index(pick_0)};
  assign place_way[1*WAY_W+:WAY_W] = {place_half, quarter_index(pick_1)};
  assign place_way[2*WAY_W+:WAY_W] = {place_half, quarter_index(pick_2)};

  // --------------------------------------------------------------------------
  // Key equality of way pairs
  // --------------------------------------------------------------------------
  // Every pair is compared beside the tree walk, so the candidate's run mask
  // is a row select after the walk rather than a key mux and a compare.
  wire [WAYS-1:0] same_run[0:WAYS-1];

  genvar row;
  generate
    for (row = 0; row < WAYS; row = row + 1) begin : g_pair_row
      for (way = 0; way < WAYS; way = way + 1) begin : g_pair
        if (way == row) begin : g_self
          assign same_run[row][way] = view_valid[way];
        end else if (way < row) begin : g_mirror
          assign same_run[row][way] = same_run[way][row];
        end else begin : g_compare
          assign same_run[row][way] = view_valid[way] && view_valid[row] &&
                                      (way_key[way] == way_key[row]);
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Evict
  // --------------------------------------------------------------------------
  wire evict_half = mode_both ? run_thread : view_lru[ROOT];
  wire half_node = evict_half ? view_lru[NODE_HIGH] : view_lru[NODE_LOW];
  wire half_leaf = evict_half ? (half_node ? view_lru[LEAF_3] : view_lru[LEAF_2]) :
                                (half_node ? view_lru[LEAF_1] : view_lru[LEAF_0]);
  wire [HALF_WAYS-1:0] lru_pick = {{(HALF_WAYS - 1) {1'b0}}, 1'b1} << {half_node, half_leaf};

  wire [HALF_WAYS-1:0] valid_half = evict_half ? view_valid[HALF_WAYS+:HALF_WAYS] :
                                                 view_valid[0+:HALF_WAYS];

  // Ways of the half whose run has no held line
  reg [WAYS-1:0] run_free;
  integer run_row;

  always @* begin
    for (run_row = 0; run_row < WAYS; run_row = run_row + 1) begin
      run_free[run_row] = !(|(same_run[run_row] & held));
    end
  end

  wire [HALF_WAYS-1:0] free_run_half = evict_half ? run_free[HALF_WAYS+:HALF_WAYS] :
                                                    run_free[0+:HALF_WAYS];
  wire [HALF_WAYS-1:0] eligible = valid_half & free_run_half;
  wire [HALF_WAYS-1:0] lowest_eligible = eligible & (~eligible + 1'b1);
  wire lru_eligible = |(lru_pick & eligible);
  wire [HALF_WAYS-1:0] candidate_half = lru_eligible ? lru_pick : lowest_eligible;
  wire [WAYS-1:0] candidate = evict_half ? {candidate_half, {HALF_WAYS{1'b0}}} :
                                           {{HALF_WAYS{1'b0}}, candidate_half};

  reg [WAYS-1:0] candidate_run;
  integer candidate_row;

  always @* begin
    candidate_run = {WAYS{1'b0}};
    for (candidate_row = 0; candidate_row < WAYS; candidate_row = candidate_row + 1) begin
      if (candidate[candidate_row]) begin
        candidate_run = candidate_run | same_run[candidate_row];
      end
    end
  end

  // Wait while every valid run of the half is held
  assign evict_valid = |eligible;
  assign evict_ways  = candidate_run;

endmodule
