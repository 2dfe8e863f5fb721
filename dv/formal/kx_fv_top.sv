// ============================================================================
// kx_fv_top.sv : Formal harness with a rule-keeping front-end model
// ============================================================================

`include "kx_params.vh"

module kx_fv_top #(
    parameter SETS      = 2,
    parameter FTQ_DEPTH = 3,
    parameter LOG_DEPTH = 6,
    parameter LOG_BANKS = 2,
    parameter POS_W     = $clog2(2 * FTQ_DEPTH)
) (
    input logic clk,

    // Free inputs, constrained below to the interface's rules
    input logic                             s_req_valid,
    input logic                             s_req_thread,
    input logic [                      2:0] req_pc_free,
    input logic [            `KX_SLOTS-1:0] s_req_slot_valid,
    input logic [                      3:0] req_off_free,
    input logic [            `KX_SLOTS-1:0] s_main_dir,
    input logic [`KX_SLOTS*`KX_MCONF_W-1:0] s_main_conf,
    input logic [            `KX_LANES-1:0] s_cmt_valid,
    input logic [            `KX_LANES-1:0] s_cmt_thread,
    input logic [            `KX_LANES-1:0] s_cmt_slot,
    input logic [            `KX_LANES-1:0] s_cmt_taken,
    input logic [            `KX_LANES-1:0] s_cmt_backward,
    input logic [            `KX_LANES-1:0] s_cmt_main_dir,
    input logic [            `KX_LANES-1:0] cmt_last,
    input logic                             s_rdr_valid,
    input logic                             s_rdr_thread,
    input logic [                POS_W-1:0] rdr_back,
    input logic                             s_rdr_slot,
    input logic                             s_rdr_mispredict,
    input logic                             s_rdr_taken,
    input logic                             s_flush_valid,
    input logic [                      1:0] s_flush_kind,
    input logic                             s_flush_thread,
    input logic [            `KX_DOM_W-1:0] s_flush_domain,
    input logic                             apb_start,
    input logic                             apb_write_free,
    input logic [                      4:0] apb_word_free,
    input logic [       `KX_APB_DATA_W-1:0] apb_wdata_free,
    input logic [     `KX_APB_DATA_W/8-1:0] apb_strb_free,
    input logic [                      2:0] s_apb_pprot
);

  localparam PTR_W = $clog2(FTQ_DEPTH) + 1;
  localparam IDX_W = PTR_W - 1;
  localparam POS_N = 2 * FTQ_DEPTH;
  localparam CNT_W = $clog2(FTQ_DEPTH + 1);
  localparam THREADS = `KX_THREADS;

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  // One reset cycle is enough for a synchronous reset, and it keeps the
  // bounded depths short.
  logic rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // Design outputs
  logic s_req_ready, m_rsp_valid, m_rsp_thread;
  logic [PTR_W-1:0] m_rsp_ftq;
  logic [`KX_SLOTS-1:0] m_rsp_hit, m_rsp_override, m_rsp_loop_dir;
  logic [`KX_APB_DATA_W-1:0] s_apb_prdata;
  logic s_apb_pready, s_apb_pslverr;

  // --------------------------------------------------------------------------
  // Front-end model
  // --------------------------------------------------------------------------
  // Blocks of a thread in flight form one run of pointer positions from
  // oldest[t], count[t] long. Per position the model keeps the delivered
  // flag, the last live slot, the next slot that may commit and the address.
  logic [POS_W-1:0] oldest[0:THREADS-1];
  logic [CNT_W-1:0] count[0:THREADS-1];
  logic head_done[0:THREADS-1];
  logic delivered[0:THREADS-1][0:POS_N-1];
  logic last_slot[0:THREADS-1][0:POS_N-1];
  logic [1:0] next_slot[0:THREADS-1][0:POS_N-1];
  logic [2:0] block_pc[0:THREADS-1][0:POS_N-1];
  logic [3:0] block_off[0:THREADS-1][0:POS_N-1];
  logic [1:0] block_final[0:THREADS-1][0:POS_N-1];
  logic [1:0] block_present[0:THREADS-1][0:POS_N-1];

  function automatic [PTR_W-1:0] to_ptr(input integer p);
    integer q;
    begin
      q = (p >= POS_N) ? p - POS_N : p;
      to_ptr = (q >= FTQ_DEPTH) ? {1'b1, IDX_W'(q - FTQ_DEPTH)} : {1'b0, IDX_W'(q)};
    end
  endfunction

  function automatic [POS_W-1:0] to_pos(input [PTR_W-1:0] ptr);
    to_pos = ptr[IDX_W-1:0] + (ptr[PTR_W-1] ? FTQ_DEPTH : 0);
  endfunction

`ifdef FV_ONE_PC
  // one block with both slots in one 4-byte word
  wire [2:0] pc_choice = 3'b000;
  wire [3:0] off_choice = 4'b0100;
`elsif FV_FEW_PC
  // two blocks, one per set, with both slots in one 4-byte word
  wire [2:0] pc_choice = {2'b00, req_pc_free[0]};
  wire [3:0] off_choice = 4'b0100;
`else
  wire [2:0] pc_choice = req_pc_free;
  wire [3:0] off_choice = req_off_free;
`endif
  wire [`KX_BLK_W-1:0] s_req_pc = {{(`KX_BLK_W - 5) {1'b0}}, pc_choice[2:1], 2'b00, pc_choice[0]};
  wire [`KX_SLOTS*`KX_OFF_W-1:0] s_req_slot_off = {2'b00, off_choice[3:2], 2'b00, off_choice[1:0]};
  wire [PTR_W-1:0] s_req_ftq = to_ptr(oldest[s_req_thread] + count[s_req_thread]);

  // Redirect point, counted back from the youngest block in flight
  wire [POS_W+1:0] rdr_sum = oldest[s_rdr_thread] + count[s_rdr_thread] + POS_N - 1 - rdr_back;
  wire [POS_W-1:0] rdr_pos = (rdr_sum >= POS_N) ? rdr_sum - POS_N : rdr_sum;
  wire [PTR_W-1:0] s_rdr_ftq = to_ptr(rdr_pos);
  wire rdr_before_oldest = (rdr_back == count[s_rdr_thread]);

  // State after the redirect, which commits of the same cycle see
  logic [CNT_W-1:0] count_rdr[0:THREADS-1];
  logic last_rdr[0:THREADS-1][0:POS_N-1];
  integer t, p;
  always @(*) begin
    for (t = 0; t < THREADS; t = t + 1) begin
      count_rdr[t] = count[t];
      for (p = 0; p < POS_N; p = p + 1) last_rdr[t][p] = last_slot[t][p];
    end
    if (rst_n && s_rdr_valid) begin
      count_rdr[s_rdr_thread] = count[s_rdr_thread] - rdr_back;
      if (!rdr_before_oldest) last_rdr[s_rdr_thread][rdr_pos] = s_rdr_slot;
    end
  end

  // Commit lanes name the head block of their thread, lane 1 after lane 0
  wire [POS_W-1:0] head0 = oldest[s_cmt_thread[0]];
  wire [POS_W-1:0] head1 = oldest[s_cmt_thread[1]];
  wire same_thread = s_cmt_thread[0] == s_cmt_thread[1];
  wire [1:0] next1 = (same_thread && s_cmt_valid[0]) ? {1'b0, s_cmt_slot[0]} + 2'd1 :
                     next_slot[s_cmt_thread[1]][head1];
  wire [`KX_LANES*PTR_W-1:0] s_cmt_ftq = {to_ptr(head1), to_ptr(head0)};
  wire [`KX_PC_W-1:0] cmt_pc0 = {
    {(`KX_BLK_W - 5) {1'b0}},
    block_pc[s_cmt_thread[0]][head0][2:1],
    2'b00,
    block_pc[s_cmt_thread[0]][head0][0],
    2'b00,
    s_cmt_slot[0] ? block_off[s_cmt_thread[0]][head0][3:2] : block_off[s_cmt_thread[0]][head0][1:0]
  };
  wire [`KX_PC_W-1:0] cmt_pc1 = {
    {(`KX_BLK_W - 5) {1'b0}},
    block_pc[s_cmt_thread[1]][head1][2:1],
    2'b00,
    block_pc[s_cmt_thread[1]][head1][0],
    2'b00,
    s_cmt_slot[1] ? block_off[s_cmt_thread[1]][head1][3:2] : block_off[s_cmt_thread[1]][head1][1:0]
  };
  wire [`KX_LANES*`KX_PC_W-1:0] s_cmt_pc = {cmt_pc1, cmt_pc0};

  // A branch commits in its final direction, which a mispredicting redirect
  // of the same cycle has already corrected.
  wire rdr_fix = rst_n && s_rdr_valid && s_rdr_mispredict && !rdr_before_oldest;
  wire final_rdr0 = (rdr_fix && s_rdr_thread == s_cmt_thread[0] && rdr_pos == head0 && s_rdr_slot == s_cmt_slot[0]) ?
                    s_rdr_taken : block_final[s_cmt_thread[0]][head0][s_cmt_slot[0]];
  wire final_rdr1 = (rdr_fix && s_rdr_thread == s_cmt_thread[1] && rdr_pos == head1 && s_rdr_slot == s_cmt_slot[1]) ?
                    s_rdr_taken : block_final[s_cmt_thread[1]][head1][s_cmt_slot[1]];

  // Traffic window
  // With FV_WINDOW set, the inputs go idle from that step on, so that every
  // rewind started inside the window ends and reaches a quiet point before
  // the proof depth. FV_RDR_WINDOW moves the last redirect step apart from
  // the other inputs.
  logic [4:0] step = 5'd0;
  always @(posedge clk) if (step != 5'd31) step <= step + 1'b1;
`ifdef FV_WINDOW
  wire idle_tail = (step >= `FV_WINDOW);
`else
  wire idle_tail = 1'b0;
`endif
`ifdef FV_RDR_WINDOW
  wire redirect_closed = (step >= `FV_RDR_WINDOW);
`else
  wire redirect_closed = idle_tail;
`endif

  // With FV_FULL_TAIL set, the redirect window closes before the traffic
  // window, and in between only a redirect that squashed a full FTQ is
  // followed by one request and the commits of its block. This keeps the
  // tail to the traces that rewind a full log and then commit again.
  // FV_T1_WAIT lets thread 1, which never requests, redirect only between
  // the two windows, so that its rewind waits behind one of thread 0.
  logic squash_full = 1'b0;
  always @(posedge clk)
    if (rst_n && s_rdr_valid && rdr_before_oldest && count[s_rdr_thread] == FTQ_DEPTH)
      squash_full <= 1'b1;
  logic tail_request = 1'b0;

  // Slot 1 lies on the final path of its block when slot 0 is absent or
  // goes not taken. A live slot must commit before any younger branch, since
  // skipping it would leave its record behind as an orphan.
  wire [1:0] present0 = block_present[s_cmt_thread[0]][head0];
  wire [1:0] present1 = block_present[s_cmt_thread[1]][head1];
  wire live1_0 = present0[1] && (!present0[0] || !block_final[s_cmt_thread[0]][head0][0]);
  wire live1_1 = present1[1] && (!present1[0] || !block_final[s_cmt_thread[1]][head1][0]);

  // Input rules
  always @(*) begin
    if (idle_tail) assume (!s_req_valid && s_cmt_valid == 2'b00 && !s_flush_valid && !apb_start);
    if (redirect_closed) assume (!s_rdr_valid);
`ifdef FV_FULL_TAIL
    if (redirect_closed) assume (!s_req_valid || (squash_full && !tail_request));
    if (redirect_closed) assume (s_cmt_valid == 2'b00 || squash_full);
`endif
`ifdef FV_ONE_THREAD
    assume (!s_req_thread && s_cmt_thread == 2'b00);
`ifdef FV_T1_WAIT
    assume (!s_rdr_valid || s_rdr_thread == idle_tail);
`else
    assume (!s_rdr_thread);
`endif
`endif
    if (rst_n) begin
      // at most FTQ_DEPTH blocks of a thread in flight
      assume (!s_req_valid || count[s_req_thread] != FTQ_DEPTH);

      // a redirect names a delivered block or the block before the oldest,
      // and never squashes a committed slot
      if (s_rdr_valid) begin
        assume (rdr_back <= count[s_rdr_thread]);
        assume (s_rdr_slot || next_slot[s_rdr_thread][rdr_pos] != 2'd2);
        // a mispredicted branch commits in the redirect cycle or later
        assume (!s_rdr_mispredict || (!rdr_before_oldest &&
                                      next_slot[s_rdr_thread][rdr_pos] <= {1'b0, s_rdr_slot}));
        if (rdr_before_oldest) begin
          assume (!head_done[s_rdr_thread] || count[s_rdr_thread] == 0);
          assume (count[s_rdr_thread] == 0 || next_slot[s_rdr_thread][oldest[s_rdr_thread]] == 2'd0);
        end else begin
          assume (delivered[s_rdr_thread][rdr_pos]);
        end
      end

      // commits in order, after the response, within the live slots
      if (s_cmt_valid[0]) begin
        assume (count_rdr[s_cmt_thread[0]] != 0 && !head_done[s_cmt_thread[0]]);
        assume (delivered[s_cmt_thread[0]][head0]);
        assume ({1'b0, s_cmt_slot[0]} >= next_slot[s_cmt_thread[0]][head0]);
        assume (!s_cmt_slot[0] || last_rdr[s_cmt_thread[0]][head0]);
        assume (!s_cmt_slot[0] || (live1_0 && (!present0[0] || next_slot[s_cmt_thread[0]][head0] != 2'd0)));
        assume (!cmt_last[0] || s_cmt_slot[0] || !live1_0 || !last_rdr[s_cmt_thread[0]][head0]);
        assume (s_cmt_taken[0] == final_rdr0);
      end
      if (s_cmt_valid[1]) begin
        assume (count_rdr[s_cmt_thread[1]] != 0 && !head_done[s_cmt_thread[1]]);
        assume (delivered[s_cmt_thread[1]][head1]);
        assume ({1'b0, s_cmt_slot[1]} >= next1);
        assume (!s_cmt_slot[1] || last_rdr[s_cmt_thread[1]][head1]);
        assume (!s_cmt_slot[1] || (live1_1 && (!present1[0] || next1 != 2'd0)));
        assume (!cmt_last[1] || s_cmt_slot[1] || !live1_1 || !last_rdr[s_cmt_thread[1]][head1]);
        assume (s_cmt_taken[1] == final_rdr1);
        assume (!(same_thread && s_cmt_valid[0] && cmt_last[0]));
      end
    end else begin
      assume (!s_req_valid && s_cmt_valid == 2'b00 && !s_rdr_valid && !s_flush_valid && !apb_start);
    end

  end

  // Model update
  wire req_fire = rst_n && s_req_valid && s_req_ready && !(s_rdr_valid && s_rdr_thread == s_req_thread);
  integer l;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (t = 0; t < THREADS; t = t + 1) begin
        oldest[t]    <= '0;
        count[t]     <= '0;
        head_done[t] <= 1'b0;
      end
    end else begin
      for (t = 0; t < THREADS; t = t + 1) begin
        // a finished head stays in flight for one more cycle
        if (head_done[t] && count_rdr[t] != 0) begin
          oldest[t]    <= (oldest[t] == POS_N - 1) ? '0 : oldest[t] + 1'b1;
          head_done[t] <= 1'b0;
        end
      end
      if (m_rsp_valid) begin
        delivered[m_rsp_thread][to_pos(m_rsp_ftq)] <= 1'b1;
        block_final[m_rsp_thread][to_pos(
            m_rsp_ftq
        )] <= (m_rsp_override & m_rsp_loop_dir) | (~m_rsp_override & s_main_dir);
      end
      if (rdr_fix) block_final[s_rdr_thread][rdr_pos][s_rdr_slot] <= s_rdr_taken;
      for (t = 0; t < THREADS; t = t + 1) begin
        for (p = 0; p < POS_N; p = p + 1) last_slot[t][p] <= last_rdr[t][p];
      end
      for (t = 0; t < THREADS; t = t + 1) begin
        count[t] <= count_rdr[t] - (head_done[t] && count_rdr[t] != 0) +
                    (req_fire && s_req_thread == t);
        if (head_done[t] && count_rdr[t] == 0) head_done[t] <= 1'b0;
      end
      for (l = 0; l < `KX_LANES; l = l + 1) begin
        if (s_cmt_valid[l]) begin
          next_slot[s_cmt_thread[l]][oldest[s_cmt_thread[l]]] <= {1'b0, s_cmt_slot[l]} + 2'd1;
          if (cmt_last[l]) head_done[s_cmt_thread[l]] <= 1'b1;
        end
      end
      if (req_fire) begin
        delivered[s_req_thread][to_pos(s_req_ftq)] <= 1'b0;
        last_slot[s_req_thread][to_pos(s_req_ftq)] <= 1'b1;
        next_slot[s_req_thread][to_pos(s_req_ftq)] <= 2'd0;
        block_pc[s_req_thread][to_pos(s_req_ftq)] <= pc_choice;
        block_off[s_req_thread][to_pos(s_req_ftq)] <= off_choice;
        block_present[s_req_thread][to_pos(s_req_ftq)] <= s_req_slot_valid;
      end
    end
  end

  // Request after the redirect window
  always @(posedge clk) if (req_fire && redirect_closed) tail_request <= 1'b1;

  // --------------------------------------------------------------------------
  // APB master
  // --------------------------------------------------------------------------
  // Addresses cover the map and one unmapped word. A transfer holds its
  // signals through the access phase until pready.
  logic s_apb_psel, s_apb_penable, s_apb_pwrite;
  logic [  `KX_APB_ADDR_W-1:0] s_apb_paddr;
  logic [  `KX_APB_DATA_W-1:0] s_apb_pwdata;
  logic [`KX_APB_DATA_W/8-1:0] s_apb_pstrb;
  always @(posedge clk) begin
    if (!rst_n) begin
      s_apb_psel    <= 1'b0;
      s_apb_penable <= 1'b0;
    end else if (!s_apb_psel) begin
      s_apb_psel   <= apb_start;
      s_apb_pwrite <= apb_write_free;
      s_apb_paddr  <= {5'd0, apb_word_free, 2'b00};
      s_apb_pwdata <= apb_wdata_free;
      s_apb_pstrb  <= apb_write_free ? apb_strb_free : 4'h0;
    end else if (!s_apb_penable) begin
      s_apb_penable <= 1'b1;
    end else if (s_apb_pready) begin
      s_apb_psel    <= 1'b0;
      s_apb_penable <= 1'b0;
    end
  end
  always @(*) assume (apb_word_free <= 5'h10);

  // Inputs tied off for a task are constants, so that they leave the model
`ifdef FV_NO_FLUSH
  wire flush_valid = 1'b0;
`else
  wire flush_valid = s_flush_valid;
`endif
`ifdef FV_NO_APB
  wire apb_psel = 1'b0;
`else
  wire apb_psel = s_apb_psel;
`endif

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------

  kx_top #(
      .SETS     (SETS),
      .FTQ_DEPTH(FTQ_DEPTH),
      .LOG_DEPTH(LOG_DEPTH),
      .LOG_BANKS(LOG_BANKS)
  ) dut (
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
      .s_flush_valid   (flush_valid),
      .s_flush_kind    (s_flush_kind),
      .s_flush_thread  (s_flush_thread),
      .s_flush_domain  (s_flush_domain),
      .s_apb_psel      (apb_psel),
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

endmodule
