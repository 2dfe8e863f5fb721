// ============================================================================
// kx_fv_inv.sv : Strengthening invariants for the unbounded proofs
// ============================================================================

`include "kx_params.vh"

module kx_fv_inv #(
    parameter SETS      = 2,
    parameter FTQ_DEPTH = 3,
    parameter LOG_DEPTH = 6,
    parameter LOG_BANKS = 2,
    parameter ENTRIES   = SETS * `KX_WAYS,
    parameter ENTRY_W   = $clog2(SETS) + `KX_WAY_W
) (
    input logic clk,
    input logic rst_n,

    // Register fields and flush
    input logic [          `KX_THREADS-1:0] ctrl_active,
    input logic [        `KX_THREADS*3-1:0] quota,
    input logic [`KX_THREADS*`KX_DOM_W-1:0] dom_reg,
    input logic [          `KX_THREADS-1:0] mode_flush,

    // T2 candidate query
    input logic [     `KX_THREADS*3-1:0] cd_quota,
    input logic [`KX_LANES*`KX_WAYS-1:0] cd_valid,
    input logic [`KX_LANES*`KX_WAYS-1:0] cd_owner,
    input logic [         `KX_LANES-1:0] tk_commit,

    // Row writes of this cycle and the last
    input logic [                   `KX_LANES-1:0] tw_valid,
    input logic [      `KX_LANES*$clog2(SETS)-1:0] tw_set,
    input logic [          `KX_LANES*`KX_WAYS-1:0] tw_row_valid,
    input logic [          `KX_LANES*`KX_WAYS-1:0] tw_row_thread,
    input logic [`KX_LANES*`KX_WAYS*`KX_DOM_W-1:0] tw_row_domain,
    input logic [`KX_LANES*`KX_WAYS*`KX_TAG_W-1:0] tw_row_tag,
    input logic [          `KX_LANES*`KX_WAYS-1:0] tw_alloc,
    input logic [                   `KX_LANES-1:0] wq_valid,
    input logic [          `KX_LANES*`KX_WAYS-1:0] wq_row_valid,
    input logic [          `KX_LANES*`KX_WAYS-1:0] wq_row_thread,
    input logic [`KX_LANES*`KX_WAYS*`KX_DOM_W-1:0] wq_row_domain,
    input logic [`KX_LANES*`KX_WAYS*`KX_TAG_W-1:0] wq_row_tag,

    // Commit results
    input logic [        `KX_LANES-1:0] obs_cmt_alloc,
    input logic [        `KX_LANES-1:0] obs_cmt_attempt,
    input logic [`KX_LANES*ENTRY_W-1:0] obs_cmt_alloc_entry,

    // Entry state
    input logic [          ENTRIES-1:0] obs_valid,
    input logic [          ENTRIES-1:0] obs_thread,
    input logic [ENTRIES*`KX_DOM_W-1:0] obs_domain,
    input logic [ENTRIES*`KX_TAG_W-1:0] obs_tag
);

  localparam WAYS = `KX_WAYS;
  localparam DOM_W = `KX_DOM_W;
  localparam SET_W = $clog2(SETS);
  localparam TAG_W = `KX_TAG_W;
  localparam FTQ_PTR_W = $clog2(FTQ_DEPTH) + 1;
  localparam IDX_W = FTQ_PTR_W - 1;
  localparam OFF_W = `KX_OFF_W;
  localparam PC_W = `KX_PC_W;

  `include "kx_func.vh"

  // Invariants hold from the cycle after reset on, so that an induction
  // window that starts there sees them too.
  logic live;
  assign live = rst_n;

  // --------------------------------------------------------------------------
  // Register shadow against the register block
  // --------------------------------------------------------------------------
`ifdef FV_I_REGS
  always @(*) begin
    if (live) begin
      a_ctrl_active : assert (ctrl_active == u_fv_props.ctrl_value[5:4]);
      a_quota : assert (quota == {u_fv_props.quota_value[6:4], u_fv_props.quota_value[2:0]});
      a_domain : assert (dom_reg == u_fv_props.domain_value);
    end
  end
`endif

  // --------------------------------------------------------------------------
  // Block domains against the shadow copy
  // --------------------------------------------------------------------------
