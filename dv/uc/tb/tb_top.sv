// ==========================================================================
// tb_top.sv : Kalix-UC top-level testbench harness
// ==========================================================================

// --------------------------------------------------------------------------
// Port and observation bus
// --------------------------------------------------------------------------

interface kx_uc_bus (
  input logic clk
);
  logic         rst_n;

  logic         s_req_valid;
  logic         s_req_ready;
  logic         s_req_thread;
  logic [5:0]   s_req_ftq;
  logic [38:0]  s_req_addr;
  logic [4:0]   s_req_entry;
  logic [4:0]   s_req_exit;

  logic         m_rsp_valid;
  logic         m_rsp_ready;
  logic         m_rsp_thread;
  logic [5:0]   m_rsp_ftq;
  logic         m_rsp_hit;
  logic         m_rsp_last;
  logic [2:0]   m_rsp_count;
  logic [383:0] m_rsp_uop;
  logic [29:0]  m_rsp_uop_off;
  logic [5:0]   m_rsp_end;

  logic         s_fill_valid;
  logic         s_fill_thread;
  logic         s_fill_first;
  logic         s_fill_last;
  logic [38:0]  s_fill_addr;
  logic [4:0]   s_fill_entry;
  logic [7:0]   s_fill_ticket;
  logic [2:0]   s_fill_count;
  logic [383:0] s_fill_uop;
  logic [29:0]  s_fill_uop_off;
  logic [5:0]   s_fill_end;

  logic         s_inv_valid;
  logic [37:0]  s_inv_line;
  logic         s_flush_valid;
  logic         s_flush_all;
  logic         s_flush_thread;
  logic         s_rdr_valid;
  logic         s_rdr_thread;

  logic [15:0]  m_epoch;

  logic         s_apb_psel;
  logic         s_apb_penable;
  logic         s_apb_pwrite;
  logic [11:0]  s_apb_paddr;
  logic [31:0]  s_apb_pwdata;
  logic [3:0]   s_apb_pstrb;
  logic [2:0]   s_apb_pprot;
  logic         s_apb_pready;
  logic [31:0]  s_apb_prdata;
  logic         s_apb_pslverr;

  logic         obs_evict_valid;
  logic [4:0]   obs_evict_set;
  logic [7:0]   obs_evict_ways;
  logic         obs_place_valid;
  logic [7:0]   obs_place_ways;
  logic         obs_end_valid;
  logic         obs_end_commit;
endinterface

// --------------------------------------------------------------------------
// Harness
// --------------------------------------------------------------------------

