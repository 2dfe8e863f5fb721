// ============================================================================
// kx_mut_lane1.sv : kx_train_lane1 with lane 0's compares as kx_train forms them
// ============================================================================
// The equivalence proof of mutant row 3 compares the product kx_train_lane1
// with the mutated one inside this wrapper. kx_train computes trip_equal[0]
// and trip_zero0 from in_count and in_rec_trip, and count_zero[0] agrees with
// in_count[0] == 0 in every cycle after the first clock edge, which
// kx_mut_train_inv.sv states and kx_mut_inv.sby proves. Every other input of
// kx_train_lane1 stays free.

`include "kx_params.vh"

module kx_mut_lane1 #(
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
    input wire [           `KX_LANES-1:0] count_ge_trip,
    input wire                            trip_plus0,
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
    output wire [          `KX_WAY_W-1:0] kill_way,

    // The lane 1 flags that kx_train_lane1 takes as they are
    input wire count_zero1,
    input wire trip_equal1
);

  localparam CNT_W = `KX_CNT_W;

  wire [`KX_LANES-1:0] count_zero = {count_zero1, in_count[0+:CNT_W] == {CNT_W{1'b0}}};
  wire [`KX_LANES-1:0] trip_equal = {trip_equal1, in_count[0+:CNT_W] == in_rec_trip[0+:CNT_W]};
  wire trip_zero0 = (in_rec_trip[0+:CNT_W] == {CNT_W{1'b0}});

  kx_train_lane1 #(.SETS(SETS)) u_lane1 (.*);

endmodule
