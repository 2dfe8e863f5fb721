// ============================================================================
// kx_train_lane1.v : Lane 1 for every lane 0 outcome
// ============================================================================

`include "kx_params.vh"

module kx_train_lane1 #(
    parameter SETS = `KX_SETS
) (
    // Lane 0 rows and outcome
    input wire                                        share_row,
    input wire [           (`KX_WAYS+2)*`KX_WAYS-1:0] lane0_alt_valid,
    input wire [           (`KX_WAYS+2)*`KX_WAYS-1:0] lane0_alt_thread,
    input wire [ (`KX_WAYS+2)*`KX_WAYS*`KX_DOM_W-1:0] lane0_alt_domain,
    input wire [ (`KX_WAYS+2)*`KX_WAYS*`KX_TAG_W-1:0] lane0_alt_tag,
    input wire [           (`KX_WAYS+2)*`KX_WAYS-1:0] lane0_alt_dir,
    input wire [ (`KX_WAYS+2)*`KX_WAYS*`KX_CNT_W-1:0] lane0_alt_trip,
    input wire [(`KX_WAYS+2)*`KX_WAYS*`KX_CONF_W-1:0] lane0_alt_conf,
    input wire [ (`KX_WAYS+2)*`KX_WAYS*`KX_AGE_W-1:0] lane0_alt_age,
    input wire [           (`KX_WAYS+2)*`KX_WAYS-1:0] lane0_alt_gen,
    input wire [                    (`KX_WAYS+2)-1:0] lane0_outcome,
    input wire [                        `KX_WAYS-1:0] lane0_read_valid,
    input wire                                        lane0_overflow,
    input wire                                        lane0_learn_we,
    input wire                                        lane0_inval,
    input wire                                        lane0_invert,
    input wire [                        `KX_WAYS-1:0] rec0_ways,
    input wire [                    $clog2(SETS)-1:0] lane0_set,

    // Lane 0 counts and compares
    input wire [ `KX_LANES*`KX_CNT_W-1:0] in_count,
    input wire [ `KX_LANES*`KX_CNT_W-1:0] in_count_inc,
    input wire [           `KX_CNT_W-1:0] in_count_inc2,
    input wire [ `KX_LANES*`KX_CNT_W-1:0] in_rec_trip,
    input wire [`KX_LANES*`KX_CONF_W-1:0] in_rec_conf,
    input wire                            in_count_almost,
    input wire [           `KX_LANES-1:0] count_zero,
    input wire [           `KX_LANES-1:0] trip_equal,
    input wire [           `KX_LANES-1:0] count_ge_trip,
    input wire                            trip_plus0,
    input wire                            trip_zero0,
    input wire                            stay0,

    // Lane 1 row, commit and record
    input wire [              `KX_WAYS-1:0] own_valid,
    input wire [              `KX_WAYS-1:0] own_thread,
    input wire [    `KX_WAYS*`KX_DOM_W-1:0] own_domain,
    input wire [    `KX_WAYS*`KX_TAG_W-1:0] own_tag,
    input wire [              `KX_WAYS-1:0] own_dir,
    input wire [    `KX_WAYS*`KX_CNT_W-1:0] own_trip,
    input wire [   `KX_WAYS*`KX_CONF_W-1:0] own_conf,
    input wire [    `KX_WAYS*`KX_AGE_W-1:0] own_age,
    input wire [              `KX_WAYS-1:0] own_gen,
    input wire [              `KX_WAYS-1:0] own_match,
    input wire                              own_count_full,
    input wire                              own_live,
    input wire                              own_stay,
    input wire                              same_triple,
    input wire                              same_entry,
    input wire [$clog2(SETS)+`KX_WAY_W-1:0] rec_entry,
    input wire [              `KX_WAYS-1:0] rec1_ways,
    input wire                              cmt_valid,
    input wire                              cmt_thread,
    input wire [             `KX_DOM_W-1:0] cmt_domain,
    input wire [             `KX_TAG_W-1:0] cmt_tag,
    input wire                              attempt_enable,
    input wire                              age_rise,

    // Sharing of lane 1
    output wire [         4*(`KX_WAYS+1)-1:0] cq_thread,
    output wire [4*(`KX_WAYS+1)*`KX_WAYS-1:0] cq_valid,
    output wire [4*(`KX_WAYS+1)*`KX_WAYS-1:0] cq_owner,
    input  wire [4*(`KX_WAYS+1)*`KX_WAYS-1:0] cq_mask,
    input  wire [                      2-1:0] tk_ready1,
    output wire [               `KX_WAYS-1:0] share_valid,
    output wire [               `KX_WAYS-1:0] share_owner,
    output wire                               share_attempt,

    // Flushes of the T1 cycle and of this cycle
    input wire [`KX_THREADS-1:0] held_fl_threads,
    input wire                   held_fl_dom_valid,
    input wire [  `KX_DOM_W-1:0] held_fl_domain,
    input wire [`KX_THREADS-1:0] fl_threads,
    input wire                   fl_dom_valid,
    input wire [  `KX_DOM_W-1:0] fl_domain,

    // Selected lane 1 result
    output wire [           `KX_WAYS-1:0] row_valid_out,
    output wire [           `KX_WAYS-1:0] row_thread_out,
    output wire [ `KX_WAYS*`KX_DOM_W-1:0] row_domain_out,
    output wire [ `KX_WAYS*`KX_TAG_W-1:0] row_tag_out,
    output wire [           `KX_WAYS-1:0] row_dir_out,
    output wire [ `KX_WAYS*`KX_CNT_W-1:0] row_trip_out,
    output wire [`KX_WAYS*`KX_CONF_W-1:0] row_conf_out,
    output wire [ `KX_WAYS*`KX_AGE_W-1:0] row_age_out,
    output wire [           `KX_WAYS-1:0] row_gen_out,
    output wire [           `KX_WAYS-1:0] next_valid,
    output wire [           `KX_WAYS-1:0] next_gen,
    output wire [           `KX_WAYS-1:0] write_valid,
    output wire [           `KX_WAYS-1:0] write_gen,
    output wire [           `KX_WAYS-1:0] alloc_ways,
    output wire                           live,
    output wire                           learn_we,
    output wire [          `KX_CNT_W-1:0] learn_count,
    output wire                           inval,
    output wire                           invert,
    output wire                           alloc,
    output wire [          `KX_WAY_W-1:0] alloc_way,
    output wire                           kill_valid,
    output wire [          `KX_WAY_W-1:0] kill_way
);

  localparam SET_W = $clog2(SETS);
  localparam WAYS = `KX_WAYS;
  localparam WAY_W = `KX_WAY_W;
  localparam DOM_W = `KX_DOM_W;
  localparam TAG_W = `KX_TAG_W;
  localparam CNT_W = `KX_CNT_W;
  localparam CONF_W = `KX_CONF_W;
  localparam AGE_W = `KX_AGE_W;
  localparam OUTCOMES = WAYS + 2;
  localparam CHOICES = WAYS + 1;

  // --------------------------------------------------------------------------
  // Lane 1 on the state that lane 0 leaves
  // --------------------------------------------------------------------------
  // Lane 1 runs once for every lane 0 outcome (allocation of a way, ageing or
  // neither), and lane 0's one-hot outcome then selects one result. Only a
  // select follows lane 0's pick, instead of a second candidate query and
  // pick.
  wire [WAY_W-1:0] rec1_way = rec_entry[0+:WAY_W];
  wire [SET_W-1:0] rec1_set = rec_entry[WAY_W+:SET_W];
  wire rec1_in_set0 = (rec1_set == lane0_set);

  wire lane1_chained = lane0_learn_we && same_entry;
  wire [CNT_W-1:0] count0 = in_count[0+:CNT_W];
  wire [CNT_W-1:0] trip0 = in_rec_trip[0+:CNT_W];
  wire [CONF_W-1:0] conf0 = in_rec_conf[0+:CONF_W];

  // Lane 1 on lane 0's learned entry, derived from lane 0's own compares
  wire [CNT_W-1:0] chain_count = stay0 ? in_count_inc[0+:CNT_W] : {CNT_W{1'b0}};
  wire [CNT_W-1:0] chain_count_inc = stay0 ? in_count_inc2 : {{CNT_W - 1{1'b0}}, 1'b1};
  wire [CNT_W-1:0] chain_trip = (stay0 || trip_equal[0]) ? trip0 : count0;
  wire [CONF_W-1:0] chain_conf = stay0 ? (count_ge_trip[0] ? {CONF_W{1'b0}} : conf0) :
                                 !trip_equal[0] ? {CONF_W{1'b0}} :
                                 (conf0 == `KX_CONF_MAX) ? conf0 : conf0 + 1'b1;
  wire chain_zero = trip_equal[0] ? trip_zero0 : count_zero[0];
  wire chain_equal = stay0 ? trip_plus0 : chain_zero;
  wire chain_ge = stay0 ? (count_ge_trip[0] || trip_plus0) : chain_zero;

  wire [CNT_W-1:0] lane1_count = lane1_chained ? chain_count : in_count[CNT_W+:CNT_W];
  wire [CNT_W-1:0] lane1_count_inc = lane1_chained ? chain_count_inc : in_count_inc[CNT_W+:CNT_W];
  wire [CNT_W-1:0] lane1_rec_trip = lane1_chained ? chain_trip : in_rec_trip[CNT_W+:CNT_W];
  wire [CONF_W-1:0] lane1_rec_conf = lane1_chained ? chain_conf : in_rec_conf[CONF_W+:CONF_W];
  wire lane1_equal = lane1_chained ? chain_equal : trip_equal[1];
  wire lane1_ge = lane1_chained ? chain_ge : count_ge_trip[1];

  // Lane 0 leaves the count full only by a continuing step from one below
  wire lane1_count_full = lane1_chained ? (stay0 && in_count_almost) : own_count_full;
  wire lane1_count_zero = lane1_chained ? !stay0 : count_zero[1];



  wire [OUTCOMES*WAYS-1:0] try_valid;
  wire [OUTCOMES*WAYS-1:0] try_thread;
  wire [OUTCOMES*WAYS*DOM_W-1:0] try_domain;
  wire [OUTCOMES*WAYS*TAG_W-1:0] try_tag;
  wire [OUTCOMES*WAYS-1:0] try_dir;
  wire [OUTCOMES*WAYS*CNT_W-1:0] try_trip;
  wire [OUTCOMES*WAYS*CONF_W-1:0] try_conf;
  wire [OUTCOMES*WAYS*AGE_W-1:0] try_age;
  wire [OUTCOMES*WAYS-1:0] try_gen;
  wire [OUTCOMES*WAYS-1:0] try_flushed_valid;
  wire [OUTCOMES*WAYS-1:0] try_flushed_gen;
  wire [OUTCOMES*WAYS-1:0] try_state_valid;
  wire [OUTCOMES*WAYS-1:0] try_state_gen;
  wire [OUTCOMES*WAYS-1:0] try_share_valid;
  wire [OUTCOMES*WAYS-1:0] try_share_owner;
  wire [OUTCOMES-1:0] try_attempt;
  wire [OUTCOMES-1:0] try_learn_we;
  wire [OUTCOMES*CNT_W-1:0] try_learn_count;
  wire [OUTCOMES-1:0] try_inval;
  wire [OUTCOMES-1:0] try_invert;
  wire [OUTCOMES-1:0] try_alloc;
  wire [OUTCOMES*WAY_W-1:0] try_alloc_way;
  wire [OUTCOMES-1:0] try_kill_valid;
  wire [OUTCOMES*WAY_W-1:0] try_kill_way;
  wire [OUTCOMES-1:0] try_live;
  wire [OUTCOMES*WAYS-1:0] try_alloc_ways;

  genvar try;
  generate
    for (try = 0; try < OUTCOMES; try = try + 1) begin : g_lane1
      localparam CHOICE = (try < CHOICES) ? try : WAYS;

      wire [4*WAYS-1:0] query_valid;
      wire [  WAYS-1:0] query_owner;

      kx_train_try #(
          .TRY(try)
      ) u_try (
          .share_row        (share_row),
          .lane0_valid      (lane0_alt_valid[try*WAYS+:WAYS]),
          .lane0_thread     (lane0_alt_thread[try*WAYS+:WAYS]),
          .lane0_domain     (lane0_alt_domain[try*WAYS*DOM_W+:WAYS*DOM_W]),
          .lane0_tag        (lane0_alt_tag[try*WAYS*TAG_W+:WAYS*TAG_W]),
          .lane0_dir        (lane0_alt_dir[try*WAYS+:WAYS]),
          .lane0_trip       (lane0_alt_trip[try*WAYS*CNT_W+:WAYS*CNT_W]),
          .lane0_conf       (lane0_alt_conf[try*WAYS*CONF_W+:WAYS*CONF_W]),
          .lane0_age        (lane0_alt_age[try*WAYS*AGE_W+:WAYS*AGE_W]),
          .lane0_gen        (lane0_alt_gen[try*WAYS+:WAYS]),
          .lane0_read_valid (lane0_read_valid),
          .lane0_overflow   (lane0_overflow),
          .lane0_renew      (lane0_inval || lane0_invert),
          .lane0_rec_ways   (rec0_ways),
          .own_valid        (own_valid),
          .own_thread       (own_thread),
          .own_domain       (own_domain),
          .own_tag          (own_tag),
          .own_dir          (own_dir),
          .own_trip         (own_trip),
          .own_conf         (own_conf),
          .own_age          (own_age),
          .own_gen          (own_gen),
          .own_match        (own_match),
          .same_triple      (same_triple),
          .same_entry       (same_entry),
          .rec_in_set0      (rec1_in_set0),
          .cmt_valid        (cmt_valid),
          .cmt_thread       (cmt_thread),
          .cmt_domain       (cmt_domain),
          .cmt_tag          (cmt_tag),
          .attempt_enable   (attempt_enable),
          .rec_live_in      (own_live),
          .rec_way          (rec1_way),
          .rec_ways         (rec1_ways),
          .rec_count        (lane1_count),
          .rec_count_inc    (lane1_count_inc),
          .rec_count_full   (lane1_count_full),
          .rec_count_zero   (lane1_count_zero),
          .rec_stay         (own_stay),
          .rec_age_rise     (age_rise),
          .rec_trip         (lane1_rec_trip),
          .rec_conf         (lane1_rec_conf),
          .trip_equal       (lane1_equal),
          .count_ge_trip    (lane1_ge),
          .query_valid      (query_valid),
          .query_owner      (query_owner),
          .query_mask       (cq_mask[CHOICE*4*WAYS+:4*WAYS]),
          .token_ready      (tk_ready1[(try==WAYS)?0 : 1]),
          .held_fl_threads  (held_fl_threads),
          .held_fl_dom_valid(held_fl_dom_valid),
          .held_fl_domain   (held_fl_domain),
          .now_fl_threads   (fl_threads),
          .now_fl_dom_valid (fl_dom_valid),
          .now_fl_domain    (fl_domain),
          .live             (try_live[try]),
          .row_valid        (try_valid[try*WAYS+:WAYS]),
          .row_thread       (try_thread[try*WAYS+:WAYS]),
          .row_domain       (try_domain[try*WAYS*DOM_W+:WAYS*DOM_W]),
          .row_tag          (try_tag[try*WAYS*TAG_W+:WAYS*TAG_W]),
          .row_dir          (try_dir[try*WAYS+:WAYS]),
          .row_trip         (try_trip[try*WAYS*CNT_W+:WAYS*CNT_W]),
          .row_conf         (try_conf[try*WAYS*CONF_W+:WAYS*CONF_W]),
          .row_age          (try_age[try*WAYS*AGE_W+:WAYS*AGE_W]),
          .row_gen          (try_gen[try*WAYS+:WAYS]),
          .flushed_valid    (try_flushed_valid[try*WAYS+:WAYS]),
          .flushed_gen      (try_flushed_gen[try*WAYS+:WAYS]),
          .state_valid      (try_state_valid[try*WAYS+:WAYS]),
          .state_gen        (try_state_gen[try*WAYS+:WAYS]),
          .share_valid      (try_share_valid[try*WAYS+:WAYS]),
          .share_owner      (try_share_owner[try*WAYS+:WAYS]),
          .share_attempt    (try_attempt[try]),
          .learn_we         (try_learn_we[try]),
          .learn_count      (try_learn_count[try*CNT_W+:CNT_W]),
          .inval            (try_inval[try]),
          .invert           (try_invert[try]),
          .alloc            (try_alloc[try]),
          .alloc_way        (try_alloc_way[try*WAY_W+:WAY_W]),
          .alloc_ways       (try_alloc_ways[try*WAYS+:WAYS]),
          .kill_valid       (try_kill_valid[try]),
          .kill_way         (try_kill_way[try*WAY_W+:WAY_W])
      );

      // Outcomes 4 and 5 leave lane 1 the same row and share one query set
      if (try < CHOICES) begin : g_query
        assign cq_thread[try*4+:4] = {4{cmt_thread}};
        assign cq_valid[try*4*WAYS+:4*WAYS] = query_valid;
        assign cq_owner[try*4*WAYS+:4*WAYS] = {4{query_owner}};
      end else begin : g_shared
        wire unused_query = ^{query_valid, query_owner};
      end
    end
  endgenerate


  // Lane 0 outcome selects lane 1
  localparam ROW_BITS = WAYS * (3 + DOM_W + TAG_W + CNT_W + CONF_W + AGE_W);
  localparam RESULT_W = ROW_BITS + 4 * WAYS + CNT_W + 2 * WAY_W + 7;

  wire [OUTCOMES*RESULT_W-1:0] try_results;

  generate
    for (try = 0; try < OUTCOMES; try = try + 1) begin : g_result
      assign try_results[try*RESULT_W+:RESULT_W] = {
        try_valid[try*WAYS+:WAYS],
        try_thread[try*WAYS+:WAYS],
        try_domain[try*WAYS*DOM_W+:WAYS*DOM_W],
        try_tag[try*WAYS*TAG_W+:WAYS*TAG_W],
        try_dir[try*WAYS+:WAYS],
        try_trip[try*WAYS*CNT_W+:WAYS*CNT_W],
        try_conf[try*WAYS*CONF_W+:WAYS*CONF_W],
        try_age[try*WAYS*AGE_W+:WAYS*AGE_W],
        try_gen[try*WAYS+:WAYS],
        try_share_valid[try*WAYS+:WAYS],
        try_share_owner[try*WAYS+:WAYS],
        try_alloc_ways[try*WAYS+:WAYS],
        try_live[try],
        try_attempt[try],
        try_learn_we[try],
        try_learn_count[try*CNT_W+:CNT_W],
        try_inval[try],
        try_invert[try],
        try_alloc[try],
        try_alloc_way[try*WAY_W+:WAY_W],
        try_kill_valid[try],
        try_kill_way[try*WAY_W+:WAY_W]
      };
    end
  endgenerate

  wire [RESULT_W-1:0] lane1_result;

  kx_train_select #(
      .WIDTH  (RESULT_W),
      .CHOICES(OUTCOMES)
  ) u_lane1_select (
      .select(lane0_outcome),
      .data  (try_results),
      .result(lane1_result)
  );


  assign {
    row_valid_out,
    row_thread_out,
    row_domain_out,
    row_tag_out,
    row_dir_out,
    row_trip_out,
    row_conf_out,
    row_age_out,
    row_gen_out,
    share_valid,
    share_owner,
    alloc_ways,
    live,
    share_attempt,
    learn_we,
    learn_count,
    inval,
    invert,
    alloc,
    alloc_way,
    kill_valid,
    kill_way
  } = lane1_result;


  // --------------------------------------------------------------------------
  // Row writes with the flushes
  // --------------------------------------------------------------------------
  // The T1 snapshot and a substituted row predate the flushes of the T1 and
  // T2 cycles, which are younger than these commits, so each lane applies
  // them to its own row. Lane 1's rows then wait only for lane 0's outcome.
  wire [OUTCOMES*4*WAYS-1:0] try_flush_rows;

  generate
    for (try = 0; try < OUTCOMES; try = try + 1) begin : g_try_rows
      assign try_flush_rows[try*4*WAYS+:4*WAYS] = {
        try_state_valid[try*WAYS+:WAYS],
        try_state_gen[try*WAYS+:WAYS],
        try_flushed_valid[try*WAYS+:WAYS],
        try_flushed_gen[try*WAYS+:WAYS]
      };
    end
  endgenerate

  kx_train_select #(
      .WIDTH  (4 * WAYS),
      .CHOICES(OUTCOMES)
  ) u_write_select (
      .select(lane0_outcome),
      .data  (try_flush_rows),
      .result({next_valid, next_gen, write_valid, write_gen})
  );

endmodule
