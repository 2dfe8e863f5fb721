// ============================================================================
// kx_mut_train_inv.sv : Lane 0 flags of kx_train agree with their count
// ============================================================================
// Bound into kx_train by kx_mut_inv.sby only. After the first clock edge the
// count-zero flag that kx_train_sub selects for lane 0 equals the compare of
// the count it selects, and trip_equal[0] and trip_zero0 are the compares of
// that count with the record's trip. These are the relations that
// kx_mut_lane1.sv builds into the equivalence proof of mutant row 3.

`include "kx_params.vh"

module kx_mut_train_inv (
    input logic                           clk,
    input logic [`KX_LANES*`KX_CNT_W-1:0] in_count,
    input logic [`KX_LANES*`KX_CNT_W-1:0] in_rec_trip,
    input logic [          `KX_LANES-1:0] count_zero,
    input logic [          `KX_LANES-1:0] trip_equal,
    input logic                           trip_zero0
);

  localparam CNT_W = `KX_CNT_W;

  logic f_past = 1'b0;
  always_ff @(posedge clk) f_past <= 1'b1;

  always_comb begin
    if (f_past) begin
      a_mut_count_zero0 : assert (count_zero[0] == (in_count[0+:CNT_W] == {CNT_W{1'b0}}));
      a_mut_trip_equal0 : assert (trip_equal[0] == (in_count[0+:CNT_W] == in_rec_trip[0+:CNT_W]));
      a_mut_trip_zero0 : assert (trip_zero0 == (in_rec_trip[0+:CNT_W] == {CNT_W{1'b0}}));
    end
  end

endmodule

bind kx_train kx_mut_train_inv u_mut_inv (
    .clk        (clk),
    .in_count   (in_count),
    .in_rec_trip(in_rec_trip),
    .count_zero (count_zero),
    .trip_equal (trip_equal),
    .trip_zero0 (trip_zero0)
);
