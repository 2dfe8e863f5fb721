// ============================================================================
// kx_top_chk.sv : Top-level protocol and invariant checker
// ============================================================================

`include "kx_params.vh"

module kx_top_chk #(
    parameter SETS      = `KX_SETS,
    parameter FTQ_DEPTH = `KX_FTQ_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // Request and response
    input logic                       s_req_valid,
    input logic                       s_req_ready,
    input logic                       s_req_thread,
    input logic [$clog2(FTQ_DEPTH):0] s_req_ftq,
    input logic                       m_rsp_valid,
    input logic                       m_rsp_thread,
    input logic [$clog2(FTQ_DEPTH):0] m_rsp_ftq,

    // Redirect
    input logic                       s_rdr_valid,
    input logic                       s_rdr_thread,
    input logic [$clog2(FTQ_DEPTH):0] s_rdr_ftq,

    // Quota fields
    input logic [  `KX_THREADS-1:0] ctrl_active,
    input logic [`KX_THREADS*3-1:0] quota,

    // Entry state
    input logic [          SETS*`KX_WAYS-1:0] obs_valid,
    input logic [          SETS*`KX_WAYS-1:0] obs_thread,
    input logic [SETS*`KX_WAYS*`KX_DOM_W-1:0] obs_domain,
    input logic [SETS*`KX_WAYS*`KX_TAG_W-1:0] obs_tag,

    // Record requests of kx_pred
    input logic [                         `KX_SLOTS-1:0] pq_valid,
    input logic                                          pq_thread,
    input logic [`KX_SLOTS*($clog2(SETS)+`KX_WAY_W)-1:0] pq_entry,
    input logic [                         `KX_DOM_W-1:0] pq_domain
);

  localparam WAYS = `KX_WAYS;
  localparam SET_W = $clog2(SETS);
  localparam ENTRY_W = SET_W + `KX_WAY_W;
  localparam FTQ_PTR_W = $clog2(FTQ_DEPTH) + 1;
  localparam FTQ_IDX_W = FTQ_PTR_W - 1;
  localparam [FTQ_PTR_W-1:0] FTQ_LIMIT = FTQ_DEPTH[FTQ_PTR_W-1:0];
  localparam QUOTA_W = 3;
  localparam [QUOTA_W-1:0] FULL_QUOTA = WAYS;

  `include "kx_func.vh"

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

  a_ready_low_in_reset :
  assert property (@(posedge clk) (!rst_n || !live_q) |-> !s_req_ready);

  // --------------------------------------------------------------------------
  // Squash and response
  // --------------------------------------------------------------------------
  // A redirect squashes the requests of its thread accepted in its own cycle
  // and the cycle before, and only those get no response.
  wire                  accept = s_req_valid && s_req_ready && live_q;
  wire                  squash_p0 = accept && s_rdr_valid && (s_rdr_thread == s_req_thread);

  logic                 p1_valid_q;
  logic                 p1_thread_q;
  logic [FTQ_PTR_W-1:0] p1_ftq_q;
  logic                 p1_squash_q;
  logic                 p2_valid_q;
  logic                 p2_thread_q;
  logic [FTQ_PTR_W-1:0] p2_ftq_q;
  logic                 p2_squash_q;

  wire                  squash_p1 = p1_squash_q || (s_rdr_valid && (s_rdr_thread == p1_thread_q));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_q  <= 1'b0;
      p1_thread_q <= 1'b0;
      p1_ftq_q    <= '0;
      p1_squash_q <= 1'b0;
      p2_valid_q  <= 1'b0;
      p2_thread_q <= 1'b0;
      p2_ftq_q    <= '0;
      p2_squash_q <= 1'b0;
    end else begin
      p1_valid_q  <= accept;
      p1_thread_q <= s_req_thread;
      p1_ftq_q    <= s_req_ftq;
      p1_squash_q <= squash_p0;
      p2_valid_q  <= p1_valid_q;
      p2_thread_q <= p1_thread_q;
      p2_ftq_q    <= p1_ftq_q;
      p2_squash_q <= p1_valid_q && squash_p1;
    end
  end

  a_no_response_when_squashed :
  assert property (@(posedge clk) disable iff (!rst_n) (p2_valid_q && p2_squash_q) |-> !m_rsp_valid);

  a_response_of_acceptance :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_rsp_valid |-> p2_valid_q && !p2_squash_q &&
                                   (m_rsp_thread == p2_thread_q) && (m_rsp_ftq == p2_ftq_q));

  a_response_delivered :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (p2_valid_q && !p2_squash_q) |-> m_rsp_valid);

  // --------------------------------------------------------------------------
  // Redirect target
  // --------------------------------------------------------------------------
  // A block is marked delivered by its response, keyed by its linear pointer
  // position, and cleared when that pointer is accepted again or a redirect
  // squashes it. A fully committed block stays marked, because a redirect may
  // name the block just older than the oldest block in flight. A redirect
  // squashes the positions that lie nearer to the thread's latest accepted
  // pointer than its point does, because plain modulo order cannot tell the
  // block before the oldest from the youngest when 48 blocks are in flight.
  localparam POSITIONS = 2 * FTQ_DEPTH;
  logic [POSITIONS-1:0] delivered_q[`KX_THREADS];
  logic [FTQ_PTR_W-1:0] latest_pos_q[`KX_THREADS];

  function automatic int back_distance(input int latest, input int position);
    return (latest - position + POSITIONS) % POSITIONS;
  endfunction

  wire [FTQ_PTR_W-1:0] rdr_pos = kx_ptr_lin(s_rdr_ftq);
  wire [FTQ_PTR_W-1:0] req_pos = kx_ptr_lin(s_req_ftq);
  wire [FTQ_PTR_W-1:0] rsp_pos = kx_ptr_lin(m_rsp_ftq);
  wire rdr_known = ({1'b0, s_rdr_ftq[FTQ_IDX_W-1:0]} < FTQ_LIMIT) &&
                   delivered_q[s_rdr_thread][rdr_pos];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int thread = 0; thread < `KX_THREADS; thread++) begin
        delivered_q[thread]  <= '0;
        latest_pos_q[thread] <= '0;
      end
    end else begin
      if (accept && ({1'b0, s_req_ftq[FTQ_IDX_W-1:0]} < FTQ_LIMIT)) begin
        delivered_q[s_req_thread][req_pos] <= 1'b0;
        latest_pos_q[s_req_thread]         <= req_pos;
      end
      if (m_rsp_valid && ({1'b0, m_rsp_ftq[FTQ_IDX_W-1:0]} < FTQ_LIMIT)) begin
        delivered_q[m_rsp_thread][rsp_pos] <= 1'b1;
      end
      if (s_rdr_valid && live_q) begin
        for (int position = 0; position < POSITIONS; position++) begin
          if (back_distance(int'(latest_pos_q[s_rdr_thread]), position) <
              back_distance(int'(latest_pos_q[s_rdr_thread]), int'(rdr_pos))) begin
            delivered_q[s_rdr_thread][position] <= 1'b0;
          end
        end
      end
    end
  end

  a_redirect_names_delivered :
  assert property (@(posedge clk) disable iff (!rst_n || !live_q) s_rdr_valid |-> rdr_known);

  // --------------------------------------------------------------------------
  // Quota
  // --------------------------------------------------------------------------
  // A drop flushes the thread in the cycle after its write, and the commits
  // accepted up to the write still land their rows one cycle later, so the
  // entry state is held to the effective quota of two cycles earlier.
  logic [QUOTA_W-1:0] eff_quota [`KX_THREADS];
  logic [QUOTA_W-1:0] quota_d1_q[`KX_THREADS];
  logic [QUOTA_W-1:0] quota_d2_q[`KX_THREADS];

  always_comb begin
    for (int thread = 0; thread < `KX_THREADS; thread++) begin
      eff_quota[thread] = FULL_QUOTA;
      if (ctrl_active[1-thread]) begin
        eff_quota[thread] = (quota[thread*QUOTA_W+:QUOTA_W] > FULL_QUOTA) ? FULL_QUOTA
                                                                          : quota[thread*QUOTA_W+:QUOTA_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int thread = 0; thread < `KX_THREADS; thread++) begin
        quota_d1_q[thread] <= '0;
        quota_d2_q[thread] <= '0;
      end
    end else begin
      for (int thread = 0; thread < `KX_THREADS; thread++) begin
        quota_d1_q[thread] <= eff_quota[thread];
        quota_d2_q[thread] <= quota_d1_q[thread];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Per-set invariants
  // --------------------------------------------------------------------------
  genvar set;
  genvar thread;
  generate
    for (set = 0; set < SETS; set = set + 1) begin : g_set
      wire [WAYS-1:0] row_valid = obs_valid[set*WAYS+:WAYS];
      wire [WAYS-1:0] row_thread = obs_thread[set*WAYS+:WAYS];

      // Duplicate owner and tag
      logic duplicate;

      always_comb begin
        duplicate = 1'b0;
        for (int way_a = 0; way_a < WAYS; way_a++) begin
          for (int way_b = way_a + 1; way_b < WAYS; way_b++) begin
            if (row_valid[way_a] && row_valid[way_b] &&
                (row_thread[way_a] == row_thread[way_b]) &&
                (obs_domain[(set*WAYS+way_a)*`KX_DOM_W+:`KX_DOM_W] ==
                 obs_domain[(set*WAYS+way_b)*`KX_DOM_W+:`KX_DOM_W]) &&
                (obs_tag[(set*WAYS+way_a)*`KX_TAG_W+:`KX_TAG_W] ==
                 obs_tag[(set*WAYS+way_b)*`KX_TAG_W+:`KX_TAG_W])) begin
              duplicate = 1'b1;
            end
          end
        end
      end

      a_unique_triple :
      assert property (@(posedge clk) disable iff (!rst_n) !duplicate);

      // Holding per thread
      for (thread = 0; thread < `KX_THREADS; thread = thread + 1) begin : g_thread
        logic [QUOTA_W-1:0] held;

        always_comb begin
          held = '0;
          for (int way = 0; way < WAYS; way++) begin
            held = held + QUOTA_W'(row_valid[way] && (row_thread[way] == thread));
          end
        end

        a_within_quota :
        assert property (@(posedge clk) disable iff (!rst_n || !live_q) held <= quota_d2_q[thread])
        else
          $error(
              "kx_top_chk: set %0d holds %0d ways of thread %0d, quota %0d",
              set,
              held,
              thread,
              quota_d2_q[thread]
          );
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Isolation
  // --------------------------------------------------------------------------
  genvar slot;
  generate
    for (slot = 0; slot < `KX_SLOTS; slot = slot + 1) begin : g_slot
      wire [ENTRY_W-1:0] entry = pq_entry[slot*ENTRY_W+:ENTRY_W];

      a_record_owner :
      assert property (@(posedge clk) disable iff (!rst_n)
                       pq_valid[slot] |-> (obs_thread[entry] == pq_thread) &&
                                          (obs_domain[entry*`KX_DOM_W+:`KX_DOM_W] == pq_domain));
    end
  endgenerate

endmodule

bind kx_top kx_top_chk #(
    .SETS     (SETS),
    .FTQ_DEPTH(FTQ_DEPTH)
) u_kx_top_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_req_valid (s_req_valid),
    .s_req_ready (s_req_ready),
    .s_req_thread(s_req_thread),
    .s_req_ftq   (s_req_ftq),
    .m_rsp_valid (m_rsp_valid),
    .m_rsp_thread(m_rsp_thread),
    .m_rsp_ftq   (m_rsp_ftq),
    .s_rdr_valid (s_rdr_valid),
    .s_rdr_thread(s_rdr_thread),
    .s_rdr_ftq   (s_rdr_ftq),
    .ctrl_active (ctrl_active),
    .quota       (quota),
    .obs_valid   (obs_valid),
    .obs_thread  (obs_thread),
    .obs_domain  (obs_domain),
    .obs_tag     (obs_tag),
    .pq_valid    (pq_valid),
    .pq_thread   (pq_thread),
    .pq_entry    (pq_entry),
    .pq_domain   (pq_domain)
);
