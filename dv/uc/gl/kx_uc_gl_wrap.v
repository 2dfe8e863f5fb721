// ============================================================================
// kx_uc_gl_wrap.v : Gate-level netlist in place of kx_uc_top
// ============================================================================

`include "kx_uc_params.vh"

`ifndef KX_UC_GL_SETS
`define KX_UC_GL_SETS 8
`endif
`ifndef KX_UC_GL_FILL_LINES
`define KX_UC_GL_FILL_LINES 8
`endif
`ifndef KX_UC_GL_FILL_RUNS
`define KX_UC_GL_FILL_RUNS 4
`endif
`ifndef KX_UC_GL_RSP_DEPTH
`define KX_UC_GL_RSP_DEPTH 4
`endif

module kx_uc_top #(
    parameter SETS       = `KX_UC_SETS,
    parameter FILL_LINES = `KX_UC_FILL_LINES,
    parameter FILL_RUNS  = `KX_UC_FILL_RUNS,
    parameter RSP_DEPTH  = `KX_UC_RSP_DEPTH
) (
    input wire clk,
    input wire rst_n,

    // Lookup request
    input  wire                    s_req_valid,
    output wire                    s_req_ready,
    input  wire                    s_req_thread,
    input  wire [`KX_UC_FTQ_W-1:0] s_req_ftq,
    input  wire [`KX_UC_WIN_W-1:0] s_req_addr,
    input  wire [`KX_UC_OFF_W-1:0] s_req_entry,
    input  wire [`KX_UC_OFF_W-1:0] s_req_exit,

    // Lookup response
    output wire                                m_rsp_valid,
    input  wire                                m_rsp_ready,
    output wire                                m_rsp_thread,
    output wire [            `KX_UC_FTQ_W-1:0] m_rsp_ftq,
    output wire                                m_rsp_hit,
    output wire                                m_rsp_last,
    output wire [            `KX_UC_CNT_W-1:0] m_rsp_count,
    output wire [`KX_UC_UOPS*`KX_UC_UOP_W-1:0] m_rsp_uop,
    output wire [`KX_UC_UOPS*`KX_UC_OFF_W-1:0] m_rsp_uop_off,
    output wire [            `KX_UC_END_W-1:0] m_rsp_end,

    // Fill
    input wire                                s_fill_valid,
    input wire                                s_fill_thread,
    input wire                                s_fill_first,
    input wire                                s_fill_last,
    input wire [            `KX_UC_WIN_W-1:0] s_fill_addr,
    input wire [            `KX_UC_OFF_W-1:0] s_fill_entry,
    input wire [          `KX_UC_EPOCH_W-1:0] s_fill_ticket,
    input wire [            `KX_UC_CNT_W-1:0] s_fill_count,
    input wire [`KX_UC_UOPS*`KX_UC_UOP_W-1:0] s_fill_uop,
    input wire [`KX_UC_UOPS*`KX_UC_OFF_W-1:0] s_fill_uop_off,
    input wire [            `KX_UC_END_W-1:0] s_fill_end,

    // Invalidation, flush and redirect
    input wire                     s_inv_valid,
    input wire [`KX_UC_LINE_W-1:0] s_inv_line,
    input wire                     s_flush_valid,
    input wire                     s_flush_all,
    input wire                     s_flush_thread,
    input wire                     s_rdr_valid,
    input wire                     s_rdr_thread,

    // Epochs
    output wire [`KX_UC_THREADS*`KX_UC_EPOCH_W-1:0] m_epoch,

    // APB4 slave
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [  `KX_UC_APB_AW-1:0] s_apb_paddr,
    input  wire [  `KX_UC_APB_DW-1:0] s_apb_pwdata,
    input  wire [`KX_UC_APB_DW/8-1:0] s_apb_pstrb,
    input  wire [                2:0] s_apb_pprot,
    output wire                       s_apb_pready,
    output wire [  `KX_UC_APB_DW-1:0] s_apb_prdata,
    output wire                       s_apb_pslverr
);

  // --------------------------------------------------------------------------
  // Size check
  // --------------------------------------------------------------------------
  // The netlist has no parameters, so a bench built for another size would
  // run against it unnoticed.
  initial begin
    if (SETS != `KX_UC_GL_SETS || FILL_LINES != `KX_UC_GL_FILL_LINES ||
        FILL_RUNS != `KX_UC_GL_FILL_RUNS || RSP_DEPTH != `KX_UC_GL_RSP_DEPTH) begin
      $display("FAIL gl_size bench sizes %0d %0d %0d %0d, netlist sizes %0d %0d %0d %0d", SETS,
               FILL_LINES, FILL_RUNS, RSP_DEPTH, `KX_UC_GL_SETS, `KX_UC_GL_FILL_LINES,
               `KX_UC_GL_FILL_RUNS, `KX_UC_GL_RSP_DEPTH);
      $finish;
    end
  end

  // --------------------------------------------------------------------------
  // Netlist
  // --------------------------------------------------------------------------
  kx_uc_top_gl u_netlist (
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

  // --------------------------------------------------------------------------
  // Observation nets
  // --------------------------------------------------------------------------
  // The testbench reads these by name in kx_uc_top. They are output ports
  // of the kx_uc_install netlist, wired by name in the netlist top.
  wire                   obs_evict_valid = u_netlist.obs_evict_valid;
  wire [            4:0] obs_evict_set = u_netlist.obs_evict_set;
  wire [`KX_UC_WAYS-1:0] obs_evict_ways = u_netlist.obs_evict_ways;
  wire                   obs_place_valid = u_netlist.obs_place_valid;
  wire [`KX_UC_WAYS-1:0] obs_place_ways = u_netlist.obs_place_ways;
  wire                   obs_end_valid = u_netlist.obs_end_valid;
  wire                   obs_end_commit = u_netlist.obs_end_commit;

endmodule
