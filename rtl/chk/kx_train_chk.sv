// ============================================================================
// kx_train_chk.sv : Allocation, token and observation checks
// ============================================================================

`include "kx_params.vh"

module kx_train_chk #(
    parameter SETS  = `KX_SETS,
    parameter ROW_W = 1
) (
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

    // Learning results
    input logic [          `KX_LANES-1:0] lane_learn_we,
    input logic [`KX_LANES*`KX_CNT_W-1:0] lane_learn_count,
    input logic [          `KX_LANES-1:0] lane_inval,
    input logic [          `KX_LANES-1:0] lane_invert,
    input logic [          `KX_LANES-1:0] lane_kill_valid,
    input logic [`KX_LANES*`KX_WAY_W-1:0] lane_kill_way,
    input logic [`KX_LANES*`KX_WAY_W-1:0] rec_way,

    input logic [          `KX_WAYS-1:0] lane0_valid,
    input logic [          `KX_WAYS-1:0] lane0_thread,
    input logic [`KX_WAYS*`KX_DOM_W-1:0] lane0_domain,
    input logic [`KX_WAYS*`KX_TAG_W-1:0] lane0_tag,
    input logic [          `KX_WAYS-1:0] lane1_valid,
    input logic [          `KX_WAYS-1:0] lane1_thread,
    input logic [`KX_WAYS*`KX_DOM_W-1:0] lane1_domain,
    input logic [`KX_WAYS*`KX_TAG_W-1:0] lane1_tag,

    // Row writes and their registered copies
    input logic [             `KX_LANES-1:0] tw_valid,
    input logic [`KX_LANES*$clog2(SETS)-1:0] tw_set,
    input logic [    `KX_LANES*`KX_WAYS-1:0] tw_row_valid,
    input logic [       `KX_LANES*ROW_W-1:0] tw_row,
    input logic [             `KX_LANES-1:0] wq_valid,
    input logic [    `KX_LANES*`KX_WAYS-1:0] wq_row_valid,
    input logic [       `KX_LANES*ROW_W-1:0] wq_row,

    // T2 rows before and after the substitution
    input logic [             `KX_LANES-1:0] t2_valid,
    input logic [`KX_LANES*$clog2(SETS)-1:0] t2_set,
    input logic [    `KX_LANES*`KX_WAYS-1:0] read_valid,
    input logic [       `KX_LANES*ROW_W-1:0] read_row,
    input logic [    `KX_LANES*`KX_WAYS-1:0] in_valid,
    input logic [       `KX_LANES*ROW_W-1:0] in_row
);

  localparam int WAYS = `KX_WAYS;
  localparam int WAY_W = `KX_WAY_W;
  localparam int DOM_W = `KX_DOM_W;
  localparam int TAG_W = `KX_TAG_W;
  localparam int SET_W = $clog2(SETS);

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
  // Last cycle's writes
  // --------------------------------------------------------------------------
  localparam int LANES_C = `KX_LANES;

  logic [LANES_C-1:0] last_valid;
  logic [LANES_C*SET_W-1:0] last_set;
  logic [LANES_C*WAYS-1:0] last_row_valid;
  logic [LANES_C*ROW_W-1:0] last_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= '0;
    end else begin
      last_valid <= tw_valid;
    end
    last_set       <= tw_set;
    last_row_valid <= tw_row_valid;
    last_row       <= tw_row;
  end

  // Thread, domain and tag fields of the written rows
  logic [LANES_C*WAYS-1:0] tw_row_thread;
  logic [LANES_C*WAYS*DOM_W-1:0] tw_row_domain;
  logic [LANES_C*WAYS*TAG_W-1:0] tw_row_tag;

  for (genvar row_lane = 0; row_lane < LANES_C; row_lane++) begin : g_fields
    for (genvar row_way = 0; row_way < WAYS; row_way++) begin : g_way
      localparam int BASE = row_lane * ROW_W;

      assign tw_row_thread[row_lane*WAYS+row_way] = tw_row[BASE+row_way];
      assign tw_row_domain[(row_lane*WAYS+row_way)*DOM_W+:DOM_W] =
          tw_row[BASE+WAYS+row_way*DOM_W+:DOM_W];
      assign tw_row_tag[(row_lane*WAYS+row_way)*TAG_W+:TAG_W] =
          tw_row[BASE+WAYS+WAYS*DOM_W+row_way*TAG_W+:TAG_W];
    end
  end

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

    // Inversion writes a committed count of 1 and kills the record's way,
    // unless an allocation of the same lane takes the kill
    a_invert_result :
    assert property (@(posedge clk) disable iff (!rst_n)
                     lane_invert[lane] |->
                     lane_learn_we[lane] && !lane_inval[lane] &&
                     (lane_learn_count[lane*`KX_CNT_W+:`KX_CNT_W] == `KX_CNT_W'(1)) &&
                     lane_kill_valid[lane] &&
                     (lane_alloc[lane] ||
                      (lane_kill_way[lane*WAY_W+:WAY_W] == rec_way[lane*WAY_W+:WAY_W])))
    else $error("kx_train_chk: lane %0d inversion without its count or kill", lane);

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

    // The other thread never holds more ways than its quota, which is why
    // kx_share leaves out the candidate clause for that case
    logic [2:0] other_count;
    logic [2:0] other_quota;

    assign other_count = ways_of(
        cd_valid[lane*WAYS+:WAYS], cd_owner[lane*WAYS+:WAYS], !cd_thread[lane]
    );
    assign other_quota = cd_quota[(!cd_thread[lane])*3+:3];

    a_other_within_quota :
    assert property (@(posedge clk) disable iff (!rst_n)
                     tk_commit[lane] |-> (other_count <= other_quota))
    else
      $error(
          "kx_train_chk: lane %0d row holds %0d ways of the other thread, quota %0d",
          lane,
          other_count,
          other_quota
      );

    // Tokens
    a_token_level :
    assert property (@(posedge clk) disable iff (!rst_n)
                     tk_grant[lane] |-> tk_commit[lane] && tk_attempt[lane] &&
                                        (tk_level[lane*4+:4] != 4'd0))
    else $error("kx_train_chk: lane %0d took a token from an empty bucket", lane);

    // The kill of an overflow or an inversion is never shared
    a_alloc_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !(tk_attempt[lane] && (lane_inval[lane] || lane_invert[lane])))
    else $error("kx_train_chk: lane %0d attempts an allocation beside its own kill", lane);

    // Observation two cycles after acceptance
    a_obs_follows :
    assert property (@(posedge clk) disable iff (!rst_n)
                     cmt_accept[lane] |-> ##2 obs_cmt_valid[lane])
    else $error("kx_train_chk: lane %0d commit without observation", lane);

    // Written rows hold no duplicate triple
    logic duplicate_row;

    always_comb begin
      duplicate_row = 1'b0;
      for (int way_a = 0; way_a < WAYS; way_a++) begin
        if (tw_row_valid[lane*WAYS+way_a] && duplicate_of(
                tw_row_valid[lane*WAYS+:WAYS],
                tw_row_thread[lane*WAYS+:WAYS],
                tw_row_domain[lane*WAYS*DOM_W+:WAYS*DOM_W],
                tw_row_tag[lane*WAYS*TAG_W+:WAYS*TAG_W],
                WAY_W'(way_a)
            )) begin
          duplicate_row = 1'b1;
        end
      end
    end

    a_row_unique :
    assert property (@(posedge clk) disable iff (!rst_n) tw_valid[lane] |-> !duplicate_row)
    else $error("kx_train_chk: lane %0d writes a row with a duplicate triple", lane);

    // The registered copy is the row written in the last cycle
    a_copy_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
                     run_history[0] |-> (wq_valid[lane] == $past(
        tw_valid[lane]
    )))
    else $error("kx_train_chk: lane %0d write copy valid differs from the write", lane);

    a_copy_row :
    assert property (@(posedge clk) disable iff (!rst_n)
                     wq_valid[lane] |-> (wq_row_valid[lane*WAYS+:WAYS] ==
                                         $past(
        tw_row_valid[lane*WAYS+:WAYS]
    )) && (wq_row[lane*ROW_W+:ROW_W] == $past(
        tw_row[lane*ROW_W+:ROW_W]
    )))
    else $error("kx_train_chk: lane %0d write copy differs from the written row", lane);

    // T2 works on the last cycle's write of its set, lane 1's over lane 0's,
    // and otherwise on its T1 read
    logic [LANES_C-1:0] last_hit;

    for (genvar writer = 0; writer < LANES_C; writer++) begin : g_writer
      assign last_hit[writer] = last_valid[writer] &&
                                (last_set[writer*SET_W+:SET_W] == t2_set[lane*SET_W+:SET_W]);
    end

    wire [WAYS-1:0] expect_valid = last_hit[1] ? last_row_valid[WAYS+:WAYS] :
                                   last_hit[0] ? last_row_valid[0+:WAYS] :
                                                 read_valid[lane*WAYS+:WAYS];
    wire [ROW_W-1:0] expect_row = last_hit[1] ? last_row[ROW_W+:ROW_W] :
                                  last_hit[0] ? last_row[0+:ROW_W] : read_row[lane*ROW_W+:ROW_W];

    a_substitution :
    assert property (@(posedge clk) disable iff (!rst_n)
                     run_history[1] && t2_valid[lane] |->
                     (in_valid[lane*WAYS+:WAYS] == expect_valid) &&
                     (in_row[lane*ROW_W+:ROW_W] == expect_row))
    else $error("kx_train_chk: lane %0d T2 row is not the latest write of its set", lane);

    a_obs_preceded :
    assert property (@(posedge clk) disable iff (!rst_n)
                     run_history[1] && obs_cmt_valid[lane] |-> $past(
        cmt_accept[lane], 2
    ))
    else $error("kx_train_chk: lane %0d observation without commit", lane);
  end

endmodule

bind kx_train kx_train_chk #(
    .SETS (SETS),
    .ROW_W(WAYS * (3 + DOM_W + TAG_W + CNT_W + CONF_W + AGE_W))
) u_train_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmt_accept(cmt_accept),
    .obs_cmt_valid(obs_cmt_valid),
    .cd_thread(cd_thread),
    .cd_valid(cd_valid),
    .cd_owner(cd_owner),
    .cd_mask(cd_mask),
    .cd_quota(cd_quota),
    .tk_commit(tk_commit),
    .tk_attempt(tk_attempt),
    .tk_grant(tk_grant),
    .tk_level(tk_level),
    .lane_alloc(lane_alloc),
    .lane_alloc_way(lane_alloc_way),
    .lane_learn_we(lane_learn_we),
    .lane_learn_count(lane_learn_count),
    .lane_inval(lane_inval),
    .lane_invert(lane_invert),
    .lane_kill_valid(lane_kill_valid),
    .lane_kill_way(lane_kill_way),
    .rec_way({t2_rec_entry_reg[ENTRY_W+:WAY_W], t2_rec_entry_reg[0+:WAY_W]}),
    .lane0_valid(lane0_valid),
    .lane0_thread(lane0_thread),
    .lane0_domain(lane0_domain),
    .lane0_tag(lane0_tag),
    .lane1_valid(lane1_valid),
    .lane1_thread(lane1_thread),
    .lane1_domain(lane1_domain),
    .lane1_tag(lane1_tag),
    .tw_valid(tw_valid),
    .tw_set(tw_set),
    .tw_row_valid(tw_row_valid),
    .tw_row({
      tw_row_gen[WAYS+:WAYS],
      tw_row_dir[WAYS+:WAYS],
      tw_row_age[WAYS*AGE_W+:WAYS*AGE_W],
      tw_row_conf[WAYS*CONF_W+:WAYS*CONF_W],
      tw_row_trip[WAYS*CNT_W+:WAYS*CNT_W],
      tw_row_tag[WAYS*TAG_W+:WAYS*TAG_W],
      tw_row_domain[WAYS*DOM_W+:WAYS*DOM_W],
      tw_row_thread[WAYS+:WAYS],
      tw_row_gen[0+:WAYS],
      tw_row_dir[0+:WAYS],
      tw_row_age[0+:WAYS*AGE_W],
      tw_row_conf[0+:WAYS*CONF_W],
      tw_row_trip[0+:WAYS*CNT_W],
      tw_row_tag[0+:WAYS*TAG_W],
      tw_row_domain[0+:WAYS*DOM_W],
      tw_row_thread[0+:WAYS]
    }),
    .wq_valid(wq_valid),
    .wq_row_valid(wq_row_valid),
    .wq_row({
      wq_row_gen[WAYS+:WAYS],
      wq_row_dir[WAYS+:WAYS],
      wq_row_age[WAYS*AGE_W+:WAYS*AGE_W],
      wq_row_conf[WAYS*CONF_W+:WAYS*CONF_W],
      wq_row_trip[WAYS*CNT_W+:WAYS*CNT_W],
      wq_row_tag[WAYS*TAG_W+:WAYS*TAG_W],
      wq_row_domain[WAYS*DOM_W+:WAYS*DOM_W],
      wq_row_thread[WAYS+:WAYS],
      wq_row_gen[0+:WAYS],
      wq_row_dir[0+:WAYS],
      wq_row_age[0+:WAYS*AGE_W],
      wq_row_conf[0+:WAYS*CONF_W],
      wq_row_trip[0+:WAYS*CNT_W],
      wq_row_tag[0+:WAYS*TAG_W],
      wq_row_domain[0+:WAYS*DOM_W],
      wq_row_thread[0+:WAYS]
    }),
    .t2_valid(t2_valid_reg),
    .t2_set(t2_set_reg),
    .read_valid(t2_row_valid_reg),
    .read_row({
      t2_row_gen_reg[WAYS+:WAYS],
      t2_row_dir_reg[WAYS+:WAYS],
      t2_row_age_reg[WAYS*AGE_W+:WAYS*AGE_W],
      t2_row_conf_reg[WAYS*CONF_W+:WAYS*CONF_W],
      t2_row_trip_reg[WAYS*CNT_W+:WAYS*CNT_W],
      t2_row_tag_reg[WAYS*TAG_W+:WAYS*TAG_W],
      t2_row_domain_reg[WAYS*DOM_W+:WAYS*DOM_W],
      t2_row_thread_reg[WAYS+:WAYS],
      t2_row_gen_reg[0+:WAYS],
      t2_row_dir_reg[0+:WAYS],
      t2_row_age_reg[0+:WAYS*AGE_W],
      t2_row_conf_reg[0+:WAYS*CONF_W],
      t2_row_trip_reg[0+:WAYS*CNT_W],
      t2_row_tag_reg[0+:WAYS*TAG_W],
      t2_row_domain_reg[0+:WAYS*DOM_W],
      t2_row_thread_reg[0+:WAYS]
    }),
    .in_valid(in_row_valid),
    .in_row({
      in_row_gen[WAYS+:WAYS],
      in_row_dir[WAYS+:WAYS],
      in_row_age[WAYS*AGE_W+:WAYS*AGE_W],
      in_row_conf[WAYS*CONF_W+:WAYS*CONF_W],
      in_row_trip[WAYS*CNT_W+:WAYS*CNT_W],
      in_row_tag[WAYS*TAG_W+:WAYS*TAG_W],
      in_row_domain[WAYS*DOM_W+:WAYS*DOM_W],
      in_row_thread[WAYS+:WAYS],
      in_row_gen[0+:WAYS],
      in_row_dir[0+:WAYS],
      in_row_age[0+:WAYS*AGE_W],
      in_row_conf[0+:WAYS*CONF_W],
      in_row_trip[0+:WAYS*CNT_W],
      in_row_tag[0+:WAYS*TAG_W],
      in_row_domain[0+:WAYS*DOM_W],
      in_row_thread[0+:WAYS]
    })
);
