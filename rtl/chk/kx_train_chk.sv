// ============================================================================
// kx_train_chk.sv : Allocation, token and observation checks
// ============================================================================

`include "kx_params.vh"

module kx_train_chk (
    input logic clk,
    input logic rst_n,

    input logic [`KX_LANES-1:0] cmt_accept,
    input logic [`KX_LANES-1:0] obs_cmt_valid,

    input logic [         `KX_LANES-1:0] cd_thread,
    input logic [`KX_LANES*`KX_WAYS-1:0] cd_valid,
    input logic [`KX_LANES*`KX_WAYS-1:0] cd_owner,
    input logic [`KX_LANES*`KX_WAYS-1:0] cd_mask,
    input logic [     `KX_THREADS*3-1:0] cd_quota,

    input logic [  `KX_LANES-1:0] tk_commit,
    input logic [  `KX_LANES-1:0] tk_attempt,
    input logic [  `KX_LANES-1:0] tk_grant,
    input logic [`KX_LANES*4-1:0] tk_level,

    input logic [          `KX_LANES-1:0] lane_alloc,
    input logic [`KX_LANES*`KX_WAY_W-1:0] lane_alloc_way,

    input logic [          `KX_WAYS-1:0] lane0_valid,
    input logic [          `KX_WAYS-1:0] lane0_thread,
    input logic [`KX_WAYS*`KX_DOM_W-1:0] lane0_domain,
    input logic [`KX_WAYS*`KX_TAG_W-1:0] lane0_tag,
    input logic [          `KX_WAYS-1:0] lane1_valid,
    input logic [          `KX_WAYS-1:0] lane1_thread,
    input logic [`KX_WAYS*`KX_DOM_W-1:0] lane1_domain,
    input logic [`KX_WAYS*`KX_TAG_W-1:0] lane1_tag
);

  localparam int WAYS = `KX_WAYS;
  localparam int WAY_W = `KX_WAY_W;
  localparam int DOM_W = `KX_DOM_W;
  localparam int TAG_W = `KX_TAG_W;

  // --------------------------------------------------------------------------
  // Reset history
  // --------------------------------------------------------------------------
  // Two cycles out of reset before the observation delay is compared, because
  // the commit valid of the reset cycles is not defined.
  logic [1:0] run_history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_history <= 2'b00;
    end else begin
      run_history <= {run_history[0], 1'b1};
    end
  end

  // --------------------------------------------------------------------------
  // Row helpers
  // --------------------------------------------------------------------------
  function automatic logic [2:0] ways_of(input logic [WAYS-1:0] valid, input logic [WAYS-1:0] owner,
                                         input logic thread);
    logic [2:0] count;
    count = '0;
    for (int way = 0; way < WAYS; way++) begin
      count += {2'b00, valid[way] && (owner[way] == thread)};
    end
    return count;
  endfunction

  function automatic logic duplicate_of(input logic [WAYS-1:0] valid, input logic [WAYS-1:0] owner,
                                        input logic [WAYS*DOM_W-1:0] domain,
                                        input logic [WAYS*TAG_W-1:0] tag,
                                        input logic [WAY_W-1:0] pick);
    logic found;
    found = 1'b0;
    for (int way = 0; way < WAYS; way++) begin
      if ((way != int'(pick)) && valid[way] && (owner[way] == owner[pick]) &&
          (domain[way*DOM_W+:DOM_W] == domain[pick*DOM_W+:DOM_W]) &&
          (tag[way*TAG_W+:TAG_W] == tag[pick*TAG_W+:TAG_W])) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // --------------------------------------------------------------------------
  // Per-lane properties
  // --------------------------------------------------------------------------
  logic [`KX_LANES*WAYS-1:0] out_valid;
  logic [`KX_LANES*WAYS-1:0] out_thread;
  logic [`KX_LANES*WAYS*DOM_W-1:0] out_domain;
  logic [`KX_LANES*WAYS*TAG_W-1:0] out_tag;

  assign out_valid  = {lane1_valid, lane0_valid};
  assign out_thread = {lane1_thread, lane0_thread};
  assign out_domain = {lane1_domain, lane0_domain};
  assign out_tag    = {lane1_tag, lane0_tag};

  for (genvar lane = 0; lane < `KX_LANES; lane++) begin : g_lane
    logic [WAY_W-1:0] pick;
    logic [      2:0] before_count;
    logic [      2:0] after_count;
    logic [      2:0] quota;
    logic             in_mask;
    logic             duplicate;

    assign pick = lane_alloc_way[lane*WAY_W+:WAY_W];
    assign before_count = ways_of(
        cd_valid[lane*WAYS+:WAYS], cd_owner[lane*WAYS+:WAYS], cd_thread[lane]
    );
    assign after_count = ways_of(
        out_valid[lane*WAYS+:WAYS], out_thread[lane*WAYS+:WAYS], cd_thread[lane]
    );
    assign quota = cd_quota[cd_thread[lane]*3+:3];
    assign in_mask = cd_mask[lane*WAYS+int'(pick)];
    assign duplicate = duplicate_of(
        out_valid[lane*WAYS+:WAYS],
        out_thread[lane*WAYS+:WAYS],
        out_domain[lane*WAYS*DOM_W+:WAYS*DOM_W],
        out_tag[lane*WAYS*TAG_W+:WAYS*TAG_W],
        pick
    );

    // Allocation
    a_alloc_candidate :
    assert property (@(posedge clk) disable iff (!rst_n) lane_alloc[lane] |-> in_mask)
    else $error("kx_train_chk: lane %0d allocated way %0d outside the candidates", lane, pick);

    a_alloc_quota :
    assert property (@(posedge clk) disable iff (!rst_n)
                     lane_alloc[lane] |-> (after_count <= quota) || (after_count <= before_count))
    else $error("kx_train_chk: lane %0d raised thread %0d above its quota", lane, cd_thread[lane]);

    a_alloc_unique :
    assert property (@(posedge clk) disable iff (!rst_n) lane_alloc[lane] |-> !duplicate)
    else $error("kx_train_chk: lane %0d allocation duplicates a triple", lane);

    // Tokens
    a_token_level :
    assert property (@(posedge clk) disable iff (!rst_n)
                     tk_grant[lane] |-> tk_commit[lane] && tk_attempt[lane] &&
                                        (tk_level[lane*4+:4] != 4'd0))
    else $error("kx_train_chk: lane %0d took a token from an empty bucket", lane);

    // Observation two cycles after acceptance
    a_obs_follows :
    assert property (@(posedge clk) disable iff (!rst_n)
                     cmt_accept[lane] |-> ##2 obs_cmt_valid[lane])
    else $error("kx_train_chk: lane %0d commit without observation", lane);

    a_obs_preceded :
    assert property (@(posedge clk) disable iff (!rst_n)
                     run_history[1] && obs_cmt_valid[lane] |-> $past(
        cmt_accept[lane], 2
    ))
    else $error("kx_train_chk: lane %0d observation without commit", lane);
  end

endmodule

bind kx_train kx_train_chk u_train_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cmt_accept    (cmt_accept),
    .obs_cmt_valid (obs_cmt_valid),
    .cd_thread     (cd_thread),
    .cd_valid      (cd_valid),
    .cd_owner      (cd_owner),
    .cd_mask       (cd_mask),
    .cd_quota      (cd_quota),
    .tk_commit     (tk_commit),
    .tk_attempt    (tk_attempt),
    .tk_grant      (tk_grant),
    .tk_level      (tk_level),
    .lane_alloc    (lane_alloc),
    .lane_alloc_way(lane_alloc_way),
    .lane0_valid   (lane0_valid),
    .lane0_thread  (lane0_thread),
    .lane0_domain  (lane0_domain),
    .lane0_tag     (lane0_tag),
    .lane1_valid   (lane1_valid),
    .lane1_thread  (lane1_thread),
    .lane1_domain  (lane1_domain),
    .lane1_tag     (lane1_tag)
);
