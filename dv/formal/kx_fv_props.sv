// ============================================================================
// kx_fv_props.sv : Proved properties of kx_top at the formal size
// ============================================================================

`include "kx_params.vh"

module kx_fv_props #(
    parameter SETS      = 2,
    parameter FTQ_DEPTH = 3,
    parameter LOG_DEPTH = 6,
    parameter LOG_BANKS = 2,
    parameter PTR_W     = $clog2(FTQ_DEPTH) + 1,
    parameter ENTRIES   = SETS * `KX_WAYS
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
    input logic                        s_apb_pready,

    input logic [`KX_LANES-1:0] obs_cmt_valid,
    input logic [`KX_LANES-1:0] obs_cmt_retire,
    input logic [`KX_LANES-1:0] obs_cmt_orphan,
    input logic [`KX_LANES-1:0] obs_cmt_attempt,
    input logic [`KX_LANES-1:0] obs_cmt_alloc,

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

  logic active, quiet, fifo_ok, count_ok, quota_ok, unique_ok, isolation_ok, progress_ok;
  logic [1:0] log_full, redirect_pending, mode_flush, quota_lowered, active_cleared, active_set;
  logic [OCC_W-1:0] removed_count;
  logic [$clog2(ENTRIES)-1:0] count_entry;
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
  always @(*) begin
    if (active) begin
`ifdef FV_P_FIFO
      a_log_fifo : assert (fifo_ok);
`endif
`ifdef FV_P_COUNT
      a_count : assert (count_ok);
`endif
`ifdef FV_P_PROGRESS
      a_progress : assert (progress_ok);
`endif
`ifdef FV_P_QUOTA
      a_quota : assert (quota_ok);
`endif
`ifdef FV_P_UNIQUE
      a_unique : assert (unique_ok);
`endif
`ifdef FV_P_ISOLATION
      a_isolation : assert (isolation_ok);
`endif
    end
  end

  // --------------------------------------------------------------------------
  // Reach
  // --------------------------------------------------------------------------
  // Sticky marks of a full-log rewind, of its end and of a retire after it
  logic full_rewind_seen, full_rewind_done, retire_after_full;
  wire retire_now = (obs_cmt_valid & obs_cmt_retire) != 2'b00;
  always @(posedge clk) begin
    if (!active) begin
      full_rewind_seen  <= 1'b0;
      full_rewind_done  <= 1'b0;
      retire_after_full <= 1'b0;
    end else begin
      if (redirect_event && removed_count == LOG_DEPTH) full_rewind_seen <= 1'b1;
      if (full_rewind_seen && !obs_busy) full_rewind_done <= 1'b1;
      if (retire_now && full_rewind_done) retire_after_full <= 1'b1;
    end
  end

  // A redirect of the other thread that waits behind a full rewind which
  // started alone
  logic full_running, full_thread, wait_seen;
  wire wait_behind_full = full_running && obs_busy && redirect_event && s_rdr_thread != full_thread;
  always @(posedge clk) begin
    if (!active) begin
      full_running <= 1'b0;
      wait_seen    <= 1'b0;
    end else begin
      if (redirect_event && !obs_busy) begin
        full_running <= (removed_count == LOG_DEPTH);
        full_thread  <= s_rdr_thread;
      end else if (!obs_busy) begin
        full_running <= 1'b0;
      end
      if (wait_behind_full) wait_seen <= 1'b1;
    end
  end

  always @(*) begin
    if (active) begin
      c_log_full : cover (log_full[0]);
      c_full_rewind : cover (redirect_event && removed_count == LOG_DEPTH);
      c_quiet_after_rewind : cover (quiet_after_rewind);
      c_count_after_full : cover (quiet && full_rewind_seen);
      c_commit_after_full : cover (obs_cmt_valid != 2'b00 && full_rewind_done);
      c_retire_after_full : cover (retire_now && full_rewind_done);
      c_count_after_retire : cover (quiet && retire_after_full);
      c_ready_after_full : cover (s_req_ready && full_rewind_seen);
      c_pending : cover (redirect_pending != 2'b00);
      c_full_rewind_other :
      cover (redirect_event && removed_count == LOG_DEPTH && u_shadow.r_count[!s_rdr_thread] != 0);
      c_wait_behind_full : cover (wait_behind_full);
      c_wait_with_records : cover (wait_behind_full && removed_count != 0);
      c_ready_after_wait : cover (s_req_ready && wait_seen);
      c_quiet_after_wait : cover (quiet && wait_seen);
      c_mode_flush : cover (mode_flush != 2'b00);
    end
  end

endmodule

bind kx_top kx_fv_props #(
    .SETS     (SETS),
    .FTQ_DEPTH(FTQ_DEPTH),
    .LOG_DEPTH(LOG_DEPTH),
    .LOG_BANKS(LOG_BANKS)
) u_fv_props (.*);
