// ============================================================================
// kx_uc_fv_inv.sv : Strengthening invariants of the Kalix-UC proofs
// ============================================================================

`include "kx_uc_params.vh"

module kx_uc_fv_inv #(
    parameter SETS      = 2,
    parameter FILL_RUNS = 2
) (
    input logic clk,
    input logic rst_n
);

  localparam SET_W = $clog2(SETS);
  localparam WAYS = `KX_UC_WAYS;
  localparam WAY_W = `KX_UC_WAY_W;
  localparam HALF_WAYS = `KX_UC_HALF_WAYS;
  localparam TAG_W = `KX_UC_WIN_W - SET_W;
  localparam OFF_W = `KX_UC_OFF_W;
  localparam EPOCH_W = `KX_UC_EPOCH_W;
  localparam HDR_IDX_W = (FILL_RUNS > 1) ? $clog2(FILL_RUNS) : 1;

  // Assembly and install states
  localparam [1:0] ASM_OPEN = 2'd1;
  localparam [1:0] INS_STEP = 2'd0;
  localparam [1:0] INS_WRITE = 2'd1;
  localparam [1:0] INS_END = 2'd2;

  // ==========================================================================
  // Register, mode and epoch copies against the port model
  // ==========================================================================
`ifdef FV_I_MODE
  always_comb begin
    if (rst_n) begin
      i_active : assert (u_regs.ctrl_reg[2:1] == u_fv_props.active_model);
      i_mode_both : assert (u_inval.mode_both_reg == u_fv_props.both_prev);
      i_mode_owner : assert (u_inval.mode_owner_reg == u_fv_props.owner_prev);
      i_epoch :
      assert (u_inval.epoch_reg == {u_fv_props.epoch_model[1], u_fv_props.epoch_model[0]});
    end
  end
