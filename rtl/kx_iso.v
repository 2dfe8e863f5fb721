// ============================================================================
// kx_iso.v : Domain registers, block domains and flush decode
// ============================================================================

`include "kx_params.vh"

module kx_iso #(
    parameter FTQ_DEPTH = `KX_FTQ_DEPTH
) (
    input wire clk,
    input wire rst_n,

    // Domain register write
    input  wire [          `KX_THREADS-1:0] dom_we,
    input  wire [`KX_THREADS*`KX_DOM_W-1:0] dom_wdata,
    output wire [`KX_THREADS*`KX_DOM_W-1:0] dom_reg,

    // Prediction acceptance
    input wire                       p0_fire,
    input wire                       p0_thread,
    input wire [$clog2(FTQ_DEPTH):0] p0_ftq,

    // Commit acceptance
    input  wire [                      `KX_LANES-1:0] cmt_valid,
    input  wire [                      `KX_LANES-1:0] cmt_thread,
    input  wire [`KX_LANES*($clog2(FTQ_DEPTH)+1)-1:0] cmt_ftq,
    output wire [            `KX_LANES*`KX_DOM_W-1:0] t1_domain,

    // Flush port and mode-change flush
    input  wire                   s_flush_valid,
    input  wire [            1:0] s_flush_kind,
    input  wire                   s_flush_thread,
    input  wire [  `KX_DOM_W-1:0] s_flush_domain,
    input  wire [`KX_THREADS-1:0] mode_flush,
    output wire [`KX_THREADS-1:0] fl_threads,
    output wire                   fl_dom_valid,
    output wire [  `KX_DOM_W-1:0] fl_domain
);

  localparam FTQ_PTR_W = $clog2(FTQ_DEPTH) + 1;
  localparam FTQ_IDX_W = FTQ_PTR_W - 1;
  localparam [FTQ_PTR_W-1:0] FTQ_LIMIT = FTQ_DEPTH[FTQ_PTR_W-1:0];
  localparam [31:0] DOMAIN_RESET = `KX_DOMAIN_RESET;

  // --------------------------------------------------------------------------
  // Reset release
  // --------------------------------------------------------------------------
  // Inputs are ignored in the first cycle after reset, so the flush decode
  // waits for this flag.
  reg live_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= 1'b0;
    end else begin
      live_reg <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Domain registers
  // --------------------------------------------------------------------------
  reg [`KX_THREADS*`KX_DOM_W-1:0] domain_reg;

  genvar thread;
  generate
    for (thread = 0; thread < `KX_THREADS; thread = thread + 1) begin : g_dom
      always @(posedge clk) begin
        if (!rst_n) begin
          domain_reg[thread*`KX_DOM_W+:`KX_DOM_W] <= DOMAIN_RESET[thread*`KX_DOM_W+:`KX_DOM_W];
        end else if (dom_we[thread]) begin
          domain_reg[thread*`KX_DOM_W+:`KX_DOM_W] <= dom_wdata[thread*`KX_DOM_W+:`KX_DOM_W];
        end
      end
    end
  endgenerate

  assign dom_reg = domain_reg;

  // --------------------------------------------------------------------------
  // Block domains
  // --------------------------------------------------------------------------
  // One entry per thread and FTQ index, written at P0 with the domain of the
  // accepting thread. The arrays are reset so that a commit of a block that
  // was never predicted reads domain 0 rather than an unknown value.
  wire [FTQ_IDX_W-1:0] p0_index = p0_ftq[FTQ_IDX_W-1:0];
  wire [`KX_DOM_W-1:0] p0_domain = p0_thread ? domain_reg[`KX_DOM_W+:`KX_DOM_W]
                                             : domain_reg[0+:`KX_DOM_W];

  reg [FTQ_DEPTH*`KX_DOM_W-1:0] blk_dom0_reg;
  reg [FTQ_DEPTH*`KX_DOM_W-1:0] blk_dom1_reg;

  genvar index;
  generate
    for (index = 0; index < FTQ_DEPTH; index = index + 1) begin : g_blk
      wire hit_index = p0_fire && (p0_index == index);

      always @(posedge clk) begin
        if (!rst_n) begin
          blk_dom0_reg[index*`KX_DOM_W+:`KX_DOM_W] <= {`KX_DOM_W{1'b0}};
          blk_dom1_reg[index*`KX_DOM_W+:`KX_DOM_W] <= {`KX_DOM_W{1'b0}};
        end else begin
          if (hit_index && !p0_thread) begin
            blk_dom0_reg[index*`KX_DOM_W+:`KX_DOM_W] <= p0_domain;
          end
          if (hit_index && p0_thread) begin
            blk_dom1_reg[index*`KX_DOM_W+:`KX_DOM_W] <= p0_domain;
          end
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Commit read into T1
  // --------------------------------------------------------------------------
  // An index at or above FTQ_DEPTH is a protocol error and reads domain 0.
  // No write-through from P0: an index reused in the cycle of its last
  // commit still belongs to the committing block.
  reg [`KX_LANES*`KX_DOM_W-1:0] t1_domain_reg;

  genvar lane;
  generate
    for (lane = 0; lane < `KX_LANES; lane = lane + 1) begin : g_lane
      wire [FTQ_IDX_W-1:0] cmt_index = cmt_ftq[lane*FTQ_PTR_W+:FTQ_IDX_W];
      wire in_range = ({1'b0, cmt_index} < FTQ_LIMIT);
      wire [`KX_DOM_W-1:0] read_domain = !in_range ? {`KX_DOM_W{1'b0}} :
                                         cmt_thread[lane] ? blk_dom1_reg[cmt_index*`KX_DOM_W+:`KX_DOM_W]
                                                          : blk_dom0_reg[cmt_index*`KX_DOM_W+:`KX_DOM_W];

      always @(posedge clk) begin
        if (!rst_n) begin
          t1_domain_reg[lane*`KX_DOM_W+:`KX_DOM_W] <= {`KX_DOM_W{1'b0}};
        end else if (cmt_valid[lane]) begin
          t1_domain_reg[lane*`KX_DOM_W+:`KX_DOM_W] <= read_domain;
        end
      end
    end
  endgenerate

  assign t1_domain = t1_domain_reg;

  // --------------------------------------------------------------------------
  // Flush decode
  // --------------------------------------------------------------------------
  // A mode-change flush of the last cycle's register write is merged with
  // the flush port, because both are ordered first in this cycle.
  wire port_flush = live_reg && s_flush_valid;
  wire flush_all = port_flush && (s_flush_kind == `KX_FLUSH_ALL);
  wire flush_thread = port_flush && (s_flush_kind == `KX_FLUSH_THREAD);
  wire [1:0] port_threads = {
    flush_all || (flush_thread && s_flush_thread), flush_all || (flush_thread && !s_flush_thread)
  };

  assign fl_threads   = port_threads | mode_flush;
  assign fl_dom_valid = port_flush && (s_flush_kind == `KX_FLUSH_DOMAIN);
  assign fl_domain    = s_flush_domain;

endmodule
