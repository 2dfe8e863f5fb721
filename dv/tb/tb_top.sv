// ==========================================================================
// tb_top.sv : Kalix-LP top-level testbench harness
// ==========================================================================

// --------------------------------------------------------------------------
// Port and observation bus
// --------------------------------------------------------------------------

interface kx_bus (
  input logic clk
);
  localparam int PW = kx_tb_pkg::PTR_W;
  localparam int EW = kx_tb_pkg::ENTRY_W;
  localparam int N  = kx_tb_pkg::ENTRIES;

  logic          rst_n;

  logic          s_req_valid;
  logic          s_req_ready;
  logic          s_req_thread;
  logic [PW-1:0] s_req_ftq;
  logic [33:0]   s_req_pc;
  logic [1:0]    s_req_slot_valid;
  logic [7:0]    s_req_slot_off;
  logic [1:0]    s_main_dir;
  logic [3:0]    s_main_conf;

  logic          m_rsp_valid;
  logic          m_rsp_thread;
  logic [PW-1:0] m_rsp_ftq;
  logic [1:0]    m_rsp_hit;
  logic [1:0]    m_rsp_override;
  logic [1:0]    m_rsp_loop_dir;

  logic [1:0]    s_cmt_valid;
  logic [1:0]    s_cmt_thread;
  logic [2*PW-1:0] s_cmt_ftq;
  logic [1:0]    s_cmt_slot;
  logic [75:0]   s_cmt_pc;
  logic [1:0]    s_cmt_taken;
  logic [1:0]    s_cmt_backward;
  logic [1:0]    s_cmt_main_dir;

  logic          s_rdr_valid;
  logic          s_rdr_thread;
  logic [PW-1:0] s_rdr_ftq;
  logic          s_rdr_slot;
  logic          s_rdr_mispredict;
  logic          s_rdr_taken;

  logic          s_flush_valid;
  logic [1:0]    s_flush_kind;
  logic          s_flush_thread;
  logic [3:0]    s_flush_domain;

  logic          s_apb_psel;
  logic          s_apb_penable;
  logic          s_apb_pwrite;
  logic [11:0]   s_apb_paddr;
  logic [31:0]   s_apb_pwdata;
  logic [3:0]    s_apb_pstrb;
  logic [2:0]    s_apb_pprot;
  logic [31:0]   s_apb_prdata;
  logic          s_apb_pready;
  logic          s_apb_pslverr;

  logic [1:0]    obs_cmt_valid;
  logic [1:0]    obs_cmt_retire;
  logic [1:0]    obs_cmt_orphan;
  logic [1:0]    obs_cmt_live;
  logic [2*EW-1:0] obs_cmt_entry;
  logic [27:0]   obs_cmt_count;
  logic [1:0]    obs_cmt_inval;
  logic [1:0]    obs_cmt_invert;
  logic [1:0]    obs_cmt_attempt;
  logic [1:0]    obs_cmt_alloc;
  logic [2*EW-1:0] obs_cmt_alloc_entry;
  logic [N-1:0]    obs_valid;
  logic [N-1:0]    obs_thread;
  logic [N-1:0]    obs_dir;
  logic [4*N-1:0]  obs_domain;
  logic [12*N-1:0] obs_tag;
  logic [14*N-1:0] obs_trip;
  logic [3*N-1:0]  obs_conf;
  logic [3*N-1:0]  obs_age;
  logic [N-1:0]    obs_gen;
  logic [14*N-1:0] obs_spec;
  logic [14*N-1:0] obs_commit;
  logic          obs_busy;
endinterface

// --------------------------------------------------------------------------
// Observation tap, bound into kx_top
// --------------------------------------------------------------------------