module tb_top;
  import kx_uc_tb_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  kx_uc_bus bus (.clk(clk));

  kx_uc_top #(
    .SETS       (SETS),
    .FILL_LINES (FILL_LINES),
    .FILL_RUNS  (FILL_RUNS),
    .RSP_DEPTH  (RSP_DEPTH)
  ) u_dut (
    .clk            (clk),
    .rst_n          (bus.rst_n),
    .s_req_valid    (bus.s_req_valid),
    .s_req_ready    (bus.s_req_ready),
    .s_req_thread   (bus.s_req_thread),
    .s_req_ftq      (bus.s_req_ftq),
    .s_req_addr     (bus.s_req_addr),
    .s_req_entry    (bus.s_req_entry),
    .s_req_exit     (bus.s_req_exit),
    .m_rsp_valid    (bus.m_rsp_valid),
    .m_rsp_ready    (bus.m_rsp_ready),
    .m_rsp_thread   (bus.m_rsp_thread),
    .m_rsp_ftq      (bus.m_rsp_ftq),
    .m_rsp_hit      (bus.m_rsp_hit),
    .m_rsp_last     (bus.m_rsp_last),
    .m_rsp_count    (bus.m_rsp_count),
    .m_rsp_uop      (bus.m_rsp_uop),
    .m_rsp_uop_off  (bus.m_rsp_uop_off),
    .m_rsp_end      (bus.m_rsp_end),
    .s_fill_valid   (bus.s_fill_valid),
    .s_fill_thread  (bus.s_fill_thread),
    .s_fill_first   (bus.s_fill_first),
    .s_fill_last    (bus.s_fill_last),
    .s_fill_addr    (bus.s_fill_addr),
    .s_fill_entry   (bus.s_fill_entry),
    .s_fill_ticket  (bus.s_fill_ticket),
    .s_fill_count   (bus.s_fill_count),
    .s_fill_uop     (bus.s_fill_uop),
    .s_fill_uop_off (bus.s_fill_uop_off),
    .s_fill_end     (bus.s_fill_end),
    .s_inv_valid    (bus.s_inv_valid),
    .s_inv_line     (bus.s_inv_line),
    .s_flush_valid  (bus.s_flush_valid),
    .s_flush_all    (bus.s_flush_all),
    .s_flush_thread (bus.s_flush_thread),
    .s_rdr_valid    (bus.s_rdr_valid),
    .s_rdr_thread   (bus.s_rdr_thread),
    .m_epoch        (bus.m_epoch),
    .s_apb_psel     (bus.s_apb_psel),
    .s_apb_penable  (bus.s_apb_penable),
    .s_apb_pwrite   (bus.s_apb_pwrite),
    .s_apb_paddr    (bus.s_apb_paddr),
    .s_apb_pwdata   (bus.s_apb_pwdata),
    .s_apb_pstrb    (bus.s_apb_pstrb),
    .s_apb_pprot    (bus.s_apb_pprot),
    .s_apb_pready   (bus.s_apb_pready),
    .s_apb_prdata   (bus.s_apb_prdata),
    .s_apb_pslverr  (bus.s_apb_pslverr)
  );

  // Observation nets of the install
  assign bus.obs_evict_valid = u_dut.obs_evict_valid;
  assign bus.obs_evict_set   = u_dut.obs_evict_set;
  assign bus.obs_evict_ways  = u_dut.obs_evict_ways;
  assign bus.obs_place_valid = u_dut.obs_place_valid;
  assign bus.obs_place_ways  = u_dut.obs_place_ways;
  assign bus.obs_end_valid   = u_dut.obs_end_valid;
  assign bus.obs_end_commit  = u_dut.obs_end_commit;

  // ------------------------------------------------------------------------
  // Port assertions
  // ------------------------------------------------------------------------

  logic rst_seen = 1'b0;
  always @(posedge clk) if (bus.rst_n === 1'b0) rst_seen <= 1'b1;

  // A response waiting for its handshake stays valid and stable unless a
  // redirect of its thread squashes it.
  a_rsp_stable :
  assert property (@(posedge clk) disable iff (!bus.rst_n || !rst_seen)
    bus.m_rsp_valid && !bus.m_rsp_ready && !(bus.s_rdr_valid && bus.s_rdr_thread == bus.m_rsp_thread)
    |=> bus.m_rsp_valid && $stable(bus.m_rsp_thread) && $stable(bus.m_rsp_ftq) && $stable(bus.m_rsp_hit)
        && $stable(bus.m_rsp_last) && $stable(bus.m_rsp_count) && $stable(bus.m_rsp_uop)
        && $stable(bus.m_rsp_uop_off) && $stable(bus.m_rsp_end))
  else $error("KX_UC_TB a_rsp_stable: response changed or fell before its handshake");

  a_ready_reset :
  assert property (@(posedge clk) !bus.rst_n |=> !bus.s_req_ready)
  else $error("KX_UC_TB a_ready_reset: s_req_ready high in the first cycle after reset");

  a_ready_in_reset :
  assert property (@(posedge clk) !bus.rst_n |-> !bus.s_req_ready)
  else $error("KX_UC_TB a_ready_in_reset: s_req_ready high during reset");

  a_pready :
  assert property (@(posedge clk) disable iff (!bus.rst_n || !rst_seen) bus.s_apb_pready)
  else $error("KX_UC_TB a_pready: s_apb_pready low");

  a_rsp_known :
  assert property (@(posedge clk) disable iff (!bus.rst_n || !rst_seen) !$isunknown(bus.m_rsp_valid) &&
    !$isunknown(bus.s_req_ready) && !$isunknown(bus.m_epoch) &&
    (!bus.m_rsp_valid || !$isunknown({bus.m_rsp_thread, bus.m_rsp_ftq, bus.m_rsp_hit, bus.m_rsp_last,
                                      bus.m_rsp_count, bus.m_rsp_uop, bus.m_rsp_uop_off, bus.m_rsp_end})))
  else $error("KX_UC_TB a_rsp_known: unknown value on a response or control output");

  a_obs_known :
  assert property (@(posedge clk) disable iff (!bus.rst_n || !rst_seen)
    !$isunknown({bus.obs_evict_valid, bus.obs_place_valid, bus.obs_end_valid}) &&
    (!bus.obs_evict_valid || !$isunknown({bus.obs_evict_set, bus.obs_evict_ways})) &&
    (!bus.obs_place_valid || !$isunknown(bus.obs_place_ways)) &&
    (!bus.obs_end_valid || !$isunknown(bus.obs_end_commit)))
  else $error("KX_UC_TB a_obs_known: unknown value on an observation net");

  // ------------------------------------------------------------------------
  // Cycle watchdog and test selection
  // ------------------------------------------------------------------------

  longint cycle     = 0;
  longint max_cycle = 0;
  string  test_name = "random";

  always @(posedge clk) begin
    longint limit;
    limit = max_cycle > 0 ? max_cycle : kx_uc_tb_pkg::cycle_limit;
    cycle <= cycle + 1;
    if (cycle >= limit && !kx_uc_tb_pkg::verdict_done) begin
      kx_uc_tb_pkg::verdict_done = 1'b1;
      $display("FAIL %s watchdog: cycle limit %0d reached", kx_uc_tb_pkg::run_name, limit);
      $finish;
    end
  end

  initial begin
    kx_uc_bench  bench;
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycle));
    bench = new(bus, test_name, seed);
    bench.run();
  end
endmodule
