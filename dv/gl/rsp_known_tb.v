// ============================================================================
// rsp_known_tb.v : Known outputs under unknown idle inputs
// ============================================================================

`timescale 1ns / 10ps

`include "kx_params.vh"

module rsp_known_tb;

  parameter SETS      = 2;
  parameter FTQ_DEPTH = 8;
  parameter LOG_DEPTH = 16;
  parameter LOG_BANKS = 8;

  localparam FTQ_W = $clog2(FTQ_DEPTH) + 1;

  // --------------------------------------------------------------------------
  // Stimulus and outputs
  // --------------------------------------------------------------------------
  reg clk;
  reg rst_n;

  reg                            s_req_valid;
  reg                            s_req_thread;
  reg  [              FTQ_W-1:0] s_req_ftq;
  reg  [          `KX_BLK_W-1:0] s_req_pc;
  reg  [          `KX_SLOTS-1:0] s_req_slot_valid;
  reg  [`KX_SLOTS*`KX_OFF_W-1:0] s_req_slot_off;

  reg  [             `KX_SLOTS-1:0] s_main_dir;
  reg  [`KX_SLOTS*`KX_MCONF_W-1:0] s_main_conf;

  reg  [          `KX_LANES-1:0] s_cmt_valid;
  reg  [          `KX_LANES-1:0] s_cmt_thread;
  reg  [    `KX_LANES*FTQ_W-1:0] s_cmt_ftq;
  reg  [          `KX_LANES-1:0] s_cmt_slot;
  reg  [ `KX_LANES*`KX_PC_W-1:0] s_cmt_pc;
  reg  [          `KX_LANES-1:0] s_cmt_taken;
  reg  [          `KX_LANES-1:0] s_cmt_backward;
  reg  [          `KX_LANES-1:0] s_cmt_main_dir;

  reg                            s_rdr_valid;
  reg                            s_rdr_thread;
  reg  [              FTQ_W-1:0] s_rdr_ftq;
  reg                            s_rdr_slot;
  reg                            s_rdr_mispredict;
  reg                            s_rdr_taken;

  reg                            s_flush_valid;
  reg  [                    1:0] s_flush_kind;
  reg                            s_flush_thread;
  reg  [          `KX_DOM_W-1:0] s_flush_domain;

  reg                            s_apb_psel;
  reg                            s_apb_penable;
  reg                            s_apb_pwrite;
  reg  [     `KX_APB_ADDR_W-1:0] s_apb_paddr;
  reg  [     `KX_APB_DATA_W-1:0] s_apb_pwdata;
  reg  [   `KX_APB_DATA_W/8-1:0] s_apb_pstrb;
  reg  [                    2:0] s_apb_pprot;

  wire                           s_req_ready;
  wire                           m_rsp_valid;
  wire                           m_rsp_thread;
  wire [              FTQ_W-1:0] m_rsp_ftq;
  wire [          `KX_SLOTS-1:0] m_rsp_hit;
  wire [          `KX_SLOTS-1:0] m_rsp_override;
  wire [          `KX_SLOTS-1:0] m_rsp_loop_dir;
  wire [     `KX_APB_DATA_W-1:0] s_apb_prdata;
  wire                           s_apb_pready;
  wire                           s_apb_pslverr;

  kx_top #(
      .SETS     (SETS),
      .FTQ_DEPTH(FTQ_DEPTH),
      .LOG_DEPTH(LOG_DEPTH),
      .LOG_BANKS(LOG_BANKS)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_req_valid     (s_req_valid),
      .s_req_ready     (s_req_ready),
      .s_req_thread    (s_req_thread),
      .s_req_ftq       (s_req_ftq),
      .s_req_pc        (s_req_pc),
      .s_req_slot_valid(s_req_slot_valid),
      .s_req_slot_off  (s_req_slot_off),
      .s_main_dir      (s_main_dir),
      .s_main_conf     (s_main_conf),
      .m_rsp_valid     (m_rsp_valid),
      .m_rsp_thread    (m_rsp_thread),
      .m_rsp_ftq       (m_rsp_ftq),
      .m_rsp_hit       (m_rsp_hit),
      .m_rsp_override  (m_rsp_override),
      .m_rsp_loop_dir  (m_rsp_loop_dir),
      .s_cmt_valid     (s_cmt_valid),
      .s_cmt_thread    (s_cmt_thread),
      .s_cmt_ftq       (s_cmt_ftq),
      .s_cmt_slot      (s_cmt_slot),
      .s_cmt_pc        (s_cmt_pc),
      .s_cmt_taken     (s_cmt_taken),
      .s_cmt_backward  (s_cmt_backward),
      .s_cmt_main_dir  (s_cmt_main_dir),
      .s_rdr_valid     (s_rdr_valid),
      .s_rdr_thread    (s_rdr_thread),
      .s_rdr_ftq       (s_rdr_ftq),
      .s_rdr_slot      (s_rdr_slot),
      .s_rdr_mispredict(s_rdr_mispredict),
      .s_rdr_taken     (s_rdr_taken),
      .s_flush_valid   (s_flush_valid),
      .s_flush_kind    (s_flush_kind),
      .s_flush_thread  (s_flush_thread),
      .s_flush_domain  (s_flush_domain),
      .s_apb_psel      (s_apb_psel),
      .s_apb_penable   (s_apb_penable),
      .s_apb_pwrite    (s_apb_pwrite),
      .s_apb_paddr     (s_apb_paddr),
      .s_apb_pwdata    (s_apb_pwdata),
      .s_apb_pstrb     (s_apb_pstrb),
      .s_apb_pprot     (s_apb_pprot),
      .s_apb_prdata    (s_apb_prdata),
      .s_apb_pready    (s_apb_pready),
      .s_apb_pslverr   (s_apb_pslverr)
  );

  // --------------------------------------------------------------------------
  // Clock
  // --------------------------------------------------------------------------
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  integer errors;
  integer checks;
  reg     main_x;

  initial begin
    errors = 0;
    checks = 0;
    main_x = $test$plusargs("main_x");
  end

  task expect_bits;
    input [8*24-1:0] name;
    input [1:0] seen;
    input [1:0] expected;
    begin
      checks = checks + 1;
      if (seen !== expected) begin
        errors = errors + 1;
        $display("ERROR %0t %0s is %b, expected %b", $time, name, seen, expected);
      end
    end
  endtask

  // Inputs change on the falling edge and outputs are sampled 1 ns before
  // the rising edge.
  task settle;
    begin
      #4;
    end
  endtask

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  task idle_inputs;
    begin
      s_req_valid      = 1'b0;
      s_req_thread     = 1'b0;
      s_req_ftq        = {FTQ_W{1'b0}};
      s_req_pc         = {`KX_BLK_W{1'b0}};
      s_req_slot_valid = {`KX_SLOTS{1'b0}};
      s_req_slot_off   = {(`KX_SLOTS * `KX_OFF_W) {1'b0}};
      s_main_dir       = {`KX_SLOTS{1'b0}};
      s_main_conf      = {(`KX_SLOTS * `KX_MCONF_W) {1'b0}};
      s_cmt_valid      = {`KX_LANES{1'b0}};
      s_cmt_thread     = {`KX_LANES{1'b0}};
      s_cmt_ftq        = {(`KX_LANES * FTQ_W) {1'b0}};
      s_cmt_slot       = {`KX_LANES{1'b0}};
      s_cmt_pc         = {(`KX_LANES * `KX_PC_W) {1'b0}};
      s_cmt_taken      = {`KX_LANES{1'b0}};
      s_cmt_backward   = {`KX_LANES{1'b0}};
      s_cmt_main_dir   = {`KX_LANES{1'b0}};
      s_rdr_valid      = 1'b0;
      s_rdr_thread     = 1'b0;
      s_rdr_ftq        = {FTQ_W{1'b0}};
      s_rdr_slot       = 1'b0;
      s_rdr_mispredict = 1'b0;
      s_rdr_taken      = 1'b0;
      s_flush_valid    = 1'b0;
      s_flush_kind     = 2'd0;
      s_flush_thread   = 1'b0;
      s_flush_domain   = {`KX_DOM_W{1'b0}};
      s_apb_psel       = 1'b0;
      s_apb_penable    = 1'b0;
      s_apb_pwrite     = 1'b0;
      s_apb_paddr      = {`KX_APB_ADDR_W{1'b0}};
      s_apb_pwdata     = {`KX_APB_DATA_W{1'b0}};
      s_apb_pstrb      = {(`KX_APB_DATA_W / 8) {1'b0}};
      s_apb_pprot      = 3'd0;
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  integer cycle;

  initial begin
    idle_inputs;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // No request in P2, slot 0 confidence and the thread unknown
    s_main_conf  = 4'b00xx;
    s_req_thread = 1'bx;
    for (cycle = 0; cycle < 4; cycle = cycle + 1) begin
      @(negedge clk);
      settle;
      expect_bits("idle m_rsp_valid", m_rsp_valid, 1'b0);
      expect_bits("idle m_rsp_hit", m_rsp_hit, 2'b00);
      expect_bits("idle m_rsp_override", m_rsp_override, 2'b00);
      expect_bits("idle m_rsp_loop_dir", m_rsp_loop_dir, 2'b00);
      expect_bits("idle s_req_ready", s_req_ready, 1'b1);
    end

    // Slot 1 alone on an empty table, slot 0 confidence unknown in P2
    @(negedge clk);
    s_req_valid      = 1'b1;
    s_req_thread     = 1'b0;
    s_req_slot_valid = 2'b10;
    s_req_pc         = 34'h0_0000_1234;
    s_req_slot_off   = 8'h52;
    settle;
    expect_bits("request s_req_ready", s_req_ready, 1'b1);

    @(negedge clk);
    idle_inputs;
    s_main_conf = 4'b00xx;
    settle;
    expect_bits("P1 m_rsp_valid", m_rsp_valid, 1'b0);
    expect_bits("P1 m_rsp_hit", m_rsp_hit, 2'b00);

    @(negedge clk);
    s_main_conf = 4'b01xx;
    settle;
    expect_bits("P2 m_rsp_valid", m_rsp_valid, 1'b1);
    expect_bits("P2 m_rsp_hit", m_rsp_hit, 2'b00);
    expect_bits("P2 m_rsp_override", m_rsp_override, 2'b00);
    expect_bits("P2 m_rsp_loop_dir", m_rsp_loop_dir, 2'b00);

    @(negedge clk);
    s_main_conf = 4'b00xx;
    settle;
    expect_bits("after m_rsp_valid", m_rsp_valid, 1'b0);
    expect_bits("after m_rsp_hit", m_rsp_hit, 2'b00);

    // Idle commit lanes with an unknown thread and pointer
    @(negedge clk);
    idle_inputs;
    s_cmt_thread = 2'bxx;
    s_cmt_ftq    = {(`KX_LANES * FTQ_W) {1'bx}};
    s_cmt_slot   = 2'bxx;
    repeat (2) @(negedge clk);
    idle_inputs;
    for (cycle = 0; cycle < 4; cycle = cycle + 1) begin
      @(negedge clk);
      settle;
      expect_bits("commit X s_req_ready", s_req_ready, 1'b1);
      expect_bits("commit X m_rsp_valid", m_rsp_valid, 1'b0);
    end

    // With +main_x: entries at offsets 2 and 6 of block 0x1234, which lie
    // in different sets, and at offset 2 of blocks 0x1274 and 0x12F4, each
    // allocated by a commit that the main predictor missed
    if (main_x) begin
      for (cycle = 0; cycle < 4; cycle = cycle + 1) begin
        @(negedge clk);
        idle_inputs;
        s_cmt_valid    = 2'b01;
        s_cmt_taken    = 2'b01;
        s_cmt_backward = 2'b01;
        case (cycle)
          0: s_cmt_pc = {{`KX_PC_W{1'b0}}, 34'h0_0000_1234, 4'h2};
          1: s_cmt_pc = {{`KX_PC_W{1'b0}}, 34'h0_0000_1234, 4'h6};
          2: s_cmt_pc = {{`KX_PC_W{1'b0}}, 34'h0_0000_1274, 4'h2};
          default: s_cmt_pc = {{`KX_PC_W{1'b0}}, 34'h0_0000_12F4, 4'h2};
        endcase
      end
      @(negedge clk);
      idle_inputs;
      repeat (4) @(negedge clk);

      // Every slot hits at count 0 and trip 0: two entries of one block, then
      // both slots on one entry twice. The main direction reaches no output,
      // and each override sees only its own confidence. The unknown main
      // inputs reach the records and counts, so this case comes last.
      s_req_valid      = 1'b1;
      s_req_slot_valid = 2'b11;
      s_req_pc         = 34'h0_0000_1234;
      s_req_slot_off   = 8'h62;
      @(negedge clk);
      s_req_pc         = 34'h0_0000_1274;
      s_req_slot_off   = 8'h32;
      @(negedge clk);
      s_req_pc         = 34'h0_0000_12F4;
      s_main_dir       = 2'bxx;
      s_main_conf      = 4'bxxxx;
      settle;
      expect_bits("two entries m_rsp_valid", m_rsp_valid, 1'b1);
      expect_bits("two entries m_rsp_hit", m_rsp_hit, 2'b11);
      expect_bits("two entries m_rsp_loop_dir", m_rsp_loop_dir, 2'b00);
      @(negedge clk);
      idle_inputs;
      s_main_dir  = 2'bxx;
      s_main_conf = 4'bxxxx;
      settle;
      expect_bits("one entry m_rsp_valid", m_rsp_valid, 1'b1);
      expect_bits("one entry m_rsp_hit", m_rsp_hit, 2'b11);
      expect_bits("one entry m_rsp_loop_dir", m_rsp_loop_dir, 2'b00);
      @(negedge clk);
      s_main_dir  = 2'bxx;
      s_main_conf = 4'b0000;
      settle;
      expect_bits("dir X m_rsp_valid", m_rsp_valid, 1'b1);
      expect_bits("dir X m_rsp_hit", m_rsp_hit, 2'b11);
      expect_bits("dir X m_rsp_override", m_rsp_override, 2'b00);
      expect_bits("dir X m_rsp_loop_dir", m_rsp_loop_dir, 2'b00);
    end

    if (errors != 0) begin
      $display("FAIL %0s %0d of %0d checks", main_x ? "rsp_main_x" : "rsp_known", errors, checks);
    end else begin
      $display("PASS %0s %0d checks", main_x ? "rsp_main_x" : "rsp_known", checks);
    end
    $finish;
  end

endmodule
