// ============================================================================
// kx_train_useful.v : Usefulness counters and override counts
// ============================================================================

`include "kx_params.vh"

module kx_train_useful (
    input wire clk,
    input wire rst_n,

    // Retired records of T2
    input wire [`KX_LANES-1:0] cmt_valid,
    input wire [`KX_LANES-1:0] cmt_thread,
    input wire [`KX_LANES-1:0] useful_up,
    input wire [`KX_LANES-1:0] useful_down,
    input wire [`KX_LANES-1:0] ovr,
    input wire [`KX_LANES-1:0] ovr_ok,

    // Usefulness and override counts
    output wire [`KX_THREADS*`KX_USE_W-1:0] useful_next,
    output wire [`KX_THREADS*`KX_USE_W-1:0] useful,
    output wire [        `KX_THREADS*2-1:0] ovr_inc,
    output wire [        `KX_THREADS*2-1:0] ovr_ok_inc
);

  localparam LANES = `KX_LANES;
  localparam USE_W = `KX_USE_W;
  localparam THREADS_USE_W = `KX_THREADS * USE_W;
  localparam [USE_W-1:0] USE_MAX = {1'b0, {USE_W - 1{1'b1}}};
  localparam [USE_W-1:0] USE_MIN = {1'b1, {USE_W - 1{1'b0}}};

  // --------------------------------------------------------------------------
  // Usefulness
  // --------------------------------------------------------------------------
  reg     [THREADS_USE_W-1:0] useful_reg;
  reg     [THREADS_USE_W-1:0] useful_after;
  reg     [        USE_W-1:0] useful_value;
  integer                     thread_index;
  integer                     lane_index;

  // Lane 0 then lane 1, each saturating on its own
  always @* begin
    useful_after = useful_reg;
    for (thread_index = 0; thread_index < `KX_THREADS; thread_index = thread_index + 1) begin
      useful_value = useful_reg[thread_index*USE_W+:USE_W];
      for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
        if (cmt_valid[lane_index] && (cmt_thread[lane_index] == thread_index[0])) begin
          if (useful_up[lane_index] && (useful_value != USE_MAX)) begin
            useful_value = useful_value + 1'b1;
          end
          if (useful_down[lane_index] && (useful_value != USE_MIN)) begin
            useful_value = useful_value - 1'b1;
          end
        end
      end
      useful_after[thread_index*USE_W+:USE_W] = useful_value;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      useful_reg <= {THREADS_USE_W{1'b0}};
    end else begin
      useful_reg <= useful_after;
    end
  end

  assign useful_next = useful_after;
  assign useful      = useful_reg;

  // --------------------------------------------------------------------------
  // Override counts
  // --------------------------------------------------------------------------
  wire [1:0] ovr_lane0_t0 = {1'b0, ovr[0] && !cmt_thread[0]};
  wire [1:0] ovr_lane1_t0 = {1'b0, ovr[1] && !cmt_thread[1]};
  wire [1:0] ovr_lane0_t1 = {1'b0, ovr[0] && cmt_thread[0]};
  wire [1:0] ovr_lane1_t1 = {1'b0, ovr[1] && cmt_thread[1]};
  wire [1:0] ok_lane0_t0 = {1'b0, ovr_ok[0] && !cmt_thread[0]};
  wire [1:0] ok_lane1_t0 = {1'b0, ovr_ok[1] && !cmt_thread[1]};
  wire [1:0] ok_lane0_t1 = {1'b0, ovr_ok[0] && cmt_thread[0]};
  wire [1:0] ok_lane1_t1 = {1'b0, ovr_ok[1] && cmt_thread[1]};

  assign ovr_inc = {ovr_lane0_t1 + ovr_lane1_t1, ovr_lane0_t0 + ovr_lane1_t0};
  assign ovr_ok_inc = {ok_lane0_t1 + ok_lane1_t1, ok_lane0_t0 + ok_lane1_t0};

endmodule
