// ============================================================================
// kx_regs_chk.sv : APB4 protocol checker for kx_regs
// ============================================================================

`include "kx_params.vh"

module kx_regs_chk (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        s_apb_psel,
    input logic                        s_apb_penable,
    input logic                        s_apb_pwrite,
    input logic [  `KX_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [  `KX_APB_DATA_W-1:0] s_apb_pwdata,
    input logic [`KX_APB_DATA_W/8-1:0] s_apb_pstrb,
    input logic [                 2:0] s_apb_pprot,
    input logic [  `KX_APB_DATA_W-1:0] s_apb_prdata,
    input logic                        s_apb_pready,
    input logic                        s_apb_pslverr,
    input logic                        ctrl_en,
    input logic [     `KX_THREADS-1:0] ctrl_ovr_en,
    input logic                        ctrl_train_en,
    input logic [     `KX_THREADS-1:0] ctrl_active,
    input logic [   `KX_THREADS*3-1:0] quota,
    input logic [                 2:0] conf_limit,
    input logic [                 3:0] tok_depth,
    input logic [                 7:0] tok_refill,
    input logic                        tok_wr,
    input logic [     `KX_THREADS-1:0] dom_we
);

  // --------------------------------------------------------------------------
  // Reset release
  // --------------------------------------------------------------------------
  logic live_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  wire setup = s_apb_psel && !s_apb_penable;
  wire access = s_apb_psel && s_apb_penable;

  // --------------------------------------------------------------------------
  // Master protocol
  // --------------------------------------------------------------------------
  a_enable_with_sel :
  assert property (@(posedge clk) disable iff (!rst_n || !live_q) s_apb_penable |-> s_apb_psel);

  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n || !live_q) access |-> $past(setup));

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n || !live_q) setup |=> access);

  a_stable_control :
  assert property (@(posedge clk) disable iff (!rst_n || !live_q) access |-> $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pprot
  ));

  a_stable_write_data :
  assert property (@(posedge clk) disable iff (!rst_n || !live_q)
                   (access && s_apb_pwrite) |-> $stable(
      s_apb_pwdata
  ) && $stable(
      s_apb_pstrb
  ));

  a_read_no_strobe :
  assert property (@(posedge clk) disable iff (!rst_n || !live_q)
                   (s_apb_psel && !s_apb_pwrite) |-> (s_apb_pstrb == '0));

  // --------------------------------------------------------------------------
  // Slave response
  // --------------------------------------------------------------------------
  a_ready_high :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pready);

  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr |-> access && s_apb_pready);

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr |-> (s_apb_prdata == '0));

  a_wr_pulses_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (tok_wr || (dom_we != '0)) |-> access && s_apb_pwrite);

  // --------------------------------------------------------------------------
  // Known outputs
  // --------------------------------------------------------------------------
  a_known_outputs :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        s_apb_prdata,
        s_apb_pready,
        s_apb_pslverr,
        ctrl_en,
        ctrl_ovr_en,
        ctrl_train_en,
        ctrl_active,
        quota,
        conf_limit,
        tok_depth,
        tok_refill,
        tok_wr,
        dom_we
      }
  ));

endmodule

bind kx_regs kx_regs_chk u_kx_regs_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_paddr  (s_apb_paddr),
    .s_apb_pwdata (s_apb_pwdata),
    .s_apb_pstrb  (s_apb_pstrb),
    .s_apb_pprot  (s_apb_pprot),
    .s_apb_prdata (s_apb_prdata),
    .s_apb_pready (s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .ctrl_en      (ctrl_en),
    .ctrl_ovr_en  (ctrl_ovr_en),
    .ctrl_train_en(ctrl_train_en),
    .ctrl_active  (ctrl_active),
    .quota        (quota),
    .conf_limit   (conf_limit),
    .tok_depth    (tok_depth),
    .tok_refill   (tok_refill),
    .tok_wr       (tok_wr),
    .dom_we       (dom_we)
);
