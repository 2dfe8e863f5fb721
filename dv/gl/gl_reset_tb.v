// ============================================================================
// gl_reset_tb.v : Gate-level reset check from unknown state
// ============================================================================

`timescale 1ns / 10ps

`include "kx_params.vh"

module gl_reset_tb;

  parameter FTQ_DEPTH    = 8;
  parameter RESET_CYCLES = 4;
  parameter IDLE_CYCLES  = 16;
  parameter TRAFFIC      = 400;
  parameter SEED         = 1;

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

  kx_top u_dut (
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
  // Control output check
  // --------------------------------------------------------------------------
  wire [3*`KX_SLOTS+3:0] control = {
    s_req_ready, m_rsp_valid, m_rsp_hit, m_rsp_override, m_rsp_loop_dir, s_apb_pready, s_apb_pslverr
  };

  reg     start_unknown;
  integer reset_samples;
  integer since_reset;
  integer responses;
  integer hits;
  integer errors;

  initial begin
    reset_samples = 0;
    since_reset   = 0;
    responses     = 0;
    hits          = 0;
    errors        = 0;
  end

  // The state must really start unknown, or the check proves nothing.
  initial begin
    #1;
    start_unknown = ^control === 1'bx;
  end

  task report_error;
    input [8*40-1:0] what;
    begin
      errors = errors + 1;
      if (errors <= 10 && rst_n === 1'b1) begin
        $display("ERROR cycle %0d after reset: %0s (ready %b valid %b hit %b override %b loop_dir %b pready %b pslverr %b)",
                 since_reset, what, s_req_ready, m_rsp_valid, m_rsp_hit, m_rsp_override, m_rsp_loop_dir,
                 s_apb_pready, s_apb_pslverr);
      end else if (errors <= 10) begin
        $display("ERROR reset cycle %0d: %0s (ready %b)", reset_samples, what, s_req_ready);
      end
    end
  endtask

  task sample_outputs;
    begin
      if (rst_n === 1'b0) begin
        reset_samples = reset_samples + 1;
        if (s_req_ready !== 1'b0) begin
          report_error("s_req_ready not low in reset");
        end
      end else if (rst_n === 1'b1) begin
        since_reset = since_reset + 1;
        responses   = responses + (m_rsp_valid === 1'b1);
        hits        = hits + (m_rsp_valid === 1'b1 && |m_rsp_hit === 1'b1);
        if (^control === 1'bx) begin
          report_error("control output unknown");
        end
        if (since_reset == 1 && s_req_ready !== 1'b0) begin
          report_error("s_req_ready not low after reset");
        end
      end
    end
  endtask

  // Sampled 1 ns before each rising edge, after the inputs and state settle
  initial begin
    #4;
    forever begin
      sample_outputs;
      @(negedge clk);
      #4;
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus tasks
  // --------------------------------------------------------------------------
  integer seed;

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

  // Requests, commits and redirects on a few PCs, so entries are allocated
  // and hit, with APB reads of the status registers between them.
  task random_inputs;
    reg [3:0] pick;
    begin
      idle_inputs;
      pick             = $random(seed);
      s_req_valid      = pick[0];
      s_req_thread     = $random(seed);
      s_req_ftq        = $random(seed);
      s_req_pc         = {$random(seed)} % 4;
      s_req_slot_valid = $random(seed);
      s_req_slot_off   = $random(seed);
      s_main_dir       = $random(seed);
      s_main_conf      = $random(seed);
      s_cmt_valid      = pick[1] ? $random(seed) : 2'b00;
      s_cmt_thread     = $random(seed);
      s_cmt_ftq        = $random(seed);
      s_cmt_slot       = $random(seed);
      s_cmt_pc         = {{`KX_PC_W - 7{1'b0}}, 7'd3, {`KX_PC_W - 7{1'b0}}, 7'd67};
      s_cmt_taken      = $random(seed);
      s_cmt_backward   = 2'b11;
      s_cmt_main_dir   = $random(seed);
      s_rdr_valid      = pick[3:2] == 2'b11;
      s_rdr_thread     = $random(seed);
      s_rdr_ftq        = $random(seed);
      s_rdr_slot       = $random(seed);
      s_rdr_mispredict = $random(seed);
      s_rdr_taken      = $random(seed);
    end
  endtask

  task apb_read;
    input [`KX_APB_ADDR_W-1:0] address;
    begin
      @(negedge clk);
      s_apb_psel    = 1'b1;
      s_apb_penable = 1'b0;
      s_apb_pwrite  = 1'b0;
      s_apb_paddr   = address;
      @(negedge clk);
      s_apb_penable = 1'b1;
      while (s_apb_pready !== 1'b1) begin
        @(negedge clk);
      end
      @(negedge clk);
      s_apb_psel    = 1'b0;
      s_apb_penable = 1'b0;
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  integer i;

  initial begin
    seed = SEED;
    idle_inputs;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);

    rst_n = 1'b1;

    repeat (IDLE_CYCLES) @(negedge clk);
    apb_read(`KX_REG_ID);
    apb_read(`KX_REG_STATUS);
    apb_read(12'hFFC);

    for (i = 0; i < TRAFFIC; i = i + 1) begin
      @(negedge clk);
      random_inputs;
      if (i % 16 == 15) begin
        apb_read(`KX_REG_OCCUPANCY);
      end
    end

    @(negedge clk);
    idle_inputs;
    repeat (IDLE_CYCLES) @(negedge clk);

    if (!start_unknown) begin
      $display("FAIL gl_reset control outputs were known before the first clock edge");
    end else if (reset_samples != RESET_CYCLES) begin
      $display("FAIL gl_reset %0d reset cycles sampled, expected %0d", reset_samples, RESET_CYCLES);
    end else if (errors != 0) begin
      $display("FAIL gl_reset %0d errors", errors);
    end else begin
      $display("PASS gl_reset ready low in %0d reset cycles and cycle 1, control known in %0d cycles, %0d responses, %0d with a hit",
               reset_samples, since_reset, responses, hits);
    end
    $finish;
  end

endmodule
