// ============================================================================
// kx_uc_fv_props.sv : Proved properties of kx_uc_top
// ============================================================================

`include "kx_uc_params.vh"

module kx_uc_fv_props #(
    parameter SETS         = 2,
    parameter FILL_RUNS    = 2,
    parameter SHADOW_DEPTH = 12
) (
    input logic clk,
    input logic rst_n,

    // Request and response ports
    input logic                    s_req_valid,
    input logic                    s_req_ready,
    input logic                    s_req_thread,
    input logic [`KX_UC_FTQ_W-1:0] s_req_ftq,
    input logic                    m_rsp_valid,
    input logic                    m_rsp_ready,
    input logic                    m_rsp_thread,
    input logic [`KX_UC_FTQ_W-1:0] m_rsp_ftq,
    input logic                    m_rsp_hit,
    input logic                    m_rsp_last,
    input logic [`KX_UC_END_W-1:0] m_rsp_end,

    // Control ports
    input logic                                     s_rdr_valid,
    input logic                                     s_rdr_thread,
    input logic                                     s_inv_valid,
    input logic [                `KX_UC_LINE_W-1:0] s_inv_line,
    input logic                                     s_flush_valid,
    input logic                                     s_flush_all,
    input logic                                     s_flush_thread,
    input logic [`KX_UC_THREADS*`KX_UC_EPOCH_W-1:0] m_epoch,
    input logic                                     s_apb_psel,
    input logic                                     s_apb_penable,
    input logic                                     s_apb_pwrite,
    input logic [                `KX_UC_APB_AW-1:0] s_apb_paddr,
    input logic [                `KX_UC_APB_DW-1:0] s_apb_pwdata,

    // Line metadata
    input logic [                            SETS*`KX_UC_WAYS-1:0] line_valid,
    input logic [                            SETS*`KX_UC_WAYS-1:0] line_thread,
    input logic [SETS*`KX_UC_WAYS*(`KX_UC_WIN_W-$clog2(SETS))-1:0] line_tag,
    input logic [               SETS*`KX_UC_WAYS*`KX_UC_OFF_W-1:0] line_entry,
    input logic [              SETS*`KX_UC_WAYS*`KX_UC_PART_W-1:0] line_part,
    input logic [                            SETS*`KX_UC_WAYS-1:0] line_last,

    // Install commit, RAM write and lookup compare
    input logic                                 commit_valid,
    input logic                                 commit_thread,
    input logic [            `KX_UC_PART_W-1:0] commit_lines,
    input logic [           `KX_UC_EPOCH_W-1:0] queue_ticket,
    input logic                                 ram_we,
    input logic [$clog2(SETS)+`KX_UC_WAY_W-1:0] ram_addr,
    input logic                                 cmp_hit,
    input logic [             `KX_UC_PARTS-1:0] cmp_need,
    input logic [`KX_UC_PARTS*`KX_UC_WAY_W-1:0] cmp_way,
    input logic [             $clog2(SETS)-1:0] cmp_set,

    // Completed runs and the install queue head
    input logic                                                 fill_complete,
    input logic [((FILL_RUNS > 1) ? $clog2(FILL_RUNS) : 1)-1:0] fill_header,
    input logic [((FILL_RUNS > 1) ? $clog2(FILL_RUNS) : 1)-1:0] head_header,
    input logic [                                FILL_RUNS-1:0] header_thread,

    // A request is in the lookup pipeline or the response queue
    input logic pipe_busy
);

  localparam SET_W = $clog2(SETS);
  localparam TAG_W = `KX_UC_WIN_W - SET_W;
  localparam WAYS = `KX_UC_WAYS;
  localparam WAY_W = `KX_UC_WAY_W;
  localparam HALF_WAYS = `KX_UC_HALF_WAYS;
  localparam PARTS = `KX_UC_PARTS;
  localparam PART_W = `KX_UC_PART_W;
  localparam OFF_W = `KX_UC_OFF_W;
  localparam FTQ_W = `KX_UC_FTQ_W;
  localparam EPOCH_W = `KX_UC_EPOCH_W;
  localparam LINES = SETS * WAYS;
  localparam DEPTH_W = $clog2(SHADOW_DEPTH + 1);

  // ==========================================================================
  // Mode and epochs from the ports
  // ==========================================================================
  // CTRL.ACTIVE as written, the mode that it gives and the mode of the cycle
  // before, against which a change acts
  logic [1:0] active_model;
  logic both_prev, owner_prev;
  wire ctrl_write = s_apb_psel && s_apb_penable && s_apb_pwrite && (s_apb_paddr[11:2] == 10'h001);
  wire both_now = (active_model[0] == active_model[1]);
  wire owner_now = active_model[1] && !both_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_model <= 2'b11;
      both_prev    <= 1'b1;
      owner_prev   <= 1'b0;
    end else begin
      if (ctrl_write) active_model <= s_apb_pwdata[2:1];
      both_prev  <= both_now;
      owner_prev <= owner_now;
    end
  end

  wire to_both = both_now && !both_prev;
  wire new_owner = !both_now && (both_prev || (owner_prev != owner_now));
  wire [1:0] flushed = {
    s_flush_valid && (s_flush_all || s_flush_thread),
    s_flush_valid && (s_flush_all || !s_flush_thread)
  };
  wire [1:0] lost = {new_owner && !owner_now, new_owner && owner_now};
  wire [1:0] advance = {2{s_inv_valid || to_both}} | flushed | lost;

  logic [EPOCH_W-1:0] epoch_model[0:1];
  wire [EPOCH_W-1:0] epoch_model_next[0:1];
  assign epoch_model_next[0] = epoch_model[0] + {{(EPOCH_W - 1) {1'b0}}, advance[0]};
  assign epoch_model_next[1] = epoch_model[1] + {{(EPOCH_W - 1) {1'b0}}, advance[1]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_model[0] <= '0;
      epoch_model[1] <= '0;
    end else begin
      epoch_model[0] <= epoch_model_next[0];
      epoch_model[1] <= epoch_model_next[1];
    end
  end

  // ==========================================================================
  // Line fields
  // ==========================================================================
  function automatic [TAG_W-1:0] tag_of(input integer index);
    tag_of = line_tag[index*TAG_W+:TAG_W];
  endfunction

  function automatic [1+TAG_W+OFF_W-1:0] key_of(input integer index);
    key_of = {line_thread[index], line_tag[index*TAG_W+:TAG_W], line_entry[index*OFF_W+:OFF_W]};
  endfunction

  function automatic [PART_W-1:0] part_of(input integer index);
    part_of = line_part[index*PART_W+:PART_W];
  endfunction

  // ==========================================================================
  // Partitions, keys and runs
  // ==========================================================================
  logic partition_ok, unique_ok, whole_ok, half_ok;
  logic below, above;
  integer set, way, other;

  always_comb begin
    partition_ok = 1'b1;
    unique_ok = 1'b1;
    whole_ok = 1'b1;
    half_ok = 1'b1;
    below = 1'b1;
    above = 1'b1;
    for (set = 0; set < SETS; set = set + 1) begin
      for (way = 0; way < WAYS; way = way + 1) begin
        if (line_valid[set*WAYS+way]) begin
          // own half
          if (line_thread[set*WAYS+way] != (way >= HALF_WAYS)) partition_ok = 1'b0;

          // a run of parts 0 up to its last
          if (part_of(set * WAYS + way) > 2'd2) whole_ok = 1'b0;
          below = (part_of(set * WAYS + way) == 2'd0);
          above = line_last[set*WAYS+way];
          for (other = 0; other < WAYS; other = other + 1) begin
            if (line_valid[set*WAYS+other] && key_of(
                    set * WAYS + other
                ) == key_of(
                    set * WAYS + way
                )) begin
              if (part_of(
                      set * WAYS + other
                  ) + 2'd1 == part_of(
                      set * WAYS + way
                  ) && !line_last[set*WAYS+other])
                below = 1'b1;
              if (part_of(set * WAYS + other) == part_of(set * WAYS + way) + 2'd1) above = 1'b1;
            end
          end
          if (!below || !above) whole_ok = 1'b0;

          for (other = way + 1; other < WAYS; other = other + 1) begin
            if (line_valid[set*WAYS+other] && key_of(
                    set * WAYS + other
                ) == key_of(
                    set * WAYS + way
                )) begin
              if (part_of(set * WAYS + other) == part_of(set * WAYS + way)) unique_ok = 1'b0;
              if ((other >= HALF_WAYS) != (way >= HALF_WAYS)) half_ok = 1'b0;
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Invalidated lines
  // ==========================================================================
  // The two windows of line L are the sets whose upper index bits are the
  // low line bits, and their tag is the rest of L.
  function automatic logic line_present(input [`KX_UC_LINE_W-1:0] line);
    integer s, w, b;
    logic [SET_W-1:0] set_id;
    logic [SET_W-1:0] pair_id;
    line_present = 1'b0;
    pair_id = '0;
    for (b = 0; b < SET_W - 1; b = b + 1) pair_id[b] = line[b];
    for (s = 0; s < SETS; s = s + 1) begin
      set_id = s[SET_W-1:0];
      for (w = 0; w < WAYS; w = w + 1) begin
        if (line_valid[s*WAYS+w] && (tag_of(
                s * WAYS + w
            ) == line[`KX_UC_LINE_W-1:SET_W-1]) && ((set_id >> 1) == pair_id))
          line_present = 1'b1;
      end
    end
  endfunction

  logic                     inv_last;
  logic [`KX_UC_LINE_W-1:0] inv_line_last;
  always_ff @(posedge clk) begin
    if (!rst_n) inv_last <= 1'b0;
    else inv_last <= s_inv_valid;
    inv_line_last <= s_inv_line;
  end

  wire inv_gone_ok = !inv_last || !line_present(inv_line_last);

  // ==========================================================================
  // Epochs and commits
  // ==========================================================================
  wire epoch_ok = (m_epoch == {epoch_model[1], epoch_model[0]});
  wire stale_ok = !commit_valid || (queue_ticket == epoch_model_next[commit_thread]);

  // A run's thread has advanced since the run completed, counted from the
  // cycle after its last beat, which saw the advances of its own cycle
  logic [FILL_RUNS-1:0] moved;
  always_ff @(posedge clk) begin
    integer h;
    if (!rst_n) begin
      moved <= '0;
    end else begin
      for (h = 0; h < FILL_RUNS; h = h + 1) moved[h] <= moved[h] || advance[header_thread[h]];
      if (fill_complete) moved[fill_header] <= 1'b0;
    end
  end

  wire fresh_ok = !commit_valid || !(moved[head_header] || advance[commit_thread]);

  // ==========================================================================
  // Request shadow
  // ==========================================================================
  // One entry per accepted request that is not squashed and whose last
  // response has not completed, in acceptance order from entry 0. The compare
  // in the cycle after acceptance records the hit, its parts and its ways.
  logic [SHADOW_DEPTH-1:0] sh_valid;
  logic [SHADOW_DEPTH-1:0] sh_thread;
  logic [FTQ_W-1:0] sh_ftq[0:SHADOW_DEPTH-1];
  logic [SHADOW_DEPTH-1:0] sh_seen;
  logic [SHADOW_DEPTH-1:0] sh_hit;
  logic [PARTS-1:0] sh_need[0:SHADOW_DEPTH-1];
  logic [PARTS*WAY_W-1:0] sh_way[0:SHADOW_DEPTH-1];
  logic [SET_W-1:0] sh_set[0:SHADOW_DEPTH-1];
  logic [1:0] sh_done[0:SHADOW_DEPTH-1];
  logic accepted_last;

  wire handshake = m_rsp_valid && m_rsp_ready;
  wire accept = s_req_valid && s_req_ready && !(s_rdr_valid && (s_rdr_thread == s_req_thread));

  // Compare of the request accepted last cycle, the only entry not yet
  // seen, if it is still in flight
  logic compare_live;
  always_comb begin
    integer e;
    compare_live = 1'b0;
    for (e = 0; e < SHADOW_DEPTH; e = e + 1)
    if (accepted_last && sh_valid[e] && !sh_seen[e]) compare_live = 1'b1;
  end

  // Parts of a request still to be returned
  function automatic [1:0] parts_of(input [PARTS-1:0] need);
    parts_of = need[2] ? 2'd3 : need[1] ? 2'd2 : 2'd1;
  endfunction

  // Entries after this cycle, packed in order
  logic [DEPTH_W-1:0] sh_count;
  logic shadow_full;
  always_comb begin
    integer e;
    sh_count = '0;
    for (e = 0; e < SHADOW_DEPTH; e = e + 1)
    sh_count = sh_count + {{(DEPTH_W - 1) {1'b0}}, sh_valid[e]};
  end
  assign shadow_full = (sh_count == SHADOW_DEPTH);

  always_ff @(posedge clk) begin
    integer e, position;
    logic keep;
    if (!rst_n) begin
      sh_valid      <= '0;
      accepted_last <= 1'b0;
    end else begin
      position = 0;
      for (e = 0; e < SHADOW_DEPTH; e = e + 1) begin
        keep = sh_valid[e] && !(e == 0 && handshake && m_rsp_last) &&
               !(s_rdr_valid && sh_thread[e] == s_rdr_thread);
        if (keep) begin
          sh_valid[position]  <= 1'b1;
          sh_thread[position] <= sh_thread[e];
          sh_ftq[position]    <= sh_ftq[e];
          sh_seen[position]   <= sh_seen[e];
          sh_hit[position]    <= sh_hit[e];
          sh_need[position]   <= sh_need[e];
          sh_way[position]    <= sh_way[e];
          sh_set[position]    <= sh_set[e];
          sh_done[position]   <= sh_done[e] + {1'b0, (e == 0 && handshake)};
          if (accepted_last && !sh_seen[e]) begin
            sh_seen[position] <= 1'b1;
            sh_hit[position]  <= cmp_hit;
            sh_need[position] <= cmp_need & {PARTS{cmp_hit}};
            sh_way[position]  <= cmp_way;
            sh_set[position]  <= cmp_set;
          end
          position = position + 1;
        end
      end
      if (accept && position < SHADOW_DEPTH) begin
        sh_valid[position]  <= 1'b1;
        sh_thread[position] <= s_req_thread;
        sh_ftq[position]    <= s_req_ftq;
        sh_seen[position]   <= 1'b0;
        sh_hit[position]    <= 1'b0;
        sh_need[position]   <= '0;
        sh_done[position]   <= 2'd0;
        position = position + 1;
      end
      for (e = 0; e < SHADOW_DEPTH; e = e + 1) if (e >= position) sh_valid[e] <= 1'b0;
      accepted_last <= accept;
    end
  end

  // ==========================================================================
  // Response checks
  // ==========================================================================
  // A response belongs to the oldest request in flight, matches its compare
  // and is last exactly at its last needed part. No request is left over
  // when the design holds none.
  wire rsp_head_ok = !m_rsp_valid ||
      (sh_valid[0] && sh_seen[0] && sh_thread[0] == m_rsp_thread && sh_ftq[0] == m_rsp_ftq);
  wire rsp_parts_ok = !m_rsp_valid || !sh_valid[0] ||
      ((m_rsp_hit == sh_hit[0]) &&
       (m_rsp_last == (!sh_hit[0] || (sh_done[0] + 2'd1 == parts_of(
      sh_need[0]
  )))));
  wire rsp_drain_ok = pipe_busy || !sh_valid[0];
  wire rsp_room_ok = !(accept && shadow_full);

  // Fields stay until the handshake unless the response is squashed
  logic hold_last;
  logic thread_last;
  logic [FTQ_W-1:0] ftq_last;
  logic hit_last;
  logic last_last;
  logic [`KX_UC_END_W-1:0] end_last;
  always_ff @(posedge clk) begin
    if (!rst_n) hold_last <= 1'b0;
    else hold_last <= m_rsp_valid && !m_rsp_ready && !(s_rdr_valid && s_rdr_thread == m_rsp_thread);
    thread_last <= m_rsp_thread;
    ftq_last    <= m_rsp_ftq;
    hit_last    <= m_rsp_hit;
    last_last   <= m_rsp_last;
    end_last    <= m_rsp_end;
  end
  // The end offset is left out of the proof, because it would draw the RAM
  // contents into the model.
  wire rsp_stable_ok = !hold_last || (m_rsp_valid && m_rsp_thread == thread_last &&
                                      m_rsp_ftq == ftq_last && m_rsp_hit == hit_last &&
                                      m_rsp_last == last_last);

  // ==========================================================================
  // Held ways
  // ==========================================================================
  // A way is held from the compare of its part to the handshake of its
  // response, or until the squash of its request takes effect.
  logic [WAYS-1:0] held_ways;
  wire [SET_W-1:0] write_set = ram_addr[WAY_W+:SET_W];
  wire [WAY_W-1:0] write_way = ram_addr[WAY_W-1:0];
  always_comb begin
    integer e, k;
    held_ways = '0;
    for (e = 0; e < SHADOW_DEPTH; e = e + 1)
    for (k = 0; k < PARTS; k = k + 1)
    if (sh_valid[e] && sh_seen[e] && sh_need[e][k] && k >= sh_done[e] && sh_set[e] == write_set)
      held_ways[sh_way[e][k*WAY_W+:WAY_W]] = 1'b1;
    for (k = 0; k < PARTS; k = k + 1)
    if (compare_live && cmp_hit && cmp_need[k] && cmp_set == write_set)
      held_ways[cmp_way[k*WAY_W+:WAY_W]] = 1'b1;
  end

  wire held_ok = !ram_we || !held_ways[write_way];

  // ==========================================================================
  // Proof assertions
  // ==========================================================================
`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
`ifdef FV_P_PARTITION
      p_partition : assert (!(both_now && both_prev) || partition_ok);
`endif
`ifdef FV_P_UNIQUE
      p_unique : assert (unique_ok);
`endif
`ifdef FV_P_WHOLE
      p_whole : assert (whole_ok);
      p_run_half : assert (half_ok);
`endif
`ifdef FV_P_INV
      p_inv_gone : assert (inv_gone_ok);
`endif
`ifdef FV_P_STALE
      p_epoch : assert (epoch_ok);
      p_stale : assert (stale_ok);
`endif
`ifdef FV_P_FRESH
      p_fresh : assert (fresh_ok);
`endif
`ifdef FV_P_RSP
      p_rsp_head : assert (rsp_head_ok);
      p_rsp_parts : assert (rsp_parts_ok);
      p_rsp_drain : assert (rsp_drain_ok);
      p_rsp_room : assert (rsp_room_ok);
      p_rsp_stable : assert (rsp_stable_ok);
`endif
`ifdef FV_P_HELD
      p_held : assert (held_ok);
`endif
    end
  end

  // Reach
  // Each goal shows that the input rules leave the traffic that a property
  // is about, so that no proof passes for want of it.
  always_comb begin
    if (rst_n) begin
`ifdef FV_COVER_PORT
      r_inv_kill : cover (s_inv_valid && line_present(s_inv_line));
      r_squash : cover (s_rdr_valid && sh_valid[0] && sh_seen[0] && sh_thread[0] == s_rdr_thread);
      r_write_held_set : cover (ram_we && held_ways != '0);
`endif
`ifdef FV_COVER_RUN
      r_commit_three : cover (commit_valid && commit_lines == 2'd3 && both_now && both_prev);
      r_third_part : cover (handshake && sh_valid[0] && sh_done[0] == 2'd2);
      r_mode_kill : cover (to_both && !partition_ok);
`endif
    end
  end
`else

  // ==========================================================================
  // Simulation assertions
  // ==========================================================================
  a_partition :
  assert property (@(posedge clk) disable iff (!rst_n) both_now && $past(
      both_now
  ) |-> partition_ok);
  a_unique :
  assert property (@(posedge clk) disable iff (!rst_n) unique_ok);
  a_whole :
  assert property (@(posedge clk) disable iff (!rst_n) whole_ok);
  a_run_half :
  assert property (@(posedge clk) disable iff (!rst_n) half_ok);
  a_inv_gone :
  assert property (@(posedge clk) disable iff (!rst_n) s_inv_valid |=> !line_present(
      $past(s_inv_line)
  ));
  a_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_ok);
  a_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid |-> queue_ticket == epoch_model_next[commit_thread]);
  a_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid |-> !moved[head_header] && !advance[commit_thread]);
  a_rsp_head :
  assert property (@(posedge clk) disable iff (!rst_n) m_rsp_valid |-> rsp_head_ok);
  a_rsp_parts :
  assert property (@(posedge clk) disable iff (!rst_n) m_rsp_valid |-> rsp_parts_ok);
  a_rsp_drain :
  assert property (@(posedge clk) disable iff (!rst_n) !pipe_busy |-> !sh_valid[0]);
  a_rsp_room :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !shadow_full);
  a_rsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rsp_valid && !m_rsp_ready && !(s_rdr_valid && s_rdr_thread == m_rsp_thread)
      |=> m_rsp_valid && $stable(
      m_rsp_thread
  ) && $stable(
      m_rsp_ftq
  ) && $stable(
      m_rsp_hit
  ) && $stable(
      m_rsp_last
  ) && $stable(
      m_rsp_end
  ));
  a_held :
  assert property (@(posedge clk) disable iff (!rst_n) ram_we |-> !held_ways[write_way]);
`endif

endmodule

bind kx_uc_top kx_uc_fv_props #(
    .SETS     (SETS),
    .FILL_RUNS(FILL_RUNS)
) u_fv_props (
    .clk(clk),
    .rst_n(rst_n),
    .s_req_valid(s_req_valid),
    .s_req_ready(s_req_ready),
    .s_req_thread(s_req_thread),
    .s_req_ftq(s_req_ftq),
    .m_rsp_valid(m_rsp_valid),
    .m_rsp_ready(m_rsp_ready),
    .m_rsp_thread(m_rsp_thread),
    .m_rsp_ftq(m_rsp_ftq),
    .m_rsp_hit(m_rsp_hit),
    .m_rsp_last(m_rsp_last),
    .m_rsp_end(m_rsp_end),
    .s_rdr_valid(s_rdr_valid),
    .s_rdr_thread(s_rdr_thread),
    .s_inv_valid(s_inv_valid),
    .s_inv_line(s_inv_line),
    .s_flush_valid(s_flush_valid),
    .s_flush_all(s_flush_all),
    .s_flush_thread(s_flush_thread),
    .m_epoch(m_epoch),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_paddr(s_apb_paddr),
    .s_apb_pwdata(s_apb_pwdata),
    .line_valid(u_tag.valid_reg),
    .line_thread(u_tag.thread_reg),
    .line_tag(u_tag.tag_reg),
    .line_entry(u_tag.entry_reg),
    .line_part(u_tag.part_reg),
    .line_last(u_tag.last_reg),
    .commit_valid(commit_valid),
    .commit_thread(commit_thread),
    .commit_lines(commit_lines),
    .queue_ticket(queue_ticket),
    .ram_we(ram_we),
    .ram_addr(ram_addr),
    .cmp_hit(cmp_hit),
    .cmp_need(cmp_need),
    .cmp_way(cmp_way),
    .cmp_set(cmp_set),
    .fill_complete(u_fill.complete),
    .fill_header(u_fill.accept_header),
    .head_header(u_fill.head_header),
    .header_thread(u_fill.hdr_thread_reg),
    .pipe_busy    (u_lookup.l1_valid_reg || (|u_lookup.slot_valid_reg) || u_lookup.l3_valid_reg ||
                   (|u_rsp.entry_valid_reg))
);
