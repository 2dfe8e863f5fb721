// ============================================================================
// kx_tg_top_chk.sv : Kalix-TG port protocol checker
// ============================================================================

`include "kx_tg_params.vh"

module kx_tg_top_chk #(
    parameter FTQ_DEPTH = `KX_TG_FTQ_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // Prediction request
    input logic                                 s_req_valid,
    input logic [           `KX_TG_THREADS-1:0] s_req_ready,
    input logic                                 s_req_thread,
    input logic [             `KX_TG_FTQ_W-1:0] s_req_ftq,
    input logic [           `KX_TG_BLOCK_W-1:0] s_req_pc,
    input logic [             `KX_TG_SLOTS-1:0] s_req_slot_valid,
    input logic [`KX_TG_SLOTS*`KX_TG_OFF_W-1:0] s_req_slot_off,
    input logic [          `KX_TG_HCOUNT_W-1:0] s_req_hist_count,

    // Prediction response
    input logic                                  m_rsp_valid,
    input logic                                  m_rsp_thread,
    input logic [              `KX_TG_FTQ_W-1:0] m_rsp_ftq,
    input logic [              `KX_TG_SLOTS-1:0] m_rsp_dir,
    input logic [`KX_TG_SLOTS*`KX_TG_CONF_W-1:0] m_rsp_conf,
    input logic [`KX_TG_SLOTS*`KX_TG_PROV_W-1:0] m_rsp_provider,
    input logic [              `KX_TG_SLOTS-1:0] m_rsp_alt,

    // Commit
    input logic                                 s_cmt_valid,
    input logic                                 s_cmt_thread,
    input logic [             `KX_TG_FTQ_W-1:0] s_cmt_ftq,
    input logic [           `KX_TG_BLOCK_W-1:0] s_cmt_pc,
    input logic [             `KX_TG_SLOTS-1:0] s_cmt_slot_valid,
    input logic [`KX_TG_SLOTS*`KX_TG_OFF_W-1:0] s_cmt_slot_off,

    // Redirect
    input logic [             `KX_TG_THREADS-1:0] s_rdr_valid,
    input logic [`KX_TG_THREADS*`KX_TG_FTQ_W-1:0] s_rdr_ftq
);

  localparam THREADS = `KX_TG_THREADS;
  localparam SLOTS = `KX_TG_SLOTS;
  localparam FTQ_W = `KX_TG_FTQ_W;
  localparam INDEX_W = `KX_TG_FTQ_IDX_W;
  localparam BLOCK_W = `KX_TG_BLOCK_W;
  localparam OFF_W = `KX_TG_OFF_W;
  localparam CONF_W = `KX_TG_CONF_W;
  localparam PROV_W = `KX_TG_PROV_W;
  localparam ORDER_W = 32;
  localparam [PROV_W-1:0] PROV_BASE = `KX_TG_PROV_BASE;
  localparam [PROV_W-1:0] PROV_LAST = `KX_TG_TABLES;

  // Bits of proto_flag, in the order of the protocol error table
  localparam FLAG_HIST_COUNT = 0;
  localparam FLAG_REQ_INDEX = 1;
  localparam FLAG_REQ_LIVE = 2;
  localparam FLAG_RDR_POINT = 3;
  localparam FLAG_CMT_RECORD = 4;
  localparam FLAG_CMT_FIELDS = 5;
  localparam FLAG_SLOT_OFF = 6;
  localparam FLAGS = 7;

  // --------------------------------------------------------------------------
  // Reset release
  // --------------------------------------------------------------------------
  // armed_q starts known so that the cycles before the first reset edge,
  // whose state is random, are never judged.
  logic armed_q = 1'b0;
  logic live_q;

  always_ff @(posedge clk) begin
    armed_q <= 1'b1;
    live_q  <= rst_n;
  end

  // Transactions count from cycle 1 after reset, as the ports ignore them
  // before.
  wire                live = rst_n && live_q;
  wire                accept = live && s_req_valid && s_req_ready[s_req_thread];
  wire  [THREADS-1:0] rdr = live ? s_rdr_valid : '0;
  wire                commit = live && s_cmt_valid;

  wire  [INDEX_W-1:0] req_index = s_req_ftq[INDEX_W-1:0];
  wire  [INDEX_W-1:0] cmt_index = s_cmt_ftq[INDEX_W-1:0];
  wire                req_kept = int'(req_index) < FTQ_DEPTH;
  wire                cmt_kept = int'(cmt_index) < FTQ_DEPTH;

  logic [INDEX_W-1:0] rdr_index                                                 [THREADS];
  logic [THREADS-1:0] rdr_kept;

  always_comb begin
    for (int thread = 0; thread < THREADS; thread++) begin
      rdr_index[thread] = s_rdr_ftq[thread*FTQ_W+:INDEX_W];
      rdr_kept[thread]  = int'(rdr_index[thread]) < FTQ_DEPTH;
    end
  end

  // ==========================================================================
  // Block tracking
  // ==========================================================================
  // Every thread and index keeps its blocks oldest first, up to four, as a
  // request of a live index adds a block beside the live one. Requests are
  // numbered in acceptance order, and a redirect kills every open block of
  // its thread numbered after its point. A commit takes the oldest block of
  // its index that is not committed. Within a cycle the steps run in the
  // order of the transaction rules: the response, the redirect checks, the
  // request, the squash and kill, then the commit.
  localparam INDICES = 1 << INDEX_W;
  localparam KEEP = 4;
  localparam COUNT_W = 3;

  typedef struct packed {
    logic [ORDER_W-1:0]     order;
    logic [BLOCK_W-1:0]     pc;
    logic [SLOTS-1:0]       slot_valid;
    logic [SLOTS*OFF_W-1:0] slot_off;
    logic                   responded;
    logic                   seen;
    logic                   dead;
    logic                   committed;
  } block_t;

  typedef struct packed {
    logic [COUNT_W-1:0] count;
    block_t [KEEP-1:0]  block;
  } track_t;

  track_t track_q[THREADS][INDICES];
  logic owner_valid_q[THREADS][INDICES];
  logic [ORDER_W-1:0] owner_q[THREADS][INDICES];
  logic [ORDER_W-1:0] order_q;

  // Lookup pipeline as the ports see it
  logic p1_valid_q;
  logic p1_thread_q;
  logic [FTQ_W-1:0] p1_ftq_q;
  logic [ORDER_W-1:0] p1_order_q;
  logic p2_valid_q;
  logic p2_thread_q;
  logic [FTQ_W-1:0] p2_ftq_q;
  logic [SLOTS-1:0] p1_slot_q;
  logic [SLOTS-1:0] p2_slot_q;
  logic [ORDER_W-1:0] p2_order_q;

  wire [INDEX_W-1:0] p1_index = p1_ftq_q[INDEX_W-1:0];
  wire [INDEX_W-1:0] p2_index = p2_ftq_q[INDEX_W-1:0];
  wire p2_kept = int'(p2_index) < FTQ_DEPTH;
  wire rsp_seen = m_rsp_valid && (m_rsp_thread == p2_thread_q) && (m_rsp_ftq == p2_ftq_q);

  // Redirect points, from the state at the start of the cycle
  logic [THREADS-1:0] rdr_has_point;
  logic [THREADS-1:0] rdr_responded;
  logic [THREADS-1:0] rdr_bad;
  block_t rdr_point[THREADS];

  always_comb begin
    for (int thread = 0; thread < THREADS; thread++) begin
      track_t point_track;
      point_track = track_q[thread][rdr_index[thread]];
      rdr_has_point[thread] = rdr[thread] && (point_track.count != '0);
      rdr_point[thread] = point_track.block[0];
      for (int k = 1; k < KEEP; k++) begin
        if (COUNT_W'(k) < point_track.count) begin
          rdr_point[thread] = point_track.block[k];
        end
      end
      rdr_responded[thread] = rdr_point[thread].responded ||
          (p2_valid_q && (p2_thread_q == 1'(thread)) && (p2_index == rdr_index[thread]) &&
           (p2_order_q == rdr_point[thread].order));
      rdr_bad[thread] = rdr[thread] && (!rdr_kept[thread] || !rdr_has_point[thread] ||
          !rdr_responded[thread] || rdr_point[thread].committed || rdr_point[thread].dead);
    end
  end

  // Response of the cycle
  function automatic track_t response_step(track_t track, logic thread, int index);
    track_t result;
    result = track;
    if (p2_valid_q && (p2_thread_q == thread) && (int'(p2_index) == index)) begin
      for (int k = 0; k < KEEP; k++) begin
        if ((COUNT_W'(k) < result.count) && (result.block[k].order == p2_order_q)) begin
          result.block[k].responded = 1'b1;
          result.block[k].seen = rsp_seen;
        end
      end
    end
    return result;
  endfunction

  // A request drops the dead and committed blocks of its index.
  function automatic track_t request_step(track_t track, logic thread, int index);
    track_t result;
    int     kept;
    result = track;
    if (accept && (s_req_thread == thread) && (int'(req_index) == index)) begin
      kept = 0;
      for (int k = 0; k < KEEP; k++) begin
        if ((COUNT_W'(k) < result.count) && !result.block[k].dead &&
            !result.block[k].committed) begin
          result.block[kept] = result.block[k];
          kept++;
        end
      end
      if (kept == KEEP) begin
        for (int k = 0; k < KEEP - 1; k++) begin
          result.block[k] = result.block[k+1];
        end
        kept--;
      end
      result.block[kept] = '{
          order: order_q,
          pc: s_req_pc,
          slot_valid: s_req_slot_valid,
          slot_off: s_req_slot_off,
          default: 1'b0
      };
      result.count = COUNT_W'(kept + 1);
    end
    return result;
  endfunction

  // Squash and kill of the cycle's redirect
  function automatic track_t kill_step(track_t track, logic thread, int index);
    track_t result;
    result = track;
    if (rdr[thread]) begin
      for (int k = 0; k < KEEP; k++) begin
        if (COUNT_W'(k) < result.count) begin
          if ((p1_valid_q && (p1_thread_q == thread) && (int'(p1_index) == index) &&
               (result.block[k].order == p1_order_q)) ||
              (accept && (s_req_thread == thread) && (int'(req_index) == index) &&
               (result.block[k].order == order_q))) begin
            result.block[k].dead = 1'b1;
          end
          if (rdr_has_point[thread] && !result.block[k].committed &&
              (result.block[k].order > rdr_point[thread].order)) begin
            result.block[k].dead = 1'b1;
          end
        end
      end
    end
    return result;
  endfunction

  // Oldest block of a track that is not committed
  function automatic int oldest_open(track_t track);
    oldest_open = -1;
    for (int k = KEEP - 1; k >= 0; k--) begin
      if ((COUNT_W'(k) < track.count) && !track.block[k].committed) begin
        oldest_open = k;
      end
    end
  endfunction

  // ==========================================================================
  // Protocol errors
  // ==========================================================================
  // Tests make these errors on purpose, so each is a warning and a flag bit
  // and never stops the run.

  // --------------------------------------------------------------------------
  // Requests
  // --------------------------------------------------------------------------
  logic req_open;

  always_comb begin
    track_t req_track;
    req_track = retire_step(
      response_step(
        track_q[s_req_thread][req_index], s_req_thread, int'(req_index)
      ),
      s_req_thread,
      int'(req_index)
    );
    req_open = 1'b0;
    for (int k = 0; k < KEEP; k++) begin
      if ((COUNT_W'(k) < req_track.count) && !req_track.block[k].dead &&
          !req_track.block[k].committed) begin
        req_open = 1'b1;
      end
    end
  end

  wire flag_hist_count = accept && (s_req_hist_count == 2'd3);
  wire flag_req_index = accept && !req_kept;
  wire flag_req_live = accept && req_kept && req_open;
  wire req_same_off = (s_req_slot_valid == 2'b11) &&
      (s_req_slot_off[0+:OFF_W] == s_req_slot_off[OFF_W+:OFF_W]);

  // --------------------------------------------------------------------------
  // Redirects
  // --------------------------------------------------------------------------
  wire flag_rdr_point = |rdr_bad;

  // --------------------------------------------------------------------------
  // Commits
  // --------------------------------------------------------------------------
  // The commit's block is judged after the response and the redirect of
  // its cycle, and before the request, which may reuse the index that the
  // commit frees.
  track_t cmt_track;
  int cmt_slot;
  logic cmt_found;
  block_t cmt_block;

  always_comb begin
    cmt_track = kill_step(
      response_step(
        track_q[s_cmt_thread][cmt_index], s_cmt_thread, int'(cmt_index)
      ),
      s_cmt_thread,
      int'(cmt_index)
    );
    cmt_slot = oldest_open(cmt_track);
    cmt_found = cmt_slot >= 0;
    cmt_block = cmt_track.block[cmt_found?cmt_slot : 0];
  end

  // Commit of the cycle, which retires its block
  function automatic track_t retire_step(track_t track, logic thread, int index);
    track_t result;
    result = track;
    if (commit && cmt_found && (s_cmt_thread == thread) && (int'(cmt_index) == index)) begin
      result.block[cmt_slot].committed = 1'b1;
    end
    return result;
  endfunction

  wire cmt_rsp_now = p2_valid_q && (p2_thread_q == s_cmt_thread) && (p2_index == cmt_index);
  wire cmt_own_record = cmt_kept && !cmt_rsp_now && cmt_found && cmt_block.responded &&
      !cmt_block.dead && owner_valid_q[s_cmt_thread][cmt_index] &&
      (owner_q[s_cmt_thread][cmt_index] == cmt_block.order);

  wire [SLOTS*OFF_W-1:0] cmt_off_mask = {
    {OFF_W{s_cmt_slot_valid[1]}}, {OFF_W{s_cmt_slot_valid[0]}}
  };
  // A commit may clear a slot of its request, because a redirect at slot 0
  // ends the block there.
  wire cmt_differs = (s_cmt_pc != cmt_block.pc) ||
      ((s_cmt_slot_valid & ~cmt_block.slot_valid) != '0) ||
      (((s_cmt_slot_off ^ cmt_block.slot_off) & cmt_off_mask) != '0);

  wire flag_cmt_record = commit && !cmt_own_record;
  wire flag_cmt_fields = commit && cmt_found && cmt_differs;
  wire cmt_same_off = (s_cmt_slot_valid == 2'b11) &&
      (s_cmt_slot_off[0+:OFF_W] == s_cmt_slot_off[OFF_W+:OFF_W]);

  wire flag_slot_off = (accept && req_same_off) || (commit && cmt_same_off);

  // --------------------------------------------------------------------------
  // Flags and warnings
  // --------------------------------------------------------------------------
  logic [FLAGS-1:0] proto_flag;

  always_comb begin
    proto_flag = '0;
    proto_flag[FLAG_HIST_COUNT] = flag_hist_count;
    proto_flag[FLAG_REQ_INDEX] = flag_req_index;
    proto_flag[FLAG_REQ_LIVE] = flag_req_live;
    proto_flag[FLAG_RDR_POINT] = flag_rdr_point;
    proto_flag[FLAG_CMT_RECORD] = flag_cmt_record;
    proto_flag[FLAG_CMT_FIELDS] = flag_cmt_fields;
    proto_flag[FLAG_SLOT_OFF] = flag_slot_off;
  end

  int unsigned proto_count[FLAGS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int flag = 0; flag < FLAGS; flag++) begin
        proto_count[flag] <= 0;
      end
    end else begin
      for (int flag = 0; flag < FLAGS; flag++) begin
        proto_count[flag] <= proto_count[flag] + int'(proto_flag[flag]);
      end
    end
    if (flag_hist_count) begin
      $warning("KX_TG_PROTOCOL hist_count: thread %0d ftq %0d carries a count of 3", s_req_thread,
               s_req_ftq);
    end
    if (flag_req_index) begin
      $warning("KX_TG_PROTOCOL req_index: thread %0d ftq %0d has an index of %0d or above",
               s_req_thread, s_req_ftq, FTQ_DEPTH);
    end
    if (flag_req_live) begin
      $warning("KX_TG_PROTOCOL req_live: thread %0d ftq %0d is requested while its block is live",
               s_req_thread, s_req_ftq);
    end
    for (int thread = 0; thread < THREADS; thread++) begin
      if (rdr_bad[thread]) begin
        $warning("KX_TG_PROTOCOL rdr_point: thread %0d ftq %0d req %0d rsp %0d dead %0d cmt %0d",
                 thread, s_rdr_ftq[thread*FTQ_W+:FTQ_W], rdr_has_point[thread],
                 rdr_responded[thread], rdr_point[thread].dead, rdr_point[thread].committed);
      end
    end
    if (flag_cmt_record) begin
      $warning("KX_TG_PROTOCOL cmt_record: thread %0d ftq %0d open %0d rsp %0d dead %0d now %0d",
               s_cmt_thread, s_cmt_ftq, cmt_found, cmt_block.responded, cmt_block.dead,
               cmt_rsp_now);
    end
    if (flag_cmt_fields) begin
      $warning("KX_TG_PROTOCOL cmt_fields: thread %0d ftq %0d differs from its request",
               s_cmt_thread, s_cmt_ftq);
    end
    if (flag_slot_off) begin
      $warning("KX_TG_PROTOCOL slot_off: both slots valid at one offset (request %0d commit %0d)",
               accept && req_same_off, commit && cmt_same_off);
    end
  end

  c_hist_count :
  cover property (@(posedge clk) flag_hist_count);
  c_req_index :
  cover property (@(posedge clk) flag_req_index);
  c_req_live :
  cover property (@(posedge clk) flag_req_live);
  c_rdr_point :
  cover property (@(posedge clk) flag_rdr_point);
  c_cmt_record :
  cover property (@(posedge clk) flag_cmt_record);
  c_cmt_fields :
  cover property (@(posedge clk) flag_cmt_fields);
  c_slot_off :
  cover property (@(posedge clk) flag_slot_off);

  final begin
    if (proto_count.sum() != 0) begin
      $display("kx_tg_top_chk: hist_count %0d req_index %0d req_live %0d rdr_point %0d",
               proto_count[0], proto_count[1], proto_count[2], proto_count[3]);
      $display("kx_tg_top_chk: cmt_record %0d cmt_fields %0d slot_off %0d", proto_count[4],
               proto_count[5], proto_count[6]);
    end
  end

  // Next state of one index, with the commit of the cycle
  function automatic track_t next_track(logic thread, int index);
    track_t result;
    result = retire_step(response_step(track_q[thread][index], thread, index), thread, index);
    result = kill_step(request_step(result, thread, index), thread, index);
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Tracking update
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int thread = 0; thread < THREADS; thread++) begin
        for (int index = 0; index < INDICES; index++) begin
          track_q[thread][index]       <= '0;
          owner_valid_q[thread][index] <= 1'b0;
        end
      end
      order_q    <= '0;
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
    end else begin
      // Only a redirect touches every index of its thread.
      for (int thread = 0; thread < THREADS; thread++) begin
        if (rdr[thread]) begin
          for (int index = 0; index < INDICES; index++) begin
            track_q[thread][index] <= next_track(1'(thread), index);
          end
        end else begin
          if (p2_valid_q && (p2_thread_q == 1'(thread))) begin
            track_q[thread][p2_index] <= next_track(1'(thread), int'(p2_index));
          end
          if (accept && (s_req_thread == 1'(thread))) begin
            track_q[thread][req_index] <= next_track(1'(thread), int'(req_index));
          end
          if (commit && (s_cmt_thread == 1'(thread))) begin
            track_q[thread][cmt_index] <= next_track(1'(thread), int'(cmt_index));
          end
        end
      end

      if (p2_valid_q && p2_kept) begin
        owner_valid_q[p2_thread_q][p2_index] <= 1'b1;
        owner_q[p2_thread_q][p2_index]       <= p2_order_q;
      end

      if (accept) begin
        order_q <= order_q + 1'b1;
      end

      p1_valid_q  <= accept && !rdr[s_req_thread];
      p1_thread_q <= s_req_thread;
      p1_ftq_q    <= s_req_ftq;
      p1_slot_q   <= s_req_slot_valid;
      p1_order_q  <= order_q;
      p2_valid_q  <= p1_valid_q && !rdr[p1_thread_q];
      p2_thread_q <= p1_thread_q;
      p2_ftq_q    <= p1_ftq_q;
      p2_slot_q   <= p1_slot_q;
      p2_order_q  <= p1_order_q;
    end
  end

  // ==========================================================================
  // Port rules
  // ==========================================================================

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  // Ready and the response come from registers, so they are judged from the
  // cycle after the first reset edge on.
  a_ready_low_after_reset :
  assert property (@(posedge clk) (armed_q && !live_q) |-> (s_req_ready == '0));

  a_rsp_low_after_reset :
  assert property (@(posedge clk) (armed_q && !live_q) |-> !m_rsp_valid);

  // --------------------------------------------------------------------------
  // Ready
  // --------------------------------------------------------------------------
  logic [THREADS-1:0] rdr_q1;
  logic [THREADS-1:0] rdr_q2;
  logic               commit_q1;
  logic               commit_q2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rdr_q1    <= '0;
      rdr_q2    <= '0;
      commit_q1 <= 1'b0;
      commit_q2 <= 1'b0;
    end else begin
      rdr_q1    <= rdr;
      rdr_q2    <= rdr_q1;
      commit_q1 <= commit;
      commit_q2 <= commit_q1;
    end
  end

  wire [THREADS-1:0] repairing = rdr_q1 | rdr_q2;

  genvar thread;
  generate
    for (thread = 0; thread < THREADS; thread++) begin : g_thread
      localparam OTHER = 1 - thread;

      a_ready_low_in_repair :
      assert property (@(posedge clk) disable iff (!rst_n)
                       repairing[thread] |-> !s_req_ready[thread]);

      // Outside its repair a thread's ready drops only for an allocation
      // stall, which holds both threads and follows a commit by two cycles.
      a_ready_low_for_stall :
      assert property (@(posedge clk) disable iff (!rst_n)
                       (live && !repairing[thread] && !s_req_ready[thread]) |->
                       (!s_req_ready[OTHER] && commit_q2));
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Response
  // --------------------------------------------------------------------------
  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) p2_valid_q |-> rsp_seen);

  a_rsp_only_expected :
  assert property (@(posedge clk) disable iff (!rst_n) m_rsp_valid |-> p2_valid_q);

  a_rsp_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !m_rsp_valid |-> ({m_rsp_thread, m_rsp_ftq, m_rsp_dir, m_rsp_conf,
                                      m_rsp_provider, m_rsp_alt} == '0));

  a_rsp_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        s_req_ready,
        m_rsp_valid,
        m_rsp_thread,
        m_rsp_ftq,
        m_rsp_dir,
        m_rsp_conf,
        m_rsp_provider,
        m_rsp_alt
      }
  ));

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot++) begin : g_slot
      wire [PROV_W-1:0] provider = m_rsp_provider[slot*PROV_W+:PROV_W];
      wire [CONF_W-1:0] conf = m_rsp_conf[slot*CONF_W+:CONF_W];
      wire fields_zero = !m_rsp_dir[slot] && (conf == '0) && (provider == '0) && !m_rsp_alt[slot];

      a_slot_invalid_zero :
      assert property (@(posedge clk) disable iff (!rst_n)
                       (m_rsp_valid && p2_valid_q && !p2_slot_q[slot]) |-> fields_zero);

      a_provider_range :
      assert property (@(posedge clk) disable iff (!rst_n) m_rsp_valid |-> (provider <= PROV_LAST));

      // The alternate decides only for a tagged provider, a tagged counter
      // never has confidence 0, and a base counter never above 1.
      a_alt_tagged :
      assert property (@(posedge clk) disable iff (!rst_n)
                       (m_rsp_valid && m_rsp_alt[slot]) |-> (provider != PROV_BASE));

      a_conf_tagged :
      assert property (@(posedge clk) disable iff (!rst_n)
                       (m_rsp_valid && !m_rsp_alt[slot] && (provider != PROV_BASE)) |->
                       (conf != '0));

      a_conf_base :
      assert property (@(posedge clk) disable iff (!rst_n)
                       (m_rsp_valid && (provider == PROV_BASE)) |-> (conf <= 2'd1));
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Commit
  // --------------------------------------------------------------------------
  a_cmt_seen_response :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (commit && cmt_own_record) |-> cmt_block.seen);

endmodule

bind kx_tg_top kx_tg_top_chk #(
    .FTQ_DEPTH(FTQ_DEPTH)
) u_top_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_req_valid     (s_req_valid),
    .s_req_ready     (s_req_ready),
    .s_req_thread    (s_req_thread),
    .s_req_ftq       (s_req_ftq),
    .s_req_pc        (s_req_pc),
    .s_req_slot_valid(s_req_slot_valid),
    .s_req_slot_off  (s_req_slot_off),
    .s_req_hist_count(s_req_hist_count),
    .m_rsp_valid     (m_rsp_valid),
    .m_rsp_thread    (m_rsp_thread),
    .m_rsp_ftq       (m_rsp_ftq),
    .m_rsp_dir       (m_rsp_dir),
    .m_rsp_conf      (m_rsp_conf),
    .m_rsp_provider  (m_rsp_provider),
    .m_rsp_alt       (m_rsp_alt),
    .s_cmt_valid     (s_cmt_valid),
    .s_cmt_thread    (s_cmt_thread),
    .s_cmt_ftq       (s_cmt_ftq),
    .s_cmt_pc        (s_cmt_pc),
    .s_cmt_slot_valid(s_cmt_slot_valid),
    .s_cmt_slot_off  (s_cmt_slot_off),
    .s_rdr_valid     (s_rdr_valid),
    .s_rdr_ftq       (s_rdr_ftq)
);
