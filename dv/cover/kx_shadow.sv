// ============================================================================
// kx_shadow.sv : Port-level shadow log, registers and invariant flags
// ============================================================================

`include "kx_params.vh"

module kx_shadow #(
    parameter SETS      = `KX_SETS,
    parameter FTQ_DEPTH = `KX_FTQ_DEPTH,
    parameter LOG_DEPTH = `KX_LOG_DEPTH,
    parameter LOG_BANKS = `KX_LOG_BANKS,
    parameter PTR_W     = $clog2(FTQ_DEPTH) + 1,
    parameter ENTRIES   = SETS * `KX_WAYS,
    parameter ENTRY_W   = $clog2(ENTRIES),
    parameter SET_W     = (SETS > 1) ? $clog2(SETS) : 1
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
    input logic                         obs_busy,

    // Invariant flags
    output logic active,
    output logic quiet,
    output logic fifo_ok,
    output logic count_ok,
    output logic [ENTRY_W-1:0] count_entry,
    output logic [`KX_CNT_W-1:0] count_expected,
    output logic quota_ok,
    output logic unique_ok,
    output logic isolation_ok,
    output logic progress_ok,

    // Events for cover points
    output logic [        `KX_THREADS-1:0] log_full,
    output logic [$clog2(LOG_DEPTH+1)-1:0] removed_count,
    output logic                           redirect_event,
    output logic [        `KX_THREADS-1:0] redirect_pending,
    output logic [        `KX_THREADS-1:0] mode_flush,
    output logic [        `KX_THREADS-1:0] quota_lowered,
    output logic [        `KX_THREADS-1:0] active_cleared,
    output logic [        `KX_THREADS-1:0] active_set,
    output logic                           apb_done,
    output logic                           apb_write_done,
    output logic [                    5:0] ctrl_value,
    output logic [                   10:0] quota_value,
    output logic [                    7:0] domain_value,
    output logic                           quiet_after_rewind
);

  localparam THREADS = `KX_THREADS;
  localparam RECORDS = THREADS * LOG_DEPTH;
  localparam POS_N = 2 * FTQ_DEPTH;
  localparam OCC_W = $clog2(LOG_DEPTH + 1);
  localparam CNT_W = `KX_CNT_W;
  localparam QUIET_CYCLES = 4;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic [SET_W-1:0] set_fold(input [`KX_PC_W-1:0] pc);
    integer i;
    begin
      set_fold = '0;
      for (i = 2; i <= 38; i = i + 1) set_fold[(i-2)%SET_W] = set_fold[(i-2)%SET_W] ^ pc[i-1];
      if (SETS == 1) set_fold = '0;
    end
  endfunction

  function automatic [`KX_TAG_W-1:0] tag_fold(input [`KX_PC_W-1:0] pc);
    integer i;
    begin
      tag_fold = '0;
      for (i = 8; i <= 38; i = i + 1) tag_fold[(i-8)%12] = tag_fold[(i-8)%12] ^ pc[i-1];
    end
  endfunction

  function automatic integer pos(input [PTR_W-1:0] ptr);
    pos = ptr[PTR_W-2:0] + FTQ_DEPTH * ptr[PTR_W-1];
  endfunction

  function automatic logic ptr_younger(input [PTR_W-1:0] a, input [PTR_W-1:0] b);
    integer d;
    begin
      d = pos(a) - pos(b);
      if (d < 0) d = d + POS_N;
      ptr_younger = (d >= 1) && (d <= FTQ_DEPTH);
    end
  endfunction

  function automatic logic point_younger(input [PTR_W-1:0] a, input sa, input [PTR_W-1:0] b,
                                         input sb);
    point_younger = ptr_younger(a, b) || ((a == b) && sa && !sb);
  endfunction

  // stay is set when the direction is the entry's own, which continues the
  // loop
  function automatic [CNT_W-1:0] adv(input [CNT_W-1:0] c, input stay);
    adv = !stay ? '0 : (c == `KX_CNT_MAX) ? c : c + 1'b1;
  endfunction

  function automatic [2:0] eff_quota(input [5:0] ctrl, input [10:0] quota, input integer t);
    reg [2:0] q;
    begin
      q = (t == 0) ? quota[2:0] : quota[6:4];
      if (q > 3'd4) q = 3'd4;
      eff_quota = ctrl[4+(1-t)] ? q : 3'd4;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Reset and quiet tracking
  // --------------------------------------------------------------------------
  logic rst_q;
  always @(posedge clk) rst_q <= rst_n;
  assign active = rst_n && rst_q;

  wire req_fire = active && s_req_valid && s_req_ready;
  wire rdr_fire = active && s_rdr_valid;
  wire flush_fire = active && s_flush_valid && (s_flush_kind != 2'd3);
  wire [1:0] cmt_fire = active ? s_cmt_valid : 2'b00;
  assign apb_done = active && s_apb_psel && s_apb_penable && s_apb_pready;
  assign apb_write_done = apb_done && s_apb_pwrite;

  logic [2:0] calm_count;
  wire traffic = req_fire || rdr_fire || (active && s_flush_valid) || (|cmt_fire) || apb_write_done;
  always @(posedge clk) begin
    if (!active || traffic) calm_count <= '0;
    else if (calm_count != QUIET_CYCLES[2:0]) calm_count <= calm_count + 1'b1;
  end
  assign quiet = active && !traffic && !obs_busy && (calm_count == QUIET_CYCLES[2:0]);

  // --------------------------------------------------------------------------
  // Register shadow
  // --------------------------------------------------------------------------
  logic [ 5:0] ctrl_reg;
  logic [10:0] quota_reg;
  logic [ 7:0] domain_reg;
  logic [ 5:0] ctrl_new;
  logic [10:0] quota_new;
  logic [ 7:0] domain_new;

  always @(*) begin
    ctrl_new   = ctrl_reg;
    quota_new  = quota_reg;
    domain_new = domain_reg;
    if (apb_write_done && s_apb_paddr[11:2] == (`KX_REG_CTRL >> 2) && s_apb_pstrb[0])
      ctrl_new = s_apb_pwdata[5:0];
    if (apb_write_done && s_apb_paddr[11:2] == (`KX_REG_QUOTA >> 2)) begin
      if (s_apb_pstrb[0]) begin
        quota_new[2:0] = s_apb_pwdata[2:0];
        quota_new[6:4] = s_apb_pwdata[6:4];
      end
      if (s_apb_pstrb[1]) quota_new[10:8] = s_apb_pwdata[10:8];
      quota_new[3] = 1'b0;
      quota_new[7] = 1'b0;
    end
    if (apb_write_done && s_apb_paddr[11:2] == (`KX_REG_DOMAIN >> 2) && s_apb_pstrb[0])
      domain_new = s_apb_pwdata[7:0];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_reg   <= `KX_CTRL_RESET;
      quota_reg  <= `KX_QUOTA_RESET;
      domain_reg <= `KX_DOMAIN_RESET;
    end else begin
      ctrl_reg   <= ctrl_new;
      quota_reg  <= quota_new;
      domain_reg <= domain_new;
    end
  end
  assign ctrl_value   = ctrl_reg;
  assign quota_value  = quota_reg;
  assign domain_value = domain_reg;

  // Mode-change flush of interface section 9.3, applied in the next cycle
  genvar gt;
  generate
    for (gt = 0; gt < THREADS; gt = gt + 1) begin : g_mode
      assign active_cleared[gt] = ctrl_reg[4+gt] && !ctrl_new[4+gt];
      assign active_set[gt] = !ctrl_reg[4+gt] && ctrl_new[4+gt];
      assign quota_lowered[gt] = eff_quota(
          ctrl_new, quota_new, gt
      ) < eff_quota(
          ctrl_reg, quota_reg, gt
      );
    end
  endgenerate
  wire  [1:0] mode_flush_now = active ? (active_cleared | quota_lowered) : 2'b00;
  logic [1:0] mode_flush_q;
  always @(posedge clk) mode_flush_q <= rst_n ? mode_flush_now : 2'b00;
  assign mode_flush = mode_flush_q;

  // --------------------------------------------------------------------------
  // Request pipeline to the response
  // --------------------------------------------------------------------------
  logic [1:0] p_valid;
  logic [PTR_W-1:0] p_ftq[0:1];
  logic [`KX_BLK_W-1:0] p_pc[0:1];
  logic [`KX_SLOTS*`KX_OFF_W-1:0] p_off[0:1];
  logic [`KX_SLOTS-1:0] p_present[0:1];
  logic [`KX_DOM_W-1:0] p_domain[0:1];
  logic p_thread[0:1];

  always @(posedge clk) begin
    if (!rst_n) begin
      p_valid <= 2'b00;
    end else begin
      p_valid[0]   <= req_fire;
      p_valid[1]   <= p_valid[0];
      p_ftq[0]     <= s_req_ftq;
      p_ftq[1]     <= p_ftq[0];
      p_pc[0]      <= s_req_pc;
      p_pc[1]      <= p_pc[0];
      p_off[0]     <= s_req_slot_off;
      p_off[1]     <= p_off[0];
      p_present[0] <= s_req_slot_valid;
      p_present[1] <= p_present[0];
      p_thread[0]  <= s_req_thread;
      p_thread[1]  <= p_thread[0];
      p_domain[0]  <= s_req_thread ? domain_reg[7:4] : domain_reg[3:0];
      p_domain[1]  <= p_domain[0];
    end
  end

  wire [`KX_PC_W-1:0] rsp_pc0 = {p_pc[1], p_off[1][3:0]};
  wire [`KX_PC_W-1:0] rsp_pc1 = {p_pc[1], p_off[1][7:4]};

  // --------------------------------------------------------------------------
  // Entry lookup and entry events
  // --------------------------------------------------------------------------
  function automatic integer find_way(
      input [`KX_PC_W-1:0] pc, input thread, input [`KX_DOM_W-1:0] domain,
      input [ENTRIES-1:0] valid, input [ENTRIES-1:0] owner, input [ENTRIES*`KX_DOM_W-1:0] domains,
      input [ENTRIES*`KX_TAG_W-1:0] tags);
    integer w, e;
    begin
      find_way = -1;
      for (w = `KX_WAYS - 1; w >= 0; w = w - 1) begin
        e = set_fold(pc) * `KX_WAYS + w;
        if (valid[e] && owner[e] == thread && domains[e*`KX_DOM_W+:`KX_DOM_W] == domain &&
            tags[e*`KX_TAG_W+:`KX_TAG_W] == tag_fold(
                pc
            ))
          find_way = e;
      end
    end
  endfunction

  logic [ENTRIES-1:0] valid_q, gen_q, thread_q;
  logic [ENTRIES*`KX_DOM_W-1:0] domain_q;
  logic [ENTRIES*`KX_TAG_W-1:0] tag_q;
  always @(posedge clk) begin
    valid_q  <= obs_valid;
    gen_q    <= obs_gen;
    thread_q <= obs_thread;
    domain_q <= obs_domain;
    tag_q    <= obs_tag;
  end
  wire [ENTRIES-1:0] entry_event = (valid_q ^ obs_valid) | (gen_q ^ obs_gen);

  // --------------------------------------------------------------------------
  // Shadow log
  // --------------------------------------------------------------------------
  // Records sit oldest first at index 0 of each thread's row. A record whose
  // entry was not found in the state of its response cycle is held dead, as
  // are records whose entry later changes valid or generation. An inversion
  // changes the generation, so every live record was made under the entry's
  // current direction.
  logic [PTR_W-1:0] r_ftq[0:RECORDS-1], n_ftq[0:RECORDS-1];
  logic r_slot[0:RECORDS-1], n_slot[0:RECORDS-1];
  logic [ENTRY_W-1:0] r_entry[0:RECORDS-1], n_entry[0:RECORDS-1];
  logic r_dead[0:RECORDS-1], n_dead[0:RECORDS-1];
  logic r_final[0:RECORDS-1], n_final[0:RECORDS-1];
  logic [`KX_DOM_W-1:0] r_domain[0:RECORDS-1], n_domain[0:RECORDS-1];
  logic [OCC_W-1:0] r_count[0:THREADS-1], n_count[0:THREADS-1];
  logic [OCC_W-1:0] earlier[0:THREADS-1];

  logic [1:0] flush_hist_valid;
  logic [1:0] flush_hist_kind[0:1];
  logic flush_hist_thread[0:1];
  logic [`KX_DOM_W-1:0] flush_hist_domain[0:1];
  logic [1:0] mode_hist[0:1];

  logic [1:0] exp_retire, exp_orphan;
  logic [1:0] exp_retire_q[0:1], exp_orphan_q[0:1];
  logic [1:0] exp_valid_q[0:1];
  logic [OCC_W-1:0] removed;
  logic stop;
  integer base;

  function automatic logic flush_match(input [1:0] kind, input fthread,
                                       input [`KX_DOM_W-1:0] fdomain, input thread,
                                       input [`KX_DOM_W-1:0] domain);
    flush_match = (kind == `KX_FLUSH_ALL) || (kind == `KX_FLUSH_THREAD && fthread == thread) ||
                  (kind == `KX_FLUSH_DOMAIN && fdomain == domain);
  endfunction

  task automatic kill_matching(input [1:0] kind, input fthread, input [`KX_DOM_W-1:0] fdomain);
    integer t, i;
    for (t = 0; t < THREADS; t = t + 1)
      for (i = 0; i < LOG_DEPTH; i = i + 1)
        if (i < n_count[t] && flush_match(kind, fthread, fdomain, t, n_domain[t*LOG_DEPTH+i]))
          n_dead[t*LOG_DEPTH+i] = 1'b1;
  endtask

  task automatic append(input thread, input [PTR_W-1:0] ftq, input slot, input integer way,
                        input final_dir, input [`KX_DOM_W-1:0] domain);
    integer i;
    reg dead;
    begin
      dead = (way < 0);
      // a flush in the request's P1 or P2 cycle kills the record
      if (flush_fire && flush_match(s_flush_kind, s_flush_thread, s_flush_domain, thread, domain))
        dead = 1'b1;
      if (flush_hist_valid[0] && flush_match(
              flush_hist_kind[0], flush_hist_thread[0], flush_hist_domain[0], thread, domain
          ))
        dead = 1'b1;
      if (mode_flush_q[thread] || mode_hist[0][thread]) dead = 1'b1;
      for (i = 0; i < LOG_DEPTH; i = i + 1) begin
        if (i == n_count[thread]) begin
          n_ftq[thread*LOG_DEPTH+i]    = ftq;
          n_slot[thread*LOG_DEPTH+i]   = slot;
          n_entry[thread*LOG_DEPTH+i]  = (way < 0) ? '0 : way[ENTRY_W-1:0];
          n_dead[thread*LOG_DEPTH+i]   = dead;
          n_final[thread*LOG_DEPTH+i]  = final_dir;
          n_domain[thread*LOG_DEPTH+i] = domain;
        end
      end
      if (n_count[thread] < LOG_DEPTH) n_count[thread] = n_count[thread] + 1'b1;
    end
  endtask

  task automatic pop_oldest(input thread);
    integer i;
    begin
      for (i = 0; i < LOG_DEPTH - 1; i = i + 1) begin
        n_ftq[thread*LOG_DEPTH+i]    = n_ftq[thread*LOG_DEPTH+i+1];
        n_slot[thread*LOG_DEPTH+i]   = n_slot[thread*LOG_DEPTH+i+1];
        n_entry[thread*LOG_DEPTH+i]  = n_entry[thread*LOG_DEPTH+i+1];
        n_dead[thread*LOG_DEPTH+i]   = n_dead[thread*LOG_DEPTH+i+1];
        n_final[thread*LOG_DEPTH+i]  = n_final[thread*LOG_DEPTH+i+1];
        n_domain[thread*LOG_DEPTH+i] = n_domain[thread*LOG_DEPTH+i+1];
      end
      n_count[thread] = n_count[thread] - 1'b1;
    end
  endtask

  // A retired record whose commit went the other way without a redirect or
  // lay outside the commit's set, and a live orphan, leave their entry's
  // counts apart until the entry is reallocated, so such an entry is left
  // out of the count check.
  logic [ENTRIES-1:0] diverge, diverged;
  always @(posedge clk) begin
    if (!active) diverged <= '0;
    else diverged <= (diverged & ~entry_event) | diverge;
  end

  integer way0, way1, t, i, lane;
  logic [PTR_W-1:0] cmt_ftq;
  logic [SET_W-1:0] cmt_set;
  logic cmt_thread, cmt_slot;
  logic [PTR_W-1:0] head_ftq;
  logic head_slot;

  always @(*) begin
    for (i = 0; i < RECORDS; i = i + 1) begin
      n_ftq[i]    = r_ftq[i];
      n_slot[i]   = r_slot[i];
      n_entry[i]  = r_entry[i];
      n_dead[i]   = r_dead[i] | entry_event[r_entry[i]];
      n_final[i]  = r_final[i];
      n_domain[i] = r_domain[i];
    end
    for (t = 0; t < THREADS; t = t + 1) n_count[t] = r_count[t];
    for (t = 0; t < THREADS; t = t + 1) earlier[t] = r_count[t];
    exp_retire = 2'b00;
    exp_orphan = 2'b00;
    diverge = '0;
    removed = '0;
    stop = 1'b0;
    base = 0;
    cmt_thread = 1'b0;
    cmt_ftq = '0;
    cmt_slot = 1'b0;
    cmt_set = '0;
    head_ftq = '0;
    head_slot = 1'b0;

    // Flushes of this cycle
    if (flush_fire) kill_matching(s_flush_kind, s_flush_thread, s_flush_domain);
    for (t = 0; t < THREADS; t = t + 1)
    if (mode_flush_q[t]) kill_matching(`KX_FLUSH_THREAD, t[0], '0);

    // Response appends slot 0, then slot 1
    way0 = find_way(rsp_pc0, p_thread[1], p_domain[1], obs_valid, obs_thread, obs_domain, obs_tag);
    way1 = find_way(rsp_pc1, p_thread[1], p_domain[1], obs_valid, obs_thread, obs_domain, obs_tag);
    if (active && m_rsp_valid && m_rsp_hit[0])
      append(m_rsp_thread, m_rsp_ftq, 1'b0, way0,
             m_rsp_override[0] ? m_rsp_loop_dir[0] : s_main_dir[0], p_domain[1]);
    // slot 1 responds also after a taken slot 0, but logs only when reached
    if (active && m_rsp_valid && m_rsp_hit[1] &&
        (!p_present[1][0] || !(m_rsp_override[0] ? m_rsp_loop_dir[0] : s_main_dir[0])))
      append(m_rsp_thread, m_rsp_ftq, 1'b1, way1,
             m_rsp_override[1] ? m_rsp_loop_dir[1] : s_main_dir[1], p_domain[1]);

    // Redirect removes younger records youngest first, then corrects
    if (rdr_fire) begin
      base = s_rdr_thread * LOG_DEPTH;
      for (i = LOG_DEPTH - 1; i >= 0; i = i - 1) begin
        if (!stop && i == n_count[s_rdr_thread] - 1 && n_count[s_rdr_thread] != 0) begin
          if (point_younger(n_ftq[base+i], n_slot[base+i], s_rdr_ftq, s_rdr_slot)) begin
            n_count[s_rdr_thread] = n_count[s_rdr_thread] - 1'b1;
            removed = removed + 1'b1;
          end else begin
            stop = 1'b1;
            if (s_rdr_mispredict && n_ftq[base+i] == s_rdr_ftq && n_slot[base+i] == s_rdr_slot &&
                !n_dead[base+i])
              n_final[base+i] = s_rdr_taken;
          end
        end
      end
    end

    // Commit lanes in order. A commit in its block's response cycle is early
    // and sees only the records of earlier responses.
    for (t = 0; t < THREADS; t = t + 1) if (earlier[t] > n_count[t]) earlier[t] = n_count[t];
    for (lane = 0; lane < `KX_LANES; lane = lane + 1) begin
      cmt_thread = s_cmt_thread[lane];
      cmt_ftq    = s_cmt_ftq[lane*PTR_W+:PTR_W];
      cmt_slot   = s_cmt_slot[lane];
      cmt_set    = set_fold(s_cmt_pc[lane*`KX_PC_W+:`KX_PC_W]);
      head_ftq   = n_ftq[cmt_thread*LOG_DEPTH];
      head_slot  = n_slot[cmt_thread*LOG_DEPTH];
      if (cmt_fire[lane] && earlier[cmt_thread] != 0) begin
        if (head_ftq == cmt_ftq && head_slot == cmt_slot) begin
          exp_retire[lane] = 1'b1;
          if (!n_dead[cmt_thread*LOG_DEPTH] &&
              ((n_final[cmt_thread*LOG_DEPTH] != s_cmt_taken[lane]) ||
               (n_entry[cmt_thread*LOG_DEPTH][ENTRY_W-1:`KX_WAY_W] != cmt_set)))
            diverge[n_entry[cmt_thread*LOG_DEPTH]] = 1'b1;
          pop_oldest(cmt_thread);
          earlier[cmt_thread] = earlier[cmt_thread] - 1'b1;
        end else if (point_younger(cmt_ftq, cmt_slot, head_ftq, head_slot)) begin
          exp_orphan[lane] = 1'b1;
          if (!n_dead[cmt_thread*LOG_DEPTH]) diverge[n_entry[cmt_thread*LOG_DEPTH]] = 1'b1;
          pop_oldest(cmt_thread);
          earlier[cmt_thread] = earlier[cmt_thread] - 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!active) begin
      for (t = 0; t < THREADS; t = t + 1) r_count[t] <= '0;
      flush_hist_valid <= 2'b00;
      mode_hist[0]     <= 2'b00;
      mode_hist[1]     <= 2'b00;
      exp_valid_q[0]   <= 2'b00;
      exp_valid_q[1]   <= 2'b00;
    end else begin
      for (i = 0; i < RECORDS; i = i + 1) begin
        r_ftq[i]    <= n_ftq[i];
        r_slot[i]   <= n_slot[i];
        r_entry[i]  <= n_entry[i];
        r_dead[i]   <= n_dead[i];
        r_final[i]  <= n_final[i];
        r_domain[i] <= n_domain[i];
      end
      for (t = 0; t < THREADS; t = t + 1) r_count[t] <= n_count[t];
      flush_hist_valid     <= {flush_hist_valid[0], flush_fire};
      flush_hist_kind[0]   <= s_flush_kind;
      flush_hist_kind[1]   <= flush_hist_kind[0];
      flush_hist_thread[0] <= s_flush_thread;
      flush_hist_thread[1] <= flush_hist_thread[0];
      flush_hist_domain[0] <= s_flush_domain;
      flush_hist_domain[1] <= flush_hist_domain[0];
      mode_hist[0]         <= mode_flush_q;
      mode_hist[1]         <= mode_hist[0];
      exp_valid_q[0]       <= cmt_fire;
      exp_valid_q[1]       <= exp_valid_q[0];
    end
    exp_retire_q[0] <= exp_retire;
    exp_retire_q[1] <= exp_retire_q[0];
    exp_orphan_q[0] <= exp_orphan;
    exp_orphan_q[1] <= exp_orphan_q[0];
  end

  // --------------------------------------------------------------------------
  // Log order through the commit results
  // --------------------------------------------------------------------------
  assign fifo_ok = !active || ((obs_cmt_valid == exp_valid_q[1]) &&
                   ((obs_cmt_retire & obs_cmt_valid) == (exp_retire_q[1] & exp_valid_q[1])) &&
                   ((obs_cmt_orphan & obs_cmt_valid) == (exp_orphan_q[1] & exp_valid_q[1])));

  generate
    for (gt = 0; gt < THREADS; gt = gt + 1) begin : g_full
      assign log_full[gt] = (r_count[gt] == LOG_DEPTH);
    end
  endgenerate
  assign removed_count  = removed;
  assign redirect_event = rdr_fire;

  // --------------------------------------------------------------------------
  // Count invariant at quiet points
  // --------------------------------------------------------------------------
  logic [CNT_W-1:0] chain[0:ENTRIES-1];
  integer e;
  always @(*) begin
    for (e = 0; e < ENTRIES; e = e + 1) chain[e] = obs_commit[e*CNT_W+:CNT_W];
    for (t = 0; t < THREADS; t = t + 1)
    for (i = 0; i < LOG_DEPTH; i = i + 1)
    if (i < r_count[t] && !r_dead[t*LOG_DEPTH+i])
      chain[r_entry[t*LOG_DEPTH+i]] = adv(
        chain[r_entry[t*LOG_DEPTH+i]], r_final[t*LOG_DEPTH+i] == obs_dir[r_entry[t*LOG_DEPTH+i]]
      );
    count_ok = 1'b1;
    count_entry = '0;
    count_expected = '0;
    for (e = ENTRIES - 1; e >= 0; e = e - 1)
    if (obs_valid[e] && !diverged[e] && chain[e] != obs_spec[e*CNT_W+:CNT_W]) begin
      count_ok = 1'b0;
      count_entry = e[ENTRY_W-1:0];
      count_expected = chain[e];
    end
    if (!quiet) count_ok = 1'b1;
  end

  // --------------------------------------------------------------------------
  // Quota and unique triple
  // --------------------------------------------------------------------------
  integer s, w, w2;
  reg [2:0] held[0:THREADS-1];
  always @(*) begin
    quota_ok  = 1'b1;
    unique_ok = 1'b1;
    for (s = 0; s < SETS; s = s + 1) begin
      for (t = 0; t < THREADS; t = t + 1) held[t] = '0;
      for (w = 0; w < `KX_WAYS; w = w + 1) begin
        if (obs_valid[s*`KX_WAYS+w])
          held[obs_thread[s*`KX_WAYS+w]] = held[obs_thread[s*`KX_WAYS+w]] + 1'b1;
        for (w2 = w + 1; w2 < `KX_WAYS; w2 = w2 + 1)
        if (obs_valid[s*`KX_WAYS+w] && obs_valid[s*`KX_WAYS+w2] &&
              obs_thread[s*`KX_WAYS+w] == obs_thread[s*`KX_WAYS+w2] &&
              obs_domain[(s*`KX_WAYS+w)*`KX_DOM_W+:`KX_DOM_W] == obs_domain[(s*`KX_WAYS+w2)*`KX_DOM_W+:`KX_DOM_W] &&
              obs_tag[(s*`KX_WAYS+w)*`KX_TAG_W+:`KX_TAG_W] == obs_tag[(s*`KX_WAYS+w2)*`KX_TAG_W+:`KX_TAG_W])
          unique_ok = 1'b0;
      end
      for (t = 0; t < THREADS; t = t + 1)
      if (quiet && held[t] > eff_quota(ctrl_reg, quota_reg, t)) quota_ok = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Isolation of hits
  // --------------------------------------------------------------------------
  // A hit must match a valid way of its own thread and domain in the state of
  // its P1 or P2 cycle, because a flush in P1 is seen only from P2 on.
  wire [1:0] own_now = {
    find_way(rsp_pc1, p_thread[1], p_domain[1], obs_valid, obs_thread, obs_domain, obs_tag) >= 0,
    find_way(rsp_pc0, p_thread[1], p_domain[1], obs_valid, obs_thread, obs_domain, obs_tag) >= 0
  };
  wire [1:0] own_before = {
    find_way(rsp_pc1, p_thread[1], p_domain[1], valid_q, thread_q, domain_q, tag_q) >= 0,
    find_way(rsp_pc0, p_thread[1], p_domain[1], valid_q, thread_q, domain_q, tag_q) >= 0
  };
  // An allocation and a flush of one entry can land on one edge, so the entry
  // is never seen valid although a request accepted in between hits it. Such
  // a hit is matched against the allocation reported on the commit results.
  logic [`KX_DOM_W-1:0] block_domain[0:THREADS-1][0:FTQ_DEPTH-1];
  logic [`KX_LANES-1:0] c_thread[0:1];
  logic [`KX_LANES*PTR_W-1:0] c_ftq[0:1];
  logic [`KX_LANES*`KX_PC_W-1:0] c_pc[0:1];
  logic [1:0] alloc_own_q;
  always @(posedge clk) begin
    if (req_fire)
      block_domain[s_req_thread][s_req_ftq[PTR_W-2:0]] <= s_req_thread ? domain_reg[7:4] : domain_reg[3:0];
    c_thread[0] <= s_cmt_thread;
    c_thread[1] <= c_thread[0];
    c_ftq[0]    <= s_cmt_ftq;
    c_ftq[1]    <= c_ftq[0];
    c_pc[0]     <= s_cmt_pc;
    c_pc[1]     <= c_pc[0];
  end

  // Allocations reported in a request's P1 cycle come from commits accepted
  // before it.
  wire [`KX_PC_W-1:0] p1_pc0 = {p_pc[0], p_off[0][3:0]};
  wire [`KX_PC_W-1:0] p1_pc1 = {p_pc[0], p_off[0][7:4]};
  function automatic logic alloc_match_p1(input integer lane, input [`KX_PC_W-1:0] pc);
    reg [`KX_PC_W-1:0] apc;
    reg [PTR_W-1:0] aftq;
    begin
      apc = c_pc[1][lane*`KX_PC_W+:`KX_PC_W];
      aftq = c_ftq[1][lane*PTR_W+:PTR_W];
      alloc_match_p1 = obs_cmt_valid[lane] && obs_cmt_attempt[lane] && obs_cmt_alloc[lane] &&
                       c_thread[1][lane] == p_thread[0] && set_fold(apc) == set_fold(pc) &&
          tag_fold(apc) == tag_fold(pc) &&
          block_domain[c_thread[1][lane]][aftq[PTR_W-2:0]] == p_domain[0];
    end
  endfunction
  always @(posedge clk)
    alloc_own_q <= {
      alloc_match_p1(0, p1_pc1) || alloc_match_p1(1, p1_pc1),
      alloc_match_p1(0, p1_pc0) || alloc_match_p1(1, p1_pc0)
    };

  assign isolation_ok = !active || !m_rsp_valid || p_thread[1] != m_rsp_thread ||
                        ((m_rsp_hit & ~(own_now | own_before | alloc_own_q)) == 2'b00);

  // --------------------------------------------------------------------------
  // Rewind progress
  // --------------------------------------------------------------------------
  // Each redirect adds its own bound to what is left of the bound before
  // it, which covers a rewind that waits behind the other thread and one
  // merged into its own thread. Ready must be high once nothing is left,
  // unless the log room rule or a debug read holds it low.
  localparam BUDGET_W = 12;
  logic [BUDGET_W-1:0] budget;
  logic [1:0] resv[0:THREADS-1];
  logic [1:0] p_thread_valid[0:THREADS-1];
  logic dbg_access;
  assign dbg_access = s_apb_psel && s_apb_paddr[11:2] == (12'h034 >> 2) && !s_apb_pwrite;

  wire [BUDGET_W-1:0] budget_base = (budget != 0) ? budget - 1'b1 : '0;
  wire [BUDGET_W-1:0] budget_own = BUDGET_W'(((removed + LOG_BANKS - 1) >> $clog2(LOG_BANKS)) + 2);
  wire [  BUDGET_W:0] budget_sum = budget_base + budget_own;
  always @(posedge clk) begin
    if (!active) budget <= '0;
    else if (rdr_fire) budget <= budget_sum[BUDGET_W] ? '1 : budget_sum[BUDGET_W-1:0];
    else budget <= budget_base;
  end

  always @(*) begin
    for (t = 0; t < THREADS; t = t + 1)
    p_thread_valid[t] = {p_valid[1] && p_thread[1] == t, p_valid[0] && p_thread[0] == t};
  end
  wire [OCC_W+2:0] tight = r_count[s_req_thread] + 2 * (p_thread_valid[s_req_thread][0] +
                                                         p_thread_valid[s_req_thread][1]);
  assign progress_ok = !active || budget != 0 || s_req_ready ||
                       (tight + 2 > LOG_DEPTH) || dbg_access;

  // Pending redirect of each thread and a quiet point after a rewind
  logic rewinding_thread, rewind_seen;
  always @(posedge clk) begin
    if (!active) begin
      rewind_seen <= 1'b0;
    end else begin
      if (rdr_fire && !obs_busy) rewinding_thread <= s_rdr_thread;
      if (rdr_fire) rewind_seen <= 1'b1;
      else if (quiet) rewind_seen <= 1'b0;
    end
  end
  assign redirect_pending[0] = rdr_fire && obs_busy && !s_rdr_thread && rewinding_thread;
  assign redirect_pending[1] = rdr_fire && obs_busy && s_rdr_thread && !rewinding_thread;
  assign quiet_after_rewind  = quiet && rewind_seen;

endmodule