// The ports-only build reads no net inside the DUT, so that a flattened
// netlist can stand in for it.
`ifndef KX_TB_PORTS_ONLY
module kx_obs_tap #(
  parameter int EW = kx_tb_pkg::ENTRY_W,
  parameter int N  = kx_tb_pkg::ENTRIES
) (
  input logic [1:0]    obs_cmt_valid,
  input logic [1:0]    obs_cmt_retire,
  input logic [1:0]    obs_cmt_orphan,
  input logic [1:0]    obs_cmt_live,
  input logic [2*EW-1:0] obs_cmt_entry,
  input logic [27:0]   obs_cmt_count,
  input logic [1:0]    obs_cmt_inval,
  input logic [1:0]    obs_cmt_invert,
  input logic [1:0]    obs_cmt_attempt,
  input logic [1:0]    obs_cmt_alloc,
  input logic [2*EW-1:0] obs_cmt_alloc_entry,
  input logic [N-1:0]    obs_valid,
  input logic [N-1:0]    obs_thread,
  input logic [N-1:0]    obs_dir,
  input logic [4*N-1:0]  obs_domain,
  input logic [12*N-1:0] obs_tag,
  input logic [14*N-1:0] obs_trip,
  input logic [3*N-1:0]  obs_conf,
  input logic [3*N-1:0]  obs_age,
  input logic [N-1:0]    obs_gen,
  input logic [14*N-1:0] obs_spec,
  input logic [14*N-1:0] obs_commit,
  input logic          obs_busy
);
endmodule

bind kx_top kx_obs_tap u_obs_tap (
  .obs_cmt_valid       (obs_cmt_valid),
  .obs_cmt_retire      (obs_cmt_retire),
  .obs_cmt_orphan      (obs_cmt_orphan),
  .obs_cmt_live        (obs_cmt_live),
  .obs_cmt_entry       (obs_cmt_entry),
  .obs_cmt_count       (obs_cmt_count),
  .obs_cmt_inval       (obs_cmt_inval),
  .obs_cmt_invert      (obs_cmt_invert),
  .obs_cmt_attempt     (obs_cmt_attempt),
  .obs_cmt_alloc       (obs_cmt_alloc),
  .obs_cmt_alloc_entry (obs_cmt_alloc_entry),
  .obs_valid           (obs_valid),
  .obs_thread          (obs_thread),
  .obs_dir             (obs_dir),
  .obs_domain          (obs_domain),
  .obs_tag             (obs_tag),
  .obs_trip            (obs_trip),
  .obs_conf            (obs_conf),
  .obs_age             (obs_age),
  .obs_gen             (obs_gen),
  .obs_spec            (obs_spec),
  .obs_commit          (obs_commit),
  .obs_busy            (obs_busy)
);
`endif

// --------------------------------------------------------------------------
// Harness
// --------------------------------------------------------------------------

module tb_top;
  import kx_tb_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  kx_bus bus (.clk(clk));

