// ============================================================================
// kx_cover.sv : Cover points and port-level properties of kx_top
// ============================================================================

`include "kx_params.vh"

module kx_cover #(
    parameter SETS      = `KX_SETS,
    parameter FTQ_DEPTH = `KX_FTQ_DEPTH,
    parameter LOG_DEPTH = `KX_LOG_DEPTH,
    parameter LOG_BANKS = `KX_LOG_BANKS,
    parameter PTR_W     = $clog2(FTQ_DEPTH) + 1,
    parameter ENTRIES   = SETS * `KX_WAYS,
    parameter ENTRY_W   = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    input logic                           s_req_valid,
    input logic                           s_req_ready,
    input logic                           s_req_thread,
    input logic [              PTR_W-1:0] s_req_ftq,
    input logic [          `KX_BLK_W-1:0] s_req_pc,
    input logic [          `KX_SLOTS-1:0] s_req_slot_valid,
    input logic [`KX_SLOTS*`KX_OFF_W-1:0] s_req_slot_off,
    input logic [          `KX_SLOTS-1:0] s_main_dir,

    input logic                 m_rsp_valid,
    input logic                 m_rsp_thread,
    input logic [    PTR_W-1:0] m_rsp_ftq,
    input logic [`KX_SLOTS-1:0] m_rsp_hit,
    input logic [`KX_SLOTS-1:0] m_rsp_override,
    input logic [`KX_SLOTS-1:0] m_rsp_loop_dir,

    input logic [         `KX_LANES-1:0] s_cmt_valid,
    input logic [         `KX_LANES-1:0] s_cmt_thread,
    input logic [   `KX_LANES*PTR_W-1:0] s_cmt_ftq,
    input logic [         `KX_LANES-1:0] s_cmt_slot,
    input logic [`KX_LANES*`KX_PC_W-1:0] s_cmt_pc,
    input logic [         `KX_LANES-1:0] s_cmt_taken,

    input logic             s_rdr_valid,
    input logic             s_rdr_thread,
    input logic [PTR_W-1:0] s_rdr_ftq,
    input logic             s_rdr_slot,
    input logic             s_rdr_mispredict,
    input logic             s_rdr_taken,

    input logic                 s_flush_valid,
    input logic [          1:0] s_flush_kind,
    input logic                 s_flush_thread,
    input logic [`KX_DOM_W-1:0] s_flush_domain,

    input logic                        s_apb_psel,
    input logic                        s_apb_penable,
    input logic                        s_apb_pwrite,
    input logic [  `KX_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [  `KX_APB_DATA_W-1:0] s_apb_pwdata,
    input logic [`KX_APB_DATA_W/8-1:0] s_apb_pstrb,
    input logic [  `KX_APB_DATA_W-1:0] s_apb_prdata,
    input logic                        s_apb_pready,
    input logic                        s_apb_pslverr,

    input logic [        `KX_LANES-1:0] obs_cmt_valid,
    input logic [        `KX_LANES-1:0] obs_cmt_retire,
    input logic [        `KX_LANES-1:0] obs_cmt_orphan,
    input logic [        `KX_LANES-1:0] obs_cmt_live,
    input logic [        `KX_LANES-1:0] obs_cmt_inval,
    input logic [        `KX_LANES-1:0] obs_cmt_invert,
    input logic [        `KX_LANES-1:0] obs_cmt_attempt,
    input logic [        `KX_LANES-1:0] obs_cmt_alloc,
    input logic [`KX_LANES*ENTRY_W-1:0] obs_cmt_alloc_entry,

    input logic [          ENTRIES-1:0] obs_valid,
    input logic [          ENTRIES-1:0] obs_thread,
    input logic [ENTRIES*`KX_DOM_W-1:0] obs_domain,
    input logic [ENTRIES*`KX_TAG_W-1:0] obs_tag,
    input logic [          ENTRIES-1:0] obs_gen,
    input logic [          ENTRIES-1:0] obs_dir,
    input logic [ENTRIES*`KX_CNT_W-1:0] obs_spec,
    input logic [ENTRIES*`KX_CNT_W-1:0] obs_commit,
    input logic                         obs_busy
);

  localparam OCC_W = $clog2(LOG_DEPTH + 1);

  // --------------------------------------------------------------------------
  // Shadow
  // --------------------------------------------------------------------------
  logic active, quiet, fifo_ok, count_ok, quota_ok, unique_ok, isolation_ok, progress_ok;
  logic [1:0] log_full, redirect_pending, mode_flush, quota_lowered, active_cleared, active_set;
  logic [OCC_W-1:0] removed_count;
  logic [ENTRY_W-1:0] count_entry;
  logic [`KX_CNT_W-1:0] count_expected;
  logic redirect_event, apb_done, apb_write_done, quiet_after_rewind;
  logic [ 5:0] ctrl_value;
  logic [10:0] quota_value;
  logic [ 7:0] domain_value;

  kx_shadow #(
      .SETS     (SETS),
      .FTQ_DEPTH(FTQ_DEPTH),
      .LOG_DEPTH(LOG_DEPTH),
      .LOG_BANKS(LOG_BANKS)
  ) u_shadow (
      .*
  );

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  a_log_fifo :
  assert property (@(posedge clk) disable iff (!active) obs_cmt_valid != 2'b00 |-> fifo_ok)
  else
    $error(
        "log order: retire %b orphan %b differ from the shadow log", obs_cmt_retire, obs_cmt_orphan
    );
  a_count :
  assert property (@(posedge clk) disable iff (!active) quiet |-> count_ok)
  else
    $error(
        "count: entry %0d spec %0d, commit %0d advanced by its live records gives %0d",
        count_entry,
        obs_spec[count_entry*`KX_CNT_W+:`KX_CNT_W],
        obs_commit[count_entry*`KX_CNT_W+:`KX_CNT_W],
        count_expected
    );
  a_quota :
  assert property (@(posedge clk) disable iff (!active) quiet |-> quota_ok);
  a_unique :
  assert property (@(posedge clk) disable iff (!active) unique_ok);
  a_isolation :
  assert property (@(posedge clk) disable iff (!active) m_rsp_valid |-> isolation_ok)
  else
    $error(
        "isolation: thread %0d ftq %0d hit %b without an own entry",
        m_rsp_thread,
        m_rsp_ftq,
        m_rsp_hit
    );
  a_progress :
  assert property (@(posedge clk) disable iff (!active) !s_req_ready |-> progress_ok);

  // --------------------------------------------------------------------------
  // Block address table
  // --------------------------------------------------------------------------
  logic [`KX_BLK_W-1:0] block_pc[0:1][0:FTQ_DEPTH-1];
  logic [`KX_SLOTS*`KX_OFF_W-1:0] block_off[0:1][0:FTQ_DEPTH-1];
  always @(posedge clk)
    if (active && s_req_valid && s_req_ready) begin
      block_pc[s_req_thread][s_req_ftq[PTR_W-2:0]]  <= s_req_pc;
      block_off[s_req_thread][s_req_ftq[PTR_W-2:0]] <= s_req_slot_off;
    end

  wire [`KX_BLK_W-1:0] rsp_pc = block_pc[m_rsp_thread][m_rsp_ftq[PTR_W-2:0]];
  wire [`KX_SLOTS*`KX_OFF_W-1:0] rsp_off = block_off[m_rsp_thread][m_rsp_ftq[PTR_W-2:0]];
  wire [`KX_BLK_W-1:0] rdr_pc = block_pc[s_rdr_thread][s_rdr_ftq[PTR_W-2:0]];
  wire [`KX_SLOTS*`KX_OFF_W-1:0] rdr_off = block_off[s_rdr_thread][s_rdr_ftq[PTR_W-2:0]];
  wire [`KX_PC_W-1:0] rdr_point_pc = {rdr_pc, rdr_off[s_rdr_slot*`KX_OFF_W+:`KX_OFF_W]};

  // --------------------------------------------------------------------------
  // Corner cases of the requirements
  // --------------------------------------------------------------------------
  // Redirect and commit of one thread in one cycle on one branch word, with the
  // commit retiring a live record two cycles later
  logic [1:0] rdr_cmt_word, rdr_cmt_word_q1, rdr_cmt_word_q2;
  genvar gl;
  generate
    for (gl = 0; gl < `KX_LANES; gl = gl + 1) begin : g_lane
      assign rdr_cmt_word[gl] = active && s_rdr_valid && s_cmt_valid[gl] &&
                                s_cmt_thread[gl] == s_rdr_thread &&
                                s_cmt_pc[gl*`KX_PC_W+1+:`KX_PC_W-1] == rdr_point_pc[`KX_PC_W-1:1];
    end
  endgenerate
  always @(posedge clk) begin
    rdr_cmt_word_q1 <= rdr_cmt_word;
    rdr_cmt_word_q2 <= rdr_cmt_word_q1;
  end
  c_rdr_cmt_same_entry :
  cover property (@(posedge clk) active && |(rdr_cmt_word_q2 & obs_cmt_valid & obs_cmt_retire & obs_cmt_live));

  // Slot 1 meets slot 0's entry only after a not-taken slot 0
  wire rsp_final_0 = m_rsp_override[0] ? m_rsp_loop_dir[0] : s_main_dir[0];

  c_both_slots_one_entry :
  cover property (@(posedge clk) active && m_rsp_valid && m_rsp_hit == 2'b11 &&
                  !rsp_final_0 && rsp_off[3:1] == rsp_off[7:5]);

  logic [1:0] cmt_thread_q1, cmt_thread_q2;
  always @(posedge clk) begin
    cmt_thread_q1 <= s_cmt_thread;
    cmt_thread_q2 <= cmt_thread_q1;
  end
  c_same_set_alloc :
  cover property (@(posedge clk) active && (obs_cmt_valid & obs_cmt_attempt & obs_cmt_alloc) == 2'b11 &&
                  cmt_thread_q2[0] != cmt_thread_q2[1] &&
                  obs_cmt_alloc_entry[ENTRY_W-1:2] == obs_cmt_alloc_entry[2*ENTRY_W-1:ENTRY_W+2]);

  c_trip_overflow :
  cover property (@(posedge clk) active && |(obs_cmt_valid & obs_cmt_retire & obs_cmt_live & obs_cmt_inval));

  c_dir_invert :
  cover property (@(posedge clk) active && |(obs_cmt_valid & obs_cmt_retire & obs_cmt_live & obs_cmt_invert));

  c_flush_in_rewind :
  cover property (@(posedge clk) active && s_flush_valid && s_flush_kind != 2'd3 && obs_busy);

  // --------------------------------------------------------------------------
  // Log, rewind and commit
  // --------------------------------------------------------------------------
  c_log_full_t0 :
  cover property (@(posedge clk) active && log_full[0]);
  c_log_full_t1 :
  cover property (@(posedge clk) active && log_full[1]);
  c_full_rewind :
  cover property (@(posedge clk) active && redirect_event && removed_count == LOG_DEPTH);
  c_pending_t0 :
  cover property (@(posedge clk) active && redirect_pending[0]);
  c_pending_t1 :
  cover property (@(posedge clk) active && redirect_pending[1]);
  c_orphan :
  cover property (@(posedge clk) active && |(obs_cmt_valid & obs_cmt_orphan));
  c_orphan_both_lanes :
  cover property (@(posedge clk) active && (obs_cmt_valid & obs_cmt_orphan) == 2'b11 &&
                  cmt_thread_q2[0] == cmt_thread_q2[1]);
  c_orphan_saturated :
  cover property (@(posedge clk) apb_done && !s_apb_pwrite &&
                  s_apb_paddr[11:2] == (`KX_REG_STATUS >> 2) && s_apb_prdata[31:24] == 8'hFF);
  c_quiet_after_rewind :
  cover property (@(posedge clk) quiet_after_rewind);

  // --------------------------------------------------------------------------
  // Flush kinds and mode changes
  // --------------------------------------------------------------------------
  c_flush_thread :
  cover property (@(posedge clk) active && s_flush_valid && s_flush_kind == 2'd0);
  c_flush_domain :
  cover property (@(posedge clk) active && s_flush_valid && s_flush_kind == 2'd1);
  c_flush_all :
  cover property (@(posedge clk) active && s_flush_valid && s_flush_kind == 2'd2);
  c_flush_ignored :
  cover property (@(posedge clk) active && s_flush_valid && s_flush_kind == 2'd3);

  wire quota_write = apb_write_done && s_apb_paddr[11:2] == (`KX_REG_QUOTA >> 2) && |s_apb_pstrb;
  c_idle_t0 :
  cover property (@(posedge clk) active && apb_write_done && active_cleared[0]);
  c_idle_t1 :
  cover property (@(posedge clk) active && apb_write_done && active_cleared[1]);
  c_activate_t0 :
  cover property (@(posedge clk) active && active_set[0] && quota_lowered[1]);
  c_activate_t1 :
  cover property (@(posedge clk) active && active_set[1] && quota_lowered[0]);
  c_quota_lower_t0 :
  cover property (@(posedge clk) active && quota_write && quota_lowered[0]);
  c_quota_lower_t1 :
  cover property (@(posedge clk) active && quota_write && quota_lowered[1]);
  c_quota_raise :
  cover property (@(posedge clk) active && quota_write && quota_lowered == 2'b00 &&
                  (s_apb_pwdata[2:0] > quota_value[2:0] || s_apb_pwdata[6:4] > quota_value[6:4]));

  // --------------------------------------------------------------------------
  // Token buckets
  // --------------------------------------------------------------------------
  // The bucket shadow follows the commit results two cycles after acceptance,
  // so a TOKEN write is applied two cycles late as well.
  logic [3:0] tokens[0:1];
  logic [7:0] refill[0:1];
  logic [3:0] depth;
  logic [7:0] refill_limit;
  logic [2:0] token_write_q;
  logic [15:0] token_data_q[0:2];
  logic [1:0] token_strobe_q[0:2];
  logic [3:0] tokens_next[0:1];
  logic [7:0] refill_next[0:1];
  logic [3:0] depth_next;
  logic [7:0] refill_limit_next;
  integer lane, thr;

  always @(*) begin
    tokens_next[0]    = tokens[0];
    tokens_next[1]    = tokens[1];
    refill_next[0]    = refill[0];
    refill_next[1]    = refill[1];
    depth_next        = depth;
    refill_limit_next = refill_limit;
    for (lane = 0; lane < 2; lane = lane + 1) begin
      thr = cmt_thread_q2[lane];
      if (obs_cmt_valid[lane]) begin
        if (obs_cmt_attempt[lane] && tokens_next[thr] != 0)
          tokens_next[thr] = tokens_next[thr] - 1'b1;
        refill_next[thr] = refill_next[thr] + 1'b1;
        if (refill_next[thr] >= ((refill_limit == 0) ? 8'd1 : refill_limit)) begin
          refill_next[thr] = '0;
          if (tokens_next[thr] < depth) tokens_next[thr] = tokens_next[thr] + 1'b1;
        end
      end
    end
    if (token_write_q[2]) begin
      if (token_strobe_q[2][0]) depth_next = token_data_q[2][3:0];
      if (token_strobe_q[2][1]) refill_limit_next = token_data_q[2][15:8];
      tokens_next[0] = depth_next;
      tokens_next[1] = depth_next;
      refill_next[0] = '0;
      refill_next[1] = '0;
    end
  end

  always @(posedge clk) begin
    if (!active) begin
      tokens[0]     <= 4'd4;
      tokens[1]     <= 4'd4;
      refill[0]     <= '0;
      refill[1]     <= '0;
      depth         <= 4'd4;
      refill_limit  <= 8'd8;
      token_write_q <= '0;
    end else begin
      tokens[0] <= tokens_next[0];
      tokens[1] <= tokens_next[1];
      refill[0] <= refill_next[0];
      refill[1] <= refill_next[1];
      depth <= depth_next;
      refill_limit <= refill_limit_next;
      token_write_q <= {
        token_write_q[1:0],
        apb_write_done && s_apb_paddr[11:2] == (`KX_REG_TOKEN >> 2) && |s_apb_pstrb
      };
    end
    token_data_q[0]   <= s_apb_pwdata[15:0];
    token_data_q[1]   <= token_data_q[0];
    token_data_q[2]   <= token_data_q[1];
    token_strobe_q[0] <= s_apb_pstrb[1:0];
    token_strobe_q[1] <= token_strobe_q[0];
    token_strobe_q[2] <= token_strobe_q[1];
  end

  c_bucket_empty_t0 :
  cover property (@(posedge clk) active && tokens[0] == 0);
  c_bucket_empty_t1 :
  cover property (@(posedge clk) active && tokens[1] == 0);

  // --------------------------------------------------------------------------
  // Register access types
  // --------------------------------------------------------------------------
  wire [9:0] word = s_apb_paddr[11:2];
  wire reg_ro = word == 10'h000 || (word >= 10'h005 && word <= 10'h007) || word >= 10'h00D && word <= 10'h00F;
  wire reg_rw = (word >= 10'h001 && word <= 10'h004) || word == 10'h00C;
  wire reg_rwc = word >= 10'h008 && word <= 10'h00B;
  wire reg_dbg = word == 10'h00D;
  wire full_strobe = s_apb_pstrb == 4'hF;
  logic dbg_wait_seen;
  logic [7:0] dbg_wait_cycles;
  always @(posedge clk)
    if (!active || !s_apb_psel || !s_apb_penable) begin
      dbg_wait_seen   <= 1'b0;
      dbg_wait_cycles <= '0;
    end else if (s_apb_penable && !s_apb_pready) begin
      dbg_wait_seen <= 1'b1;
      if (dbg_wait_cycles != 8'hFF) dbg_wait_cycles <= dbg_wait_cycles + 1'b1;
    end

  c_read_ro :
  cover property (@(posedge clk) apb_done && !s_apb_pwrite && reg_ro && !reg_dbg);
  c_write_ro :
  cover property (@(posedge clk) apb_write_done && reg_ro && |s_apb_pstrb);
  c_read_rw :
  cover property (@(posedge clk) apb_done && !s_apb_pwrite && reg_rw);
  c_write_rw :
  cover property (@(posedge clk) apb_write_done && reg_rw && full_strobe);
  c_write_partial :
  cover property (@(posedge clk) apb_write_done && reg_rw && !full_strobe && |s_apb_pstrb);
  c_write_no_strobe :
  cover property (@(posedge clk) apb_write_done && s_apb_pstrb == 4'h0);
  c_read_rwc :
  cover property (@(posedge clk) apb_done && !s_apb_pwrite && reg_rwc);
  c_clear_rwc :
  cover property (@(posedge clk) apb_write_done && reg_rwc && |s_apb_pstrb);
  c_read_unmapped :
  cover property (@(posedge clk) apb_done && !s_apb_pwrite && s_apb_pslverr);
  c_write_unmapped :
  cover property (@(posedge clk) apb_write_done && s_apb_pslverr);
  c_read_debug :
  cover property (@(posedge clk) apb_done && !s_apb_pwrite && reg_dbg);
  c_read_debug_wait :
  cover property (@(posedge clk) apb_done && !s_apb_pwrite && reg_dbg && dbg_wait_seen);
  c_read_debug_held :
  cover property (@(posedge clk) apb_done && !s_apb_pwrite && reg_dbg && dbg_wait_cycles > `KX_DBG_WAIT);

endmodule

bind kx_top kx_cover #(
    .SETS     (SETS),
    .FTQ_DEPTH(FTQ_DEPTH),
    .LOG_DEPTH(LOG_DEPTH),
    .LOG_BANKS(LOG_BANKS)
) u_kx_cover (.*);
