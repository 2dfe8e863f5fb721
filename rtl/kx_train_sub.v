// ============================================================================
// kx_train_sub.v : T2 substitution of the T1 cycle's training writes
// ============================================================================

`include "kx_params.vh"

module kx_train_sub (
    // Registered copies of the T1 cycle's writes
    input wire [                    `KX_LANES-1:0] wq_valid,
    input wire [           `KX_LANES*`KX_WAYS-1:0] wq_row_valid,
    input wire [           `KX_LANES*`KX_WAYS-1:0] wq_row_thread,
    input wire [ `KX_LANES*`KX_WAYS*`KX_DOM_W-1:0] wq_row_domain,
    input wire [ `KX_LANES*`KX_WAYS*`KX_TAG_W-1:0] wq_row_tag,
    input wire [           `KX_LANES*`KX_WAYS-1:0] wq_row_dir,
    input wire [ `KX_LANES*`KX_WAYS*`KX_CNT_W-1:0] wq_row_trip,
    input wire [`KX_LANES*`KX_WAYS*`KX_CONF_W-1:0] wq_row_conf,
    input wire [ `KX_LANES*`KX_WAYS*`KX_AGE_W-1:0] wq_row_age,
    input wire [           `KX_LANES*`KX_WAYS-1:0] wq_row_gen,
    input wire [           `KX_LANES*`KX_WAYS-1:0] wq_alloc,
    input wire [           `KX_LANES*`KX_WAYS-1:0] wq_invert,

    // Set and entry matches registered in T1
    input wire [`KX_LANES*`KX_LANES-1:0] row_hit,
    input wire [`KX_LANES*`KX_LANES-1:0] row_take,
    input wire [`KX_LANES*`KX_LANES-1:0] count_hit,

    // Commit and record of each lane
    input wire [          `KX_LANES-1:0] cmt_thread,
    input wire [          `KX_LANES-1:0] cmt_taken,
    input wire [`KX_LANES*`KX_DOM_W-1:0] cmt_domain,
    input wire [`KX_LANES*`KX_TAG_W-1:0] cmt_tag,
    input wire [          `KX_LANES-1:0] rec_ok,
    input wire [          `KX_LANES-1:0] rec_gen,
    input wire [`KX_LANES*`KX_WAY_W-1:0] rec_way,

    // T1 read row and the values formed on it
    input wire [           `KX_LANES*`KX_WAYS-1:0] read_valid,
    input wire [           `KX_LANES*`KX_WAYS-1:0] read_thread,
    input wire [ `KX_LANES*`KX_WAYS*`KX_DOM_W-1:0] read_domain,
    input wire [ `KX_LANES*`KX_WAYS*`KX_TAG_W-1:0] read_tag,
    input wire [           `KX_LANES*`KX_WAYS-1:0] read_dir,
    input wire [ `KX_LANES*`KX_WAYS*`KX_CNT_W-1:0] read_trip,
    input wire [`KX_LANES*`KX_WAYS*`KX_CONF_W-1:0] read_conf,
    input wire [ `KX_LANES*`KX_WAYS*`KX_AGE_W-1:0] read_age,
    input wire [           `KX_LANES*`KX_WAYS-1:0] read_gen,
    input wire [           `KX_LANES*`KX_WAYS-1:0] read_match,
    input wire [                    `KX_LANES-1:0] read_gen_ok,
    input wire [          `KX_LANES*`KX_CNT_W-1:0] read_rec_trip,
    input wire [         `KX_LANES*`KX_CONF_W-1:0] read_rec_conf,
    input wire [          `KX_LANES*`KX_CNT_W-1:0] read_count_in,
    input wire [                    `KX_LANES-1:0] read_count_full,
    input wire [                    `KX_LANES-1:0] read_count_zero,
    input wire                                     read_count_almost,

    // Committed count writes of the last T2
    input wire [          `KX_LANES-1:0] last_we,
    input wire [`KX_LANES*`KX_CNT_W-1:0] last_count,
    input wire [          `KX_LANES-1:0] last_full,
    input wire [          `KX_LANES-1:0] last_zero,
    input wire [          `KX_LANES-1:0] last_almost,

    // Row, record and count that T2 works on
    output wire [           `KX_LANES*`KX_WAYS-1:0] row_valid,
    output wire [           `KX_LANES*`KX_WAYS-1:0] row_thread,
    output wire [ `KX_LANES*`KX_WAYS*`KX_DOM_W-1:0] row_domain,
    output wire [ `KX_LANES*`KX_WAYS*`KX_TAG_W-1:0] row_tag,
    output wire [           `KX_LANES*`KX_WAYS-1:0] row_dir,
    output wire [ `KX_LANES*`KX_WAYS*`KX_CNT_W-1:0] row_trip,
    output wire [`KX_LANES*`KX_WAYS*`KX_CONF_W-1:0] row_conf,
    output wire [ `KX_LANES*`KX_WAYS*`KX_AGE_W-1:0] row_age,
    output wire [           `KX_LANES*`KX_WAYS-1:0] row_gen,
    output wire [           `KX_LANES*`KX_WAYS-1:0] way_match,
    output wire [                    `KX_LANES-1:0] live,
    output wire [                    `KX_LANES-1:0] rec_stay,
    output wire [          `KX_LANES*`KX_CNT_W-1:0] rec_trip,
    output wire [         `KX_LANES*`KX_CONF_W-1:0] rec_conf,
    output wire [          `KX_LANES*`KX_CNT_W-1:0] count,
    output wire [          `KX_LANES*`KX_CNT_W-1:0] count_inc,
    output wire [                    `KX_CNT_W-1:0] count_inc2,
    output wire [                    `KX_LANES-1:0] count_full,
    output wire [                    `KX_LANES-1:0] count_zero,
    output wire                                     count_almost
);

  localparam LANES = `KX_LANES;
  localparam WAYS = `KX_WAYS;
  localparam WAY_W = `KX_WAY_W;
  localparam DOM_W = `KX_DOM_W;
  localparam TAG_W = `KX_TAG_W;
  localparam CNT_W = `KX_CNT_W;
  localparam CONF_W = `KX_CONF_W;
  localparam AGE_W = `KX_AGE_W;
  localparam [CNT_W-1:0] CNT_TWO = 2;

  // A row written in the T1 cycle replaces the row read then, lane 1's write
  // over lane 0's. Matches, generation and counts of the written rows are
  // evaluated from the registered copies alongside the read row's, so the
  // substitution costs one select.
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_sub
      wire [WAY_W-1:0] record_way = rec_way[lane*WAY_W+:WAY_W];
      wire use_1 = wq_valid[1] && row_hit[lane*LANES+1];
      wire use_0 = wq_valid[0] && row_hit[lane*LANES+0] && !use_1;

      // The fields that only pass to the row write take a second copy of the
      // match, with the write valid folded in, so that the decision fields
      // do not share its fanout.
      wire take_1 = row_take[lane*LANES+1];
      wire take_0 = row_take[lane*LANES+0] && !take_1;
      wire count_1 = last_we[1] && count_hit[lane*LANES+1];
      wire count_0 = last_we[0] && count_hit[lane*LANES+0] && !count_1;

      wire [WAYS-1:0] match_1;
      wire [WAYS-1:0] match_0;
      genvar way;
      for (way = 0; way < WAYS; way = way + 1) begin : g_match
        assign match_1[way] =
            (wq_row_thread[WAYS+way] == cmt_thread[lane]) &&
            (wq_row_domain[(WAYS+way)*DOM_W+:DOM_W] == cmt_domain[lane*DOM_W+:DOM_W]) &&
            (wq_row_tag[(WAYS+way)*TAG_W+:TAG_W] == cmt_tag[lane*TAG_W+:TAG_W]);
        assign match_0[way] =
            (wq_row_thread[way] == cmt_thread[lane]) &&
            (wq_row_domain[way*DOM_W+:DOM_W] == cmt_domain[lane*DOM_W+:DOM_W]) &&
            (wq_row_tag[way*TAG_W+:TAG_W] == cmt_tag[lane*TAG_W+:TAG_W]);
      end

      // A record whose way the write allocated or inverted, or whose
      // generation the write changed, was killed in the T1 cycle.
      wire [WAYS-1:0] gen_1 = wq_row_gen[WAYS+:WAYS];
      wire [WAYS-1:0] gen_0 = wq_row_gen[0+:WAYS];
      wire [WAYS-1:0] renew_1 = wq_alloc[WAYS+:WAYS] | wq_invert[WAYS+:WAYS];
      wire [WAYS-1:0] renew_0 = wq_alloc[0+:WAYS] | wq_invert[0+:WAYS];
      wire gen_ok_1 = (gen_1[record_way] == rec_gen[lane]) && !renew_1[record_way];
      wire gen_ok_0 = (gen_0[record_way] == rec_gen[lane]) && !renew_0[record_way];

      wire [CNT_W-1:0] last_1 = last_count[CNT_W+:CNT_W];
      wire [CNT_W-1:0] last_0 = last_count[0+:CNT_W];

      assign row_valid[lane*WAYS+:WAYS] = use_1 ? wq_row_valid[WAYS+:WAYS] :
                                             use_0 ? wq_row_valid[0+:WAYS] :
                                                     read_valid[lane*WAYS+:WAYS];
      assign row_thread[lane*WAYS+:WAYS] = use_1 ? wq_row_thread[WAYS+:WAYS] :
                                              use_0 ? wq_row_thread[0+:WAYS] :
                                                      read_thread[lane*WAYS+:WAYS];
      assign row_domain[lane*WAYS*DOM_W+:WAYS*DOM_W] =
          take_1 ? wq_row_domain[WAYS*DOM_W+:WAYS*DOM_W] :
          take_0 ? wq_row_domain[0+:WAYS*DOM_W] :
                  read_domain[lane*WAYS*DOM_W+:WAYS*DOM_W];
      assign row_tag[lane*WAYS*TAG_W+:WAYS*TAG_W] =
          take_1 ? wq_row_tag[WAYS*TAG_W+:WAYS*TAG_W] :
          take_0 ? wq_row_tag[0+:WAYS*TAG_W] :
                  read_tag[lane*WAYS*TAG_W+:WAYS*TAG_W];
      assign row_trip[lane*WAYS*CNT_W+:WAYS*CNT_W] =
          take_1 ? wq_row_trip[WAYS*CNT_W+:WAYS*CNT_W] :
          take_0 ? wq_row_trip[0+:WAYS*CNT_W] :
                  read_trip[lane*WAYS*CNT_W+:WAYS*CNT_W];
      assign row_conf[lane*WAYS*CONF_W+:WAYS*CONF_W] =
          take_1 ? wq_row_conf[WAYS*CONF_W+:WAYS*CONF_W] :
          take_0 ? wq_row_conf[0+:WAYS*CONF_W] :
                  read_conf[lane*WAYS*CONF_W+:WAYS*CONF_W];
      assign row_age[lane*WAYS*AGE_W+:WAYS*AGE_W] =
          use_1 ? wq_row_age[WAYS*AGE_W+:WAYS*AGE_W] :
          use_0 ? wq_row_age[0+:WAYS*AGE_W] :
                  read_age[lane*WAYS*AGE_W+:WAYS*AGE_W];
      assign row_gen[lane*WAYS+:WAYS] = take_1 ? gen_1 : take_0 ? gen_0 : read_gen[lane*WAYS+:WAYS];
      assign row_dir[lane*WAYS+:WAYS] = take_1 ? wq_row_dir[WAYS+:WAYS] :
                                           take_0 ? wq_row_dir[0+:WAYS] :
                                                   read_dir[lane*WAYS+:WAYS];
      assign way_match[lane*WAYS+:WAYS] = use_1 ? match_1 : use_0 ? match_0 :
                                                               read_match[lane*WAYS+:WAYS];
      assign live[lane] = rec_ok[lane] && (use_1 ? gen_ok_1 : use_0 ? gen_ok_0 : read_gen_ok[lane]);

      // Committed count written by the last T2 to the record's entry
      wire [CNT_W-1:0] read_count = read_count_in[lane*CNT_W+:CNT_W];

      assign count[lane*CNT_W+:CNT_W] = count_1 ? last_1 : count_0 ? last_0 : read_count;

      // Advances of every count source ahead of the select. Learning never
      // advances a full count, so the sums do not saturate.
      assign count_inc[lane*CNT_W+:CNT_W] = count_1 ? last_1 + 1'b1 :
                                               count_0 ? last_0 + 1'b1 : read_count + 1'b1;

      // Trip and confidence of the record's way
      wire [WAYS*CNT_W-1:0] trip_1 = wq_row_trip[WAYS*CNT_W+:WAYS*CNT_W];
      wire [WAYS*CNT_W-1:0] trip_0 = wq_row_trip[0+:WAYS*CNT_W];
      wire [WAYS*CONF_W-1:0] conf_1 = wq_row_conf[WAYS*CONF_W+:WAYS*CONF_W];
      wire [WAYS*CONF_W-1:0] conf_0 = wq_row_conf[0+:WAYS*CONF_W];

      // The outcome continues the loop when it equals the direction of the
      // record's way. It is compared on every source ahead of the select.
      wire [WAYS-1:0] dir_1 = wq_row_dir[WAYS+:WAYS];
      wire [WAYS-1:0] dir_0 = wq_row_dir[0+:WAYS];
      wire [WAYS-1:0] dir_read = read_dir[lane*WAYS+:WAYS];
      wire stay_1 = (dir_1[record_way] == cmt_taken[lane]);
      wire stay_0 = (dir_0[record_way] == cmt_taken[lane]);
      wire stay_read = (dir_read[record_way] == cmt_taken[lane]);

      assign rec_stay[lane] = use_1 ? stay_1 : use_0 ? stay_0 : stay_read;

      assign rec_trip[lane*CNT_W+:CNT_W] = take_1 ? trip_1[record_way*CNT_W+:CNT_W] :
                                              take_0 ? trip_0[record_way*CNT_W+:CNT_W] :
                                                      read_rec_trip[lane*CNT_W+:CNT_W];
      assign rec_conf[lane*CONF_W+:CONF_W] = take_1 ? conf_1[record_way*CONF_W+:CONF_W] :
                                                take_0 ? conf_0[record_way*CONF_W+:CONF_W] :
                                                        read_rec_conf[lane*CONF_W+:CONF_W];
      assign count_full[lane] = count_1 ? last_full[1] :
                                   count_0 ? last_full[0] : read_count_full[lane];
      assign count_zero[lane] = count_1 ? last_zero[1] :
                                   count_0 ? last_zero[0] : read_count_zero[lane];

      if (lane == 0) begin : g_almost
        assign count_almost = count_1 ? last_almost[1] :
                                 count_0 ? last_almost[0] : read_count_almost;
        assign count_inc2 = count_1 ? last_1 + CNT_TWO :
                               count_0 ? last_0 + CNT_TWO : read_count + CNT_TWO;
      end
    end
  endgenerate


endmodule
