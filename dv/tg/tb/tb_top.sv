// ============================================================================
// tb_top.sv : Kalix-TG top-level testbench harness
// ============================================================================

`include "kx_tg_params.vh"

// ----------------------------------------------------------------------------
// Port bus
// ----------------------------------------------------------------------------

interface kx_tg_bus (
  input logic clk
);
  logic        rst_n;

  logic        s_req_valid;
  logic [1:0]  s_req_ready;
  logic        s_req_thread;
  logic [6:0]  s_req_ftq;
  logic [33:0] s_req_pc;
  logic [1:0]  s_req_slot_valid;
  logic [7:0]  s_req_slot_off;
  logic [1:0]  s_req_hist_count;
  logic        s_req_hist_dir;

  logic        m_rsp_valid;
  logic        m_rsp_thread;
  logic [6:0]  m_rsp_ftq;
  logic [1:0]  m_rsp_dir;
  logic [3:0]  m_rsp_conf;
  logic [5:0]  m_rsp_provider;
  logic [1:0]  m_rsp_alt;

  logic        s_cmt_valid;
  logic        s_cmt_thread;
  logic [6:0]  s_cmt_ftq;
  logic [33:0] s_cmt_pc;
  logic [1:0]  s_cmt_slot_valid;
  logic [7:0]  s_cmt_slot_off;
  logic [1:0]  s_cmt_taken;

  logic [1:0]  s_rdr_valid;
  logic [13:0] s_rdr_ftq;

  logic        s_apb_psel;
  logic        s_apb_penable;
  logic        s_apb_pwrite;
  logic [11:0] s_apb_paddr;
  logic [31:0] s_apb_pwdata;
  logic [3:0]  s_apb_pstrb;
  logic [2:0]  s_apb_pprot;
  logic        s_apb_pready;
  logic [31:0] s_apb_prdata;
  logic        s_apb_pslverr;

  logic [6:0]  proto_flag;
endinterface

// ----------------------------------------------------------------------------
// Harness
// ----------------------------------------------------------------------------

module tb_top #(
  parameter int FTQ_DEPTH = `KX_TG_FTQ_DEPTH,
  parameter int BASE_W    = `KX_TG_BASE_W,
  parameter int IDX_W     = `KX_TG_IDX_W,
  parameter int HIST_W    = `KX_TG_HIST_W,
  parameter int LEN1      = `KX_TG_LEN1,
  parameter int LEN2      = `KX_TG_LEN2,
  parameter int LEN3      = `KX_TG_LEN3,
  parameter int LEN4      = `KX_TG_LEN4
);
  import kx_tg_tb_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  kx_tg_bus bus (.clk(clk));

  kx_tg_top #(
    .FTQ_DEPTH (FTQ_DEPTH),
    .BASE_W    (BASE_W),
    .IDX_W     (IDX_W),
    .HIST_W    (HIST_W),
    .LEN1      (LEN1),
    .LEN2      (LEN2),
    .LEN3      (LEN3),
    .LEN4      (LEN4)
  ) u_dut (
    .clk              (clk),
    .rst_n            (bus.rst_n),
    .s_req_valid      (bus.s_req_valid),
    .s_req_ready      (bus.s_req_ready),
    .s_req_thread     (bus.s_req_thread),
    .s_req_ftq        (bus.s_req_ftq),
    .s_req_pc         (bus.s_req_pc),
    .s_req_slot_valid (bus.s_req_slot_valid),
    .s_req_slot_off   (bus.s_req_slot_off),
    .s_req_hist_count (bus.s_req_hist_count),
    .s_req_hist_dir   (bus.s_req_hist_dir),
    .m_rsp_valid      (bus.m_rsp_valid),
    .m_rsp_thread     (bus.m_rsp_thread),
    .m_rsp_ftq        (bus.m_rsp_ftq),
    .m_rsp_dir        (bus.m_rsp_dir),
    .m_rsp_conf       (bus.m_rsp_conf),
    .m_rsp_provider   (bus.m_rsp_provider),
    .m_rsp_alt        (bus.m_rsp_alt),
    .s_cmt_valid      (bus.s_cmt_valid),
    .s_cmt_thread     (bus.s_cmt_thread),
    .s_cmt_ftq        (bus.s_cmt_ftq),
    .s_cmt_pc         (bus.s_cmt_pc),
    .s_cmt_slot_valid (bus.s_cmt_slot_valid),
    .s_cmt_slot_off   (bus.s_cmt_slot_off),
    .s_cmt_taken      (bus.s_cmt_taken),
    .s_rdr_valid      (bus.s_rdr_valid),
    .s_rdr_ftq        (bus.s_rdr_ftq),
    .s_apb_psel       (bus.s_apb_psel),
    .s_apb_penable    (bus.s_apb_penable),
    .s_apb_pwrite     (bus.s_apb_pwrite),
    .s_apb_paddr      (bus.s_apb_paddr),
    .s_apb_pwdata     (bus.s_apb_pwdata),
    .s_apb_pstrb      (bus.s_apb_pstrb),
    .s_apb_pprot      (bus.s_apb_pprot),
    .s_apb_pready     (bus.s_apb_pready),
    .s_apb_prdata     (bus.s_apb_prdata),
    .s_apb_pslverr    (bus.s_apb_pslverr)
  );

  assign bus.proto_flag = u_dut.u_top_chk.proto_flag;

  // --------------------------------------------------------------------------
  // Port assertions
  // --------------------------------------------------------------------------

  logic reset_seen = 1'b0;
  always @(posedge clk) if (!bus.rst_n) reset_seen <= 1'b1;

  a_pready :
  assert property (@(posedge clk) disable iff (!reset_seen) bus.s_apb_pready)
  else $error("KX_TG_TB a_pready: s_apb_pready low");

  a_ready_after_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !bus.rst_n |=> bus.s_req_ready == 2'b00)
  else $error("KX_TG_TB a_ready_after_reset: s_req_ready high in reset or in cycle 0");

  a_rsp_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !bus.rst_n |=> !bus.m_rsp_valid)
  else $error("KX_TG_TB a_rsp_reset: m_rsp_valid high after a reset edge");

  a_rsp_idle_zero :
  assert property (@(posedge clk) disable iff (!reset_seen || !bus.rst_n)
    !bus.m_rsp_valid |-> {bus.m_rsp_thread, bus.m_rsp_ftq, bus.m_rsp_dir, bus.m_rsp_conf,
                          bus.m_rsp_provider, bus.m_rsp_alt} == '0)
  else $error("KX_TG_TB a_rsp_idle_zero: response field set without m_rsp_valid");

  a_rsp_provider_code :
  assert property (@(posedge clk) disable iff (!reset_seen || !bus.rst_n)
    bus.m_rsp_valid |-> bus.m_rsp_provider[2:0] <= 3'd4 && bus.m_rsp_provider[5:3] <= 3'd4)
  else $error("KX_TG_TB a_rsp_provider_code: provider code above 4");

  // --------------------------------------------------------------------------
  // Port cover points
  // --------------------------------------------------------------------------

  c_rdr_both :
  cover property (@(posedge clk) disable iff (!reset_seen || !bus.rst_n) bus.s_rdr_valid == 2'b11);

  for (genvar t = 0; t < 2; t++) begin : g_cover_thread
    c_rdr_restart_1 :
    cover property (@(posedge clk) disable iff (!reset_seen || !bus.rst_n)
      bus.s_rdr_valid[t] ##1 bus.s_rdr_valid[t]);

    c_rdr_restart_2 :
    cover property (@(posedge clk) disable iff (!reset_seen || !bus.rst_n)
      bus.s_rdr_valid[t] ##1 !bus.s_rdr_valid[t] ##1 bus.s_rdr_valid[t]);

    c_rdr_with_response :
    cover property (@(posedge clk) disable iff (!reset_seen || !bus.rst_n)
      bus.s_rdr_valid[t] && bus.m_rsp_valid && bus.m_rsp_thread == t
      && bus.m_rsp_ftq == bus.s_rdr_ftq[7*t+:7]);

    c_rdr_with_request :
    cover property (@(posedge clk) disable iff (!reset_seen || !bus.rst_n)
      bus.s_rdr_valid[t] && bus.s_req_valid && bus.s_req_thread == t && bus.s_req_ready[t]);

    c_ready_one_thread :
    cover property (@(posedge clk) disable iff (!reset_seen || !bus.rst_n)
      bus.s_req_ready[t] && !bus.s_req_ready[1-t]);
  end

  c_commit_with_response :
  cover property (@(posedge clk) disable iff (!reset_seen || !bus.rst_n)
    bus.s_cmt_valid && bus.m_rsp_valid && bus.m_rsp_thread == bus.s_cmt_thread
    && bus.m_rsp_ftq == bus.s_cmt_ftq);

  c_rdr_with_commit :
  cover property (@(posedge clk) disable iff (!reset_seen || !bus.rst_n)
    bus.s_cmt_valid && bus.s_rdr_valid[bus.s_cmt_thread]);

  c_apb_error :
  cover property (@(posedge clk) disable iff (!reset_seen || !bus.rst_n)
    bus.s_apb_psel && bus.s_apb_penable && bus.s_apb_pslverr);

  // --------------------------------------------------------------------------
  // Cycle watchdog and test selection
  // --------------------------------------------------------------------------

  longint cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= kx_tg_tb_pkg::cycle_limit && !kx_tg_tb_pkg::verdict_done) begin
      kx_tg_tb_pkg::verdict_done = 1'b1;
      $display("FAIL %s watchdog: cycle limit %0d reached", kx_tg_tb_pkg::run_name,
               kx_tg_tb_pkg::cycle_limit);
      $finish;
    end
  end

  initial begin
    kx_tg_bench  bench;
    kx_tg_size_t size;
    string       test_name;
    int unsigned seed;

    test_name = "random";
    seed      = 1;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));

    size.ftq_depth = FTQ_DEPTH;
    size.base_w    = BASE_W;
    size.idx_w     = IDX_W;
    size.hist_w    = HIST_W;
    size.len[1]    = LEN1;
    size.len[2]    = LEN2;
    size.len[3]    = LEN3;
    size.len[4]    = LEN4;

    bench = new(bus, size, test_name, seed);
    bench.run();
  end
endmodule
