// ============================================================================
// kx_uc_rsp_chk.sv : Response queue checker
// ============================================================================

`include "kx_uc_params.vh"

module kx_uc_rsp_chk #(
    parameter SETS      = `KX_UC_SETS,
    parameter RSP_DEPTH = `KX_UC_RSP_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // Push
    input logic                                push_valid,
    input logic                                push_thread,
    input logic [            `KX_UC_FTQ_W-1:0] push_ftq,
    input logic                                push_hit,
    input logic                                push_last,
    input logic [            `KX_UC_CNT_W-1:0] push_count,
    input logic [`KX_UC_UOPS*`KX_UC_UOP_W-1:0] push_uop,
    input logic [`KX_UC_UOPS*`KX_UC_OFF_W-1:0] push_uop_off,
    input logic [            `KX_UC_END_W-1:0] push_end,
    input logic [            $clog2(SETS)-1:0] push_set,
    input logic [            `KX_UC_WAY_W-1:0] push_way,

    // Response port
    input logic                                m_rsp_valid,
    input logic                                m_rsp_ready,
    input logic                                m_rsp_thread,
    input logic [            `KX_UC_FTQ_W-1:0] m_rsp_ftq,
    input logic                                m_rsp_hit,
    input logic                                m_rsp_last,
    input logic [            `KX_UC_CNT_W-1:0] m_rsp_count,
    input logic [`KX_UC_UOPS*`KX_UC_UOP_W-1:0] m_rsp_uop,
    input logic [`KX_UC_UOPS*`KX_UC_OFF_W-1:0] m_rsp_uop_off,
    input logic [            `KX_UC_END_W-1:0] m_rsp_end,

    // Redirect, room and held ways
    input logic                           s_rdr_valid,
    input logic                           s_rdr_thread,
    input logic [$clog2(RSP_DEPTH)+1-1:0] rsp_free,
    input logic [       $clog2(SETS)-1:0] held_set,
    input logic [        `KX_UC_WAYS-1:0] rsp_held,

    // Counter events
    input logic                    ev_uops_valid,
    input logic                    ev_uops_thread,
    input logic [`KX_UC_CNT_W-1:0] ev_uops_count,

    // Internal state
    input logic [RSP_DEPTH-1:0] entry_valid_reg,
    input logic [  RSP_DEPTH:0] candidate_keep
);

  localparam SET_W = $clog2(SETS);
  localparam FREE_W = $clog2(RSP_DEPTH) + 1;
  localparam WAYS = `KX_UC_WAYS;
  localparam SHADOW = RSP_DEPTH + 4;

  typedef struct packed {
    logic                                thread;
    logic [`KX_UC_FTQ_W-1:0]             ftq;
    logic                                hit;
    logic                                last;
    logic [`KX_UC_CNT_W-1:0]             count;
    logic [`KX_UC_UOPS*`KX_UC_UOP_W-1:0] uop;
    logic [`KX_UC_UOPS*`KX_UC_OFF_W-1:0] uop_off;
    logic [`KX_UC_END_W-1:0]             run_end;
    logic [SET_W-1:0]                    set;
    logic [`KX_UC_WAY_W-1:0]             way;
  } response_t;

  wire handshake = m_rsp_valid && m_rsp_ready;
  wire head_squashed = s_rdr_valid && (s_rdr_thread == m_rsp_thread);

  // --------------------------------------------------------------------------
  // Response port
  // --------------------------------------------------------------------------
  a_valid_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_rsp_valid && !m_rsp_ready && !head_squashed) |=> m_rsp_valid);

  a_fields_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_rsp_valid && !m_rsp_ready && !head_squashed) |=>
      ($stable(
      m_rsp_thread
  ) && $stable(
      m_rsp_ftq
  ) && $stable(
      m_rsp_hit
  ) && $stable(
      m_rsp_last
  ) && $stable(
      m_rsp_count
  ) && $stable(
      m_rsp_uop
  ) && $stable(
      m_rsp_uop_off
  ) && $stable(
      m_rsp_end
  )));

  a_event_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ev_uops_valid == handshake) &&
      (!handshake || ((ev_uops_thread == m_rsp_thread) && (ev_uops_count == m_rsp_count))));

  // --------------------------------------------------------------------------
  // Occupancy
  // --------------------------------------------------------------------------
  a_entries_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((entry_valid_reg + 1'b1) & entry_valid_reg) == '0);

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(rsp_free) == (RSP_DEPTH - $countones(
      entry_valid_reg
  )));

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(candidate_keep) <= RSP_DEPTH);

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> (rsp_free != '0));

  a_head_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_rsp_valid == entry_valid_reg[0]);

  // --------------------------------------------------------------------------
  // Shadow queue
  // --------------------------------------------------------------------------
  // Pushes are appended, the head leaves on its handshake and a redirect
  // removes its thread after that handshake. The port must show the shadow's
  // head, so nothing is lost, duplicated or reordered.
  response_t              shadow_q       [SHADOW];
  logic      [SHADOW-1:0] shadow_valid;
  response_t              shadow_n       [SHADOW];
  logic      [SHADOW-1:0] shadow_valid_n;
  response_t              pushed;

  assign pushed = '{
          thread: push_thread,
          ftq: push_ftq,
          hit: push_hit,
          last: push_last,
          count: push_count,
          uop: push_uop,
          uop_off: push_uop_off,
          run_end: push_end,
          set: push_set,
          way: push_way
      };

  always_comb begin
    int position;
    position = 0;
    shadow_valid_n = '0;
    for (int index = 0; index < SHADOW; index++) begin
      shadow_n[index] = '0;
    end
    for (int index = 0; index < SHADOW; index++) begin
      if (shadow_valid[index] && !((index == 0) && handshake) &&
          !(s_rdr_valid && (s_rdr_thread == shadow_q[index].thread))) begin
        shadow_n[position] = shadow_q[index];
        shadow_valid_n[position] = 1'b1;
        position++;
      end
    end
    if (push_valid && (position < SHADOW)) begin
      shadow_n[position] = pushed;
      shadow_valid_n[position] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid <= '0;
    end else begin
      shadow_valid <= shadow_valid_n;
    end
    for (int index = 0; index < SHADOW; index++) begin
      shadow_q[index] <= shadow_n[index];
    end
  end

  a_shadow_depth :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      shadow_valid
  ) == $countones(
      entry_valid_reg
  ));

  a_head_present :
  assert property (@(posedge clk) disable iff (!rst_n) m_rsp_valid == shadow_valid[0]);

  a_head_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rsp_valid |->
      ((m_rsp_thread == shadow_q[0].thread) && (m_rsp_ftq == shadow_q[0].ftq) &&
       (m_rsp_hit == shadow_q[0].hit) && (m_rsp_last == shadow_q[0].last) &&
       (m_rsp_count == shadow_q[0].count) && (m_rsp_uop == shadow_q[0].uop) &&
       (m_rsp_uop_off == shadow_q[0].uop_off) && (m_rsp_end == shadow_q[0].run_end)));

  // --------------------------------------------------------------------------
  // Held ways
  // --------------------------------------------------------------------------
  logic [WAYS-1:0] shadow_held;

  always_comb begin
    shadow_held = '0;
    for (int index = 0; index < SHADOW; index++) begin
      if (shadow_valid[index] && shadow_q[index].hit && (shadow_q[index].set == held_set)) begin
        shadow_held[shadow_q[index].way] = 1'b1;
      end
    end
  end

  a_held_exact :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_held == shadow_held);

  // --------------------------------------------------------------------------
  // Squash
  // --------------------------------------------------------------------------
  logic rdr_seen;
  logic rdr_thread_seen;

  always_ff @(posedge clk) begin
    rdr_seen        <= s_rdr_valid && rst_n;
    rdr_thread_seen <= s_rdr_thread;
  end

  // The lookup drops a push of the thread redirected in its cycle
  a_push_not_squashed :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid |-> !(s_rdr_valid && (s_rdr_thread == push_thread)));

  a_squash_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdr_seen |-> !(m_rsp_valid && (m_rsp_thread == rdr_thread_seen)));

  // --------------------------------------------------------------------------
  // Covers
  // --------------------------------------------------------------------------
  logic [1:0] queued_thread;

  always_comb begin
    queued_thread = '0;
    for (int index = 0; index < SHADOW; index++) begin
      if (shadow_valid[index]) begin
        queued_thread[shadow_q[index].thread] = 1'b1;
      end
    end
  end

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_free == '0);

  c_last_entry_push_pop :
  cover property (@(posedge clk) disable iff (!rst_n)
      (rsp_free == FREE_W'(1)) && handshake && push_valid);

  c_redirect_queued :
  cover property (@(posedge clk) disable iff (!rst_n) s_rdr_valid && queued_thread[s_rdr_thread]);

  c_redirect_both_queued :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_rdr_valid && queued_thread[s_rdr_thread] && queued_thread[!s_rdr_thread]);

  c_redirect_handshake :
  cover property (@(posedge clk) disable iff (!rst_n) s_rdr_valid && handshake && head_squashed);

endmodule

bind kx_uc_rsp kx_uc_rsp_chk #(
    .SETS     (SETS),
    .RSP_DEPTH(RSP_DEPTH)
) u_kx_uc_rsp_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .push_valid     (push_valid),
    .push_thread    (push_thread),
    .push_ftq       (push_ftq),
    .push_hit       (push_hit),
    .push_last      (push_last),
    .push_count     (push_count),
    .push_uop       (push_uop),
    .push_uop_off   (push_uop_off),
    .push_end       (push_end),
    .push_set       (push_set),
    .push_way       (push_way),
    .m_rsp_valid    (m_rsp_valid),
    .m_rsp_ready    (m_rsp_ready),
    .m_rsp_thread   (m_rsp_thread),
    .m_rsp_ftq      (m_rsp_ftq),
    .m_rsp_hit      (m_rsp_hit),
    .m_rsp_last     (m_rsp_last),
    .m_rsp_count    (m_rsp_count),
    .m_rsp_uop      (m_rsp_uop),
    .m_rsp_uop_off  (m_rsp_uop_off),
    .m_rsp_end      (m_rsp_end),
    .s_rdr_valid    (s_rdr_valid),
    .s_rdr_thread   (s_rdr_thread),
    .rsp_free       (rsp_free),
    .held_set       (held_set),
    .rsp_held       (rsp_held),
    .ev_uops_valid  (ev_uops_valid),
    .ev_uops_thread (ev_uops_thread),
    .ev_uops_count  (ev_uops_count),
    .entry_valid_reg(entry_valid_reg),
    .candidate_keep (candidate_keep)
);
