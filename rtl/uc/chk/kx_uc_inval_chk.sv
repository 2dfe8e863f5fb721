// ============================================================================
// kx_uc_inval_chk.sv : Kill decode, mode and epoch checker
// ============================================================================

`include "kx_uc_params.vh"

module kx_uc_inval_chk (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                      s_inv_valid,
    input logic [ `KX_UC_LINE_W-1:0] s_inv_line,
    input logic                      s_flush_valid,
    input logic                      s_flush_all,
    input logic                      s_flush_thread,
    input logic [`KX_UC_THREADS-1:0] cfg_active,

    // Outputs
    input logic                                     kill_inv_valid,
    input logic [                `KX_UC_LINE_W-1:0] kill_inv_line,
    input logic [               `KX_UC_THREADS-1:0] kill_thread,
    input logic                                     kill_part,
    input logic                                     mode_both,
    input logic                                     mode_owner,
    input logic [`KX_UC_THREADS*`KX_UC_EPOCH_W-1:0] epoch,
    input logic [`KX_UC_THREADS*`KX_UC_EPOCH_W-1:0] epoch_next,
    input logic                                     ev_inv_valid
);

  localparam EPOCH_W = `KX_UC_EPOCH_W;

  // --------------------------------------------------------------------------
  // Reference mode and causes
  // --------------------------------------------------------------------------
  logic                              ref_both;
  logic                              ref_owner;
  logic                              prev_both;
  logic                              prev_owner;
  logic                              live;
  logic [`KX_UC_THREADS*EPOCH_W-1:0] past_next;
  logic [                       1:0] ref_flushed;
  logic [                       1:0] ref_dropped;
  logic                              ref_to_both;
  logic [                       1:0] ref_advance;

  always_comb begin
    case (cfg_active)
      2'b01:   {ref_both, ref_owner} = 2'b00;
      2'b10:   {ref_both, ref_owner} = 2'b01;
      default: {ref_both, ref_owner} = 2'b10;
    endcase

    ref_flushed = '0;
    if (s_flush_valid && s_flush_all) ref_flushed = 2'b11;
    else if (s_flush_valid) ref_flushed[s_flush_thread] = 1'b1;

    ref_to_both = ref_both && !prev_both;
    ref_dropped = '0;
    if (!ref_both && (prev_both || (prev_owner != ref_owner))) ref_dropped[!ref_owner] = 1'b1;

    ref_advance = ref_flushed | ref_dropped | {2{s_inv_valid || ref_to_both}};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_both  <= 1'b1;
      prev_owner <= 1'b0;
      live       <= 1'b0;
    end else begin
      prev_both  <= ref_both;
      prev_owner <= ref_owner;
      live       <= 1'b1;
    end
    past_next <= epoch_next;
  end

  // --------------------------------------------------------------------------
  // Kills and mode
  // --------------------------------------------------------------------------
  a_kill_inv :
  assert property (@(posedge clk) disable iff (!rst_n)
      (kill_inv_valid == s_inv_valid) && (!s_inv_valid || (kill_inv_line == s_inv_line)) &&
      (ev_inv_valid == s_inv_valid));

  a_kill_thread :
  assert property (@(posedge clk) disable iff (!rst_n) kill_thread == ref_flushed);

  a_kill_part :
  assert property (@(posedge clk) disable iff (!rst_n) kill_part == ref_to_both);

  a_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mode_both == prev_both) && (mode_both || (mode_owner == prev_owner)));

  a_mode_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !live |-> mode_both);

  // --------------------------------------------------------------------------
  // Epochs
  // --------------------------------------------------------------------------
  for (genvar thread = 0; thread < 2; thread++) begin : g_thread
    wire [EPOCH_W-1:0] now = epoch[thread*EPOCH_W+:EPOCH_W];
    wire [EPOCH_W-1:0] next = epoch_next[thread*EPOCH_W+:EPOCH_W];

    a_epoch_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        next == now + (ref_advance[thread] ? 8'd1 : 8'd0));

    a_epoch_at_most_one :
    assert property (@(posedge clk) disable iff (!rst_n) (next == now) || (next == now + 8'd1));

    a_epoch_register :
    assert property (@(posedge clk) disable iff (!rst_n)
        live |-> (now == past_next[thread*EPOCH_W+:EPOCH_W]));

    a_epoch_reset :
    assert property (@(posedge clk) disable iff (!rst_n) !live |-> (now == '0));

    c_epoch_wrap :
    cover property (@(posedge clk) disable iff (!rst_n) (now == 8'hFF) && ref_advance[thread]);

    c_dropped :
    cover property (@(posedge clk) disable iff (!rst_n) ref_dropped[thread]);

    c_flush_one :
    cover property (@(posedge clk) disable iff (!rst_n)
        s_flush_valid && !s_flush_all && (s_flush_thread == thread));
  end

  // --------------------------------------------------------------------------
  // Mode and kill covers
  // --------------------------------------------------------------------------
  c_to_both :
  cover property (@(posedge clk) disable iff (!rst_n) ref_to_both);

  c_owner_swap :
  cover property (@(posedge clk) disable iff (!rst_n)
      !prev_both && !ref_both && (prev_owner != ref_owner));

  c_both_by_zero :
  cover property (@(posedge clk) disable iff (!rst_n) (cfg_active == 2'b00) && ref_to_both);

  c_inv_and_flush :
  cover property (@(posedge clk) disable iff (!rst_n) s_inv_valid && s_flush_valid);

  c_inv_and_mode :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_inv_valid && (ref_to_both || (ref_dropped != '0)));

  c_flush_and_drop :
  cover property (@(posedge clk) disable iff (!rst_n) s_flush_valid && (ref_dropped != '0));

endmodule

bind kx_uc_inval kx_uc_inval_chk u_kx_uc_inval_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_inv_valid   (s_inv_valid),
    .s_inv_line    (s_inv_line),
    .s_flush_valid (s_flush_valid),
    .s_flush_all   (s_flush_all),
    .s_flush_thread(s_flush_thread),
    .cfg_active    (cfg_active),
    .kill_inv_valid(kill_inv_valid),
    .kill_inv_line (kill_inv_line),
    .kill_thread   (kill_thread),
    .kill_part     (kill_part),
    .mode_both     (mode_both),
    .mode_owner    (mode_owner),
    .epoch         (epoch),
    .epoch_next    (epoch_next),
    .ev_inv_valid  (ev_inv_valid)
);