`ifdef KX_TB_NO_DUT_PARAMS
  kx_top u_dut (
`else
  kx_top #(
    .SETS      (SETS),
    .FTQ_DEPTH (FTQ_DEPTH),
    .LOG_DEPTH (LOG_DEPTH),
    .LOG_BANKS (LOG_BANKS)
  ) u_dut (
`endif
    .clk                 (clk),
    .rst_n               (bus.rst_n),
    .s_req_valid         (bus.s_req_valid),
    .s_req_ready         (bus.s_req_ready),
    .s_req_thread        (bus.s_req_thread),
    .s_req_ftq           (bus.s_req_ftq),
    .s_req_pc            (bus.s_req_pc),
    .s_req_slot_valid    (bus.s_req_slot_valid),
    .s_req_slot_off      (bus.s_req_slot_off),
    .s_main_dir          (bus.s_main_dir),
    .s_main_conf         (bus.s_main_conf),
    .m_rsp_valid         (bus.m_rsp_valid),
    .m_rsp_thread        (bus.m_rsp_thread),
    .m_rsp_ftq           (bus.m_rsp_ftq),
    .m_rsp_hit           (bus.m_rsp_hit),
    .m_rsp_override      (bus.m_rsp_override),
    .m_rsp_loop_dir      (bus.m_rsp_loop_dir),
    .s_cmt_valid         (bus.s_cmt_valid),
    .s_cmt_thread        (bus.s_cmt_thread),
    .s_cmt_ftq           (bus.s_cmt_ftq),
    .s_cmt_slot          (bus.s_cmt_slot),
    .s_cmt_pc            (bus.s_cmt_pc),
    .s_cmt_taken         (bus.s_cmt_taken),
    .s_cmt_backward      (bus.s_cmt_backward),
    .s_cmt_main_dir      (bus.s_cmt_main_dir),
    .s_rdr_valid         (bus.s_rdr_valid),
    .s_rdr_thread        (bus.s_rdr_thread),
    .s_rdr_ftq           (bus.s_rdr_ftq),
    .s_rdr_slot          (bus.s_rdr_slot),
    .s_rdr_mispredict    (bus.s_rdr_mispredict),
    .s_rdr_taken         (bus.s_rdr_taken),
    .s_flush_valid       (bus.s_flush_valid),
    .s_flush_kind        (bus.s_flush_kind),
    .s_flush_thread      (bus.s_flush_thread),
    .s_flush_domain      (bus.s_flush_domain),
    .s_apb_psel          (bus.s_apb_psel),
    .s_apb_penable       (bus.s_apb_penable),
    .s_apb_pwrite        (bus.s_apb_pwrite),
    .s_apb_paddr         (bus.s_apb_paddr),
    .s_apb_pwdata        (bus.s_apb_pwdata),
    .s_apb_pstrb         (bus.s_apb_pstrb),
    .s_apb_pprot         (bus.s_apb_pprot),
    .s_apb_prdata        (bus.s_apb_prdata),
    .s_apb_pready        (bus.s_apb_pready),
    .s_apb_pslverr       (bus.s_apb_pslverr)
  );

  // Observation nets
`ifndef KX_TB_PORTS_ONLY
  assign bus.obs_cmt_valid       = u_dut.u_obs_tap.obs_cmt_valid;
  assign bus.obs_cmt_retire      = u_dut.u_obs_tap.obs_cmt_retire;
  assign bus.obs_cmt_orphan      = u_dut.u_obs_tap.obs_cmt_orphan;
  assign bus.obs_cmt_live        = u_dut.u_obs_tap.obs_cmt_live;
  assign bus.obs_cmt_entry       = u_dut.u_obs_tap.obs_cmt_entry;
  assign bus.obs_cmt_count       = u_dut.u_obs_tap.obs_cmt_count;
  assign bus.obs_cmt_inval       = u_dut.u_obs_tap.obs_cmt_inval;
  assign bus.obs_cmt_invert      = u_dut.u_obs_tap.obs_cmt_invert;
  assign bus.obs_cmt_attempt     = u_dut.u_obs_tap.obs_cmt_attempt;
  assign bus.obs_cmt_alloc       = u_dut.u_obs_tap.obs_cmt_alloc;
  assign bus.obs_cmt_alloc_entry = u_dut.u_obs_tap.obs_cmt_alloc_entry;
  assign bus.obs_valid           = u_dut.u_obs_tap.obs_valid;
  assign bus.obs_thread          = u_dut.u_obs_tap.obs_thread;
  assign bus.obs_dir             = u_dut.u_obs_tap.obs_dir;
  assign bus.obs_domain          = u_dut.u_obs_tap.obs_domain;
  assign bus.obs_tag             = u_dut.u_obs_tap.obs_tag;
  assign bus.obs_trip            = u_dut.u_obs_tap.obs_trip;
  assign bus.obs_conf            = u_dut.u_obs_tap.obs_conf;
  assign bus.obs_age             = u_dut.u_obs_tap.obs_age;
  assign bus.obs_gen             = u_dut.u_obs_tap.obs_gen;
  assign bus.obs_spec            = u_dut.u_obs_tap.obs_spec;
  assign bus.obs_commit          = u_dut.u_obs_tap.obs_commit;
  assign bus.obs_busy            = u_dut.u_obs_tap.obs_busy;
`endif

  // Cycle watchdog
  longint cycle     = 0;
  longint max_cycle = 0;
  string  test_name = "random";

  always @(posedge clk) begin
    longint limit;
    limit = max_cycle > 0 ? max_cycle : kx_tb_pkg::cycle_limit;
    cycle <= cycle + 1;
    if (cycle >= limit && !kx_tb_pkg::verdict_done) begin
      kx_tb_pkg::verdict_done = 1'b1;
      $display("FAIL %s watchdog: cycle limit %0d reached", kx_tb_pkg::run_name, limit);
      $finish;
    end
  end

  // Test selection
  initial begin
    kx_bench     bench;
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycle));
    bench = new(bus, test_name, seed);
    bench.run();
  end
endmodule
