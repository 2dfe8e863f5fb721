// ============================================================================
// kx_uc_top_chk.sv : Kalix-UC port protocol and block invariant checker
// ============================================================================

`include "kx_uc_params.vh"

module kx_uc_top_chk #(
    parameter SETS        = `KX_UC_SETS,
    parameter READY_BOUND = 64
) (
    input logic clk,
    input logic rst_n,

    // Lookup request
    input logic                    s_req_valid,
    input logic                    s_req_ready,
    input logic                    s_req_thread,
    input logic [`KX_UC_FTQ_W-1:0] s_req_ftq,
    input logic [`KX_UC_OFF_W-1:0] s_req_entry,
    input logic [`KX_UC_OFF_W-1:0] s_req_exit,

    // Lookup response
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

    // Fill
    input logic                                s_fill_valid,
    input logic                                s_fill_thread,
    input logic                                s_fill_first,
    input logic                                s_fill_last,
    input logic [            `KX_UC_OFF_W-1:0] s_fill_entry,
    input logic [            `KX_UC_CNT_W-1:0] s_fill_count,
    input logic [`KX_UC_UOPS*`KX_UC_OFF_W-1:0] s_fill_uop_off,
    input logic [            `KX_UC_END_W-1:0] s_fill_end,

    // Invalidation and redirect
    input logic                     s_inv_valid,
    input logic [`KX_UC_LINE_W-1:0] s_inv_line,
    input logic                     s_rdr_valid,
    input logic                     s_rdr_thread,

    // Epochs and APB4
    input logic [`KX_UC_THREADS*`KX_UC_EPOCH_W-1:0] m_epoch,
    input logic                                     s_apb_pready,

    // Mode and epochs after this cycle's advances
    input logic                                     mode_both,
    input logic [`KX_UC_THREADS*`KX_UC_EPOCH_W-1:0] epoch_next,

    // Install queue head and commit
    input logic                                 queue_valid,
    input logic                                 queue_thread,
    input logic [             $clog2(SETS)-1:0] queue_set,
    input logic [`KX_UC_WIN_W-$clog2(SETS)-1:0] queue_tag,
    input logic [             `KX_UC_OFF_W-1:0] queue_entry,
    input logic [           `KX_UC_EPOCH_W-1:0] queue_ticket,
    input logic                                 queue_stale,
    input logic [            `KX_UC_PART_W-1:0] queue_lines,
    input logic                                 commit_valid,
    input logic [            `KX_UC_PART_W-1:0] commit_lines,
    input logic                                 commit_thread,
    input logic [`KX_UC_WIN_W-$clog2(SETS)-1:0] commit_tag,
    input logic [             `KX_UC_OFF_W-1:0] commit_entry,
    input logic [             $clog2(SETS)-1:0] view_set,

    // RAM port and held ways
    input logic                                 rd_grant,
    input logic [$clog2(SETS)+`KX_UC_WAY_W-1:0] rd_addr,
    input logic                                 ram_ce,
    input logic                                 ram_we,
    input logic [$clog2(SETS)+`KX_UC_WAY_W-1:0] ram_addr,
    input logic [             $clog2(SETS)-1:0] held_set,
    input logic [              `KX_UC_WAYS-1:0] lookup_held,
    input logic [              `KX_UC_WAYS-1:0] rsp_held,

    // Observation nets
    input logic                   obs_evict_valid,
    input logic [            4:0] obs_evict_set,
    input logic [`KX_UC_WAYS-1:0] obs_evict_ways,
    input logic                   obs_place_valid,
    input logic [`KX_UC_WAYS-1:0] obs_place_ways,
    input logic                   obs_end_valid,
    input logic                   obs_end_commit,

    // Line state of kx_uc_tag
    input logic [                            SETS*`KX_UC_WAYS-1:0] line_valid,
    input logic [                            SETS*`KX_UC_WAYS-1:0] line_thread,
    input logic [SETS*`KX_UC_WAYS*(`KX_UC_WIN_W-$clog2(SETS))-1:0] line_tag
);

  localparam SET_W = $clog2(SETS);
  localparam TAG_W = `KX_UC_WIN_W - SET_W;
  localparam WAYS = `KX_UC_WAYS;
  localparam WAY_W = `KX_UC_WAY_W;
  localparam HALF_WAYS = `KX_UC_HALF_WAYS;
  localparam THREADS = `KX_UC_THREADS;
  localparam UOPS = `KX_UC_UOPS;
  localparam UOP_W = `KX_UC_UOP_W;
  localparam OFF_W = `KX_UC_OFF_W;
  localparam END_W = `KX_UC_END_W;
  localparam EPOCH_W = `KX_UC_EPOCH_W;
  localparam LINES = SETS * WAYS;
  localparam [WAYS-1:0] LOWER_HALF = {{HALF_WAYS{1'b0}}, {HALF_WAYS{1'b1}}};
  localparam [WAYS-1:0] UPPER_HALF = {{HALF_WAYS{1'b1}}, {HALF_WAYS{1'b0}}};

  // Requests tracked from acceptance to their last response
  localparam TRACK = 64;
  localparam TRACK_W = $clog2(TRACK);
  localparam RSP_PARTS = `KX_UC_PARTS;
  localparam FIRST_LATENCY = 4;

  // --------------------------------------------------------------------------
  // Reset release and cycle count
  // --------------------------------------------------------------------------
  logic        live_q;
  logic [31:0] cycle_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q  <= 1'b0;
      cycle_q <= '0;
    end else begin
      live_q  <= 1'b1;
      cycle_q <= cycle_q + 1'b1;
    end
  end

  a_ready_low_in_reset :
  assert property (@(posedge clk) (!rst_n || !live_q) |-> !s_req_ready);

  a_apb_ready_high :
  assert property (@(posedge clk) s_apb_pready);

  // ==========================================================================
  // Protocol errors
  // ==========================================================================
  // The rows of the error table are errors of the stimulus whose outcome the
  // specification defines, and tests commit them on purpose. Each is
  // reported as a warning with the prefix KX_UC_PROTOCOL, counted and
  // covered, and never fails the run.

  // --------------------------------------------------------------------------
  // Fill runs seen at the port
  // --------------------------------------------------------------------------
  // A run is open from a first beat that is not last up to a last beat,
  // whatever the block did with it. A first beat while a run is open starts
  // a new run, which the specification drops as a restart and does not call
  // an error.
  logic [THREADS-1:0] run_open_q;
  logic [  OFF_W-1:0] run_offset_q                                                  [THREADS];

  wire                accept = s_req_valid && s_req_ready;
  wire                beat = s_fill_valid && rst_n;
  wire                beat_open = run_open_q[s_fill_thread];
  wire                count_bad = (s_fill_count == '0) || (s_fill_count > 3'(UOPS));
  wire                beat_run = s_fill_first || beat_open;

  logic [  OFF_W-1:0] beat_first_off;
  logic [  OFF_W-1:0] beat_last_off;
  logic               beat_decrease;

  always_comb begin
    beat_first_off = s_fill_uop_off[0+:OFF_W];
    beat_last_off  = beat_first_off;
    beat_decrease  = 1'b0;
    if (!s_fill_first && (beat_first_off < run_offset_q[s_fill_thread])) begin
      beat_decrease = 1'b1;
    end
    for (int slot = 1; slot < UOPS; slot++) begin
      if (slot < int'(s_fill_count)) begin
        if (s_fill_uop_off[slot*OFF_W+:OFF_W] < beat_last_off) begin
          beat_decrease = 1'b1;
        end
        beat_last_off = s_fill_uop_off[slot*OFF_W+:OFF_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_open_q <= '0;
      for (int thread = 0; thread < THREADS; thread++) begin
        run_offset_q[thread] <= '0;
      end
    end else if (beat && beat_run) begin
      run_open_q[s_fill_thread] <= !s_fill_last;
      if (!count_bad) begin
        run_offset_q[s_fill_thread] <= beat_last_off;
      end else if (s_fill_first) begin
        run_offset_q[s_fill_thread] <= s_fill_entry;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Error flags, one per row of the table
  // --------------------------------------------------------------------------
  wire flag_exit_before_entry = accept && rst_n && (s_req_exit < s_req_entry);
  wire flag_fill_count = beat && count_bad;
  wire flag_offset_decrease = beat && beat_run && !count_bad && beat_decrease;
  wire flag_first_offset = beat && s_fill_first && !count_bad && (beat_first_off != s_fill_entry);
  wire flag_end_offset = beat && beat_run && s_fill_last && !count_bad &&
                         (s_fill_end <= {1'b0, beat_last_off});
  wire flag_orphan_beat = beat && !s_fill_first && !beat_open;

  int unsigned count_exit_before_entry;
  int unsigned count_fill_count;
  int unsigned count_offset_decrease;
  int unsigned count_first_offset;
  int unsigned count_end_offset;
  int unsigned count_orphan_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_exit_before_entry <= 0;
      count_fill_count        <= 0;
      count_offset_decrease   <= 0;
      count_first_offset      <= 0;
      count_end_offset        <= 0;
      count_orphan_beat       <= 0;
    end
    if (flag_exit_before_entry) begin
      count_exit_before_entry <= count_exit_before_entry + 1;
      $warning("KX_UC_PROTOCOL exit_before_entry: thread %0d ftq %0d entry %0d exit %0d",
               s_req_thread, s_req_ftq, s_req_entry, s_req_exit);
    end
    if (flag_fill_count) begin
      count_fill_count <= count_fill_count + 1;
      $warning("KX_UC_PROTOCOL fill_count: thread %0d beat count %0d", s_fill_thread, s_fill_count);
    end
    if (flag_offset_decrease) begin
      count_offset_decrease <= count_offset_decrease + 1;
      $warning("KX_UC_PROTOCOL offset_decrease: thread %0d offsets 0x%08x after offset %0d",
               s_fill_thread, s_fill_uop_off, run_offset_q[s_fill_thread]);
    end
    if (flag_first_offset) begin
      count_first_offset <= count_first_offset + 1;
      $warning("KX_UC_PROTOCOL first_offset: thread %0d first offset %0d entry %0d", s_fill_thread,
               beat_first_off, s_fill_entry);
    end
    if (flag_end_offset) begin
      count_end_offset <= count_end_offset + 1;
      $warning("KX_UC_PROTOCOL end_offset: thread %0d end %0d last offset %0d", s_fill_thread,
               s_fill_end, beat_last_off);
    end
    if (flag_orphan_beat) begin
      count_orphan_beat <= count_orphan_beat + 1;
      $warning("KX_UC_PROTOCOL orphan_beat: thread %0d beat with no open run", s_fill_thread);
    end
  end

  c_protocol_exit_before_entry :
  cover property (@(posedge clk) flag_exit_before_entry);
  c_protocol_fill_count :
  cover property (@(posedge clk) flag_fill_count);
  c_protocol_offset_decrease :
  cover property (@(posedge clk) flag_offset_decrease);
  c_protocol_first_offset :
  cover property (@(posedge clk) flag_first_offset);
  c_protocol_end_offset :
  cover property (@(posedge clk) flag_end_offset);
  c_protocol_orphan_beat :
  cover property (@(posedge clk) flag_orphan_beat);

  final begin
    if ((count_exit_before_entry + count_fill_count + count_offset_decrease +
         count_first_offset + count_end_offset + count_orphan_beat) != 0) begin
      $display("kx_uc_top_chk: protocol errors flagged: exit_before_entry %0d fill_count %0d",
               count_exit_before_entry, count_fill_count);
      $display("kx_uc_top_chk: protocol errors flagged: offset_decrease %0d first_offset %0d",
               count_offset_decrease, count_first_offset);
      $display("kx_uc_top_chk: protocol errors flagged: end_offset %0d orphan_beat %0d",
               count_end_offset, count_orphan_beat);
    end
  end

  // ==========================================================================
  // Port handshakes
  // ==========================================================================

  // --------------------------------------------------------------------------
  // Response hold
  // --------------------------------------------------------------------------
  // Registered history stands in for $past, so the first cycle after reset
  // compares against a cycle of known values.
  localparam RSP_FIELDS_W = 1 + `KX_UC_FTQ_W + 1 + 1 + `KX_UC_CNT_W + UOPS * UOP_W +
                            UOPS * OFF_W + END_W;

  wire [RSP_FIELDS_W-1:0] rsp_fields = {
    m_rsp_thread, m_rsp_ftq, m_rsp_hit, m_rsp_last, m_rsp_count, m_rsp_uop, m_rsp_uop_off, m_rsp_end
  };
  wire rsp_squash = s_rdr_valid && (s_rdr_thread == m_rsp_thread);
  wire rsp_stall = m_rsp_valid && !m_rsp_ready && !rsp_squash;

  logic stall_q;
  logic [RSP_FIELDS_W-1:0] rsp_fields_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stall_q      <= 1'b0;
      rsp_fields_q <= '0;
    end else begin
      stall_q      <= rsp_stall;
      rsp_fields_q <= rsp_fields;
    end
  end

  a_rsp_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) stall_q |-> m_rsp_valid);

  a_rsp_fields_held :
  assert property (@(posedge clk) disable iff (!rst_n) stall_q |-> (rsp_fields == rsp_fields_q));

  a_rsp_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_rsp_valid |-> !$isunknown(rsp_fields));

  a_ctrl_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_req_ready, m_rsp_valid, m_epoch}
  ));

  // --------------------------------------------------------------------------
  // Response format
  // --------------------------------------------------------------------------
  logic slots_clear;
  logic offsets_order;

  always_comb begin
    slots_clear   = 1'b1;
    offsets_order = 1'b1;
    for (int slot = 0; slot < UOPS; slot++) begin
      if (slot >= int'(m_rsp_count)) begin
        if ((m_rsp_uop[slot*UOP_W+:UOP_W] != '0) || (m_rsp_uop_off[slot*OFF_W+:OFF_W] != '0)) begin
          slots_clear = 1'b0;
        end
      end else if (slot > 0) begin
        if (m_rsp_uop_off[slot*OFF_W+:OFF_W] < m_rsp_uop_off[(slot-1)*OFF_W+:OFF_W]) begin
          offsets_order = 1'b0;
        end
      end
    end
  end

  a_rsp_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) m_rsp_valid |-> (m_rsp_count <= 3'(UOPS)));

  a_rsp_slots_clear :
  assert property (@(posedge clk) disable iff (!rst_n) m_rsp_valid |-> slots_clear);

  a_rsp_offsets_order :
  assert property (@(posedge clk) disable iff (!rst_n) m_rsp_valid |-> offsets_order);

  a_rsp_miss_form :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (m_rsp_valid && !m_rsp_hit) |-> m_rsp_last && (m_rsp_count == '0));

  a_rsp_end_only_last_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (m_rsp_valid && !(m_rsp_hit && m_rsp_last)) |-> (m_rsp_end == '0));

  // --------------------------------------------------------------------------
  // Response order
  // --------------------------------------------------------------------------
  // Accepted requests are kept in acceptance order. A redirect removes the
  // requests of its thread after the handshake of its cycle, and every
  // presented response must be of the oldest request left.
  logic                    track_valid_q [TRACK];
  logic                    track_thread_q[TRACK];
  logic [`KX_UC_FTQ_W-1:0] track_ftq_q   [TRACK];
  logic [            31:0] track_cycle_q [TRACK];
  logic [             1:0] track_parts_q [TRACK];
  logic                    track_hit_q   [TRACK];
  logic [     TRACK_W-1:0] track_head_q;
  logic [       TRACK_W:0] track_used_q;

  logic                    oldest_found;
  logic [     TRACK_W-1:0] oldest_index;

  always_comb begin
    oldest_found = 1'b0;
    oldest_index = '0;
    for (int offset = TRACK - 1; offset >= 0; offset--) begin
      logic [TRACK_W-1:0] index;
      index = track_head_q + TRACK_W'(offset);
      if ((offset < int'(track_used_q)) && track_valid_q[index]) begin
        oldest_found = 1'b1;
        oldest_index = index;
      end
    end
  end

  wire oldest_thread = track_thread_q[oldest_index];
  wire [`KX_UC_FTQ_W-1:0] oldest_ftq = track_ftq_q[oldest_index];
  wire [31:0] oldest_cycle = track_cycle_q[oldest_index];
  wire [1:0] oldest_parts = track_parts_q[oldest_index];
  wire oldest_hit = track_hit_q[oldest_index];
  wire handshake = m_rsp_valid && m_rsp_ready;
  wire track_push = accept && !(s_rdr_valid && (s_rdr_thread == s_req_thread));
  wire track_full = track_push && (track_used_q == (TRACK_W + 1)'(TRACK));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < TRACK; index++) begin
        track_valid_q[index]  <= 1'b0;
        track_thread_q[index] <= 1'b0;
        track_ftq_q[index]    <= '0;
        track_cycle_q[index]  <= '0;
        track_parts_q[index]  <= '0;
        track_hit_q[index]    <= 1'b0;
      end
      track_head_q <= '0;
      track_used_q <= '0;
    end else begin
      logic [TRACK_W-1:0] tail;
      logic [TRACK_W-1:0] head;
      logic [  TRACK_W:0] used;
      logic               leading;

      // Handshake of the oldest request
      if (handshake && oldest_found) begin
        track_parts_q[oldest_index] <= oldest_parts + 1'b1;
        track_hit_q[oldest_index]   <= m_rsp_hit;
        if (m_rsp_last) begin
          track_valid_q[oldest_index] <= 1'b0;
        end
      end

      // Redirect removal
      if (s_rdr_valid) begin
        for (int index = 0; index < TRACK; index++) begin
          if (track_thread_q[index] == s_rdr_thread) begin
            track_valid_q[index] <= 1'b0;
          end
        end
      end

      // Acceptance, and the head moved past removed requests
      tail = track_head_q + TRACK_W'(track_used_q);
      if (track_push && !track_full) begin
        track_valid_q[tail]  <= 1'b1;
        track_thread_q[tail] <= s_req_thread;
        track_ftq_q[tail]    <= s_req_ftq;
        track_cycle_q[tail]  <= cycle_q;
        track_parts_q[tail]  <= '0;
        track_hit_q[tail]    <= 1'b0;
      end

      head    = track_head_q;
      used    = track_used_q;
      leading = 1'b1;
      for (int offset = 0; offset < TRACK; offset++) begin
        logic [TRACK_W-1:0] index;
        logic               kept;
        index = track_head_q + TRACK_W'(offset);
        kept = track_valid_q[index] &&
               !(handshake && oldest_found && m_rsp_last && (index == oldest_index)) &&
               !(s_rdr_valid && (track_thread_q[index] == s_rdr_thread));
        if (leading && (offset < int'(track_used_q)) && !kept) begin
          head = head + 1'b1;
          used = used - 1'b1;
        end else begin
          leading = 1'b0;
        end
      end
      track_head_q <= head;
      track_used_q <= used + (TRACK_W + 1)'(track_push && !track_full);
    end
  end

  a_track_room :
  assert property (@(posedge clk) disable iff (!rst_n) !track_full)
  else $error("kx_uc_top_chk: more than %0d requests in flight", TRACK);

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) m_rsp_valid |-> oldest_found);

  a_rsp_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (m_rsp_valid && oldest_found) |->
                   (m_rsp_thread == oldest_thread) && (m_rsp_ftq == oldest_ftq))
  else
    $error(
        "kx_uc_top_chk: response of thread %0d ftq %0d, oldest request is thread %0d ftq %0d",
        m_rsp_thread,
        m_rsp_ftq,
        oldest_thread,
        oldest_ftq
    );

  a_rsp_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (m_rsp_valid && oldest_found) |->
                   (cycle_q - oldest_cycle >= 32'(FIRST_LATENCY)));

  a_rsp_parts :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (m_rsp_valid && oldest_found && (oldest_parts == 2'(RSP_PARTS - 1))) |->
                   m_rsp_last);

  a_rsp_hit_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (m_rsp_valid && oldest_found && (oldest_parts != '0)) |->
                   (m_rsp_hit == oldest_hit) && m_rsp_hit);

  // --------------------------------------------------------------------------
  // Ready progress
  // --------------------------------------------------------------------------
  // With responses taken in every cycle the pipeline drains, so ready must
  // rise within the bound.
  logic [$clog2(READY_BOUND+1)-1:0] ready_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !live_q || s_req_ready || !m_rsp_ready) begin
      ready_wait_q <= '0;
    end else if (ready_wait_q != READY_BOUND[$clog2(READY_BOUND+1)-1:0]) begin
      ready_wait_q <= ready_wait_q + 1'b1;
    end
  end

  a_ready_progress :
  assert property (@(posedge clk) disable iff (!rst_n) ready_wait_q != READY_BOUND[$clog2(
      READY_BOUND+1
  )-1:0])
  else $error("kx_uc_top_chk: s_req_ready low for %0d cycles with m_rsp_ready high", READY_BOUND);

  // --------------------------------------------------------------------------
  // Epochs
  // --------------------------------------------------------------------------
  logic [THREADS*EPOCH_W-1:0] epoch_q;

  always_ff @(posedge clk) begin
    epoch_q <= m_epoch;
  end

  genvar thread;
  generate
    for (thread = 0; thread < THREADS; thread++) begin : g_epoch
      wire [EPOCH_W-1:0] now = m_epoch[thread*EPOCH_W+:EPOCH_W];
      wire [EPOCH_W-1:0] previous = epoch_q[thread*EPOCH_W+:EPOCH_W];

      a_epoch_step :
      assert property (@(posedge clk) disable iff (!rst_n || !live_q)
                       (now == previous) || (now == previous + 1'b1));

      a_epoch_reset :
      assert property (@(posedge clk) disable iff (!rst_n) !live_q |-> (now == '0));
    end
  endgenerate

  // ==========================================================================
  // Block invariants
  // ==========================================================================

  // --------------------------------------------------------------------------
  // Partitions
  // --------------------------------------------------------------------------
  // While both threads are active no valid line lies outside the half of its
  // thread. The mode register follows the kill of the change by a cycle.
  logic outside_line;

  always_comb begin
    outside_line = 1'b0;
    for (int index = 0; index < LINES; index++) begin
      if (line_valid[index] && (line_thread[index] ? ((index % WAYS) < HALF_WAYS) :
                                                     ((index % WAYS) >= HALF_WAYS))) begin
        outside_line = 1'b1;
      end
    end
  end

  a_partition :
  assert property (@(posedge clk) disable iff (!rst_n) mode_both |-> !outside_line);

  // --------------------------------------------------------------------------
  // No stale install
  // --------------------------------------------------------------------------
  // A run becomes valid only as the head of the queue and only when its
  // ticket equals its thread's epoch after the advances of that cycle.
  wire [EPOCH_W-1:0] commit_epoch = epoch_next[commit_thread*EPOCH_W+:EPOCH_W];

  a_commit_of_head :
  assert property (@(posedge clk) disable iff (!rst_n)
                   commit_valid |-> queue_valid && (commit_thread == queue_thread) &&
                                    (commit_tag == queue_tag) && (commit_entry == queue_entry) &&
                                    (commit_lines == queue_lines) && (view_set == queue_set));

  a_commit_current_ticket :
  assert property (@(posedge clk) disable iff (!rst_n)
                   commit_valid |-> !queue_stale && (queue_ticket == commit_epoch));

  a_commit_observed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   commit_valid == (obs_end_valid && obs_end_commit));

  a_end_commit_with_end :
  assert property (@(posedge clk) disable iff (!rst_n) obs_end_commit |-> obs_end_valid);

  // --------------------------------------------------------------------------
  // Invalidated lines
  // --------------------------------------------------------------------------
  // In the cycle after an invalidation of line L neither set of L holds a
  // valid line of its tag, because the commit of that cycle is stale.
  logic                     inv_q;
  logic [`KX_UC_LINE_W-1:0] inv_line_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inv_q      <= 1'b0;
      inv_line_q <= '0;
    end else begin
      inv_q      <= s_inv_valid;
      inv_line_q <= s_inv_line;
    end
  end

  wire [`KX_UC_WIN_W-1:0] inv_window = {inv_line_q, 1'b0};
  wire [TAG_W-1:0] inv_tag = inv_window[`KX_UC_WIN_W-1:SET_W];
  wire [SET_W-1:0] inv_set_low = inv_window[SET_W-1:0];
  logic inv_survivor;

  always_comb begin
    inv_survivor = 1'b0;
    for (int half = 0; half < 2; half++) begin
      for (int way = 0; way < WAYS; way++) begin
        int index;
        index = (int'(inv_set_low) + half) * WAYS + way;
        if (line_valid[index] && (line_tag[index*TAG_W+:TAG_W] == inv_tag)) begin
          inv_survivor = 1'b1;
        end
      end
    end
  end

  a_invalidated_line_gone :
  assert property (@(posedge clk) disable iff (!rst_n) inv_q |-> !inv_survivor);

  // --------------------------------------------------------------------------
  // RAM port
  // --------------------------------------------------------------------------
  wire [ WAYS-1:0] held = lookup_held | rsp_held;
  wire [SET_W-1:0] write_set = ram_addr[WAY_W+:SET_W];
  wire [WAY_W-1:0] write_way = ram_addr[WAY_W-1:0];

  a_read_on_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rd_grant |-> ram_ce && !ram_we && (ram_addr == rd_addr));

  a_read_only_granted :
  assert property (@(posedge clk) disable iff (!rst_n) (ram_ce && !ram_we) |-> rd_grant);

  a_held_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (ram_ce && ram_we && (write_set == held_set)) |-> !held[write_way]);

  // --------------------------------------------------------------------------
  // Install steps
  // --------------------------------------------------------------------------
  function automatic logic one_half(input logic [WAYS-1:0] ways);
    return (ways != '0) && (((ways & UPPER_HALF) == '0) || ((ways & LOWER_HALF) == '0));
  endfunction

  a_place_one_half :
  assert property (@(posedge clk) disable iff (!rst_n) obs_place_valid |-> one_half(
      obs_place_ways
  ));

  a_evict_one_half :
  assert property (@(posedge clk) disable iff (!rst_n) obs_evict_valid |-> one_half(
      obs_evict_ways
  ));

  a_evict_set_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   obs_evict_valid |-> ({27'd0, obs_evict_set} < SETS));

  a_one_step :
  assert property (@(posedge clk) disable iff (!rst_n) !(obs_evict_valid && obs_place_valid));

endmodule

bind kx_uc_top kx_uc_top_chk #(
    .SETS(SETS)
) u_kx_uc_top_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_req_valid    (s_req_valid),
    .s_req_ready    (s_req_ready),
    .s_req_thread   (s_req_thread),
    .s_req_ftq      (s_req_ftq),
    .s_req_entry    (s_req_entry),
    .s_req_exit     (s_req_exit),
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
    .s_fill_valid   (s_fill_valid),
    .s_fill_thread  (s_fill_thread),
    .s_fill_first   (s_fill_first),
    .s_fill_last    (s_fill_last),
    .s_fill_entry   (s_fill_entry),
    .s_fill_count   (s_fill_count),
    .s_fill_uop_off (s_fill_uop_off),
    .s_fill_end     (s_fill_end),
    .s_inv_valid    (s_inv_valid),
    .s_inv_line     (s_inv_line),
    .s_rdr_valid    (s_rdr_valid),
    .s_rdr_thread   (s_rdr_thread),
    .m_epoch        (m_epoch),
    .s_apb_pready   (s_apb_pready),
    .mode_both      (mode_both),
    .epoch_next     (epoch_next),
    .queue_valid    (queue_valid),
    .queue_thread   (queue_thread),
    .queue_set      (queue_set),
    .queue_tag      (queue_tag),
    .queue_entry    (queue_entry),
    .queue_ticket   (queue_ticket),
    .queue_stale    (queue_stale),
    .queue_lines    (queue_lines),
    .commit_valid   (commit_valid),
    .commit_lines   (commit_lines),
    .commit_thread  (commit_thread),
    .commit_tag     (commit_tag),
    .commit_entry   (commit_entry),
    .view_set       (view_set),
    .rd_grant       (rd_grant),
    .rd_addr        (rd_addr),
    .ram_ce         (ram_ce),
    .ram_we         (ram_we),
    .ram_addr       (ram_addr),
    .held_set       (held_set),
    .lookup_held    (lookup_held),
    .rsp_held       (rsp_held),
    .obs_evict_valid(obs_evict_valid),
    .obs_evict_set  (obs_evict_set),
    .obs_evict_ways (obs_evict_ways),
    .obs_place_valid(obs_place_valid),
    .obs_place_ways (obs_place_ways),
    .obs_end_valid  (obs_end_valid),
    .obs_end_commit (obs_end_commit),
    .line_valid     (u_tag.valid_reg),
    .line_thread    (u_tag.thread_reg),
    .line_tag       (u_tag.tag_reg)
);
