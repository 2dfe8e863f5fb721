// ============================================================================
// kx_uc_regs_chk.sv : APB4 and counter checker for kx_uc_regs
// ============================================================================

`include "kx_uc_params.vh"

module kx_uc_regs_chk #(
    parameter COUNTERS = 2 * (4 + `KX_UC_CAUSES) + 2
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input logic                     s_apb_psel,
    input logic                     s_apb_penable,
    input logic                     s_apb_pwrite,
    input logic [`KX_UC_APB_AW-1:0] s_apb_paddr,
    input logic [`KX_UC_APB_DW-1:0] s_apb_pwdata,
    input logic                     s_apb_pready,
    input logic [`KX_UC_APB_DW-1:0] s_apb_prdata,
    input logic                     s_apb_pslverr,

    // Control fields
    input logic                          cfg_en,
    input logic [    `KX_UC_THREADS-1:0] cfg_active,
    input logic [`KX_UC_FILL_WAIT_W-1:0] cfg_fill_wait,

    // Counter events
    input logic                                    ev_req_valid,
    input logic                                    ev_req_thread,
    input logic                                    ev_hit_valid,
    input logic                                    ev_hit_thread,
    input logic                                    ev_uops_valid,
    input logic                                    ev_uops_thread,
    input logic [                `KX_UC_CNT_W-1:0] ev_uops_count,
    input logic                                    ev_install_valid,
    input logic                                    ev_stale_valid,
    input logic                                    ev_end_thread,
    input logic [`KX_UC_THREADS*`KX_UC_CAUSES-1:0] ev_drop,
    input logic                                    ev_inv_valid,
    input logic [                             4:0] inv_lines,

    // Counter state, with the held INV_LINES step
    input logic [COUNTERS*`KX_UC_COUNT_W-1:0] count_reg,
    input logic [                        4:0] inv_lines_step_reg
);

  localparam THREADS = `KX_UC_THREADS;
  localparam CAUSES = `KX_UC_CAUSES;
  localparam COUNT_W = `KX_UC_COUNT_W;
  localparam THREAD_COUNTERS = 4 + CAUSES;
  localparam WORD_W = `KX_UC_APB_AW - 2;
  localparam [WORD_W-1:0] WORD_ID = 10'h000;
  localparam [WORD_W-1:0] WORD_CTRL = 10'h001;
  localparam [WORD_W-1:0] WORD_FILL_WAIT = 10'h002;
  localparam [WORD_W-1:0] WORD_STATUS = 10'h003;
  localparam [WORD_W-1:0] WORD_INV_LINES = 10'h005;
  localparam CTRL_CLEAR = 8;
  localparam int SLOT_STALE = 4 + int'(`KX_UC_DROP_STALE);

  // --------------------------------------------------------------------------
  // Decode, written independently of the slave
  // --------------------------------------------------------------------------
  wire [WORD_W-1:0] word = s_apb_paddr[`KX_UC_APB_AW-1:2];
  wire access = s_apb_psel && s_apb_penable;
  wire setup = s_apb_psel && !s_apb_penable;
  wire counter_word = ((word >= 10'h010) && (word < 10'h010 + THREAD_COUNTERS)) ||
                      ((word >= 10'h020) && (word < 10'h020 + THREAD_COUNTERS));
  wire mapped = (word <= WORD_INV_LINES) || counter_word;
  wire write_ctrl = access && s_apb_pwrite && (word == WORD_CTRL);
  wire write_wait = access && s_apb_pwrite && (word == WORD_FILL_WAIT);
  wire clear = write_ctrl && s_apb_pwdata[CTRL_CLEAR];

  // --------------------------------------------------------------------------
  // Master protocol
  // --------------------------------------------------------------------------
  // A transfer cut by a reset is not judged.
  logic live_q;

  always_ff @(posedge clk) begin
    live_q <= rst_n;
  end

  a_enable_with_sel :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_penable |-> s_apb_psel);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> access);

  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n || !live_q) access |-> $past(setup));

  a_stable_in_access :
  assert property (@(posedge clk) disable iff (!rst_n || !live_q) access |-> $stable(
      {s_apb_paddr, s_apb_pwrite}
  ));

  // --------------------------------------------------------------------------
  // Slave response
  // --------------------------------------------------------------------------
  a_ready_high :
  assert property (@(posedge clk) s_apb_pready);

  a_error_exact :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr == (access && !mapped));

  a_data_in_mapped_read :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (s_apb_prdata != '0) |-> access && !s_apb_pwrite && mapped);

  a_id_value :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (access && !s_apb_pwrite && (word == WORD_ID)) |->
                   (s_apb_prdata == `KX_UC_ID_VALUE));

  a_ctrl_read :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (access && !s_apb_pwrite && (word == WORD_CTRL)) |->
                   (s_apb_prdata == {29'd0, cfg_active, cfg_en}));

  a_fill_wait_read :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (access && !s_apb_pwrite && (word == WORD_FILL_WAIT)) |->
                   (s_apb_prdata == {28'd0, cfg_fill_wait}));

  a_status_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (access && !s_apb_pwrite && (word == WORD_STATUS)) |->
                   (s_apb_prdata[31:24] == '0) && (s_apb_prdata[7:3] == '0));

  // --------------------------------------------------------------------------
  // Writes act in the next cycle
  // --------------------------------------------------------------------------
  a_ctrl_write :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_ctrl |=> ({cfg_active, cfg_en} == $past(
      s_apb_pwdata[2:0]
  )));

  a_ctrl_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !write_ctrl |=> $stable(
      {cfg_active, cfg_en}
  ));

  a_fill_wait_write :
  assert property (@(posedge clk) disable iff (!rst_n) write_wait |=> (cfg_fill_wait == $past(
      s_apb_pwdata[3:0]
  )));

  a_fill_wait_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !write_wait |=> $stable(cfg_fill_wait));

  a_reset_values :
  assert property (@(posedge clk) !rst_n |=> (cfg_en == 1'b1) && (cfg_active == 2'b11) &&
                   (cfg_fill_wait == `KX_UC_FILL_WAIT_RST) && (count_reg == '0));

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  // Expected increments, from the event table of the register section
  logic [COUNT_W-1:0] expect_inc[COUNTERS];

  always_comb begin
    for (int thread = 0; thread < THREADS; thread++) begin
      logic mine_end;
      mine_end = ev_end_thread == 1'(thread);
      expect_inc[thread*THREAD_COUNTERS+0] = COUNT_W'(ev_req_valid && (ev_req_thread == 1'(thread)));
      expect_inc[thread*THREAD_COUNTERS+1] = COUNT_W'(ev_hit_valid && (ev_hit_thread == 1'(thread)));
      expect_inc[thread*THREAD_COUNTERS+2] =
          (ev_uops_valid && (ev_uops_thread == 1'(thread))) ? COUNT_W'(ev_uops_count) : '0;
      expect_inc[thread*THREAD_COUNTERS+3] = COUNT_W'(ev_install_valid && mine_end);
      for (int cause = 0; cause < CAUSES; cause++) begin
        expect_inc[thread*THREAD_COUNTERS+4+cause] =
            COUNT_W'(ev_drop[thread*CAUSES+cause]) +
            COUNT_W'((cause == SLOT_STALE - 4) && ev_stale_valid && mine_end);
      end
    end
    expect_inc[COUNTERS-2] = COUNT_W'(ev_inv_valid);
    expect_inc[COUNTERS-1] = ev_inv_valid ? COUNT_W'(inv_lines) : '0;
  end

  // Counter values as reads see them
  logic [COUNTERS*COUNT_W-1:0] visible;

  always_comb begin
    visible = count_reg;
    visible[(COUNTERS-1)*COUNT_W+:COUNT_W] = count_reg[(COUNTERS-1)*COUNT_W+:COUNT_W] +
                                             COUNT_W'(inv_lines_step_reg);
  end

  // Registered history stands in for $past, which Verilator 5.052 gets
  // wrong for nets declared inside a generate block.
  logic [COUNTERS*COUNT_W-1:0] count_q;
  logic [         COUNT_W-1:0] step_q    [COUNTERS];
  logic                        clear_q;
  logic                        history_q;

  always_ff @(posedge clk) begin
    count_q   <= visible;
    step_q    <= expect_inc;
    clear_q   <= clear;
    history_q <= rst_n;
  end

  genvar counter;
  generate
    for (counter = 0; counter < COUNTERS; counter++) begin : g_counter
      wire [COUNT_W-1:0] value = visible[counter*COUNT_W+:COUNT_W];
      wire [COUNT_W-1:0] value_q = count_q[counter*COUNT_W+:COUNT_W];

      a_count_step :
      assert property (@(posedge clk) disable iff (!rst_n)
                       (history_q && !clear_q) |-> (value == value_q + step_q[counter]));

      a_count_clear :
      assert property (@(posedge clk) disable iff (!rst_n) (history_q && clear_q) |-> (value == '0));
    end
  endgenerate

  // Counter reads
  int read_index;

  always_comb begin
    read_index = -1;
    if ((word >= 10'h010) && (word < 10'h010 + THREAD_COUNTERS)) begin
      read_index = int'(word) - 'h010;
    end else if ((word >= 10'h020) && (word < 10'h020 + THREAD_COUNTERS)) begin
      read_index = int'(word) - 'h020 + THREAD_COUNTERS;
    end else if (word == WORD_INV_LINES - 1) begin
      read_index = COUNTERS - 2;
    end else if (word == WORD_INV_LINES) begin
      read_index = COUNTERS - 1;
    end
  end

  a_counter_read :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (access && !s_apb_pwrite && (read_index >= 0)) |->
                   (s_apb_prdata == visible[read_index*COUNT_W+:COUNT_W]));

  // --------------------------------------------------------------------------
  // Event sources
  // --------------------------------------------------------------------------
  a_inv_lines_range :
  assert property (@(posedge clk) disable iff (!rst_n) inv_lines <= 5'd16);

  a_inv_lines_with_inv :
  assert property (@(posedge clk) disable iff (!rst_n) (inv_lines != '0) |-> ev_inv_valid);

  a_uops_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ev_uops_valid |-> (ev_uops_count <= `KX_UC_UOPS));

  a_end_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(ev_install_valid && ev_stale_valid));

  // --------------------------------------------------------------------------
  // Known outputs
  // --------------------------------------------------------------------------
  a_known_outputs :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_apb_prdata, s_apb_pready, s_apb_pslverr, cfg_en, cfg_active, cfg_fill_wait}
  ));

