// ============================================================================
// kx_regs_chk.sv : APB4 protocol checker for kx_regs
// ============================================================================

`include "kx_params.vh"

module kx_regs_chk #(
    parameter SETS = `KX_SETS
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              s_apb_psel,
    input logic                              s_apb_penable,
    input logic                              s_apb_pwrite,
    input logic [        `KX_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [        `KX_APB_DATA_W-1:0] s_apb_pwdata,
    input logic [      `KX_APB_DATA_W/8-1:0] s_apb_pstrb,
    input logic [                       2:0] s_apb_pprot,
    input logic [        `KX_APB_DATA_W-1:0] s_apb_prdata,
    input logic                              s_apb_pready,
    input logic                              s_apb_pslverr,
    input logic                              ctrl_en,
    input logic [           `KX_THREADS-1:0] ctrl_ovr_en,
    input logic                              ctrl_train_en,
    input logic [           `KX_THREADS-1:0] ctrl_active,
    input logic [         `KX_THREADS*3-1:0] quota,
    input logic [                       2:0] conf_limit,
    input logic [                       3:0] tok_depth,
    input logic [                       7:0] tok_refill,
    input logic                              tok_wr,
    input logic [           `KX_THREADS-1:0] dom_we,
    input logic [           `KX_THREADS-1:0] mode_flush,
    input logic [$clog2(SETS)+`KX_WAY_W-1:0] dbg_entry,
    input logic                              dbg_hold,
    input logic                              lane1_busy,
    input logic                              p1_busy
);

  localparam WORD_LSB = 2;
  localparam DBG_WAIT = `KX_DBG_WAIT;
  localparam [`KX_APB_ADDR_W-1:0] ADDR_CTRL = `KX_REG_CTRL;
  localparam [`KX_APB_ADDR_W-1:0] ADDR_QUOTA = `KX_REG_QUOTA;
  localparam [`KX_APB_ADDR_W-1:0] ADDR_DBG_ENTRY = `KX_REG_DBG_ENTRY;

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
  wire [`KX_APB_ADDR_W-1:WORD_LSB] word = s_apb_paddr[`KX_APB_ADDR_W-1:WORD_LSB];
  wire debug_read = access && !s_apb_pwrite && (word == ADDR_DBG_ENTRY[`KX_APB_ADDR_W-1:WORD_LSB]);
  wire waiting = access && !s_apb_pready;
  wire mode_write = access && s_apb_pwrite && live_q &&
                    ((word == ADDR_CTRL[`KX_APB_ADDR_W-1:WORD_LSB]) ||
                     (word == ADDR_QUOTA[`KX_APB_ADDR_W-1:WORD_LSB]));

  // --------------------------------------------------------------------------
  // Master protocol
  // --------------------------------------------------------------------------
  a_enable_with_sel :
  assert property (@(posedge clk) disable iff (!rst_n || !live_q) s_apb_penable |-> s_apb_psel);

  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n || !live_q) access |-> $past(
      setup
  ) || $past(
      waiting
  ));

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n || !live_q) setup |=> access);

  a_wait_keeps_access :
  assert property (@(posedge clk) disable iff (!rst_n || !live_q) waiting |=> access);

  a_access_ends :
  assert property (@(posedge clk) disable iff (!rst_n || !live_q)
                   (access && s_apb_pready) |=> !access);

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
  // PREADY is high in setup and idle cycles too, so it is low only in the
  // access phase of a DBG_ENTRY read.
  a_ready_low_in_debug_read :
  assert property (@(posedge clk) disable iff (!rst_n) !s_apb_pready |-> debug_read);

  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr |-> access && s_apb_pready);

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr |-> (s_apb_prdata == '0));

  a_data_in_completing_read :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (s_apb_prdata != '0) |-> access && !s_apb_pwrite && s_apb_pready);

  a_mode_flush_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) (mode_flush != '0) |-> $past(mode_write));

  // --------------------------------------------------------------------------
  // Debug read
  // --------------------------------------------------------------------------
  // wait_q counts the access cycles that a DBG_ENTRY read has spent with
  // PREADY low before the current one.
  logic [$clog2(DBG_WAIT+2)-1:0] wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (!waiting) begin
      wait_q <= '0;
    end else if (wait_q <= DBG_WAIT) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  a_debug_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !live_q)
                   (waiting && !lane1_busy && !p1_busy) |=> s_apb_pready);

  a_debug_hold_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dbg_hold == (waiting && (wait_q >= DBG_WAIT)));

  a_debug_index_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !live_q) debug_read |-> $stable(
      dbg_entry
  ));

  a_debug_read_no_effect :
  assert property (@(posedge clk) disable iff (!rst_n || !live_q)
                   debug_read |=> (mode_flush == '0) && $stable(
      {ctrl_en, ctrl_ovr_en, ctrl_train_en, ctrl_active, quota, conf_limit, tok_depth, tok_refill, dbg_entry}
  ));

  a_debug_read_no_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) debug_read |-> !tok_wr && (dom_we == '0));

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
        dom_we,
        mode_flush,
        dbg_entry,
        dbg_hold
      }
  ));

endmodule

bind kx_regs kx_regs_chk #(
    .SETS(SETS)
) u_kx_regs_chk (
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
    .dom_we       (dom_we),
    .mode_flush   (mode_flush),
    .dbg_entry    (dbg_entry),
    .dbg_hold     (dbg_hold),
    .lane1_busy   (tr_commit[1]),
    .p1_busy      (p1_busy)
);