`ifdef FV_I_BLOCK
  // The shadow copy has no reset and is started at the reset value of the
  // RTL copy. Its words are read only for blocks that were requested.
  genvar index;
  generate
    for (index = 0; index < FTQ_DEPTH; index = index + 1) begin : g_block
      always @(*) begin
        if (!rst_n) begin
          assume (u_fv_props.u_shadow.block_domain[0][index] == '0);
          assume (u_fv_props.u_shadow.block_domain[1][index] == '0);
        end
        if (live) begin
          a_block_domain0 :
          assert (u_iso.blk_dom0_reg[index*DOM_W+:DOM_W] ==
                                    u_fv_props.u_shadow.block_domain[0][index]);
          a_block_domain1 :
          assert (u_iso.blk_dom1_reg[index*DOM_W+:DOM_W] ==
                                    u_fv_props.u_shadow.block_domain[1][index]);
        end
      end
    end
  endgenerate
`endif

  // --------------------------------------------------------------------------
  // Holding within the T2 quota in every cycle
  // --------------------------------------------------------------------------
`ifdef FV_I_HELD
  // The mode-change flush is exactly the drop between the CTRL and QUOTA
  // values of the last cycle, kept in the T1 copies of kx_share, and the
  // current ones.
  function automatic [2:0] cap(input [2:0] value);
    cap = (value > 3'd4) ? 3'd4 : value;
  endfunction

  logic [  `KX_THREADS-1:0] active_last;
  logic [`KX_THREADS*3-1:0] quota_last;
  logic [  `KX_THREADS-1:0] drop;
  assign active_last = u_share.active_t1_reg;
  assign quota_last  = u_share.quota_t1_reg;
  always @(*) begin
    drop[0] = (ctrl_active[1] ? cap(quota[2:0]) : 3'd4) <
        (active_last[1] ? cap(quota_last[2:0]) : 3'd4);
    drop[1] = (ctrl_active[0] ? cap(quota[5:3]) : 3'd4) <
        (active_last[0] ? cap(quota_last[5:3]) : 3'd4);
  end
  always @(*) begin
    if (live) a_mode_flush : assert (mode_flush == ((active_last & ~ctrl_active) | drop));
  end

  // cd_quota is the effective quota of two cycles earlier, the bound that
  // a_within_quota of kx_top_chk holds the entry state to.
  integer set, way, thread;
  logic [2:0] held;
  logic held_ok;
  always @(*) begin
    held_ok = 1'b1;
    for (set = 0; set < SETS; set = set + 1) begin
      for (thread = 0; thread < `KX_THREADS; thread = thread + 1) begin
        held = 3'd0;
        for (way = 0; way < WAYS; way = way + 1)
        held = held + (obs_valid[set*WAYS+way] && obs_thread[set*WAYS+way] == thread);
        if (held > cd_quota[thread*3+:3]) held_ok = 1'b0;
      end
    end
  end
  always @(*) begin
    if (live) a_held : assert (held_ok);
  end

  // Rows that a T2 commit queries hold both threads within its quotas,
  // because they stand for the state just before the commit. The flush of
  // the T1 cycle is applied only to the rows written afterwards.
  integer lane, row_way, row_thread;
  logic [2:0] row_held;
  logic row_ok;
  always @(*) begin
    row_ok = 1'b1;
    for (lane = 0; lane < `KX_LANES; lane = lane + 1) begin
      for (row_thread = 0; row_thread < `KX_THREADS; row_thread = row_thread + 1) begin
        row_held = 3'd0;
        for (row_way = 0; row_way < WAYS; row_way = row_way + 1)
        row_held = row_held +
                     (cd_valid[lane*WAYS+row_way] && cd_owner[lane*WAYS+row_way] == row_thread);
        if (tk_commit[lane] && row_held > cd_quota[row_thread*3+:3]) row_ok = 1'b0;
      end
    end
  end
  always @(*) begin
    if (live) a_row_quota : assert (row_ok);
  end
`endif

  // --------------------------------------------------------------------------
  // Unique triples in the rows in flight
  // --------------------------------------------------------------------------
  // The T1 snapshot of each lane and the rows written in the last cycle hold
  // no thread, domain and tag triple twice among their valid ways.
`ifdef FV_I_ROWS
  function automatic logic row_unique(input [WAYS-1:0] valid, input [WAYS-1:0] thread,
                                      input [WAYS*DOM_W-1:0] domain,
                                      input [WAYS*`KX_TAG_W-1:0] tag);
    integer a, b;
    begin
      row_unique = 1'b1;
      for (a = 0; a < WAYS; a = a + 1)
      for (b = a + 1; b < WAYS; b = b + 1)
      if (valid[a] && valid[b] && thread[a] == thread[b] &&
              domain[a*DOM_W+:DOM_W] == domain[b*DOM_W+:DOM_W] &&
              tag[a*`KX_TAG_W+:`KX_TAG_W] == tag[b*`KX_TAG_W+:`KX_TAG_W])
        row_unique = 1'b0;
    end
  endfunction

  localparam ROW_DOM_W = WAYS * DOM_W;
  localparam ROW_TAG_W = WAYS * `KX_TAG_W;

  integer row_lane;
  logic   rows_ok;
  always @(*) begin
    rows_ok = 1'b1;
    for (row_lane = 0; row_lane < `KX_LANES; row_lane = row_lane + 1) begin
      if (wq_valid[row_lane] && !row_unique(
              wq_row_valid[row_lane*WAYS+:WAYS],
              wq_row_thread[row_lane*WAYS+:WAYS],
              wq_row_domain[row_lane*ROW_DOM_W+:ROW_DOM_W],
              wq_row_tag[row_lane*ROW_TAG_W+:ROW_TAG_W]
          ))
        rows_ok = 1'b0;
      if (u_train.t2_valid_reg[row_lane] && !row_unique(
              u_train.t2_row_valid_reg[row_lane*WAYS+:WAYS],
              u_train.t2_row_thread_reg[row_lane*WAYS+:WAYS],
              u_train.t2_row_domain_reg[row_lane*ROW_DOM_W+:ROW_DOM_W],
              u_train.t2_row_tag_reg[row_lane*ROW_TAG_W+:ROW_TAG_W]
          ))
        rows_ok = 1'b0;
    end
  end
  always @(*) begin
    if (live) a_rows_unique : assert (rows_ok);
  end
`endif

  // --------------------------------------------------------------------------
  // Lookup stages against the shadow request pipeline
  // --------------------------------------------------------------------------
  // Each accepted request in P1 and P2 carries the thread, domain, set and
  // tag that the shadow computes from its own copy, and a registered P1 hit
  // matched a way of the state that P1 read. In P2 the tag is held only in
  // the written-row matches that P1 registered, which must agree with the
  // rows of wq_* and the shadow's tag.
`ifdef FV_I_LOOKUP
  integer slot;
  integer row_field;
  logic lookup_ok;
  logic row_match;
  logic [`KX_PC_W-1:0] stage_pc;
  always @(*) begin
    lookup_ok = 1'b1;
    row_match = 1'b0;
    if (u_pred.p1_valid_reg) begin
      if (!u_fv_props.u_shadow.p_valid[0]) lookup_ok = 1'b0;
      if (u_pred.p1_thread_reg != u_fv_props.u_shadow.p_thread[0]) lookup_ok = 1'b0;
      if (u_pred.p1_domain_reg != u_fv_props.u_shadow.p_domain[0]) lookup_ok = 1'b0;
      for (slot = 0; slot < `KX_SLOTS; slot = slot + 1) begin
        stage_pc = {u_fv_props.u_shadow.p_pc[0], u_fv_props.u_shadow.p_off[0][slot*OFF_W+:OFF_W]};
        if (u_pred.p1_set_reg[slot*SET_W+:SET_W] != kx_fold_set(stage_pc)) lookup_ok = 1'b0;
        if (u_pred.p1_tag_reg[slot*TAG_W+:TAG_W] != kx_fold_tag(stage_pc)) lookup_ok = 1'b0;
      end
    end
    if (u_pred.p2_valid_reg) begin
      if (!u_fv_props.u_shadow.p_valid[1]) lookup_ok = 1'b0;
      if (u_pred.p2_thread_reg != u_fv_props.u_shadow.p_thread[1]) lookup_ok = 1'b0;
      if (u_pred.p2_domain_reg != u_fv_props.u_shadow.p_domain[1]) lookup_ok = 1'b0;
      for (slot = 0; slot < `KX_SLOTS; slot = slot + 1) begin
        stage_pc = {u_fv_props.u_shadow.p_pc[1], u_fv_props.u_shadow.p_off[1][slot*OFF_W+:OFF_W]};
        for (row_field = 0; row_field < `KX_LANES * WAYS; row_field = row_field + 1) begin
          row_match = wq_row_valid[row_field] && (wq_row_thread[row_field] == u_pred.p2_thread_reg) &&
              (wq_row_domain[row_field*DOM_W+:DOM_W] == u_pred.p2_domain_reg) &&
              (wq_row_tag[row_field*TAG_W+:TAG_W] == kx_fold_tag(stage_pc));
          if (u_pred.p2_row_match_reg[slot*`KX_LANES*WAYS+row_field] != row_match) lookup_ok = 1'b0;
        end
        if (u_pred.p2_hit_reg[slot] && !u_fv_props.u_shadow.own_before[slot]) lookup_ok = 1'b0;
      end
    end
  end
  always @(*) begin
    if (live) a_lookup : assert (lookup_ok);
  end
`endif

  // --------------------------------------------------------------------------
  // Training stages against the shadow commit pipeline
  // --------------------------------------------------------------------------
  // A commit in the C and T2 stages carries an index below FTQ_DEPTH and the
  // thread, set, tag and block domain of the shadow copy. In the C stage it
  // names the oldest block of the harness, which is still in flight, so its
  // index is not requested again before its T2 cycle and the shadow block
  // domain still holds it.
`ifdef FV_I_COMMIT
  function automatic [FTQ_PTR_W-1:0] head_ptr(input [FTQ_PTR_W-1:0] position);
    head_ptr = (position >= FTQ_DEPTH) ? {1'b1, IDX_W'(position - FTQ_DEPTH)}
                                       : {1'b0, IDX_W'(position)};
  endfunction

  integer commit_lane;
  logic commit_ok;
  logic [PC_W-1:0] commit_pc;
  logic [IDX_W-1:0] commit_index;
  logic commit_thread;
  always @(*) begin
    commit_ok = 1'b1;
    for (commit_lane = 0; commit_lane < `KX_LANES; commit_lane = commit_lane + 1) begin
      commit_thread = u_fv_props.u_shadow.c_thread[0][commit_lane];
      commit_pc = u_fv_props.u_shadow.c_pc[0][commit_lane*PC_W+:PC_W];
      commit_index = u_fv_props.u_shadow.c_ftq[0][commit_lane*FTQ_PTR_W+:IDX_W];
      if (u_train.u_stage.c_valid_reg[commit_lane]) begin
        if (commit_index >= FTQ_DEPTH) commit_ok = 1'b0;
        if (u_fv_props.u_shadow.c_ftq[0][commit_lane*FTQ_PTR_W+:FTQ_PTR_W] != head_ptr(
                kx_fv_top.oldest[commit_thread]
            ))
          commit_ok = 1'b0;
        if (kx_fv_top.count[commit_thread] == 0) commit_ok = 1'b0;
        if (u_train.u_stage.c_thread_reg[commit_lane] != commit_thread) commit_ok = 1'b0;
        if (u_train.u_stage.c_set_reg[commit_lane*SET_W+:SET_W] != kx_fold_set(commit_pc))
          commit_ok = 1'b0;
        if (u_train.u_stage.c_tag_reg[commit_lane*TAG_W+:TAG_W] != kx_fold_tag(commit_pc))
          commit_ok = 1'b0;
        if (u_iso.t1_domain_reg[commit_lane*DOM_W+:DOM_W] !=
            u_fv_props.u_shadow.block_domain[commit_thread][commit_index])
          commit_ok = 1'b0;
      end
      commit_thread = u_fv_props.u_shadow.c_thread[1][commit_lane];
      commit_pc = u_fv_props.u_shadow.c_pc[1][commit_lane*PC_W+:PC_W];
      commit_index = u_fv_props.u_shadow.c_ftq[1][commit_lane*FTQ_PTR_W+:IDX_W];
      if (u_train.t2_valid_reg[commit_lane]) begin
        if (commit_index >= FTQ_DEPTH) commit_ok = 1'b0;
        if (u_train.t2_thread_reg[commit_lane] != commit_thread) commit_ok = 1'b0;
        if (u_train.t2_set_reg[commit_lane*SET_W+:SET_W] != kx_fold_set(commit_pc))
          commit_ok = 1'b0;
        if (u_train.t2_tag_reg[commit_lane*TAG_W+:TAG_W] != kx_fold_tag(commit_pc))
          commit_ok = 1'b0;
        if (u_train.t2_domain_reg[commit_lane*DOM_W+:DOM_W] !=
            u_fv_props.u_shadow.block_domain[commit_thread][commit_index])
          commit_ok = 1'b0;
      end
    end
  end
  always @(*) begin
    if (live) a_commit : assert (commit_ok);
  end

  // Harness pointers in range
  always @(*) begin
    if (live) begin
      a_oldest :
      assert (kx_fv_top.oldest[0] < 2 * FTQ_DEPTH && kx_fv_top.oldest[1] < 2 * FTQ_DEPTH);
      a_count : assert (kx_fv_top.count[0] <= FTQ_DEPTH && kx_fv_top.count[1] <= FTQ_DEPTH);
    end
  end
`endif

  // --------------------------------------------------------------------------
  // Rows written by T2 against the entry state
  // --------------------------------------------------------------------------
  // A valid way of a written row is either an allocation that a commit
  // result reports, with the triple of that commit, or a way that the entry
  // state of the same cycle already holds with the same triple.
`ifdef FV_I_WRITE
  localparam ROW_DOM = WAYS * DOM_W;
  localparam ROW_TAG = WAYS * TAG_W;

  integer write_lane, write_way, owner_lane;
  logic write_ok, owner_found;
  logic [  SET_W-1:0] write_set;
  logic [ENTRY_W-1:0] write_entry;
  always @(*) begin
    write_ok = 1'b1;
    owner_found = 1'b0;
    write_set = '0;
    write_entry = '0;
    for (write_lane = 0; write_lane < `KX_LANES; write_lane = write_lane + 1) begin
      write_set = tw_set[write_lane*SET_W+:SET_W];
      for (write_way = 0; write_way < WAYS; write_way = write_way + 1) begin
        write_entry = {write_set, write_way[`KX_WAY_W-1:0]};
        if (tw_valid[write_lane] && tw_row_valid[write_lane*WAYS+write_way]) begin
          if (!tw_alloc[write_lane*WAYS+write_way]) begin
            if (!obs_valid[write_entry] ||
                obs_thread[write_entry] != tw_row_thread[write_lane*WAYS+write_way] ||
                obs_domain[write_entry*DOM_W+:DOM_W] !=
                tw_row_domain[write_lane*ROW_DOM+write_way*DOM_W+:DOM_W] ||
                obs_tag[write_entry*TAG_W+:TAG_W] !=
                tw_row_tag[write_lane*ROW_TAG+write_way*TAG_W+:TAG_W])
              write_ok = 1'b0;
          end else begin
            owner_found = 1'b0;
            for (owner_lane = 0; owner_lane <= write_lane; owner_lane = owner_lane + 1)
            if (obs_cmt_alloc[owner_lane] && obs_cmt_attempt[owner_lane] &&
                  obs_cmt_alloc_entry[owner_lane*ENTRY_W+:ENTRY_W] == write_entry &&
                  tw_row_thread[write_lane*WAYS+write_way] == u_train.t2_thread_reg[owner_lane] &&
                  tw_row_domain[write_lane*ROW_DOM+write_way*DOM_W+:DOM_W] ==
                  u_train.t2_domain_reg[owner_lane*DOM_W+:DOM_W] &&
                  tw_row_tag[write_lane*ROW_TAG+write_way*TAG_W+:TAG_W] ==
                  u_train.t2_tag_reg[owner_lane*TAG_W+:TAG_W])
              owner_found = 1'b1;
            if (!owner_found) write_ok = 1'b0;
          end
        end
      end
    end
  end
  always @(*) begin
    if (live) a_write : assert (write_ok);
  end
`endif

  // --------------------------------------------------------------------------
  // RTL logs against the shadow log
  // --------------------------------------------------------------------------
  // Read from the head, each RTL log starts with the shadow records of its
  // thread. The records after them are younger than the held redirect
  // point, because the shadow removes at once what the walk pops later, and
  // the youngest shadow record, where the removal stopped, is not.
  // Record and point indices lie below FTQ_DEPTH, where the order compares
  // of kx_spec are exact.
`ifdef FV_I_LOG
  localparam LOG_POS_W = $clog2(LOG_DEPTH);
  localparam LOG_CNT_W = $clog2(LOG_DEPTH + 1);

  // Record layout of kx_spec
  `include "kx_record.vh"
  localparam REC_W = R_FTQ + FTQ_PTR_W;

  function automatic integer line_pos(input [FTQ_PTR_W-1:0] ptr);
    line_pos = ptr[IDX_W-1:0] + (ptr[FTQ_PTR_W-1] ? FTQ_DEPTH : 0);
  endfunction

  function automatic logic point_after(input [FTQ_PTR_W-1:0] a, input sa, input [FTQ_PTR_W-1:0] b,
                                       input sb);
    integer d;
    begin
      d = line_pos(a) - line_pos(b);
      if (d < 0) d = d + 2 * FTQ_DEPTH;
      point_after = ((d >= 1) && (d <= FTQ_DEPTH)) || ((a == b) && sa && !sb);
    end
  endfunction

  function automatic [LOG_DEPTH-1:0] window_of(input [LOG_POS_W-1:0] top);
    integer index;
    begin
      window_of = '0;
      for (index = 0; index < LOG_BANKS; index = index + 1)
      window_of[(top+LOG_DEPTH-index)%LOG_DEPTH] = 1'b1;
    end
  endfunction

  logic [LOG_DEPTH-1:0] head_hot[0:`KX_THREADS-1];
  logic [LOG_POS_W-1:0] tail_pos[0:`KX_THREADS-1];
  logic [LOG_POS_W-1:0] top_pos[0:`KX_THREADS-1];
  logic [LOG_DEPTH-1:0] window[0:`KX_THREADS-1];
  logic [LOG_BANKS-1:0] top_bank[0:`KX_THREADS-1];
  logic [LOG_CNT_W-1:0] occupancy[0:`KX_THREADS-1];
  logic [LOG_DEPTH*REC_W-1:0] records[0:`KX_THREADS-1];

  assign head_hot[0]  = u_spec.gen_log[0].u_log.head_hot_reg;
  assign head_hot[1]  = u_spec.gen_log[1].u_log.head_hot_reg;
  assign tail_pos[0]  = u_spec.gen_log[0].u_log.tail_reg;
  assign tail_pos[1]  = u_spec.gen_log[1].u_log.tail_reg;
  assign top_pos[0]   = u_spec.gen_log[0].u_log.top_reg;
  assign top_pos[1]   = u_spec.gen_log[1].u_log.top_reg;
  assign window[0]    = u_spec.gen_log[0].u_log.window_reg;
  assign window[1]    = u_spec.gen_log[1].u_log.window_reg;
  assign top_bank[0]  = u_spec.gen_log[0].u_log.top_bank_reg;
  assign top_bank[1]  = u_spec.gen_log[1].u_log.top_bank_reg;
  assign occupancy[0] = u_spec.gen_log[0].u_log.occ_reg;
  assign occupancy[1] = u_spec.gen_log[1].u_log.occ_reg;
  assign records[0]   = u_spec.gen_log[0].u_log.rec_reg;
  assign records[1]   = u_spec.gen_log[1].u_log.rec_reg;

  integer log_thread, log_index, head_index;
  logic log_ok, hot_seen;
  logic [LOG_POS_W-1:0] head_pos, record_pos;
  logic [REC_W-1:0] record;
  logic [FTQ_PTR_W-1:0] hold_ptr;
  logic record_held;
  logic [LOG_CNT_W-1:0] shadow_count;
  always @(*) begin
    log_ok = 1'b1;
    head_pos = '0;
    record_pos = '0;
    record = '0;
    hold_ptr = '0;
    record_held = 1'b0;
    shadow_count = '0;
    hot_seen = 1'b0;
    for (log_thread = 0; log_thread < `KX_THREADS; log_thread = log_thread + 1) begin
      // pointer copies of the log
      hot_seen = 1'b0;
      head_pos = '0;
      for (head_index = 0; head_index < LOG_DEPTH; head_index = head_index + 1) begin
        if (head_hot[log_thread][head_index]) begin
          if (hot_seen) log_ok = 1'b0;
          hot_seen = 1'b1;
          head_pos = head_index[LOG_POS_W-1:0];
        end
      end
      if (!hot_seen) log_ok = 1'b0;
      if (occupancy[log_thread] > LOG_DEPTH) log_ok = 1'b0;
      if (tail_pos[log_thread] != (head_pos + occupancy[log_thread]) % LOG_DEPTH) log_ok = 1'b0;
      if ((top_pos[log_thread] + 1) % LOG_DEPTH != tail_pos[log_thread]) log_ok = 1'b0;
      if (window[log_thread] != window_of(top_pos[log_thread])) log_ok = 1'b0;
      if (top_bank[log_thread] != (LOG_BANKS'(1) << (top_pos[log_thread] % LOG_BANKS)))
        log_ok = 1'b0;

      // shadow records first, held younger records after them
      shadow_count = u_fv_props.u_shadow.r_count[log_thread];
      hold_ptr = u_spec.hold_ftq[log_thread*FTQ_PTR_W+:FTQ_PTR_W];
      if (shadow_count > occupancy[log_thread]) log_ok = 1'b0;
      if (u_spec.hold_valid[log_thread] && hold_ptr[IDX_W-1:0] >= FTQ_DEPTH) log_ok = 1'b0;
      for (log_index = 0; log_index < LOG_DEPTH; log_index = log_index + 1) begin
        record_pos = (head_pos + log_index) % LOG_DEPTH;
        record = records[log_thread][record_pos*REC_W+:REC_W];
        record_held = u_spec.hold_valid[log_thread] && point_after(
            record[R_FTQ+:FTQ_PTR_W], record[R_SLOT], hold_ptr, u_spec.hold_slot[log_thread]);
        if (log_index < occupancy[log_thread] && record[R_FTQ+:IDX_W] >= FTQ_DEPTH) log_ok = 1'b0;
        if (log_index < shadow_count) begin
          if (record[R_FTQ+:FTQ_PTR_W] != u_fv_props.u_shadow.r_ftq[log_thread*LOG_DEPTH+log_index])
            log_ok = 1'b0;
          if (record[R_SLOT] != u_fv_props.u_shadow.r_slot[log_thread*LOG_DEPTH+log_index])
            log_ok = 1'b0;
          if (record_held && log_index == shadow_count - 1) log_ok = 1'b0;
        end else if (log_index < occupancy[log_thread]) begin
          if (!record_held) log_ok = 1'b0;
        end
      end
    end
  end
  always @(*) begin
    if (live) a_log : assert (log_ok);
  end
`endif

  // --------------------------------------------------------------------------
  // Logs, points and lookups within the harness window
  // --------------------------------------------------------------------------
  // Positions are counted from the block before the harness's oldest block
  // of the thread, so the blocks in flight are 1 to count. Every record, held
  // point, youngest pointer and request in flight lies within 1 to FTQ_DEPTH
  // of it, where the modulo order of the design and the shadow is exact and
  // transitive. The commit results two stages on are those of the shadow.
`ifdef FV_I_FIFO
  function automatic integer rel_of(input integer thread, input [FTQ_PTR_W-1:0] ptr);
    integer distance;
    begin
      distance = line_pos(ptr) + 1 - kx_fv_top.oldest[thread];
      if (distance < 0) distance = distance + 2 * FTQ_DEPTH;
      if (distance >= 2 * FTQ_DEPTH) distance = distance - 2 * FTQ_DEPTH;
      rel_of = distance;
    end
  endfunction

  integer win_thread, win_index, win_head, win_count, win_rel, win_key, last_key, win_pos;
  logic win_ok, win_hot;
  logic [LOG_POS_W-1:0] win_head_pos;
  logic [REC_W-1:0] win_record;
  logic [FTQ_PTR_W-1:0] win_ptr;
  logic win_slot;
  always @(*) begin
    win_ok = 1'b1;
    win_head_pos = '0;
    win_record = '0;
    win_ptr = '0;
    win_slot = 1'b0;
    win_hot = 1'b0;
    win_rel = 0;
    win_key = 0;
    last_key = 0;
    win_pos = 0;
    win_count = 0;
    for (win_thread = 0; win_thread < `KX_THREADS; win_thread = win_thread + 1) begin
      win_count = kx_fv_top.count[win_thread];
      if (kx_fv_top.oldest[win_thread] >= 2 * FTQ_DEPTH || win_count > FTQ_DEPTH) win_ok = 1'b0;
      win_head_pos = '0;
      for (win_head = 0; win_head < LOG_DEPTH; win_head = win_head + 1)
      if (head_hot[win_thread][win_head]) win_head_pos = win_head[LOG_POS_W-1:0];

      // RTL records in order, the shadow ones in flight, the held ones after
      last_key = 0;
      for (win_index = 0; win_index < LOG_DEPTH; win_index = win_index + 1) begin
        if (win_index < occupancy[win_thread]) begin
          win_record = records[win_thread][((win_head_pos+win_index)%LOG_DEPTH)*REC_W+:REC_W];
          win_rel = rel_of(win_thread, win_record[R_FTQ+:FTQ_PTR_W]);
          win_key = 2 * win_rel + win_record[R_SLOT];
          if (win_key <= last_key) win_ok = 1'b0;
          last_key = win_key;
          if (win_rel > FTQ_DEPTH) win_ok = 1'b0;
          if (win_index < u_fv_props.u_shadow.r_count[win_thread]) begin
            if (win_rel < 1 || win_rel > win_count) win_ok = 1'b0;
          end else begin
            if (win_key <= 2 * win_count + u_spec.hold_slot[win_thread]) win_ok = 1'b0;
          end
        end
      end

      // Shadow records against the harness blocks
      for (win_index = 0; win_index < LOG_DEPTH; win_index = win_index + 1) begin
        if (win_index < u_fv_props.u_shadow.r_count[win_thread]) begin
          win_ptr  = u_fv_props.u_shadow.r_ftq[win_thread*LOG_DEPTH+win_index];
          win_slot = u_fv_props.u_shadow.r_slot[win_thread*LOG_DEPTH+win_index];
          win_pos  = line_pos(win_ptr);
          win_rel  = rel_of(win_thread, win_ptr);
          if (!kx_fv_top.delivered[win_thread][win_pos]) win_ok = 1'b0;
          if (kx_fv_top.next_slot[win_thread][win_pos] > {1'b0, win_slot}) win_ok = 1'b0;
          if (win_slot && !kx_fv_top.last_slot[win_thread][win_pos]) win_ok = 1'b0;
          if (win_slot && !(kx_fv_top.block_present[win_thread][win_pos][1] &&
                            (!kx_fv_top.block_present[win_thread][win_pos][0] ||
                             !kx_fv_top.block_final[win_thread][win_pos][0])))
            win_ok = 1'b0;
          if (!win_slot && !kx_fv_top.block_present[win_thread][win_pos][0]) win_ok = 1'b0;
          if (kx_fv_top.head_done[win_thread] && win_rel == 1) win_ok = 1'b0;
        end
      end

      // Held point, youngest pointer and requests in flight
      win_ptr = u_spec.hold_ftq[win_thread*FTQ_PTR_W+:FTQ_PTR_W];
      if (u_spec.hold_valid[win_thread] && rel_of(win_thread, win_ptr) != win_count) win_ok = 1'b0;
      win_ptr = u_spec.u_rewind.young_reg[win_thread*FTQ_PTR_W+:FTQ_PTR_W];
      if (win_ptr[IDX_W-1:0] >= FTQ_DEPTH) win_ok = 1'b0;
      if (rel_of(win_thread, win_ptr) < win_count || rel_of(win_thread, win_ptr) > FTQ_DEPTH)
        win_ok = 1'b0;
      if (u_pred.p2_valid_reg && u_pred.p2_thread_reg == win_thread) begin
        win_rel = rel_of(win_thread, u_pred.p2_ftq_reg);
        if (u_pred.p2_ftq_reg[IDX_W-1:0] >= FTQ_DEPTH) win_ok = 1'b0;
        if (win_rel < 1 || win_rel > win_count) win_ok = 1'b0;
        if (2 * win_rel <= last_key) win_ok = 1'b0;
        if (kx_fv_top.delivered[win_thread][line_pos(u_pred.p2_ftq_reg)]) win_ok = 1'b0;
      end
      if (u_pred.p1_valid_reg && u_pred.p1_thread_reg == win_thread) begin
        win_rel = rel_of(win_thread, u_pred.p1_ftq_reg);
        if (u_pred.p1_ftq_reg[IDX_W-1:0] >= FTQ_DEPTH) win_ok = 1'b0;
        if (win_rel < 1 || win_rel > win_count) win_ok = 1'b0;
        if (2 * win_rel <= last_key) win_ok = 1'b0;
        if (kx_fv_top.delivered[win_thread][line_pos(u_pred.p1_ftq_reg)]) win_ok = 1'b0;
        if (u_pred.p2_valid_reg && u_pred.p2_thread_reg == win_thread && win_rel <= rel_of(
                win_thread, u_pred.p2_ftq_reg
            ))
          win_ok = 1'b0;
      end
    end

    // Walk state
    if (u_spec.u_rewind.busy_reg != (|u_spec.hold_valid)) win_ok = 1'b0;
    if (u_spec.u_rewind.run_reg && !u_spec.hold_valid[u_spec.u_rewind.run_thread_reg])
      win_ok = 1'b0;
    if (u_spec.u_rewind.run_reg && !u_spec.u_rewind.read_reg &&
        occupancy[u_spec.u_rewind.run_thread_reg] !=
        u_fv_props.u_shadow.r_count[u_spec.u_rewind.run_thread_reg])
      win_ok = 1'b0;
  end

  // Commit results in the C and T2 stages
  logic obs_ok;
  always @(*) begin
    obs_ok = (u_train.c_valid_reg == u_fv_props.u_shadow.exp_valid_q[0]) &&
             (u_spec.t1_retire_reg == u_fv_props.u_shadow.exp_retire_q[0]) &&
             (u_spec.t1_orphan_reg == u_fv_props.u_shadow.exp_orphan_q[0]) &&
             (u_train.t2_valid_reg == u_fv_props.u_shadow.exp_valid_q[1]) &&
             (u_train.t2_retire_reg == (u_fv_props.u_shadow.exp_retire_q[1] & u_fv_props.u_shadow.exp_valid_q[1])) &&
             (u_train.t2_orphan_reg == (u_fv_props.u_shadow.exp_orphan_q[1] & u_fv_props.u_shadow.exp_valid_q[1]));
  end

  always @(*) begin
    if (live) begin
      i_window : assert (win_ok);
      i_results : assert (obs_ok);
    end
  end
`endif

endmodule

bind kx_top kx_fv_inv #(
    .SETS     (SETS),
    .FTQ_DEPTH(FTQ_DEPTH),
    .LOG_DEPTH(LOG_DEPTH),
    .LOG_BANKS(LOG_BANKS)
) u_fv_inv (.*);
