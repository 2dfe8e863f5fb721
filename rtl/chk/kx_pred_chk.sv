// ============================================================================
// kx_pred_chk.sv : Prediction pipeline checker
// ============================================================================

`include "kx_params.vh"

module kx_pred_chk #(
    parameter SETS      = `KX_SETS,
    parameter FTQ_DEPTH = `KX_FTQ_DEPTH,
    parameter LOG_DEPTH = `KX_LOG_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // Request and main prediction
    input logic                       s_req_valid,
    input logic                       s_req_ready,
    input logic                       s_req_thread,
    input logic [$clog2(FTQ_DEPTH):0] s_req_ftq,
    input logic [      `KX_SLOTS-1:0] s_main_dir,

    // Response
    input logic                       m_rsp_valid,
    input logic                       m_rsp_thread,
    input logic [$clog2(FTQ_DEPTH):0] m_rsp_ftq,
    input logic [      `KX_SLOTS-1:0] m_rsp_hit,
    input logic [      `KX_SLOTS-1:0] m_rsp_override,
    input logic [      `KX_SLOTS-1:0] m_rsp_loop_dir,

    // Redirect and log state
    input logic                                       rdr_valid,
    input logic                                       rdr_thread,
    input logic                                       rewind_busy,
    input logic [`KX_THREADS*$clog2(LOG_DEPTH+1)-1:0] log_free,

    // Lookup rows
    input logic [          `KX_SLOTS*`KX_WAYS-1:0] lk_valid,
    input logic [          `KX_SLOTS*`KX_WAYS-1:0] lk_thread,
    input logic [`KX_SLOTS*`KX_WAYS*`KX_DOM_W-1:0] lk_domain,
    input logic [`KX_SLOTS*`KX_WAYS*`KX_TAG_W-1:0] lk_tag,

    // Record and bump requests
    input logic [          `KX_SLOTS-1:0] pq_valid,
    input logic [`KX_SLOTS*`KX_CNT_W-1:0] pq_old,
    input logic [`KX_SLOTS*`KX_CNT_W-1:0] pq_new,
    input logic [          `KX_SLOTS-1:0] pq_loop_dir,
    input logic [          `KX_SLOTS-1:0] pq_main_dir,
    input logic [          `KX_SLOTS-1:0] pq_override,
    input logic [          `KX_SLOTS-1:0] pq_landed,
    input logic [          `KX_SLOTS-1:0] sub_dir,
    input logic [`KX_SLOTS*`KX_CNT_W-1:0] fwd_count_reg,
    input logic [`KX_SLOTS*`KX_CNT_W-1:0] fwd_next_reg,

    // Pipeline state
    input logic                                  p1_valid_reg,
    input logic                                  p1_thread_reg,
    input logic [                 `KX_DOM_W-1:0] p1_domain_reg,
    input logic [    `KX_SLOTS*$clog2(SETS)-1:0] p1_set_reg,
    input logic [       `KX_SLOTS*`KX_TAG_W-1:0] p1_tag_reg,
    input logic [                 `KX_SLOTS-1:0] p1_hit,
    input logic [`KX_SLOTS*($clog2(SETS)+2)-1:0] p1_entry,
    input logic [                 `KX_SLOTS-1:0] p2_present_reg,

    // Debug read
    input logic [`KX_SLOTS*$clog2(SETS)-1:0] cr_set,
    input logic                              p1_busy,
    input logic [          $clog2(SETS)-1:0] dbg_set,
    input logic                              dbg_hold
);

  localparam SET_W = $clog2(SETS);
  localparam FTQ_PTR_W = $clog2(FTQ_DEPTH) + 1;
  localparam LOG_CNT_W = $clog2(LOG_DEPTH + 1);
  localparam ENTRY_W = SET_W + `KX_WAY_W;
  localparam WAYS = `KX_WAYS;
  localparam SLOTS = `KX_SLOTS;
  localparam DOM_W = `KX_DOM_W;
  localparam TAG_W = `KX_TAG_W;
  localparam CNT_W = `KX_CNT_W;

  `include "kx_func.vh"

  // --------------------------------------------------------------------------
  // Reset hold and ready
  // --------------------------------------------------------------------------
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_req_ready);

  a_ready_after_reset :
  assert property (@(posedge clk) !rst_n |=> !s_req_ready);

  a_ready_in_rewind :
  assert property (@(posedge clk) disable iff (!rst_n) rewind_busy |-> !s_req_ready);

  // --------------------------------------------------------------------------
  // Acceptance history
  // --------------------------------------------------------------------------
  logic                 accept;
  logic                 stage1_valid;
  logic                 stage1_squash;
  logic                 stage1_thread;
  logic [FTQ_PTR_W-1:0] stage1_ftq;
  logic                 stage2_valid;
  logic                 stage2_squash;
  logic                 stage2_thread;
  logic [FTQ_PTR_W-1:0] stage2_ftq;

  assign accept = s_req_valid && s_req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid  <= 1'b0;
      stage1_squash <= 1'b0;
      stage2_valid  <= 1'b0;
      stage2_squash <= 1'b0;
    end else begin
      stage1_valid <= accept;
      stage1_squash <= accept && rdr_valid && (rdr_thread == s_req_thread);
      stage2_valid <= stage1_valid;
      stage2_squash <= stage1_squash ||
                       (stage1_valid && rdr_valid && (rdr_thread == stage1_thread));
    end
  end

  always_ff @(posedge clk) begin
    stage1_thread <= s_req_thread;
    stage1_ftq    <= s_req_ftq;
    stage2_thread <= stage1_thread;
    stage2_ftq    <= stage1_ftq;
  end

  // --------------------------------------------------------------------------
  // Debug read
  // --------------------------------------------------------------------------
  a_ready_in_debug_hold :
  assert property (@(posedge clk) disable iff (!rst_n) dbg_hold |-> !s_req_ready);

  a_p1_busy_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) p1_busy == stage1_valid);

  a_debug_count_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      !p1_busy |-> (cr_set[SET_W+:SET_W] == dbg_set));

  a_slot1_count_read :
  assert property (@(posedge clk) disable iff (!rst_n) p1_valid_reg |-> (cr_set == p1_set_reg));

  // --------------------------------------------------------------------------
  // Log room
  // --------------------------------------------------------------------------
  // Every request still in P1 or P2 holds two records of its thread.
  wire [LOG_CNT_W-1:0] free_selected = log_free[s_req_thread*LOG_CNT_W+:LOG_CNT_W];
  wire held_p1 = stage1_valid && !stage1_squash && (stage1_thread == s_req_thread);
  wire held_p2 = stage2_valid && !stage2_squash && (stage2_thread == s_req_thread);
  wire [LOG_CNT_W+1:0] records_needed = 2 + (held_p1 ? 2 : 0) + (held_p2 ? 2 : 0);

  a_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_req_ready |-> ({2'b00, free_selected} >= records_needed));

  // --------------------------------------------------------------------------
  // Response timing and squash
  // --------------------------------------------------------------------------
  a_response_delivered :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stage2_valid && !stage2_squash) |->
      (m_rsp_valid && (m_rsp_thread == stage2_thread) && (m_rsp_ftq == stage2_ftq)));

  a_response_origin :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rsp_valid |-> (stage2_valid && !stage2_squash));

  a_squash_silent :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stage2_valid && stage2_squash) |-> (!m_rsp_valid && (pq_valid == '0)));

  // --------------------------------------------------------------------------
  // Slot liveness and response fields
  // --------------------------------------------------------------------------
  // Every slot responds as if it is reached. Records, bumps and the override
  // counts follow the slots that are live, and slot 1 is live only after a
  // not-taken slot 0.
  wire final_0 = m_rsp_override[0] ? m_rsp_loop_dir[0] : s_main_dir[0];
  wire [SLOTS-1:0] live = {
    p2_present_reg[1] && (!p2_present_reg[0] || !final_0), p2_present_reg[0]
  };

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire [CNT_W-1:0] old_count = pq_old[slot*CNT_W+:CNT_W];
      wire [CNT_W-1:0] new_count = pq_new[slot*CNT_W+:CNT_W];
      wire             final_dir = pq_override[slot] ? pq_loop_dir[slot] : pq_main_dir[slot];

      a_hit_present :
      assert property (@(posedge clk) disable iff (!rst_n)
          (m_rsp_valid && m_rsp_hit[slot]) |-> p2_present_reg[slot]);

      a_override_hit :
      assert property (@(posedge clk) disable iff (!rst_n)
          (m_rsp_valid && m_rsp_override[slot]) |-> m_rsp_hit[slot]);

      a_loop_dir_hit :
      assert property (@(posedge clk) disable iff (!rst_n)
          (m_rsp_valid && m_rsp_loop_dir[slot]) |-> m_rsp_hit[slot]);

      // Records for live hits only, and for every live hit
      a_record_live_hit :
      assert property (@(posedge clk) disable iff (!rst_n)
          pq_valid[slot] |-> (m_rsp_valid && m_rsp_hit[slot] && live[slot]));

      a_live_hit_record :
      assert property (@(posedge clk) disable iff (!rst_n)
          (m_rsp_valid && m_rsp_hit[slot] && live[slot]) |-> pq_valid[slot]);

      a_record_fields :
      assert property (@(posedge clk) disable iff (!rst_n)
          pq_valid[slot] |-> ((pq_loop_dir[slot] == m_rsp_loop_dir[slot]) &&
                              (pq_override[slot] == m_rsp_override[slot]) &&
                              (pq_main_dir[slot] == s_main_dir[slot])));

      // The count advances when the final direction continues the loop
      a_bump_value :
      assert property (@(posedge clk) disable iff (!rst_n) pq_valid[slot] |-> (new_count == kx_adv(
          old_count, final_dir == sub_dir[slot]
      )));

      // The registered advance of a forwarded bump
      a_forward_next :
      assert property (@(posedge clk) disable iff (!rst_n)
          fwd_next_reg[slot*CNT_W+:CNT_W] == kx_adv(
          fwd_count_reg[slot*CNT_W+:CNT_W], 1'b1
      ));

      a_landed_requested :
      assert property (@(posedge clk) disable iff (!rst_n) pq_landed[slot] |-> pq_valid[slot]);

      // Isolation on the selected way
      wire [ENTRY_W-1:0] entry = p1_entry[slot*ENTRY_W+:ENTRY_W];
      wire [`KX_WAY_W-1:0] way = entry[`KX_WAY_W-1:0];
      wire [WAYS-1:0] row_valid = lk_valid[slot*WAYS+:WAYS];
      wire [WAYS-1:0] row_thread = lk_thread[slot*WAYS+:WAYS];
      wire [WAYS*DOM_W-1:0] row_domain = lk_domain[slot*WAYS*DOM_W+:WAYS*DOM_W];
      wire [WAYS*TAG_W-1:0] row_tag = lk_tag[slot*WAYS*TAG_W+:WAYS*TAG_W];

      a_hit_set :
      assert property (@(posedge clk) disable iff (!rst_n)
          (p1_valid_reg && p1_hit[slot]) |->
          (entry[ENTRY_W-1:`KX_WAY_W] == p1_set_reg[slot*SET_W+:SET_W]));

      a_hit_owner :
      assert property (@(posedge clk) disable iff (!rst_n)
          (p1_valid_reg && p1_hit[slot]) |->
          (row_valid[way] && (row_thread[way] == p1_thread_reg) &&
           (row_domain[way*DOM_W+:DOM_W] == p1_domain_reg) &&
           (row_tag[way*TAG_W+:TAG_W] == p1_tag_reg[slot*TAG_W+:TAG_W])));
    end
  endgenerate

endmodule

bind kx_pred kx_pred_chk #(
    .SETS     (SETS),
    .FTQ_DEPTH(FTQ_DEPTH),
    .LOG_DEPTH(LOG_DEPTH)
) u_kx_pred_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_req_valid   (s_req_valid),
    .s_req_ready   (s_req_ready),
    .s_req_thread  (s_req_thread),
    .s_req_ftq     (s_req_ftq),
    .s_main_dir    (s_main_dir),
    .m_rsp_valid   (m_rsp_valid),
    .m_rsp_thread  (m_rsp_thread),
    .m_rsp_ftq     (m_rsp_ftq),
    .m_rsp_hit     (m_rsp_hit),
    .m_rsp_override(m_rsp_override),
    .m_rsp_loop_dir(m_rsp_loop_dir),
    .rdr_valid     (rdr_valid),
    .rdr_thread    (rdr_thread),
    .rewind_busy   (rewind_busy),
    .log_free      (log_free),
    .lk_valid      (lk_valid),
    .lk_thread     (lk_thread),
    .lk_domain     (lk_domain),
    .lk_tag        (lk_tag),
    .pq_valid      (pq_valid),
    .pq_old        (pq_old),
    .pq_new        (pq_new),
    .pq_loop_dir   (pq_loop_dir),
    .pq_main_dir   (pq_main_dir),
    .pq_override   (pq_override),
    .pq_landed     (pq_landed),
    .sub_dir       (sub_dir),
    .fwd_count_reg (fwd_count_reg),
    .fwd_next_reg  (fwd_next_reg),
    .p1_valid_reg  (p1_valid_reg),
    .p1_thread_reg (p1_thread_reg),
    .p1_domain_reg (p1_domain_reg),
    .p1_set_reg    (p1_set_reg),
    .p1_tag_reg    (p1_tag_reg),
    .p1_hit        (p1_hit),
    .p1_entry      (p1_entry),
    .p2_present_reg(p2_present_reg),
    .cr_set        (cr_set),
    .p1_busy       (p1_busy),
    .dbg_set       (dbg_set),
    .dbg_hold      (dbg_hold)
);
