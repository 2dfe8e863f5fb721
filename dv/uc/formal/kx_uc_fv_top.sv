// ============================================================================
// kx_uc_fv_top.sv : Formal harness of kx_uc_top under the input rules
// ============================================================================

`include "kx_uc_params.vh"

module kx_uc_fv_top #(
    parameter SETS       = 2,
    parameter FILL_LINES = 6,
    parameter FILL_RUNS  = 2,
    parameter RSP_DEPTH  = 4
) (
    input logic clk,

    // Free inputs
    input logic                                s_req_valid,
    input logic                                s_req_thread,
    input logic [            `KX_UC_FTQ_W-1:0] s_req_ftq,
    input logic [            `KX_UC_WIN_W-1:0] s_req_addr,
    input logic [            `KX_UC_OFF_W-1:0] s_req_entry,
    input logic [            `KX_UC_OFF_W-1:0] s_req_exit,
    input logic                                m_rsp_ready,
    input logic                                s_fill_valid,
    input logic                                s_fill_thread,
    input logic                                s_fill_first,
    input logic                                s_fill_last,
    input logic [            `KX_UC_WIN_W-1:0] s_fill_addr,
    input logic [            `KX_UC_OFF_W-1:0] s_fill_entry,
    input logic [          `KX_UC_EPOCH_W-1:0] s_fill_ticket,
    input logic [            `KX_UC_CNT_W-1:0] s_fill_count,
    input logic [`KX_UC_UOPS*`KX_UC_UOP_W-1:0] s_fill_uop,
    input logic [`KX_UC_UOPS*`KX_UC_OFF_W-1:0] s_fill_uop_off,
    input logic [            `KX_UC_END_W-1:0] s_fill_end,
    input logic                                s_inv_valid,
    input logic [           `KX_UC_LINE_W-1:0] s_inv_line,
    input logic                                s_flush_valid,
    input logic                                s_flush_all,
    input logic                                s_flush_thread,
    input logic                                s_rdr_valid,
    input logic                                s_rdr_thread,
    input logic                                apb_start,
    input logic                                apb_write,
    input logic [           `KX_UC_APB_AW-1:0] apb_addr,
    input logic [           `KX_UC_APB_DW-1:0] apb_wdata,
    input logic [         `KX_UC_APB_DW/8-1:0] s_apb_pstrb,
    input logic [                         2:0] s_apb_pprot
);

  localparam EPOCH_W = `KX_UC_EPOCH_W;

  // ==========================================================================
  // Reset
  // ==========================================================================
  // One reset cycle is enough for the synchronous reset and keeps the
  // bounded depths short.
  logic rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // Design outputs
  logic s_req_ready, m_rsp_valid, m_rsp_thread, m_rsp_hit, m_rsp_last;
  logic [`KX_UC_FTQ_W-1:0] m_rsp_ftq;
  logic [`KX_UC_CNT_W-1:0] m_rsp_count;
  logic [`KX_UC_UOPS*`KX_UC_UOP_W-1:0] m_rsp_uop;
  logic [`KX_UC_UOPS*`KX_UC_OFF_W-1:0] m_rsp_uop_off;
  logic [`KX_UC_END_W-1:0] m_rsp_end;
  logic [`KX_UC_THREADS*EPOCH_W-1:0] m_epoch;
  logic s_apb_pready, s_apb_pslverr;
  logic [`KX_UC_APB_DW-1:0] s_apb_prdata;

  // ==========================================================================
  // APB master
  // ==========================================================================
  // A transfer holds its signals from the setup phase through the access
  // phase, which ends at once because pready is always high.
  logic s_apb_psel, s_apb_penable, s_apb_pwrite;
  logic [`KX_UC_APB_AW-1:0] s_apb_paddr;
  logic [`KX_UC_APB_DW-1:0] s_apb_pwdata;

  always @(posedge clk) begin
    if (!rst_n) begin
      s_apb_psel    <= 1'b0;
      s_apb_penable <= 1'b0;
    end else if (!s_apb_psel) begin
      s_apb_psel   <= apb_start;
      s_apb_pwrite <= apb_write;
      s_apb_paddr  <= apb_addr;
      s_apb_pwdata <= apb_wdata;
    end else if (!s_apb_penable) begin
      s_apb_penable <= 1'b1;
    end else begin
      s_apb_psel    <= 1'b0;
      s_apb_penable <= 1'b0;
    end
  end

  // ==========================================================================
  // Fill ticket rule
  // ==========================================================================
  // A ticket is an epoch of its thread that the fetch unit sampled at most
  // 255 advances before the run's last beat. At the first beat the advances
  // so far are the distance from the current epoch, because m_epoch does not
  // yet show this cycle's advance. The run is followed at the port from its
  // first beat to its last, whatever the block drops.
  logic [1:0] run_open;
  logic [8:0] run_age[0:1];

  wire [EPOCH_W-1:0] beat_epoch = m_epoch[s_fill_thread*EPOCH_W+:EPOCH_W];
  wire beat_advance = dut.u_fv_props.advance[s_fill_thread];
  wire [8:0] first_age = {1'b0, beat_epoch - s_fill_ticket} + {8'd0, beat_advance};
  wire [8:0] next_age = run_age[s_fill_thread] + {8'd0, beat_advance};
  wire [8:0] beat_age = s_fill_first ? first_age : next_age;
  wire in_run = s_fill_first || run_open[s_fill_thread];

  always @(posedge clk) begin
    integer t;
    if (!rst_n) begin
      run_open <= 2'b00;
      for (t = 0; t < 2; t = t + 1) run_age[t] <= 9'd0;
    end else begin
      for (t = 0; t < 2; t = t + 1)
      if (run_open[t] && run_age[t] != 9'h1ff)
        run_age[t] <= run_age[t] + {8'd0, dut.u_fv_props.advance[t]};
      if (s_fill_valid && in_run) begin
        run_open[s_fill_thread] <= !s_fill_last;
        run_age[s_fill_thread]  <= beat_age;
      end
    end
  end

  always @(*) begin
    if (!rst_n) begin
      assume (!s_req_valid && !s_fill_valid && !s_inv_valid && !s_flush_valid && !s_rdr_valid &&
              !apb_start);
    end else begin
      if (s_fill_valid && in_run && s_fill_last) assume (beat_age <= 9'd255);
    end
`ifdef FV_REACH_RUN
    // one window, no kill or squash, and register writes to CTRL only
    assume (s_req_addr == '0 && s_fill_addr == '0 && m_rsp_ready);
    assume (!s_inv_valid && !s_flush_valid && !s_rdr_valid);
    assume (!apb_start || (apb_write && apb_addr == 12'h004 && apb_wdata[0]));
`endif
  end

  // ==========================================================================
  // Design
  // ==========================================================================
  kx_uc_top #(
      .SETS      (SETS),
      .FILL_LINES(FILL_LINES),
      .FILL_RUNS (FILL_RUNS),
      .RSP_DEPTH (RSP_DEPTH)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_req_valid   (s_req_valid),
      .s_req_ready   (s_req_ready),
      .s_req_thread  (s_req_thread),
      .s_req_ftq     (s_req_ftq),
      .s_req_addr    (s_req_addr),
      .s_req_entry   (s_req_entry),
      .s_req_exit    (s_req_exit),
      .m_rsp_valid   (m_rsp_valid),
      .m_rsp_ready   (m_rsp_ready),
      .m_rsp_thread  (m_rsp_thread),
      .m_rsp_ftq     (m_rsp_ftq),
      .m_rsp_hit     (m_rsp_hit),
      .m_rsp_last    (m_rsp_last),
      .m_rsp_count   (m_rsp_count),
      .m_rsp_uop     (m_rsp_uop),
      .m_rsp_uop_off (m_rsp_uop_off),
      .m_rsp_end     (m_rsp_end),
      .s_fill_valid  (s_fill_valid),
      .s_fill_thread (s_fill_thread),
      .s_fill_first  (s_fill_first),
      .s_fill_last   (s_fill_last),
      .s_fill_addr   (s_fill_addr),
      .s_fill_entry  (s_fill_entry),
      .s_fill_ticket (s_fill_ticket),
      .s_fill_count  (s_fill_count),
      .s_fill_uop    (s_fill_uop),
      .s_fill_uop_off(s_fill_uop_off),
      .s_fill_end    (s_fill_end),
      .s_inv_valid   (s_inv_valid),
      .s_inv_line    (s_inv_line),
      .s_flush_valid (s_flush_valid),
      .s_flush_all   (s_flush_all),
      .s_flush_thread(s_flush_thread),
      .s_rdr_valid   (s_rdr_valid),
      .s_rdr_thread  (s_rdr_thread),
      .m_epoch       (m_epoch),
      .s_apb_psel    (s_apb_psel),
      .s_apb_penable (s_apb_penable),
      .s_apb_pwrite  (s_apb_pwrite),
      .s_apb_paddr   (s_apb_paddr),
      .s_apb_pwdata  (s_apb_pwdata),
      .s_apb_pstrb   (s_apb_pstrb),
      .s_apb_pprot   (s_apb_pprot),
      .s_apb_pready  (s_apb_pready),
      .s_apb_prdata  (s_apb_prdata),
      .s_apb_pslverr (s_apb_pslverr)
  );

endmodule