`endif

  // ==========================================================================
  // Install queue and open runs of the fill buffer
  // ==========================================================================
`ifdef FV_I_QUEUE
  function automatic [HDR_IDX_W-1:0] queued(input integer position);
    integer slot;
    slot = u_fill.queue_head_reg + position;
    if (slot >= FILL_RUNS) slot = slot - FILL_RUNS;
    queued = u_fill.queue_index_reg[slot];
  endfunction

  logic queue_ok;
  always_comb begin
    integer i, j, t;
    queue_ok = (u_fill.queue_count_reg <= FILL_RUNS);
    i = u_fill.queue_head_reg + u_fill.queue_count_reg;
    if (i >= FILL_RUNS) i = i - FILL_RUNS;
    if (u_fill.queue_tail_reg != i) queue_ok = 1'b0;
    if (u_fill.queue_head_reg >= FILL_RUNS) queue_ok = 1'b0;
    for (i = 0; i < FILL_RUNS; i = i + 1) begin
      if (i < u_fill.queue_count_reg) begin
        if (!u_fill.hdr_valid_reg[queued(i)]) queue_ok = 1'b0;
        if (u_fill.hdr_lines_reg[queued(i)] == 2'd0) queue_ok = 1'b0;
        for (j = i + 1; j < FILL_RUNS; j = j + 1)
        if (j < u_fill.queue_count_reg && queued(i) == queued(j)) queue_ok = 1'b0;
        for (t = 0; t < 2; t = t + 1)
        if (u_fill.asm_state_reg[t] == ASM_OPEN && u_fill.asm_header_reg[t] == queued(i))
          queue_ok = 1'b0;
      end
    end
    for (t = 0; t < 2; t = t + 1) begin
      if (u_fill.asm_state_reg[t] == 2'd3) queue_ok = 1'b0;
      if (u_fill.asm_state_reg[t] == ASM_OPEN) begin
        if (!u_fill.hdr_valid_reg[u_fill.asm_header_reg[t]]) queue_ok = 1'b0;
        if (u_fill.hdr_thread_reg[u_fill.asm_header_reg[t]] != t) queue_ok = 1'b0;
        if (u_fill.asm_lines_reg[t] == 2'd0) queue_ok = 1'b0;
        if (u_fill.hdr_lines_reg[u_fill.asm_header_reg[t]] != u_fill.asm_lines_reg[t])
          queue_ok = 1'b0;
        if (u_fill.asm_header_reg[t] >= FILL_RUNS) queue_ok = 1'b0;
      end
    end
    if (u_fill.asm_state_reg[0] == ASM_OPEN && u_fill.asm_state_reg[1] == ASM_OPEN &&
        u_fill.asm_header_reg[0] == u_fill.asm_header_reg[1])
      queue_ok = 1'b0;
  end

  always_comb begin
    if (rst_n) i_queue : assert (queue_ok);
  end
`endif

  // ==========================================================================
  // Install targets
  // ==========================================================================
  // From its place step to its end an install owns distinct free ways of one
  // half of its set, and no line of its key is valid there. Placed under
  // both-active mode, the ways lie in the half of its thread, and a change of
  // mode after the place step has advanced the run's epoch.
`ifdef FV_I_INSTALL
  wire [1:0] state = u_install.state_reg;
  wire placed = (state == INS_WRITE) || (state == INS_END);
  wire [SET_W-1:0] run_set = u_fill.queue_set_reg;
  wire [SET_W-1:0] head_set = u_fill.hdr_addr_reg[u_fill.head_header][SET_W-1:0];
  wire [1:0] lines = u_fill.queue_lines;
  wire [EPOCH_W-1:0] run_epoch = u_inval.epoch_reg[u_fill.queue_thread*EPOCH_W+:EPOCH_W];

  logic [WAY_W-1:0] target[0:2];
  assign target[0] = u_install.target_way_reg[0*WAY_W+:WAY_W];
  assign target[1] = u_install.target_way_reg[1*WAY_W+:WAY_W];
  assign target[2] = u_install.target_way_reg[2*WAY_W+:WAY_W];

  logic install_ok;
  always_comb begin
    integer p, q, w;
    install_ok = 1'b1;
    if (state != INS_STEP && !u_fill.queue_valid) install_ok = 1'b0;
    if (state != INS_STEP && state != INS_WRITE && state != INS_END) install_ok = 1'b0;
    if (u_fill.queue_valid && run_set != head_set) install_ok = 1'b0;
    if (placed) begin
      if (state == INS_WRITE && u_install.part_reg >= lines) install_ok = 1'b0;
      if (state == INS_END && u_install.part_reg != lines) install_ok = 1'b0;
      for (p = 0; p < 3; p = p + 1) begin
        if (p < lines) begin
          if (u_tag.valid_reg[run_set*WAYS+target[p]]) install_ok = 1'b0;
          if (target[p][2] != target[0][2]) install_ok = 1'b0;
          for (q = p + 1; q < 3; q = q + 1)
          if (q < lines && target[p] == target[q]) install_ok = 1'b0;
          if (u_inval.mode_both_reg && run_epoch == u_fill.queue_ticket &&
              target[p][2] != u_fill.queue_thread)
            install_ok = 1'b0;
        end
      end
      for (w = 0; w < WAYS; w = w + 1)
      if (u_tag.valid_reg[run_set*WAYS+w] &&
          u_tag.thread_reg[run_set*WAYS+w] == u_fill.queue_thread &&
          u_tag.tag_reg[(run_set*WAYS+w)*TAG_W+:TAG_W] == u_fill.queue_tag &&
          u_tag.entry_reg[(run_set*WAYS+w)*OFF_W+:OFF_W] == u_fill.queue_entry)
        install_ok = 1'b0;
    end
    if (state == INS_END && u_fill.queue_ticket != run_epoch &&
        u_fill.queue_ticket + 1'b1 != run_epoch)
      install_ok = 1'b0;
  end

  always_comb begin
    if (rst_n) i_install : assert (install_ok);
  end
`endif

  // ==========================================================================
  // Line properties used by one another
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
`ifdef FV_I_UNIQUE
      i_unique : assert (u_fv_props.unique_ok);
`endif
`ifdef FV_I_HALF
      i_run_half : assert (u_fv_props.half_ok);
`endif
    end
  end

  // ==========================================================================
  // Requests in flight against the request shadow
  // ==========================================================================
  // Walking the design from the oldest response entry through L3 and the
  // slots to L1 gives the shadow's requests in order, each with its parts
  // still to be returned, their set and their ways.
`ifdef FV_I_RSP
  localparam SHADOW_DEPTH = 12;
  localparam FTQ_W = `KX_UC_FTQ_W;
  localparam SLOTS = `KX_UC_IQ_DEPTH + 1;
  localparam SLOT_FTQ_LSB = 1;
  localparam SLOT_SET_LSB = SLOT_FTQ_LSB + FTQ_W;
  localparam SLOT_HIT_LSB = SLOT_SET_LSB + SET_W;
  localparam SLOT_NEED_LSB = SLOT_HIT_LSB + 1;
  localparam SLOT_WAY_LSB = SLOT_NEED_LSB + 3;
  localparam SLOT_W = SLOT_WAY_LSB + 3 * WAY_W + `KX_UC_END_W + OFF_W;
  localparam ENTRY_FTQ_LSB = 1;
  localparam ENTRY_HIT_LSB = ENTRY_FTQ_LSB + FTQ_W;
  localparam ENTRY_LAST_LSB = ENTRY_HIT_LSB + 1;
  localparam ENTRY_SET_LSB = ENTRY_LAST_LSB + 1 + `KX_UC_CNT_W + `KX_UC_END_W;
  localparam ENTRY_WAY_LSB = ENTRY_SET_LSB + SET_W;
  localparam ENTRY_W = ENTRY_WAY_LSB + WAY_W + `KX_UC_UOPS * (OFF_W + `KX_UC_UOP_W);

  function automatic integer parts_of(input [2:0] need);
    parts_of = need[2] ? 3 : need[1] ? 2 : 1;
  endfunction

  logic rsp_map_ok;
  always_comb begin
    integer j, s, e, i, index, earlier, position, remaining;
    logic thread, hit, last;
    logic [  FTQ_W-1:0] ftq;
    logic [  SET_W-1:0] set;
    logic [  WAY_W-1:0] way;
    logic [        2:0] need;
    logic [3*WAY_W-1:0] ways;
    rsp_map_ok = 1'b1;
    index = 0;
    earlier = 0;

    // packed from entry 0
    for (j = 1; j < `KX_UC_RSP_DEPTH; j = j + 1)
    if (u_rsp.entry_valid_reg[j] && !u_rsp.entry_valid_reg[j-1]) rsp_map_ok = 1'b0;
    for (s = 1; s < SLOTS; s = s + 1)
    if (u_lookup.slot_valid_reg[s] && !u_lookup.slot_valid_reg[s-1]) rsp_map_ok = 1'b0;
    for (e = 1; e < SHADOW_DEPTH; e = e + 1)
    if (u_fv_props.sh_valid[e] && !u_fv_props.sh_valid[e-1]) rsp_map_ok = 1'b0;
    if (u_rsp.free_reg != `KX_UC_RSP_DEPTH - $countones(u_rsp.entry_valid_reg)) rsp_map_ok = 1'b0;
    if (u_lookup.ready_reg && u_lookup.slot_valid_reg[1]) rsp_map_ok = 1'b0;
    if (u_lookup.l1_valid_reg && u_lookup.slot_valid_reg[2]) rsp_map_ok = 1'b0;
    if ($countones(u_rsp.entry_valid_reg) + u_lookup.l3_valid_reg > `KX_UC_RSP_DEPTH)
      rsp_map_ok = 1'b0;

    // response entries, then L3
    for (j = 0; j <= `KX_UC_RSP_DEPTH; j = j + 1) begin
      if (j < `KX_UC_RSP_DEPTH) begin
        thread = u_rsp.entry_data_reg[j*ENTRY_W];
        ftq    = u_rsp.entry_data_reg[j*ENTRY_W+ENTRY_FTQ_LSB+:FTQ_W];
        hit    = u_rsp.entry_data_reg[j*ENTRY_W+ENTRY_HIT_LSB];
        last   = u_rsp.entry_data_reg[j*ENTRY_W+ENTRY_LAST_LSB];
        set    = u_rsp.entry_data_reg[j*ENTRY_W+ENTRY_SET_LSB+:SET_W];
        way    = u_rsp.entry_data_reg[j*ENTRY_W+ENTRY_WAY_LSB+:WAY_W];
      end else begin
        thread = u_lookup.l3_thread_reg;
        ftq    = u_lookup.l3_ftq_reg;
        hit    = u_lookup.l3_hit_reg;
        last   = u_lookup.l3_last_reg;
        set    = u_lookup.l3_set_reg;
        way    = u_lookup.l3_way_reg;
      end
      if ((j < `KX_UC_RSP_DEPTH) ? u_rsp.entry_valid_reg[j] : u_lookup.l3_valid_reg) begin
        if (index >= SHADOW_DEPTH) begin
          rsp_map_ok = 1'b0;
        end else begin
          position = u_fv_props.sh_done[index] + earlier;
          if (!u_fv_props.sh_valid[index] || !u_fv_props.sh_seen[index]) rsp_map_ok = 1'b0;
          if (u_fv_props.sh_thread[index] != thread || u_fv_props.sh_ftq[index] != ftq)
            rsp_map_ok = 1'b0;
          if (u_fv_props.sh_hit[index] != hit) rsp_map_ok = 1'b0;
          if (position >= parts_of(u_fv_props.sh_need[index])) rsp_map_ok = 1'b0;
          if (last != (position + 1 == parts_of(u_fv_props.sh_need[index]))) rsp_map_ok = 1'b0;
          if (hit && (set != u_fv_props.sh_set[index] ||
                      way != u_fv_props.sh_way[index][(position%3)*WAY_W+:WAY_W]))
            rsp_map_ok = 1'b0;
          if (last) begin
            index   = index + 1;
            earlier = 0;
          end else begin
            earlier = earlier + 1;
          end
        end
      end
    end

    // slots, each holding the rest of one request
    for (s = 0; s < SLOTS; s = s + 1) begin
      thread = u_lookup.slot_data_reg[s*SLOT_W];
      ftq    = u_lookup.slot_data_reg[s*SLOT_W+SLOT_FTQ_LSB+:FTQ_W];
      set    = u_lookup.slot_data_reg[s*SLOT_W+SLOT_SET_LSB+:SET_W];
      hit    = u_lookup.slot_data_reg[s*SLOT_W+SLOT_HIT_LSB];
      need   = u_lookup.slot_data_reg[s*SLOT_W+SLOT_NEED_LSB+:3];
      ways   = u_lookup.slot_data_reg[s*SLOT_W+SLOT_WAY_LSB+:3*WAY_W];
      if (u_lookup.slot_valid_reg[s]) begin
        if (index >= SHADOW_DEPTH) begin
          rsp_map_ok = 1'b0;
        end else begin
          remaining = parts_of(need);
          position  = u_fv_props.sh_done[index] + earlier;
          if (!u_fv_props.sh_valid[index] || !u_fv_props.sh_seen[index]) rsp_map_ok = 1'b0;
          if (u_fv_props.sh_thread[index] != thread || u_fv_props.sh_ftq[index] != ftq)
            rsp_map_ok = 1'b0;
          if (u_fv_props.sh_hit[index] != hit) rsp_map_ok = 1'b0;
          if (position + remaining != parts_of(u_fv_props.sh_need[index])) rsp_map_ok = 1'b0;
          if (hit) begin
            if (!need[0] || (need[2] && !need[1])) rsp_map_ok = 1'b0;
            if (set != u_fv_props.sh_set[index]) rsp_map_ok = 1'b0;
            for (i = 0; i < 3; i = i + 1)
            if (i < remaining &&
                ways[i*WAY_W+:WAY_W] != u_fv_props.sh_way[index][((position+i)%3)*WAY_W+:WAY_W])
              rsp_map_ok = 1'b0;
          end else if (need != 3'b000) begin
            rsp_map_ok = 1'b0;
          end
          index   = index + 1;
          earlier = 0;
        end
      end
    end
    if (earlier != 0) rsp_map_ok = 1'b0;

    // L1, whose compare is this cycle
    if (u_lookup.l1_live_reg != u_fv_props.accepted_last) rsp_map_ok = 1'b0;
    if (u_lookup.l1_live_reg && !u_lookup.l1_valid_reg) rsp_map_ok = 1'b0;
    if (u_lookup.l1_live_reg) begin
      if (index >= SHADOW_DEPTH) begin
        rsp_map_ok = 1'b0;
      end else begin
        if (!u_fv_props.sh_valid[index] || u_fv_props.sh_seen[index]) rsp_map_ok = 1'b0;
        if (u_fv_props.sh_thread[index] != u_lookup.l1_thread_reg ||
            u_fv_props.sh_ftq[index] != u_lookup.l1_ftq_reg)
          rsp_map_ok = 1'b0;
        index = index + 1;
      end
    end
    if (index != u_fv_props.sh_count) rsp_map_ok = 1'b0;

    // seen needs are prefix masks of a hit
    for (e = 0; e < SHADOW_DEPTH; e = e + 1)
    if (u_fv_props.sh_valid[e] && u_fv_props.sh_seen[e]) begin
      need = u_fv_props.sh_need[e];
      if (u_fv_props.sh_hit[e] ? (!need[0] || (need[2] && !need[1])) : (need != 3'b000))
        rsp_map_ok = 1'b0;
    end
  end

  always_comb begin
    if (rst_n) i_rsp_map : assert (rsp_map_ok);
  end
`endif

  // ==========================================================================
  // Install targets against held ways
  // ==========================================================================
`ifdef FV_I_HELD
  logic targets_free;
  always_comb begin
    integer e, k, p;
    targets_free = 1'b1;
    if (placed) begin
      for (e = 0; e < 12; e = e + 1)
      for (k = 0; k < 3; k = k + 1)
      for (p = 0; p < 3; p = p + 1)
      if (p < lines && u_fv_props.sh_valid[e] && u_fv_props.sh_seen[e] && u_fv_props.sh_need[e][k] &&
          k >= u_fv_props.sh_done[e] && u_fv_props.sh_set[e] == run_set &&
          u_fv_props.sh_way[e][k*WAY_W+:WAY_W] == target[p])
        targets_free = 1'b0;
    end
  end

  always_comb begin
    if (rst_n) i_targets_free : assert (targets_free);
  end
`endif

  // ==========================================================================
  // Stale marks of queued runs against the port model
  // ==========================================================================
`ifdef FV_I_FRESH
  logic fresh_marks_ok;
  always_comb begin
    integer i;
    fresh_marks_ok = 1'b1;
    for (i = 0; i < FILL_RUNS; i = i + 1)
    if (i < u_fill.queue_count_reg) begin
      if (u_fill.hdr_stale_reg[queued(i)] != u_fv_props.moved[queued(i)]) fresh_marks_ok = 1'b0;
      if (!u_fill.hdr_stale_reg[queued(
              i
          )] && u_fill.hdr_ticket_reg[queued(
              i
          )] != u_inval.epoch_reg[u_fill.hdr_thread_reg[queued(
              i
          )]*EPOCH_W+:EPOCH_W])
        fresh_marks_ok = 1'b0;
    end
  end

  always_comb begin
    if (rst_n) i_fresh_marks : assert (fresh_marks_ok);
  end
`endif

endmodule

bind kx_uc_top kx_uc_fv_inv #(
    .SETS     (SETS),
    .FILL_RUNS(FILL_RUNS)
) u_fv_inv (
    .clk  (clk),
    .rst_n(rst_n)
);