endmodule

bind kx_uc_regs kx_uc_regs_chk #(
    .COUNTERS(COUNTERS)
) u_kx_uc_regs_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_apb_psel        (s_apb_psel),
    .s_apb_penable     (s_apb_penable),
    .s_apb_pwrite      (s_apb_pwrite),
    .s_apb_paddr       (s_apb_paddr),
    .s_apb_pwdata      (s_apb_pwdata),
    .s_apb_pready      (s_apb_pready),
    .s_apb_prdata      (s_apb_prdata),
    .s_apb_pslverr     (s_apb_pslverr),
    .cfg_en            (cfg_en),
    .cfg_active        (cfg_active),
    .cfg_fill_wait     (cfg_fill_wait),
    .ev_req_valid      (ev_req_valid),
    .ev_req_thread     (ev_req_thread),
    .ev_hit_valid      (ev_hit_valid),
    .ev_hit_thread     (ev_hit_thread),
    .ev_uops_valid     (ev_uops_valid),
    .ev_uops_thread    (ev_uops_thread),
    .ev_uops_count     (ev_uops_count),
    .ev_install_valid  (ev_install_valid),
    .ev_stale_valid    (ev_stale_valid),
    .ev_end_thread     (ev_end_thread),
    .ev_drop           (ev_drop),
    .ev_inv_valid      (ev_inv_valid),
    .inv_lines         (inv_lines),
    .count_reg         (count_reg),
    .inv_lines_step_reg(inv_lines_step_reg)
);
