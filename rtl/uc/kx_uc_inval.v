// ============================================================================
// kx_uc_inval.v : Kill decode, mode changes and thread epochs
// ============================================================================

`include "kx_uc_params.vh"

module kx_uc_inval (
    input wire clk,
    input wire rst_n,

    // Invalidation and flush ports
    input wire                     s_inv_valid,
    input wire [`KX_UC_LINE_W-1:0] s_inv_line,
    input wire                     s_flush_valid,
    input wire                     s_flush_all,
    input wire                     s_flush_thread,

    // Active threads
    input wire [`KX_UC_THREADS-1:0] cfg_active,

    // Kills
    output wire                      kill_inv_valid,
    output wire [ `KX_UC_LINE_W-1:0] kill_inv_line,
    output wire [`KX_UC_THREADS-1:0] kill_thread,
    output wire                      kill_part,

    // Mode and epochs
    output wire                                     mode_both,
    output wire                                     mode_owner,
    output wire [`KX_UC_THREADS*`KX_UC_EPOCH_W-1:0] epoch,
    output wire [`KX_UC_THREADS*`KX_UC_EPOCH_W-1:0] epoch_next,

    // Counter event
    output wire ev_inv_valid
);

  localparam THREADS = `KX_UC_THREADS;
  localparam EPOCH_W = `KX_UC_EPOCH_W;

  // --------------------------------------------------------------------------
  // Effective mode
  // --------------------------------------------------------------------------
  // Both ACTIVE bits clear act as both set. The owner is kept at zero while
  // both threads are active.
  wire active_both = (cfg_active[0] == cfg_active[1]);
  wire active_owner = cfg_active[1] && !active_both;

  reg  mode_both_reg;
  reg  mode_owner_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mode_both_reg  <= 1'b1;
      mode_owner_reg <= 1'b0;
    end else begin
      mode_both_reg  <= active_both;
      mode_owner_reg <= active_owner;
    end
  end

  assign mode_both  = mode_both_reg;
  assign mode_owner = mode_owner_reg;

  // --------------------------------------------------------------------------
  // Mode change
  // --------------------------------------------------------------------------
  // The change acts in the cycle in which the new ACTIVE value first shows,
  // against the mode of the cycle before. A thread loses its ways when both
  // were active and the other becomes the owner, or when it was the owner
  // and the other becomes the owner.
  wire to_both = active_both && !mode_both_reg;
  wire new_owner = !active_both && (mode_both_reg || (mode_owner_reg != active_owner));
  wire [THREADS-1:0] dropped = {new_owner && !active_owner, new_owner && active_owner};

  // --------------------------------------------------------------------------
  // Kill decode
  // --------------------------------------------------------------------------
  wire [THREADS-1:0] flushed = {
    s_flush_valid && (s_flush_all || s_flush_thread),
    s_flush_valid && (s_flush_all || !s_flush_thread)
  };

  assign kill_inv_valid = s_inv_valid;
  assign kill_inv_line  = s_inv_line;
  assign kill_thread    = flushed;
  assign kill_part      = to_both;
  assign ev_inv_valid   = s_inv_valid;

  // --------------------------------------------------------------------------
  // Epochs
  // --------------------------------------------------------------------------
  // Any number of advances of a thread in one cycle step its epoch once
  wire [THREADS-1:0] advance = {THREADS{s_inv_valid || to_both}} | flushed | dropped;

  reg [THREADS*EPOCH_W-1:0] epoch_reg;
  wire [THREADS*EPOCH_W-1:0] epoch_step;

  genvar thread;
  generate
    for (thread = 0; thread < THREADS; thread = thread + 1) begin : g_epoch
      assign epoch_step[thread*EPOCH_W+:EPOCH_W] =
          epoch_reg[thread*EPOCH_W+:EPOCH_W] + {{(EPOCH_W - 1) {1'b0}}, advance[thread]};
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_reg <= {(THREADS * EPOCH_W) {1'b0}};
    end else begin
      epoch_reg <= epoch_step;
    end
  end

  assign epoch      = epoch_reg;
  assign epoch_next = epoch_step;

endmodule
