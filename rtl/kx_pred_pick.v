// ============================================================================
// kx_pred_pick.v : Candidate select on the written rows
// ============================================================================

`include "kx_params.vh"

// Kept as its own module so that the response gets a copy of the way match
// and select that the wide count select does not load.
(* keep_hierarchy *)
module kx_pred_pick #(
    parameter WIDTH = 1
) (
    input wire [`KX_LANES*`KX_WAYS-1:0] owner,
    input wire [`KX_LANES*`KX_WAYS-1:0] tag,
    input wire [         `KX_LANES-1:0] row_hit,

    // Candidate 0 is the P1 result, candidate 1 + lane * WAYS + way a way of
    // a written row
    input  wire [(1+`KX_LANES*`KX_WAYS)*WIDTH-1:0] values,
    output reg  [                      WIDTH-1:0] selected
);

  localparam WAYS = `KX_WAYS;
  localparam LANES = `KX_LANES;
  localparam CANDIDATES = 1 + LANES * WAYS;

  wire [LANES*WAYS-1:0] match = owner & tag;

  wire use_1 = row_hit[1];
  wire use_0 = row_hit[0] && !use_1;

  wire [CANDIDATES-1:0] pick;

  assign pick[0] = !use_1 && !use_0;

  genvar writer;
  genvar way_index;
  generate
    for (writer = 0; writer < LANES; writer = writer + 1) begin : g_writer
      wire [WAYS-1:0] lane_match = match[writer*WAYS+:WAYS];
      wire            lane_pick = (writer == 1) ? use_1 : use_0;

      // Lowest matching way
      for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin : g_way
        if (way_index == 0) begin : g_lowest
          assign pick[1+writer*WAYS+way_index] = lane_pick && lane_match[way_index];
        end else begin : g_higher
          assign pick[1+writer*WAYS+way_index] = lane_pick && lane_match[way_index] &&
                                                 !(|lane_match[way_index-1:0]);
        end
      end
    end
  endgenerate

  integer index;

  always @* begin
    selected = {WIDTH{1'b0}};
    for (index = 0; index < CANDIDATES; index = index + 1) begin
      selected = selected | ({WIDTH{pick[index]}} & values[index*WIDTH+:WIDTH]);
    end
  end

endmodule
