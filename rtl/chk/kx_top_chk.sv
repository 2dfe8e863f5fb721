// ============================================================================
// kx_top_chk.sv : Top-level protocol and invariant checker
// ============================================================================

`include "kx_params.vh"

module kx_top_chk #(
    parameter SETS      = `KX_SETS,
    parameter FTQ_DEPTH = `KX_FTQ_DEPTH,
    parameter LOG_DEPTH = `KX_LOG_DEPTH,
    parameter LOG_BANKS = `KX_LOG_BANKS
) (
    input logic clk,
    input logic rst_n,

    // Request and response
    input logic                           s_req_valid,
    input logic                           s_req_ready,
    input logic                           s_req_thread,
    input logic [    $clog2(FTQ_DEPTH):0] s_req_ftq,
    input logic [          `KX_BLK_W-1:0] s_req_pc,
    input logic [          `KX_SLOTS-1:0] s_req_slot_valid,
    input logic [`KX_SLOTS*`KX_OFF_W-1:0] s_req_slot_off,
    input logic                           m_rsp_valid,
    input logic                           m_rsp_thread,
    input logic [    $clog2(FTQ_DEPTH):0] m_rsp_ftq,
    input logic [          `KX_SLOTS-1:0] m_rsp_hit,
    input logic [          `KX_SLOTS-1:0] m_rsp_override,
    input logic [          `KX_SLOTS-1:0] m_rsp_loop_dir,
    input logic [          `KX_SLOTS-1:0] s_main_dir,

    // Commit
    input logic [                      `KX_LANES-1:0] s_cmt_valid,
    input logic [                      `KX_LANES-1:0] s_cmt_thread,
    input logic [`KX_LANES*($clog2(FTQ_DEPTH)+1)-1:0] s_cmt_ftq,
    input logic [                      `KX_LANES-1:0] s_cmt_slot,
    input logic [             `KX_LANES*`KX_PC_W-1:0] s_cmt_pc,
    input logic [                      `KX_LANES-1:0] s_cmt_taken,

    // Redirect
    input logic                       s_rdr_valid,
    input logic                       s_rdr_thread,
    input logic [$clog2(FTQ_DEPTH):0] s_rdr_ftq,
    input logic                       s_rdr_slot,

    // Flush
    input logic       s_flush_valid,
    input logic [1:0] s_flush_kind,

    // APB4 slave
    input logic                      s_apb_psel,
    input logic                      s_apb_penable,
    input logic                      s_apb_pwrite,
    input logic [`KX_APB_ADDR_W-1:0] s_apb_paddr,
    input logic                      s_apb_pready,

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
  localparam THREADS = `KX_THREADS;
  localparam SLOTS = `KX_SLOTS;
  localparam LANES = `KX_LANES;
  localparam SET_W = $clog2(SETS);
  localparam ENTRY_W = SET_W + `KX_WAY_W;
  localparam FTQ_PTR_W = $clog2(FTQ_DEPTH) + 1;
  localparam FTQ_IDX_W = FTQ_PTR_W - 1;
  localparam [FTQ_PTR_W-1:0] FTQ_LIMIT = FTQ_DEPTH[FTQ_PTR_W-1:0];
  localparam QUOTA_W = 3;
  localparam [QUOTA_W-1:0] FULL_QUOTA = WAYS;
  localparam POSITIONS = 2 * FTQ_DEPTH;
  localparam WORD_W = `KX_APB_ADDR_W - 2;
  localparam [WORD_W-1:0] LAST_WORD = WORD_W'(`KX_REG_DBG_COUNT >> 2);
  localparam [WORD_W-1:0] DEBUG_WORD = WORD_W'(`KX_REG_DBG_ENTRY >> 2);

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
  // Pointer helpers
  // --------------------------------------------------------------------------
  function automatic int back_distance(input int latest, input int position);
    return (latest - position + POSITIONS) % POSITIONS;
  endfunction

  function automatic logic index_ok(input logic [FTQ_IDX_W-1:0] index);
    return {1'b0, index} < FTQ_LIMIT;
  endfunction

  // Order of section 4.2, modulo the pointer space as written
  function automatic logic point_younger(input int a_pos, input logic a_slot, input int b_pos,
                                         input logic b_slot);
    int distance;
    distance = ((a_pos - b_pos) % POSITIONS + POSITIONS) % POSITIONS;
    return ((distance >= 1) && (distance <= FTQ_DEPTH)) || ((a_pos == b_pos) && a_slot && !b_slot);
  endfunction

  // A redirect squashes the blocks that lie nearer to the thread's latest
  // accepted pointer than its point does, because plain modulo order cannot
  // tell the block before the oldest from the youngest when 48 blocks are in
  // flight. Of those, a point more than 48 positions back squashes only the
  // ones that the order of section 4.2 finds younger than it.
  function automatic logic block_squashed(input int latest, input int position, input int point);
    int distance;
    distance = ((position - point) % POSITIONS + POSITIONS) % POSITIONS;
    return (back_distance(
        latest, position
    ) < back_distance(
        latest, point
    )) && (distance >= 1) && (distance <= FTQ_DEPTH);
  endfunction

  // --------------------------------------------------------------------------
  // Squash and response
  // --------------------------------------------------------------------------
  // A redirect squashes the requests of its thread accepted in its own cycle
  // and the cycle before, and only those get no response.
  wire accept = s_req_valid && s_req_ready && live_q;
  wire squash_p0 = accept && s_rdr_valid && (s_rdr_thread == s_req_thread);

  logic [SET_W-1:0] req_set[SLOTS];
  logic p1_valid_q;
  logic p1_thread_q;
  logic [FTQ_PTR_W-1:0] p1_ftq_q;
  logic p1_squash_q;
  logic [SET_W-1:0] p1_set_q[SLOTS];
  logic p1_first_q;
  logic p2_valid_q;
  logic p2_thread_q;
  logic [FTQ_PTR_W-1:0] p2_ftq_q;
  logic p2_squash_q;
  logic [SET_W-1:0] p2_set_q[SLOTS];
  logic p2_first_q;

  wire squash_p1 = p1_squash_q || (s_rdr_valid && (s_rdr_thread == p1_thread_q));

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      req_set[slot] = kx_fold_set({s_req_pc, s_req_slot_off[slot*`KX_OFF_W+:`KX_OFF_W]});
    end
  end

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
      p1_first_q  <= 1'b0;
      p2_first_q  <= 1'b0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        p1_set_q[slot] <= '0;
        p2_set_q[slot] <= '0;
      end
    end else begin
      p1_valid_q  <= accept;
      p1_thread_q <= s_req_thread;
      p1_ftq_q    <= s_req_ftq;
      p1_squash_q <= squash_p0;
      p2_valid_q  <= p1_valid_q;
      p2_thread_q <= p1_thread_q;
      p2_ftq_q    <= p1_ftq_q;
      p2_squash_q <= p1_valid_q && squash_p1;
      p1_first_q  <= s_req_slot_valid[0];
      p2_first_q  <= p1_first_q;
      for (int slot = 0; slot < SLOTS; slot++) begin
        p1_set_q[slot] <= req_set[slot];
        p2_set_q[slot] <= p1_set_q[slot];
      end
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
  // Delivered blocks
  // --------------------------------------------------------------------------
  // A block is marked delivered by its response, keyed by its linear pointer
  // position, and cleared when that pointer is accepted again or a redirect
  // squashes it. A fully committed block stays marked, because a redirect may
  // name the block just older than the oldest block in flight.
  logic [POSITIONS-1:0] delivered_q                                                    [THREADS];
  logic [FTQ_PTR_W-1:0] latest_pos_q                                                   [THREADS];
  logic [  THREADS-1:0] latest_known_q;

  wire  [FTQ_PTR_W-1:0] rdr_pos = kx_ptr_lin(s_rdr_ftq);
  wire  [FTQ_PTR_W-1:0] req_pos = kx_ptr_lin(s_req_ftq);
  wire  [FTQ_PTR_W-1:0] rsp_pos = kx_ptr_lin(m_rsp_ftq);
  wire                  req_index_ok = index_ok(s_req_ftq[FTQ_IDX_W-1:0]);
  wire                  rsp_index_ok = index_ok(m_rsp_ftq[FTQ_IDX_W-1:0]);
  wire                  rdr_index_ok = index_ok(s_rdr_ftq[FTQ_IDX_W-1:0]);
  wire                  rdr_known = rdr_index_ok && delivered_q[s_rdr_thread][rdr_pos];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int thread = 0; thread < THREADS; thread++) begin
        delivered_q[thread]  <= '0;
        latest_pos_q[thread] <= '0;
      end
      latest_known_q <= '0;
    end else begin
      if (accept && req_index_ok) begin
        delivered_q[s_req_thread][req_pos] <= 1'b0;
        latest_pos_q[s_req_thread]         <= req_pos;
        latest_known_q[s_req_thread]       <= 1'b1;
      end
      if (m_rsp_valid && rsp_index_ok) begin
        delivered_q[m_rsp_thread][rsp_pos] <= 1'b1;
      end
      if (s_rdr_valid && live_q) begin
        for (int position = 0; position < POSITIONS; position++) begin
          if (block_squashed(int'(latest_pos_q[s_rdr_thread]), position, int'(rdr_pos))) begin
            delivered_q[s_rdr_thread][position] <= 1'b0;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Blocks in flight
  // --------------------------------------------------------------------------
  // A block counts from its acceptance until its last commit, which is its
  // slot 1 commit, a taken slot 0, or slot 0 of a block without slot 1 or cut
  // after slot 0 by a redirect. Commits come in order, so a commit also ends
  // every older block. A block without a conditional branch never commits and
  // is not counted, so the count is a lower bound.
  logic [POSITIONS-1:0] in_flight_q     [THREADS];
  logic [POSITIONS-1:0] has_slot1_q     [THREADS];
  int                   blocks_in_flight[THREADS];

  logic [FTQ_PTR_W-1:0] cmt_ftq         [  LANES];
  logic [FTQ_PTR_W-1:0] cmt_pos         [  LANES];
  logic [    SET_W-1:0] cmt_set         [  LANES];
  logic [    LANES-1:0] cmt_live;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      cmt_ftq[lane]  = s_cmt_ftq[lane*FTQ_PTR_W+:FTQ_PTR_W];
      cmt_pos[lane]  = kx_ptr_lin(cmt_ftq[lane]);
      cmt_set[lane]  = kx_fold_set(s_cmt_pc[lane*`KX_PC_W+:`KX_PC_W]);
      cmt_live[lane] = s_cmt_valid[lane] && live_q;
    end
    for (int thread = 0; thread < THREADS; thread++) begin
      blocks_in_flight[thread] = $countones(in_flight_q[thread]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int thread = 0; thread < THREADS; thread++) begin
        in_flight_q[thread] <= '0;
        has_slot1_q[thread] <= '0;
      end
    end else begin
      // Commits end older blocks and their own
      for (int lane = 0; lane < LANES; lane++) begin
        if (cmt_live[lane]) begin
          for (int position = 0; position < POSITIONS; position++) begin
            if (back_distance(
                    int'(latest_pos_q[s_cmt_thread[lane]]), position
                ) > back_distance(
                    int'(latest_pos_q[s_cmt_thread[lane]]), int'(cmt_pos[lane])
                )) begin
              in_flight_q[s_cmt_thread[lane]][position] <= 1'b0;
            end
          end
          if (index_ok(
                  cmt_ftq[lane][FTQ_IDX_W-1:0]
              ) && (s_cmt_slot[lane] || s_cmt_taken[lane] ||
                    !has_slot1_q[s_cmt_thread[lane]][cmt_pos[lane]])) begin
            in_flight_q[s_cmt_thread[lane]][cmt_pos[lane]] <= 1'b0;
          end
        end
      end

      // Squash
      if (s_rdr_valid && live_q) begin
        for (int position = 0; position < POSITIONS; position++) begin
          if (block_squashed(int'(latest_pos_q[s_rdr_thread]), position, int'(rdr_pos))) begin
            in_flight_q[s_rdr_thread][position] <= 1'b0;
          end
        end
        if (rdr_index_ok && !s_rdr_slot) begin
          has_slot1_q[s_rdr_thread][rdr_pos] <= 1'b0;
        end
      end
      if (p1_valid_q && squash_p1 && index_ok(p1_ftq_q[FTQ_IDX_W-1:0])) begin
        in_flight_q[p1_thread_q][kx_ptr_lin(p1_ftq_q)] <= 1'b0;
      end

      // Acceptance last, so that it wins over the clears above
      if (accept && !squash_p0 && req_index_ok && (s_req_slot_valid != '0)) begin
        in_flight_q[s_req_thread][req_pos] <= 1'b1;
        has_slot1_q[s_req_thread][req_pos] <= s_req_slot_valid[1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Shadow log
  // --------------------------------------------------------------------------
  // Each thread's records are kept in order from the responses: a hitting
  // live slot appends one, a redirect removes those younger than its point, and a
  // commit retires or orphans the oldest. Every place keeps a valid bit and
  // the buffer has room for twice the log.
  localparam SHADOW_DEPTH = 2 * LOG_DEPTH;
  localparam SHADOW_W = $clog2(SHADOW_DEPTH);
  localparam SPAN_W = $clog2(SHADOW_DEPTH + 1);

  logic rec_valid_q[THREADS][SHADOW_DEPTH];
  logic [FTQ_PTR_W-1:0] rec_pos_q[THREADS][SHADOW_DEPTH];
  logic rec_slot_q[THREADS][SHADOW_DEPTH];
  logic [SET_W-1:0] rec_set_q[THREADS][SHADOW_DEPTH];
  logic [SHADOW_W-1:0] head_q[THREADS];
  logic [SPAN_W-1:0] span_q[THREADS];
  logic [SPAN_W-1:0] occupancy_q[THREADS];

  logic rec_valid_d[THREADS][SHADOW_DEPTH];
  logic [FTQ_PTR_W-1:0] rec_pos_d[THREADS][SHADOW_DEPTH];
  logic rec_slot_d[THREADS][SHADOW_DEPTH];
  logic [SET_W-1:0] rec_set_d[THREADS][SHADOW_DEPTH];
  logic [SHADOW_W-1:0] head_d[THREADS];
  logic [SPAN_W-1:0] span_d[THREADS];
  logic [SPAN_W-1:0] occupancy_d[THREADS];

  logic [SPAN_W-1:0] removed;
  logic [LANES-1:0] orphan_event;
  logic [LANES-1:0] record_set_event;
  logic shadow_full;

  wire rsp_final_0 = m_rsp_override[0] ? m_rsp_loop_dir[0] : s_main_dir[0];
  wire [SLOTS-1:0] rsp_live = {!p2_first_q || !rsp_final_0, 1'b1};
  wire unused_slot_1 = ^{m_rsp_override[1], m_rsp_loop_dir[1], s_main_dir[1]};

  function automatic logic [SHADOW_W-1:0] shadow_index(input logic [SHADOW_W-1:0] head,
                                                       input int offset);
    return SHADOW_W'((int'(head) + offset) % SHADOW_DEPTH);
  endfunction

  always_comb begin
    logic                thread;
    logic [SHADOW_W-1:0] index;
    logic [SHADOW_W-1:0] found_index;
    logic                found;
    logic                leading;
    logic                stopped;
    int                  lead;

    rec_valid_d      = rec_valid_q;
    rec_pos_d        = rec_pos_q;
    rec_slot_d       = rec_slot_q;
    rec_set_d        = rec_set_q;
    head_d           = head_q;
    span_d           = span_q;
    occupancy_d      = occupancy_q;
    removed          = '0;
    orphan_event     = '0;
    record_set_event = '0;
    shadow_full      = 1'b0;
    index            = '0;
    found_index      = '0;
    found            = 1'b0;
    leading          = 1'b0;
    stopped          = 1'b0;
    lead             = 0;

    // Records of the response. Slot 1 responds also when slot 0 is taken, but
    // logs a record only after a not-taken slot 0.
    thread           = m_rsp_thread;
    if (m_rsp_valid && live_q) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (m_rsp_hit[slot] && rsp_live[slot]) begin
          if (span_d[thread] == SPAN_W'(SHADOW_DEPTH)) begin
            shadow_full = 1'b1;
          end else begin
            index                      = shadow_index(head_d[thread], int'(span_d[thread]));
            rec_valid_d[thread][index] = 1'b1;
            rec_pos_d[thread][index]   = rsp_pos;
            rec_slot_d[thread][index]  = 1'(slot);
            rec_set_d[thread][index]   = p2_set_q[slot];
            span_d[thread]             = span_d[thread] + 1'b1;
            occupancy_d[thread]        = occupancy_d[thread] + 1'b1;
          end
        end
      end
    end

    // Redirect removal youngest first up to the first record that is not
    // younger, then the tail trimmed back to a valid record
    thread = s_rdr_thread;
    if (s_rdr_valid && live_q) begin
      for (int offset = SHADOW_DEPTH - 1; offset >= 0; offset--) begin
        index = shadow_index(head_d[thread], offset);
        if (!stopped && (offset < int'(span_d[thread])) && rec_valid_d[thread][index]) begin
          if (point_younger(
                  int'(rec_pos_d[thread][index]),
                  rec_slot_d[thread][index],
                  int'(rdr_pos),
                  s_rdr_slot
              )) begin
            rec_valid_d[thread][index] = 1'b0;
            occupancy_d[thread]        = occupancy_d[thread] - 1'b1;
            removed                    = removed + 1'b1;
          end else begin
            stopped = 1'b1;
          end
        end
      end
      for (int offset = SHADOW_DEPTH - 1; offset >= 0; offset--) begin
        if ((int'(span_d[thread]) == offset + 1) && !rec_valid_d[thread][shadow_index(
                head_d[thread], offset
            )]) begin
          span_d[thread] = span_d[thread] - 1'b1;
        end
      end
    end

    // Commit lanes see only the records of earlier responses
    for (int lane = 0; lane < LANES; lane++) begin
      thread = s_cmt_thread[lane];
      found  = 1'b0;
      if (cmt_live[lane]) begin
        for (int offset = 0; offset < SHADOW_DEPTH; offset++) begin
          index = shadow_index(head_d[thread], offset);
          if (!found && (offset < int'(span_d[thread])) && (offset < int'(span_q[thread])) &&
              rec_valid_d[thread][index]) begin
            found       = 1'b1;
            found_index = index;
          end
        end
      end
      if (found) begin
        if ((rec_pos_d[thread][found_index] == cmt_pos[lane]) &&
            (rec_slot_d[thread][found_index] == s_cmt_slot[lane])) begin
          rec_valid_d[thread][found_index] = 1'b0;
          occupancy_d[thread]              = occupancy_d[thread] - 1'b1;
          record_set_event[lane]           = rec_set_d[thread][found_index] != cmt_set[lane];
        end else if (point_younger(
                int'(cmt_pos[lane]),
                s_cmt_slot[lane],
                int'(rec_pos_d[thread][found_index]),
                rec_slot_d[thread][found_index]
            )) begin
          rec_valid_d[thread][found_index] = 1'b0;
          occupancy_d[thread]              = occupancy_d[thread] - 1'b1;
          orphan_event[lane]               = 1'b1;
        end
      end
    end

    // Head moved past removed records
    for (int trim = 0; trim < THREADS; trim++) begin
      leading = 1'b1;
      lead    = 0;
      for (int offset = 0; offset < SHADOW_DEPTH; offset++) begin
        if (leading && (offset < int'(span_d[trim])) && !rec_valid_d[trim][shadow_index(
                head_d[trim], offset
            )]) begin
          lead = lead + 1;
        end else begin
          leading = 1'b0;
        end
      end
      head_d[trim] = shadow_index(head_d[trim], lead);
      span_d[trim] = span_d[trim] - SPAN_W'(lead);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int thread = 0; thread < THREADS; thread++) begin
        for (int index = 0; index < SHADOW_DEPTH; index++) begin
          rec_valid_q[thread][index] <= 1'b0;
          rec_pos_q[thread][index]   <= '0;
          rec_slot_q[thread][index]  <= 1'b0;
          rec_set_q[thread][index]   <= '0;
        end
        head_q[thread]      <= '0;
        span_q[thread]      <= '0;
        occupancy_q[thread] <= '0;
      end
    end else begin
      rec_valid_q <= rec_valid_d;
      rec_pos_q   <= rec_pos_d;
      rec_slot_q  <= rec_slot_d;
      rec_set_q   <= rec_set_d;
      head_q      <= head_d;
      span_q      <= span_d;
      occupancy_q <= occupancy_d;
    end
  end

  // The log holds at most LOG_DEPTH records, and a shadow that runs out of
  // places can no longer judge the commits.
  a_log_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (occupancy_q[0] <= SPAN_W'(LOG_DEPTH)) && (occupancy_q[1] <= SPAN_W'(LOG_DEPTH)));

  a_shadow_room :
  assert property (@(posedge clk) disable iff (!rst_n) !shadow_full)
  else $error("kx_top_chk: shadow log of thread %0d out of places", m_rsp_thread);

  // --------------------------------------------------------------------------
  // Protocol errors
  // --------------------------------------------------------------------------
  // These are errors of the stimulus with an effect that the specification
  // defines, and tests commit them on purpose. Each occurrence is reported as
  // a warning with the prefix KX_PROTOCOL, counted and covered, and never
  // stops the run.
  wire [FTQ_PTR_W-1:0] rdr_latest = (accept && (s_req_thread == s_rdr_thread) && req_index_ok)
                                    ? req_pos : latest_pos_q[s_rdr_thread];
  wire rdr_known_latest = latest_known_q[s_rdr_thread] ||
                          (accept && (s_req_thread == s_rdr_thread) && req_index_ok);

  logic [LANES-1:0] early_event;

  // Latest committed slot of each thread, dropped once it lies 48 positions
  // or more before a request, where the modulo order no longer holds. An
  // early commit retires nothing and does not count.
  logic [THREADS-1:0] committed_known_q;
  logic [FTQ_PTR_W-1:0] committed_pos_q[THREADS];
  logic [THREADS-1:0] committed_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      committed_known_q <= '0;
      for (int thread = 0; thread < THREADS; thread++) begin
        committed_pos_q[thread] <= '0;
      end
      committed_slot_q <= '0;
    end else begin
      if (accept && req_index_ok && (back_distance(
              int'(req_pos), int'(committed_pos_q[s_req_thread])
          ) >= FTQ_DEPTH)) begin
        committed_known_q[s_req_thread] <= 1'b0;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (cmt_live[lane] && !early_event[lane]) begin
          committed_known_q[s_cmt_thread[lane]] <= 1'b1;
          committed_pos_q[s_cmt_thread[lane]]   <= cmt_pos[lane];
          committed_slot_q[s_cmt_thread[lane]]  <= s_cmt_slot[lane];
        end
      end
    end
  end

  wire [FTQ_PTR_W-1:0] committed_pos = committed_pos_q[s_rdr_thread];
  wire committed_after_point = (back_distance(
      int'(rdr_latest), int'(committed_pos)
  ) < back_distance(
      int'(rdr_latest), int'(rdr_pos)
  )) || ((committed_pos == rdr_pos) && committed_slot_q[s_rdr_thread] && !s_rdr_slot);

  wire orphan_flag = |orphan_event;
  wire early_flag = |early_event;
  wire in_flight_flag = accept && (blocks_in_flight[s_req_thread] >= FTQ_DEPTH);
  wire undelivered_flag = s_rdr_valid && live_q && !rdr_known;
  wire record_set_flag = |record_set_event;
  wire flush_kind_flag = s_flush_valid && live_q && (s_flush_kind == 2'd3);
  wire far_redirect_flag = s_rdr_valid && live_q && rdr_known_latest && rdr_index_ok &&
                           (back_distance(
      int'(rdr_latest), int'(rdr_pos)
  ) > FTQ_DEPTH);
  // Both slots must lie within 48 positions of the latest request, where the
  // order is exact, so a far point is flagged as redirect_far alone.
  wire committed_flag = s_rdr_valid && live_q && rdr_index_ok && committed_known_q[s_rdr_thread] &&
                        (back_distance(
      int'(rdr_latest), int'(committed_pos)
  ) <= FTQ_DEPTH) && (back_distance(
      int'(rdr_latest), int'(rdr_pos)
  ) <= FTQ_DEPTH) && committed_after_point;
  wire apb_unmapped_flag = s_apb_psel && s_apb_penable && s_apb_pready && live_q &&
                           (s_apb_paddr[`KX_APB_ADDR_W-1:2] > LAST_WORD);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      early_event[lane] = cmt_live[lane] && !(index_ok(cmt_ftq[lane][FTQ_IDX_W-1:0]) &&
                                              delivered_q[s_cmt_thread[lane]][cmt_pos[lane]]);
    end
  end

  int unsigned orphan_count;
  int unsigned early_count;
  int unsigned in_flight_total;
  int unsigned undelivered_count;
  int unsigned record_set_count;
  int unsigned flush_kind_count;
  int unsigned far_redirect_count;
  int unsigned committed_count;
  int unsigned apb_unmapped_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      orphan_count       <= 0;
      early_count        <= 0;
      in_flight_total    <= 0;
      undelivered_count  <= 0;
      record_set_count   <= 0;
      flush_kind_count   <= 0;
      far_redirect_count <= 0;
      committed_count    <= 0;
      apb_unmapped_count <= 0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (orphan_event[lane]) begin
          $warning("KX_PROTOCOL orphan: lane %0d thread %0d ftq 0x%02x slot %0d removed an orphan",
                   lane, s_cmt_thread[lane], cmt_ftq[lane], s_cmt_slot[lane]);
        end
        if (early_event[lane]) begin
          $warning(
              "KX_PROTOCOL early_commit: lane %0d thread %0d ftq 0x%02x slot %0d before its response",
              lane, s_cmt_thread[lane], cmt_ftq[lane], s_cmt_slot[lane]);
        end
        if (record_set_event[lane]) begin
          $warning(
              "KX_PROTOCOL record_set: lane %0d thread %0d ftq 0x%02x slot %0d record outside set %0d",
              lane, s_cmt_thread[lane], cmt_ftq[lane], s_cmt_slot[lane], cmt_set[lane]);
        end
      end
      orphan_count     <= orphan_count + $countones(orphan_event);
      early_count      <= early_count + $countones(early_event);
      record_set_count <= record_set_count + $countones(record_set_event);

      if (in_flight_flag) begin
        $warning("KX_PROTOCOL in_flight: thread %0d ftq 0x%02x accepted with %0d blocks in flight",
                 s_req_thread, s_req_ftq, blocks_in_flight[s_req_thread]);
        in_flight_total <= in_flight_total + 1;
      end
      if (undelivered_flag) begin
        $warning("KX_PROTOCOL redirect_undelivered: thread %0d ftq 0x%02x slot %0d", s_rdr_thread,
                 s_rdr_ftq, s_rdr_slot);
        undelivered_count <= undelivered_count + 1;
      end
      if (far_redirect_flag) begin
        $warning(
            "KX_PROTOCOL redirect_far: thread %0d ftq 0x%02x is %0d positions before the youngest request",
            s_rdr_thread, s_rdr_ftq, back_distance(int'(rdr_latest), int'(rdr_pos)));
        far_redirect_count <= far_redirect_count + 1;
      end
      if (committed_flag) begin
        $warning(
            "KX_PROTOCOL redirect_committed: thread %0d ftq 0x%02x slot %0d is older than a committed slot",
            s_rdr_thread, s_rdr_ftq, s_rdr_slot);
        committed_count <= committed_count + 1;
      end
      if (flush_kind_flag) begin
        $warning("KX_PROTOCOL flush_kind: flush of kind 3");
        flush_kind_count <= flush_kind_count + 1;
      end
      if (apb_unmapped_flag) begin
        if (s_apb_pwrite) begin
          $warning("KX_PROTOCOL apb_unmapped: write of 0x%03x", s_apb_paddr);
        end else begin
          $warning("KX_PROTOCOL apb_unmapped: read of 0x%03x", s_apb_paddr);
        end
        apb_unmapped_count <= apb_unmapped_count + 1;
      end
    end
  end

  c_protocol_orphan :
  cover property (@(posedge clk) disable iff (!rst_n) orphan_flag);
  c_protocol_early_commit :
  cover property (@(posedge clk) disable iff (!rst_n) early_flag);
  c_protocol_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) in_flight_flag);
  c_protocol_redirect_undelivered :
  cover property (@(posedge clk) disable iff (!rst_n) undelivered_flag);
  c_protocol_record_set :
  cover property (@(posedge clk) disable iff (!rst_n) record_set_flag);
  c_protocol_flush_kind :
  cover property (@(posedge clk) disable iff (!rst_n) flush_kind_flag);
  c_protocol_redirect_far :
  cover property (@(posedge clk) disable iff (!rst_n) far_redirect_flag);
  c_protocol_redirect_committed :
  cover property (@(posedge clk) disable iff (!rst_n) committed_flag);
  c_protocol_apb_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n) apb_unmapped_flag);

  // Counts since the last reset, printed when any is nonzero
  final begin
    if ((orphan_count + early_count + in_flight_total + undelivered_count + record_set_count +
         flush_kind_count + far_redirect_count + committed_count + apb_unmapped_count) != 0) begin
      $display("kx_top_chk: protocol errors flagged: orphan %0d early_commit %0d in_flight %0d",
               orphan_count, early_count, in_flight_total);
      $display("kx_top_chk: protocol errors flagged: redirect_undelivered %0d record_set %0d",
               undelivered_count, record_set_count);
      $display(
          "kx_top_chk: protocol errors flagged: flush_kind %0d redirect_far %0d redirect_committed %0d",
          flush_kind_count, far_redirect_count, committed_count);
      $display("kx_top_chk: protocol errors flagged: apb_unmapped %0d", apb_unmapped_count);
    end
  end

  // --------------------------------------------------------------------------
  // Ready progress
  // --------------------------------------------------------------------------
  // A rewind of n records holds ready low for at most ceil(n / LOG_BANKS) + 2
  // cycles from the cycle after its redirect. A redirect that arrives while a
  // rewind may still run or wait, of either thread, is budgeted from the end
  // of the budget before it, which is the bound for a rewind queued behind
  // the other thread's and also covers one merged into its own thread's.
  localparam REWIND_W = 16;
  localparam [REWIND_W-1:0] REWIND_MAX = {REWIND_W{1'b1}};
  localparam ACCESS_W = 16;

  logic [REWIND_W-1:0] rewind_left_q;
  logic                rewind_thread_q;
  logic [ACCESS_W-1:0] access_cycles_q;

  wire  [REWIND_W-1:0] rewind_base = (rewind_left_q != '0) ? rewind_left_q - 1'b1 : '0;
  wire  [REWIND_W-1:0] rewind_cycles = REWIND_W'((int'(removed) + LOG_BANKS - 1) / LOG_BANKS + 2);
  wire                 rdr_live = s_rdr_valid && live_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rewind_left_q   <= '0;
      rewind_thread_q <= 1'b0;
    end else if (rdr_live) begin
      rewind_left_q   <= (rewind_base > REWIND_MAX - rewind_cycles) ? REWIND_MAX
                                                                    : rewind_base + rewind_cycles;
      rewind_thread_q <= s_rdr_thread;
    end else begin
      rewind_left_q <= rewind_base;
    end
  end

  // Debug read wait, counting earlier access cycles of the transfer
  wire apb_access = s_apb_psel && s_apb_penable && live_q;
  wire debug_read = !s_apb_pwrite && (s_apb_paddr[`KX_APB_ADDR_W-1:2] == DEBUG_WORD);

  always_ff @(posedge clk) begin
    if (!rst_n || !apb_access || s_apb_pready) begin
      access_cycles_q <= '0;
    end else if (access_cycles_q != {ACCESS_W{1'b1}}) begin
      access_cycles_q <= access_cycles_q + 1'b1;
    end
  end

  wire debug_hold = apb_access && debug_read && !s_apb_pready &&
                    (access_cycles_q >= ACCESS_W'(`KX_DBG_WAIT));

  // Log room of the requesting thread, with two records reserved for every
  // request of that thread in P1 and P2, squashed or not.
  logic room_hold;

  always_comb begin
    int used;
    used = int'(occupancy_q[s_req_thread]);
    if (p1_valid_q && (p1_thread_q == s_req_thread)) used = used + 2;
    if (p2_valid_q && (p2_thread_q == s_req_thread)) used = used + 2;
    room_hold = (LOG_DEPTH - used) < 2;
  end

  wire ready_due = live_q && (rewind_left_q == '0) && !room_hold && !debug_hold;

  a_ready_progress :
  assert property (@(posedge clk) disable iff (!rst_n) ready_due |-> s_req_ready)
  else
    $error(
        "kx_top_chk: s_req_ready low for thread %0d past every rewind bound, with log room and no held debug read",
        s_req_thread
    );

  c_rewind_behind_other :
  cover property (@(posedge clk) disable iff (!rst_n)
                  rdr_live && (rewind_left_q > 1) && (rewind_thread_q != s_rdr_thread));

  c_rewind_merged :
  cover property (@(posedge clk) disable iff (!rst_n)
                  rdr_live && (rewind_left_q > 1) && (rewind_thread_q == s_rdr_thread));

  c_ready_held_by_room :
  cover property (@(posedge clk) disable iff (!rst_n) live_q && room_hold);

  c_ready_held_by_debug :
  cover property (@(posedge clk) disable iff (!rst_n) debug_hold);

  // --------------------------------------------------------------------------
  // Quota
  // --------------------------------------------------------------------------
  // A drop flushes the thread in the cycle after its write, and the commits
  // accepted up to the write still land their rows one cycle later, so the
  // entry state is held to the effective quota of two cycles earlier.
  logic [QUOTA_W-1:0] eff_quota [THREADS];
  logic [QUOTA_W-1:0] quota_d1_q[THREADS];
  logic [QUOTA_W-1:0] quota_d2_q[THREADS];

  always_comb begin
    for (int thread = 0; thread < THREADS; thread++) begin
      eff_quota[thread] = FULL_QUOTA;
      if (ctrl_active[1-thread]) begin
        eff_quota[thread] = (quota[thread*QUOTA_W+:QUOTA_W] > FULL_QUOTA) ? FULL_QUOTA
                                                                          : quota[thread*QUOTA_W+:QUOTA_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int thread = 0; thread < THREADS; thread++) begin
        quota_d1_q[thread] <= '0;
        quota_d2_q[thread] <= '0;
      end
    end else begin
      for (int thread = 0; thread < THREADS; thread++) begin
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
      for (thread = 0; thread < THREADS; thread = thread + 1) begin : g_thread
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
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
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
    .FTQ_DEPTH(FTQ_DEPTH),
    .LOG_DEPTH(LOG_DEPTH),
    .LOG_BANKS(LOG_BANKS)
) u_kx_top_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_req_valid     (s_req_valid),
    .s_req_ready     (s_req_ready),
    .s_req_thread    (s_req_thread),
    .s_req_ftq       (s_req_ftq),
    .s_req_pc        (s_req_pc),
    .s_req_slot_valid(s_req_slot_valid),
    .s_req_slot_off  (s_req_slot_off),
    .m_rsp_valid     (m_rsp_valid),
    .m_rsp_thread    (m_rsp_thread),
    .m_rsp_ftq       (m_rsp_ftq),
    .m_rsp_hit       (m_rsp_hit),
    .m_rsp_override  (m_rsp_override),
    .m_rsp_loop_dir  (m_rsp_loop_dir),
    .s_main_dir      (s_main_dir),
    .s_cmt_valid     (s_cmt_valid),
    .s_cmt_thread    (s_cmt_thread),
    .s_cmt_ftq       (s_cmt_ftq),
    .s_cmt_slot      (s_cmt_slot),
    .s_cmt_pc        (s_cmt_pc),
    .s_cmt_taken     (s_cmt_taken),
    .s_rdr_valid     (s_rdr_valid),
    .s_rdr_thread    (s_rdr_thread),
    .s_rdr_ftq       (s_rdr_ftq),
    .s_rdr_slot      (s_rdr_slot),
    .s_flush_valid   (s_flush_valid),
    .s_flush_kind    (s_flush_kind),
    .s_apb_psel      (s_apb_psel),
    .s_apb_penable   (s_apb_penable),
    .s_apb_pwrite    (s_apb_pwrite),
    .s_apb_paddr     (s_apb_paddr),
    .s_apb_pready    (s_apb_pready),
    .ctrl_active     (ctrl_active),
    .quota           (quota),
    .obs_valid       (obs_valid),
    .obs_thread      (obs_thread),
    .obs_domain      (obs_domain),
    .obs_tag         (obs_tag),
    .pq_valid        (pq_valid),
    .pq_thread       (pq_thread),
    .pq_entry        (pq_entry),
    .pq_domain       (pq_domain)
);
