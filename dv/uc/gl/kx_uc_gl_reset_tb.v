// ============================================================================
// kx_uc_gl_reset_tb.v : Gate-level reset and known-output check
// ============================================================================

`timescale 1ns / 10ps

`include "kx_uc_params.vh"

module kx_uc_gl_reset_tb;

  parameter RESET_CYCLES = 4;
  parameter TRAFFIC = 600;
  parameter SEED = 1;
  parameter POOL = 8;

  localparam UOP_BITS = `KX_UC_UOPS * `KX_UC_UOP_W;
  localparam OFF_BITS = `KX_UC_UOPS * `KX_UC_OFF_W;
  localparam EPOCHS_W = `KX_UC_THREADS * `KX_UC_EPOCH_W;

  // --------------------------------------------------------------------------
  // Stimulus and outputs
  // --------------------------------------------------------------------------
  reg                       clk;
  reg                       rst_n;

  reg                       s_req_valid;
  reg                       s_req_thread;
  reg  [  `KX_UC_FTQ_W-1:0] s_req_ftq;
  reg  [  `KX_UC_WIN_W-1:0] s_req_addr;
  reg  [  `KX_UC_OFF_W-1:0] s_req_entry;
  reg  [  `KX_UC_OFF_W-1:0] s_req_exit;
  reg                       m_rsp_ready;

  reg                       s_fill_valid;
  reg                       s_fill_thread;
  reg                       s_fill_first;
  reg                       s_fill_last;
  reg  [  `KX_UC_WIN_W-1:0] s_fill_addr;
  reg  [  `KX_UC_OFF_W-1:0] s_fill_entry;
  reg  [`KX_UC_EPOCH_W-1:0] s_fill_ticket;
  reg  [  `KX_UC_CNT_W-1:0] s_fill_count;
  reg  [      UOP_BITS-1:0] s_fill_uop;
  reg  [      OFF_BITS-1:0] s_fill_uop_off;
  reg  [  `KX_UC_END_W-1:0] s_fill_end;

  reg                       s_inv_valid;
  reg  [ `KX_UC_LINE_W-1:0] s_inv_line;
  reg                       s_flush_valid;
  reg                       s_flush_all;
  reg                       s_flush_thread;
  reg                       s_rdr_valid;
  reg                       s_rdr_thread;

  reg                       s_apb_psel;
  reg                       s_apb_penable;
  reg                       s_apb_pwrite;
  reg  [ `KX_UC_APB_AW-1:0] s_apb_paddr;
  reg  [ `KX_UC_APB_DW-1:0] s_apb_pwdata;
  reg  [               3:0] s_apb_pstrb;
  reg  [               2:0] s_apb_pprot;

  wire                      s_req_ready;
  wire                      m_rsp_valid;
  wire                      m_rsp_thread;
  wire [  `KX_UC_FTQ_W-1:0] m_rsp_ftq;
  wire                      m_rsp_hit;
  wire                      m_rsp_last;
  wire [  `KX_UC_CNT_W-1:0] m_rsp_count;
  wire [      UOP_BITS-1:0] m_rsp_uop;
  wire [      OFF_BITS-1:0] m_rsp_uop_off;
  wire [  `KX_UC_END_W-1:0] m_rsp_end;
  wire [      EPOCHS_W-1:0] m_epoch;
  wire                      s_apb_pready;
  wire [ `KX_UC_APB_DW-1:0] s_apb_prdata;
  wire                      s_apb_pslverr;

  kx_uc_top #(
      .SETS      (`KX_UC_GL_SETS),
      .FILL_LINES(`KX_UC_GL_FILL_LINES),
      .FILL_RUNS (`KX_UC_GL_FILL_RUNS),
      .RSP_DEPTH (`KX_UC_GL_RSP_DEPTH)
  ) u_dut (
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
  // Clock
  // --------------------------------------------------------------------------
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // Output checks
  // --------------------------------------------------------------------------
  // m_rsp_valid and m_epoch are registers that take their reset values at the
  // first edge with rst_n low, so every control output must be known from
  // the first sample after that edge.
  wire [EPOCHS_W+36:0] control = {
    s_req_ready, m_rsp_valid, m_epoch, s_apb_pready, s_apb_pslverr, s_apb_prdata
  };
  wire [UOP_BITS+OFF_BITS+18:0] response = {
    m_rsp_thread, m_rsp_ftq, m_rsp_hit, m_rsp_last, m_rsp_count, m_rsp_uop, m_rsp_uop_off, m_rsp_end
  };

  reg checking;
  reg start_unknown;
  integer samples;
  integer responses;
  integer hits;
  integer errors;

  initial begin
    checking  = 1'b0;
    samples   = 0;
    responses = 0;
    hits      = 0;
    errors    = 0;
  end

  // The state must really start unknown, or the check proves nothing.
  initial begin
    #1;
    start_unknown = ^{m_rsp_valid, m_epoch} === 1'bx;
  end

  task report_error;
    input [8*48-1:0] what;
    begin
      errors = errors + 1;
      if (errors <= 10) begin
        $display("ERROR %0t: %0s (ready %b valid %b epoch %h pready %b pslverr %b)", $time, what,
                 s_req_ready, m_rsp_valid, m_epoch, s_apb_pready, s_apb_pslverr);
      end
    end
  endtask

  // Sampled 1 ns before each rising edge, after the inputs and state settle
  always begin
    @(negedge clk);
    #4;
    if (checking) begin
      samples = samples + 1;
      if (^control === 1'bx) begin
        report_error("control output unknown");
      end
      if (m_rsp_valid === 1'b1) begin
        responses = responses + (m_rsp_ready === 1'b1);
        hits      = hits + (m_rsp_ready === 1'b1 && m_rsp_hit === 1'b1);
        if (^response === 1'bx) begin
          report_error("response field unknown");
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  // Fields of an idle port are driven unknown, which the block must ignore.
  integer seed;
  integer cycle;
  integer slot;
  integer offset;
  integer count;

  task idle_inputs;
    begin
      s_req_valid    = 1'b0;
      s_req_thread   = 1'bx;
      s_req_ftq      = {`KX_UC_FTQ_W{1'bx}};
      s_req_addr     = {`KX_UC_WIN_W{1'bx}};
      s_req_entry    = {`KX_UC_OFF_W{1'bx}};
      s_req_exit     = {`KX_UC_OFF_W{1'bx}};
      s_fill_valid   = 1'b0;
      s_fill_thread  = 1'bx;
      s_fill_first   = 1'bx;
      s_fill_last    = 1'bx;
      s_fill_addr    = {`KX_UC_WIN_W{1'bx}};
      s_fill_entry   = {`KX_UC_OFF_W{1'bx}};
      s_fill_ticket  = {`KX_UC_EPOCH_W{1'bx}};
      s_fill_count   = {`KX_UC_CNT_W{1'bx}};
      s_fill_uop     = {UOP_BITS{1'bx}};
      s_fill_uop_off = {OFF_BITS{1'bx}};
      s_fill_end     = {`KX_UC_END_W{1'bx}};
      s_inv_valid    = 1'b0;
      s_inv_line     = {`KX_UC_LINE_W{1'bx}};
      s_flush_valid  = 1'b0;
      s_flush_all    = 1'bx;
      s_flush_thread = 1'bx;
      s_rdr_valid    = 1'b0;
      s_rdr_thread   = 1'bx;
      s_apb_psel     = 1'b0;
      s_apb_penable  = 1'b0;
      s_apb_pwrite   = 1'bx;
      s_apb_paddr    = {`KX_UC_APB_AW{1'bx}};
      s_apb_pwdata   = {`KX_UC_APB_DW{1'bx}};
      s_apb_pstrb    = 4'bxxxx;
      s_apb_pprot    = 3'bxxx;
    end
  endtask

  // Lower windows of a small pool in a few sets, so runs meet and hit
  function [`KX_UC_WIN_W-1:0] pool_window;
    input integer index;
    begin
      pool_window = {{(`KX_UC_WIN_W - 12) {1'b0}}, 4'h5, index[3:0], 4'h0} | (index % 4) << 1;
    end
  endfunction

  // One-beat run of thread 0 with a ticket of the current epoch
  task fill_run;
    input integer index;
    input integer uops;
    begin
      s_fill_valid   = 1'b1;
      s_fill_thread  = 1'b0;
      s_fill_first   = 1'b1;
      s_fill_last    = 1'b1;
      s_fill_addr    = pool_window(index);
      s_fill_entry   = 5'd0;
      s_fill_ticket  = m_epoch[`KX_UC_EPOCH_W-1:0];
      s_fill_count   = uops[`KX_UC_CNT_W-1:0];
      s_fill_uop     = {UOP_BITS{1'b0}};
      s_fill_uop_off = {OFF_BITS{1'b0}};
      for (slot = 0; slot < uops; slot = slot + 1) begin
        s_fill_uop[slot*`KX_UC_UOP_W+:`KX_UC_UOP_W] = {$random(seed), $random(seed)};
        s_fill_uop_off[slot*`KX_UC_OFF_W+:`KX_UC_OFF_W] = 4 * slot;
      end
      s_fill_end = 4 * uops;
    end
  endtask

  task request;
    input integer index;
    input thread;
    begin
      s_req_valid  = 1'b1;
      s_req_thread = thread;
      s_req_ftq    = $random(seed);
      s_req_addr   = pool_window(index);
      s_req_entry  = 5'd0;
      s_req_exit   = 5'd31;
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  reg [`KX_UC_APB_DW-1:0] id_read;

  initial begin
    seed = SEED;
    idle_inputs;
    rst_n       = 1'bx;
    m_rsp_ready = 1'bx;
    @(posedge clk);

    // Reset with every data input unknown
    #1;
    rst_n = 1'b0;
    @(posedge clk);
    #1;
    checking = 1'b1;
    repeat (RESET_CYCLES - 1) @(posedge clk);
    #1;
    rst_n       = 1'b1;
    m_rsp_ready = 1'b1;

    // Identifier read
    @(posedge clk);
    #1;
    s_apb_psel   = 1'b1;
    s_apb_pwrite = 1'b0;
    s_apb_paddr  = 12'h000;
    @(posedge clk);
    #1;
    s_apb_penable = 1'b1;
    #3;
    id_read = s_apb_prdata;
    @(posedge clk);
    #1;
    idle_inputs;
    if (id_read !== `KX_UC_ID_VALUE) begin
      report_error("ID register read wrong");
    end

    // Random runs, lookups and kills on the pool
    for (cycle = 0; cycle < TRAFFIC; cycle = cycle + 1) begin
      @(posedge clk);
      #1;
      idle_inputs;
      m_rsp_ready = ($random(seed) & 3) != 0;
      if (($random(seed) & 3) == 0) begin
        fill_run($unsigned($random(seed)) % POOL, 1 + $unsigned($random(seed)) % 6);
      end
      if (($random(seed) & 1) == 0) begin
        request($unsigned($random(seed)) % POOL, ($random(seed) & 7) == 0);
      end
      if (($random(seed) & 63) == 0) begin
        s_rdr_valid  = 1'b1;
        s_rdr_thread = $random(seed);
      end
      if (($random(seed) & 127) == 0) begin
        s_inv_valid = 1'b1;
        s_inv_line  = pool_window($unsigned($random(seed)) % POOL) >> 1;
      end
    end

    // Drain
    @(posedge clk);
    #1;
    idle_inputs;
    m_rsp_ready = 1'b1;
    repeat (16) @(posedge clk);
    #2;

    if (!start_unknown) begin
      report_error("outputs known before reset, check proves nothing");
    end
    if (hits == 0 || responses == hits) begin
      report_error("traffic gave no hit or no miss");
    end
    if (errors == 0) begin
      $display("PASS gl_reset %0d cycles checked, %0d responses, %0d hits", samples, responses,
               hits);
    end else begin
      $display("FAIL gl_reset %0d errors in %0d cycles", errors, samples);
    end
    $finish;
  end

endmodule
