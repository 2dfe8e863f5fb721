// ============================================================================
// kx_uc_cover.sv : Cover points of the Kalix-UC top level
// ============================================================================

`include "kx_uc_params.vh"

module kx_uc_cover #(
    parameter SETS  = `KX_UC_SETS,
    parameter SET_W = $clog2(SETS),
    parameter TAG_W = `KX_UC_WIN_W - $clog2(SETS)
) (
    input logic clk,
    input logic rst_n,

    // Lookup request and response
    input logic                    s_req_valid,
    input logic                    s_req_ready,
    input logic                    s_req_thread,
    input logic [`KX_UC_FTQ_W-1:0] s_req_ftq,
    input logic [`KX_UC_WIN_W-1:0] s_req_addr,
    input logic [`KX_UC_OFF_W-1:0] s_req_entry,
    input logic [`KX_UC_OFF_W-1:0] s_req_exit,
    input logic                    m_rsp_valid,
    input logic                    m_rsp_ready,
    input logic                    m_rsp_thread,
    input logic [`KX_UC_FTQ_W-1:0] m_rsp_ftq,
    input logic                    m_rsp_hit,
    input logic                    m_rsp_last,

    // Fill
    input logic                    s_fill_valid,
    input logic                    s_fill_thread,
    input logic                    s_fill_first,
    input logic                    s_fill_last,
    input logic [`KX_UC_WIN_W-1:0] s_fill_addr,
    input logic [`KX_UC_CNT_W-1:0] s_fill_count,

    // Kills, redirect and epochs
    input logic                                     s_inv_valid,
    input logic [                `KX_UC_LINE_W-1:0] s_inv_line,
    input logic                                     s_flush_valid,
    input logic                                     s_rdr_valid,
    input logic                                     s_rdr_thread,
    input logic [`KX_UC_THREADS*`KX_UC_EPOCH_W-1:0] m_epoch,

    // APB4
    input logic                     s_apb_psel,
    input logic                     s_apb_penable,
    input logic                     s_apb_pwrite,
    input logic [`KX_UC_APB_AW-1:0] s_apb_paddr,
    input logic [`KX_UC_APB_DW-1:0] s_apb_pwdata,
    input logic                     s_apb_pslverr,

    // Register fields
    input logic                          cfg_en,
    input logic [    `KX_UC_THREADS-1:0] cfg_active,
    input logic [`KX_UC_FILL_WAIT_W-1:0] cfg_fill_wait,

    // Install head and held ways
    input logic                    queue_valid,
    input logic                    queue_thread,
    input logic [       SET_W-1:0] queue_set,
    input logic [       TAG_W-1:0] queue_tag,
    input logic [`KX_UC_OFF_W-1:0] queue_entry,
    input logic [       SET_W-1:0] held_set,
    input logic [ `KX_UC_WAYS-1:0] lookup_held,
    input logic [ `KX_UC_WAYS-1:0] rsp_held,

    // Counter events
    input logic [`KX_UC_THREADS*`KX_UC_CAUSES-1:0] ev_drop,

    // Observation nets
    input logic                   obs_evict_valid,
    input logic [            4:0] obs_evict_set,
    input logic [`KX_UC_WAYS-1:0] obs_evict_ways,
    input logic                   obs_place_valid,
    input logic [`KX_UC_WAYS-1:0] obs_place_ways,
    input logic                   obs_end_valid,
    input logic                   obs_end_commit
);

  localparam EPOCH_W = `KX_UC_EPOCH_W;
  localparam CAUSES = `KX_UC_CAUSES;
  localparam FTQS = 1 << `KX_UC_FTQ_W;
  localparam CTRL_ADDR = 10'h001;

  // --------------------------------------------------------------------------
  // Port events
  // --------------------------------------------------------------------------
  wire accept = rst_n && s_req_valid && s_req_ready;
  wire handshake = rst_n && m_rsp_valid && m_rsp_ready;
  wire last_beat = rst_n && s_fill_valid && s_fill_last;
  wire [SET_W-1:0] req_set = s_req_addr[SET_W-1:0];
  wire [SET_W-1:0] beat_set = s_fill_addr[SET_W-1:0];
  wire apb_access = s_apb_psel && s_apb_penable;
  wire ctrl_write = rst_n && apb_access && s_apb_pwrite && s_apb_paddr[11:2] == CTRL_ADDR;
  wire [1:0] ctrl_active = s_apb_pwdata[2:1];
  wire active_change = ctrl_write && ctrl_active != cfg_active;

  // Both ACTIVE bits clear act as both set
  wire both_now = cfg_active == 2'b11 || cfg_active == 2'b00;
  wire both_new = ctrl_active == 2'b11 || ctrl_active == 2'b00;

  // --------------------------------------------------------------------------
  // Request table
  // --------------------------------------------------------------------------
  // Address and a step mark per thread and FTQ pointer, so a response can be
  // matched with its request.
  logic [`KX_UC_WIN_W-1:0] req_addr_table[0:1][0:FTQS-1];
  logic step_mark_table[0:1][0:FTQS-1];
  logic accept_q;
  logic accept_thread_q;
  logic [`KX_UC_FTQ_W-1:0] accept_ftq_q;
  logic [SET_W-1:0] accept_set_q;

  wire step_after_accept = rst_n && obs_evict_valid && accept_q &&
                           obs_evict_set[SET_W-1:0] == accept_set_q;

  always @(posedge clk) begin
    accept_q        <= accept;
    accept_thread_q <= s_req_thread;
    accept_ftq_q    <= s_req_ftq;
    accept_set_q    <= req_set;
    if (accept) begin
      req_addr_table[s_req_thread][s_req_ftq]  <= s_req_addr;
      step_mark_table[s_req_thread][s_req_ftq] <= 1'b0;
    end
    if (step_after_accept) step_mark_table[accept_thread_q][accept_ftq_q] <= 1'b1;
  end

  wire [`KX_UC_WIN_W-1:0] rsp_addr = req_addr_table[m_rsp_thread][m_rsp_ftq];
  wire rsp_step_mark = step_mark_table[m_rsp_thread][m_rsp_ftq];

  // --------------------------------------------------------------------------
  // Response parts
  // --------------------------------------------------------------------------
  logic [1:0] part_reg;
  logic part_thread_reg;
  logic hit_last_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      part_reg   <= 2'd0;
      hit_last_q <= 1'b0;
    end else begin
      hit_last_q <= handshake && m_rsp_hit && m_rsp_last;
      if (handshake) begin
        part_reg        <= m_rsp_last ? 2'd0 : part_reg + 2'd1;
        part_thread_reg <= m_rsp_thread;
      end else if (s_rdr_valid && s_rdr_thread == part_thread_reg) begin
        part_reg <= 2'd0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Fill runs at the port
  // --------------------------------------------------------------------------
  logic [1:0] beats_reg[0:1];
  logic [4:0] uops_reg[0:1];
  logic [1:0] open_reg;
  logic [1:0] dropping_reg;
  logic last_beat_q;
  logic last_thread_q;
  logic [SET_W-1:0] last_set_q;

  wire [1:0] run_beats = s_fill_first ? 2'd0 : beats_reg[s_fill_thread];
  wire [4:0] run_uops = (s_fill_first ? 5'd0 : uops_reg[s_fill_thread]) + {2'd0, s_fill_count};

  // Restart and orphan counts do not drop the beat's own run
  wire [CAUSES-1:0] beat_drops = ev_drop[s_fill_thread*CAUSES+:CAUSES];
  wire beat_dropped = |(beat_drops & ~((1 << `KX_UC_DROP_RESTART) | (1 << `KX_UC_DROP_ORPHAN)));

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg     <= 2'b00;
      dropping_reg <= 2'b00;
      last_beat_q  <= 1'b0;
    end else begin
      last_beat_q   <= last_beat;
      last_thread_q <= s_fill_thread;
      last_set_q    <= beat_set;
      if (s_fill_valid) begin
        beats_reg[s_fill_thread] <= run_beats + 2'd1;
        uops_reg[s_fill_thread]  <= run_uops;
        open_reg[s_fill_thread]  <= !s_fill_last;
        if (s_fill_first || s_fill_last) dropping_reg[s_fill_thread] <= 1'b0;
        if (beat_dropped && !s_fill_last) dropping_reg[s_fill_thread] <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Install progress
  // --------------------------------------------------------------------------
  logic placed_reg;
  logic place_seen_reg;
  logic [1:0] epoch_top_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      placed_reg     <= 1'b0;
      place_seen_reg <= 1'b0;
    end else begin
      if (obs_end_valid) begin
        placed_reg     <= 1'b0;
        place_seen_reg <= 1'b0;
      end else if (obs_place_valid) begin
        placed_reg     <= 1'b1;
        place_seen_reg <= 1'b1;
      end
    end
    epoch_top_q <= {&m_epoch[EPOCH_W+:EPOCH_W], &m_epoch[0+:EPOCH_W]};
  end

  wire [1:0] epoch_zero = {m_epoch[EPOCH_W+:EPOCH_W] == 8'd0, m_epoch[0+:EPOCH_W] == 8'd0};
  wire held_step = obs_evict_valid && held_set == obs_evict_set[SET_W-1:0] &&
                   |(obs_evict_ways & (lookup_held | rsp_held));
  wire commit_key = s_req_thread == queue_thread && s_req_entry == queue_entry &&
                    s_req_addr == {queue_tag, queue_set} && s_req_exit >= s_req_entry;

  // --------------------------------------------------------------------------
  // Meetings on one set, way or run
  // --------------------------------------------------------------------------
  c_inv_multiline_hit :
  cover property (@(posedge clk) rst_n && s_inv_valid && m_rsp_valid && m_rsp_hit && !m_rsp_last &&
                  rsp_addr[`KX_UC_WIN_W-1:1] == s_inv_line);
  c_inv_install :
  cover property (@(posedge clk) rst_n && s_inv_valid && placed_reg);
  c_inv_commit_cycle :
  cover property (@(posedge clk) rst_n && s_inv_valid && obs_end_valid && queue_valid);
  c_commit_request :
  cover property (@(posedge clk) accept && obs_end_valid && obs_end_commit && commit_key);
  c_replace_held :
  cover property (@(posedge clk) rst_n && held_step);
  c_both_threads_set :
  cover property (@(posedge clk) last_beat && last_beat_q && last_thread_q != s_fill_thread &&
                  last_set_q == beat_set);
  c_mode_change_install :
  cover property (@(posedge clk) active_change && placed_reg);
  c_redirect_handshake :
  cover property (@(posedge clk) handshake && !m_rsp_last && s_rdr_valid && s_rdr_thread == m_rsp_thread);
  c_redirect_request :
  cover property (@(posedge clk) accept && s_rdr_valid && s_rdr_thread == s_req_thread);
  c_kill_last_beat :
  cover property (@(posedge clk) last_beat && (s_flush_valid || s_inv_valid));
  c_flush_inv_cycle :
  cover property (@(posedge clk) rst_n && s_flush_valid && s_inv_valid);
  c_step_after_accept :
  cover property (@(posedge clk) handshake && m_rsp_hit && part_reg == 2'd0 && rsp_step_mark);

  // --------------------------------------------------------------------------
  // Partitions, kills and epochs
  // --------------------------------------------------------------------------
  c_mode_one_to_both :
  cover property (@(posedge clk) active_change && both_new && !both_now);
  c_mode_both_to_one :
  cover property (@(posedge clk) active_change && !both_new && both_now);
  c_mode_owner_move :
  cover property (@(posedge clk) active_change && !both_new && !both_now);
  c_flush_install :
  cover property (@(posedge clk) rst_n && s_flush_valid && placed_reg);
  c_epoch_wrap :
  cover property (@(posedge clk) rst_n && |(epoch_top_q & epoch_zero));
  c_inactive_thread_hit :
  cover property (@(posedge clk) handshake && m_rsp_hit && !both_now && !cfg_active[m_rsp_thread]);

  // --------------------------------------------------------------------------
  // Lookup and responses
  // --------------------------------------------------------------------------
  c_hit_three_parts :
  cover property (@(posedge clk) handshake && m_rsp_hit && m_rsp_last && part_reg == 2'd2);
  c_hits_back_to_back :
  cover property (@(posedge clk) handshake && m_rsp_hit && m_rsp_last && part_reg == 2'd0 && hit_last_q);
  c_ready_low_stall :
  cover property (@(posedge clk) rst_n && !s_req_ready && m_rsp_valid && !m_rsp_ready);
  c_request_disabled :
  cover property (@(posedge clk) accept && !cfg_en);
  c_exit_before_entry :
  cover property (@(posedge clk) accept && s_req_exit < s_req_entry);

  // --------------------------------------------------------------------------
  // Fill runs and drops
  // --------------------------------------------------------------------------
  c_run_18_uops :
  cover property (@(posedge clk) last_beat && run_beats == 2'd2 && run_uops == 5'd18);
  c_first_beat_dropping :
  cover property (@(posedge clk) rst_n && s_fill_valid && s_fill_first && !s_fill_last &&
                  dropping_reg[s_fill_thread]);
  c_both_threads_open :
  cover property (@(posedge clk) rst_n && open_reg == 2'b11);
  c_drop_off_t0 :
  cover property (@(posedge clk) rst_n && ev_drop[0*CAUSES+0]);
  c_drop_orphan_t0 :
  cover property (@(posedge clk) rst_n && ev_drop[0*CAUSES+1]);
  c_drop_malform_t0 :
  cover property (@(posedge clk) rst_n && ev_drop[0*CAUSES+2]);
  c_drop_length_t0 :
  cover property (@(posedge clk) rst_n && ev_drop[0*CAUSES+3]);
  c_drop_space_t0 :
  cover property (@(posedge clk) rst_n && ev_drop[0*CAUSES+4]);
  c_drop_restart_t0 :
  cover property (@(posedge clk) rst_n && ev_drop[0*CAUSES+5]);
  c_drop_cross_t0 :
  cover property (@(posedge clk) rst_n && ev_drop[0*CAUSES+6]);
  c_drop_stale_t0 :
  cover property (@(posedge clk) rst_n && ev_drop[0*CAUSES+7]);
  c_drop_off_t1 :
  cover property (@(posedge clk) rst_n && ev_drop[1*CAUSES+0]);
  c_drop_orphan_t1 :
  cover property (@(posedge clk) rst_n && ev_drop[1*CAUSES+1]);
  c_drop_malform_t1 :
  cover property (@(posedge clk) rst_n && ev_drop[1*CAUSES+2]);
  c_drop_length_t1 :
  cover property (@(posedge clk) rst_n && ev_drop[1*CAUSES+3]);
  c_drop_space_t1 :
  cover property (@(posedge clk) rst_n && ev_drop[1*CAUSES+4]);
  c_drop_restart_t1 :
  cover property (@(posedge clk) rst_n && ev_drop[1*CAUSES+5]);
  c_drop_cross_t1 :
  cover property (@(posedge clk) rst_n && ev_drop[1*CAUSES+6]);
  c_drop_stale_t1 :
  cover property (@(posedge clk) rst_n && ev_drop[1*CAUSES+7]);

  // --------------------------------------------------------------------------
  // Install steps
  // --------------------------------------------------------------------------
  c_evict_step :
  cover property (@(posedge clk) rst_n && obs_evict_valid && !held_step);
  c_place_three_lines :
  cover property (@(posedge clk) rst_n && obs_place_valid && $countones(obs_place_ways) == 3);
  c_stale_after_place :
  cover property (@(posedge clk) rst_n && obs_end_valid && !obs_end_commit && place_seen_reg);
  c_stale_before_place :
  cover property (@(posedge clk) rst_n && obs_end_valid && !obs_end_commit && !place_seen_reg);
  c_end_wait_zero :
  cover property (@(posedge clk) rst_n && obs_end_valid && obs_end_commit && cfg_fill_wait == 4'd0);
  c_end_wait_max :
  cover property (@(posedge clk) rst_n && obs_end_valid && obs_end_commit && cfg_fill_wait == 4'd15);

  // --------------------------------------------------------------------------
  // Registers and reset
  // --------------------------------------------------------------------------
  c_apb_error :
  cover property (@(posedge clk) rst_n && apb_access && s_apb_pslverr);
  c_counter_clear :
  cover property (@(posedge clk) ctrl_write && s_apb_pwdata[8]);
  c_reset_traffic :
  cover property (@(posedge clk) !rst_n && (m_rsp_valid || queue_valid || open_reg != 2'b00));

endmodule

bind kx_uc_top kx_uc_cover #(
    .SETS(SETS)
) u_kx_uc_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_req_valid    (s_req_valid),
    .s_req_ready    (s_req_ready),
    .s_req_thread   (s_req_thread),
    .s_req_ftq      (s_req_ftq),
    .s_req_addr     (s_req_addr),
    .s_req_entry    (s_req_entry),
    .s_req_exit     (s_req_exit),
    .m_rsp_valid    (m_rsp_valid),
    .m_rsp_ready    (m_rsp_ready),
    .m_rsp_thread   (m_rsp_thread),
    .m_rsp_ftq      (m_rsp_ftq),
    .m_rsp_hit      (m_rsp_hit),
    .m_rsp_last     (m_rsp_last),
    .s_fill_valid   (s_fill_valid),
    .s_fill_thread  (s_fill_thread),
    .s_fill_first   (s_fill_first),
    .s_fill_last    (s_fill_last),
    .s_fill_addr    (s_fill_addr),
    .s_fill_count   (s_fill_count),
    .s_inv_valid    (s_inv_valid),
    .s_inv_line     (s_inv_line),
    .s_flush_valid  (s_flush_valid),
    .s_rdr_valid    (s_rdr_valid),
    .s_rdr_thread   (s_rdr_thread),
    .m_epoch        (m_epoch),
    .s_apb_psel     (s_apb_psel),
    .s_apb_penable  (s_apb_penable),
    .s_apb_pwrite   (s_apb_pwrite),
    .s_apb_paddr    (s_apb_paddr),
    .s_apb_pwdata   (s_apb_pwdata),
    .s_apb_pslverr  (s_apb_pslverr),
    .cfg_en         (cfg_en),
    .cfg_active     (cfg_active),
    .cfg_fill_wait  (cfg_fill_wait),
    .queue_valid    (queue_valid),
    .queue_thread   (queue_thread),
    .queue_set      (queue_set),
    .queue_tag      (queue_tag),
    .queue_entry    (queue_entry),
    .held_set       (held_set),
    .lookup_held    (lookup_held),
    .rsp_held       (rsp_held),
    .ev_drop        (ev_drop),
    .obs_evict_valid(obs_evict_valid),
    .obs_evict_set  (obs_evict_set),
    .obs_evict_ways (obs_evict_ways),
    .obs_place_valid(obs_place_valid),
    .obs_place_ways (obs_place_ways),
    .obs_end_valid  (obs_end_valid),
    .obs_end_commit (obs_end_commit)
);
