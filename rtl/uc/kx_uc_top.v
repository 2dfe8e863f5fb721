// ============================================================================
// kx_uc_top.v : Kalix-UC micro-op cache top level
// ============================================================================

`include "kx_uc_params.vh"

module kx_uc_top #(
    parameter SETS       = `KX_UC_SETS,
    parameter FILL_LINES = `KX_UC_FILL_LINES,
    parameter FILL_RUNS  = `KX_UC_FILL_RUNS,
    parameter RSP_DEPTH  = `KX_UC_RSP_DEPTH
) (
    input wire clk,
    input wire rst_n,

    // Lookup request
    input  wire                    s_req_valid,
    output wire                    s_req_ready,
    input  wire                    s_req_thread,
    input  wire [`KX_UC_FTQ_W-1:0] s_req_ftq,
    input  wire [`KX_UC_WIN_W-1:0] s_req_addr,
    input  wire [`KX_UC_OFF_W-1:0] s_req_entry,
    input  wire [`KX_UC_OFF_W-1:0] s_req_exit,

    // Lookup response
    output wire                                m_rsp_valid,
    input  wire                                m_rsp_ready,
    output wire                                m_rsp_thread,
    output wire [            `KX_UC_FTQ_W-1:0] m_rsp_ftq,
    output wire                                m_rsp_hit,
    output wire                                m_rsp_last,
    output wire [            `KX_UC_CNT_W-1:0] m_rsp_count,
    output wire [`KX_UC_UOPS*`KX_UC_UOP_W-1:0] m_rsp_uop,
    output wire [`KX_UC_UOPS*`KX_UC_OFF_W-1:0] m_rsp_uop_off,
    output wire [            `KX_UC_END_W-1:0] m_rsp_end,

    // Fill
    input wire                                s_fill_valid,
    input wire                                s_fill_thread,
    input wire                                s_fill_first,
    input wire                                s_fill_last,
    input wire [            `KX_UC_WIN_W-1:0] s_fill_addr,
    input wire [            `KX_UC_OFF_W-1:0] s_fill_entry,
    input wire [          `KX_UC_EPOCH_W-1:0] s_fill_ticket,
    input wire [            `KX_UC_CNT_W-1:0] s_fill_count,
    input wire [`KX_UC_UOPS*`KX_UC_UOP_W-1:0] s_fill_uop,
    input wire [`KX_UC_UOPS*`KX_UC_OFF_W-1:0] s_fill_uop_off,
    input wire [            `KX_UC_END_W-1:0] s_fill_end,

    // Invalidation, flush and redirect
    input wire                     s_inv_valid,
    input wire [`KX_UC_LINE_W-1:0] s_inv_line,
    input wire                     s_flush_valid,
    input wire                     s_flush_all,
    input wire                     s_flush_thread,
    input wire                     s_rdr_valid,
    input wire                     s_rdr_thread,

    // Epochs
    output wire [`KX_UC_THREADS*`KX_UC_EPOCH_W-1:0] m_epoch,

    // APB4 slave
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [  `KX_UC_APB_AW-1:0] s_apb_paddr,
    input  wire [  `KX_UC_APB_DW-1:0] s_apb_pwdata,
    input  wire [`KX_UC_APB_DW/8-1:0] s_apb_pstrb,
    input  wire [                2:0] s_apb_pprot,
    output wire                       s_apb_pready,
    output wire [  `KX_UC_APB_DW-1:0] s_apb_prdata,
    output wire                       s_apb_pslverr
);

  // --------------------------------------------------------------------------
  // Derived sizes
  // --------------------------------------------------------------------------
  localparam SET_W = $clog2(SETS);
  localparam TAG_W = `KX_UC_WIN_W - SET_W;
  localparam WAYS = `KX_UC_WAYS;
  localparam WAY_W = `KX_UC_WAY_W;
  localparam PARTS = `KX_UC_PARTS;
  localparam LINES = SETS * WAYS;
  localparam ADDR_W = SET_W + WAY_W;
  localparam FREE_W = $clog2(RSP_DEPTH) + 1;
  localparam WORD_W = `KX_UC_WORD_W;
  localparam OFF_W = `KX_UC_OFF_W;
  localparam END_W = `KX_UC_END_W;
  localparam EPOCHS_W = `KX_UC_THREADS * `KX_UC_EPOCH_W;
  localparam DROPS_W = `KX_UC_THREADS * `KX_UC_CAUSES;

  // --------------------------------------------------------------------------
  // Register fields
  // --------------------------------------------------------------------------
  wire                                cfg_en;
  wire [          `KX_UC_THREADS-1:0] cfg_active;
  wire [      `KX_UC_FILL_WAIT_W-1:0] cfg_fill_wait;

  // --------------------------------------------------------------------------
  // Lookup compare
  // --------------------------------------------------------------------------
  wire                                cmp_valid;
  wire                                cmp_enable;
  wire                                cmp_thread;
  wire [                   SET_W-1:0] cmp_set;
  wire [                   TAG_W-1:0] cmp_tag;
  wire [                   OFF_W-1:0] cmp_entry;
  wire [                   OFF_W-1:0] cmp_exit;
  wire                                cmp_hit;
  wire [                   PARTS-1:0] cmp_need;
  wire [             PARTS*WAY_W-1:0] cmp_way;
  wire [                   END_W-1:0] cmp_end;

  // --------------------------------------------------------------------------
  // Install view, frees and commit
  // --------------------------------------------------------------------------
  wire [                   SET_W-1:0] view_set;
  wire [                    WAYS-1:0] view_valid;
  wire [                    WAYS-1:0] view_thread;
  wire [              WAYS*TAG_W-1:0] view_tag;
  wire [              WAYS*OFF_W-1:0] view_entry;
  wire [            `KX_UC_LRU_W-1:0] view_lru;
  wire                                free_valid;
  wire [                    WAYS-1:0] free_ways;
  wire                                commit_valid;
  wire [           `KX_UC_PART_W-1:0] commit_lines;
  wire [             PARTS*WAY_W-1:0] commit_way;
  wire                                commit_thread;
  wire [                   TAG_W-1:0] commit_tag;
  wire [                   OFF_W-1:0] commit_entry;
  wire [                   END_W-1:0] commit_end;
  wire [             PARTS*OFF_W-1:0] commit_first;
  wire [             PARTS*OFF_W-1:0] commit_final;

  // --------------------------------------------------------------------------
  // Kills, mode and epochs
  // --------------------------------------------------------------------------
  wire                                kill_inv_valid;
  wire [           `KX_UC_LINE_W-1:0] kill_inv_line;
  wire [          `KX_UC_THREADS-1:0] kill_thread;
  wire                                kill_part;
  wire                                mode_both;
  wire                                mode_owner;
  wire [                EPOCHS_W-1:0] epoch;
  wire [                EPOCHS_W-1:0] epoch_next;

  // --------------------------------------------------------------------------
  // RAM port
  // --------------------------------------------------------------------------
  wire                                rd_request;
  wire [                  ADDR_W-1:0] rd_addr;
  wire                                rd_grant;
  wire                                ram_ce;
  wire                                ram_we;
  wire [                  ADDR_W-1:0] ram_addr;
  wire [                  WORD_W-1:0] ram_wdata;
  wire [                  WORD_W-1:0] ram_rdata;

  // --------------------------------------------------------------------------
  // Response push
  // --------------------------------------------------------------------------
  wire                                push_valid;
  wire                                push_thread;
  wire [            `KX_UC_FTQ_W-1:0] push_ftq;
  wire                                push_hit;
  wire                                push_last;
  wire [            `KX_UC_CNT_W-1:0] push_count;
  wire [`KX_UC_UOPS*`KX_UC_UOP_W-1:0] push_uop;
  wire [       `KX_UC_UOPS*OFF_W-1:0] push_uop_off;
  wire [                   END_W-1:0] push_end;
  wire [                   SET_W-1:0] push_set;
  wire [                   WAY_W-1:0] push_way;
  wire [                  FREE_W-1:0] rsp_free;

  // --------------------------------------------------------------------------
  // Held ways
  // --------------------------------------------------------------------------
  wire [                   SET_W-1:0] held_set;
  wire [                    WAYS-1:0] lookup_held;
  wire [                    WAYS-1:0] rsp_held;

  // --------------------------------------------------------------------------
  // Install queue
  // --------------------------------------------------------------------------
  wire                                queue_valid;
  wire                                queue_thread;
  wire [                   SET_W-1:0] queue_set;
  wire [                   TAG_W-1:0] queue_tag;
  wire [                   OFF_W-1:0] queue_entry;
  wire [          `KX_UC_EPOCH_W-1:0] queue_ticket;
  wire                                queue_stale;
  wire [           `KX_UC_PART_W-1:0] queue_lines;
  wire [                   END_W-1:0] queue_end;
  wire [             PARTS*OFF_W-1:0] queue_first;
  wire [             PARTS*OFF_W-1:0] queue_final;
  wire [           `KX_UC_PART_W-1:0] queue_part;
  wire [                  WORD_W-1:0] queue_word;
  wire                                queue_release;

  // --------------------------------------------------------------------------
  // Counter events and status
  // --------------------------------------------------------------------------
  wire                                ev_req_valid;
  wire                                ev_req_thread;
  wire                                ev_hit_valid;
  wire                                ev_hit_thread;
  wire                                ev_uops_valid;
  wire                                ev_uops_thread;
  wire [            `KX_UC_CNT_W-1:0] ev_uops_count;
  wire                                ev_install_valid;
  wire                                ev_stale_valid;
  wire                                ev_end_thread;
  wire [                 DROPS_W-1:0] ev_drop;
  wire                                ev_inv_valid;
  wire [                         4:0] inv_lines;
  wire                                busy;
  wire [          `KX_UC_THREADS-1:0] open;

  // --------------------------------------------------------------------------
  // Observation nets
  // --------------------------------------------------------------------------
  // Read by the testbench and bound checkers only.
  wire                                obs_evict_valid;
  wire [                         4:0] obs_evict_set;
  wire [                    WAYS-1:0] obs_evict_ways;
  wire                                obs_place_valid;
  wire [                    WAYS-1:0] obs_place_ways;
  wire                                obs_end_valid;
  wire                                obs_end_commit;

  assign m_epoch = epoch;

  // --------------------------------------------------------------------------
  // Line metadata
  // --------------------------------------------------------------------------
  kx_uc_tag #(
      .SETS(SETS)
  ) u_tag (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmp_valid     (cmp_valid),
      .cmp_enable    (cmp_enable),
      .cmp_thread    (cmp_thread),
      .cmp_set       (cmp_set),
      .cmp_tag       (cmp_tag),
      .cmp_entry     (cmp_entry),
      .cmp_exit      (cmp_exit),
      .cmp_hit       (cmp_hit),
      .cmp_need      (cmp_need),
      .cmp_way       (cmp_way),
      .cmp_end       (cmp_end),
      .view_set      (view_set),
      .view_valid    (view_valid),
      .view_thread   (view_thread),
      .view_tag      (view_tag),
      .view_entry    (view_entry),
      .view_lru      (view_lru),
      .free_valid    (free_valid),
      .free_ways     (free_ways),
      .commit_valid  (commit_valid),
      .commit_lines  (commit_lines),
      .commit_way    (commit_way),
      .commit_thread (commit_thread),
      .commit_tag    (commit_tag),
      .commit_entry  (commit_entry),
      .commit_end    (commit_end),
      .commit_first  (commit_first),
      .commit_final  (commit_final),
      .kill_inv_valid(kill_inv_valid),
      .kill_inv_line (kill_inv_line),
      .kill_thread   (kill_thread),
      .kill_part     (kill_part),
      .inv_lines     (inv_lines)
  );

  // --------------------------------------------------------------------------
  // Lookup pipeline
  // --------------------------------------------------------------------------
  kx_uc_lookup #(
      .SETS     (SETS),
      .RSP_DEPTH(RSP_DEPTH)
  ) u_lookup (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_req_valid  (s_req_valid),
      .s_req_ready  (s_req_ready),
      .s_req_thread (s_req_thread),
      .s_req_ftq    (s_req_ftq),
      .s_req_addr   (s_req_addr),
      .s_req_entry  (s_req_entry),
      .s_req_exit   (s_req_exit),
      .s_rdr_valid  (s_rdr_valid),
      .s_rdr_thread (s_rdr_thread),
      .cfg_en       (cfg_en),
      .cmp_valid    (cmp_valid),
      .cmp_enable   (cmp_enable),
      .cmp_thread   (cmp_thread),
      .cmp_set      (cmp_set),
      .cmp_tag      (cmp_tag),
      .cmp_entry    (cmp_entry),
      .cmp_exit     (cmp_exit),
      .cmp_hit      (cmp_hit),
      .cmp_need     (cmp_need),
      .cmp_way      (cmp_way),
      .cmp_end      (cmp_end),
      .rd_request   (rd_request),
      .rd_addr      (rd_addr),
      .rd_grant     (rd_grant),
      .ram_rdata    (ram_rdata),
      .push_valid   (push_valid),
      .push_thread  (push_thread),
      .push_ftq     (push_ftq),
      .push_hit     (push_hit),
      .push_last    (push_last),
      .push_count   (push_count),
      .push_uop     (push_uop),
      .push_uop_off (push_uop_off),
      .push_end     (push_end),
      .push_set     (push_set),
      .push_way     (push_way),
      .rsp_free     (rsp_free),
      .held_set     (held_set),
      .lookup_held  (lookup_held),
      .ev_req_valid (ev_req_valid),
      .ev_req_thread(ev_req_thread),
      .ev_hit_valid (ev_hit_valid),
      .ev_hit_thread(ev_hit_thread)
  );

  // --------------------------------------------------------------------------
  // Response queue
  // --------------------------------------------------------------------------
  kx_uc_rsp #(
      .SETS     (SETS),
      .RSP_DEPTH(RSP_DEPTH)
  ) u_rsp (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_valid    (push_valid),
      .push_thread   (push_thread),
      .push_ftq      (push_ftq),
      .push_hit      (push_hit),
      .push_last     (push_last),
      .push_count    (push_count),
      .push_uop      (push_uop),
      .push_uop_off  (push_uop_off),
      .push_end      (push_end),
      .push_set      (push_set),
      .push_way      (push_way),
      .m_rsp_valid   (m_rsp_valid),
      .m_rsp_ready   (m_rsp_ready),
      .m_rsp_thread  (m_rsp_thread),
      .m_rsp_ftq     (m_rsp_ftq),
      .m_rsp_hit     (m_rsp_hit),
      .m_rsp_last    (m_rsp_last),
      .m_rsp_count   (m_rsp_count),
      .m_rsp_uop     (m_rsp_uop),
      .m_rsp_uop_off (m_rsp_uop_off),
      .m_rsp_end     (m_rsp_end),
      .s_rdr_valid   (s_rdr_valid),
      .s_rdr_thread  (s_rdr_thread),
      .rsp_free      (rsp_free),
      .held_set      (held_set),
      .rsp_held      (rsp_held),
      .ev_uops_valid (ev_uops_valid),
      .ev_uops_thread(ev_uops_thread),
      .ev_uops_count (ev_uops_count)
  );

  // --------------------------------------------------------------------------
  // Fill buffer
  // --------------------------------------------------------------------------
  kx_uc_fill #(
      .SETS      (SETS),
      .FILL_LINES(FILL_LINES),
      .FILL_RUNS (FILL_RUNS)
  ) u_fill (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_fill_valid  (s_fill_valid),
      .s_fill_thread (s_fill_thread),
      .s_fill_first  (s_fill_first),
      .s_fill_last   (s_fill_last),
      .s_fill_addr   (s_fill_addr),
      .s_fill_entry  (s_fill_entry),
      .s_fill_ticket (s_fill_ticket),
      .s_fill_count  (s_fill_count),
      .s_fill_uop    (s_fill_uop),
      .s_fill_uop_off(s_fill_uop_off),
      .s_fill_end    (s_fill_end),
      .cfg_en        (cfg_en),
      .mode_both     (mode_both),
      .mode_owner    (mode_owner),
      .epoch_next    (epoch_next),
      .queue_valid   (queue_valid),
      .queue_thread  (queue_thread),
      .queue_set     (queue_set),
      .queue_tag     (queue_tag),
      .queue_entry   (queue_entry),
      .queue_ticket  (queue_ticket),
      .queue_stale   (queue_stale),
      .queue_lines   (queue_lines),
      .queue_end     (queue_end),
      .queue_first   (queue_first),
      .queue_final   (queue_final),
      .queue_part    (queue_part),
      .queue_word    (queue_word),
      .queue_release (queue_release),
      .ev_drop       (ev_drop),
      .open          (open)
  );

  // --------------------------------------------------------------------------
  // Install
  // --------------------------------------------------------------------------
  kx_uc_install #(
      .SETS(SETS)
  ) u_install (
      .clk             (clk),
      .rst_n           (rst_n),
      .queue_valid     (queue_valid),
      .queue_thread    (queue_thread),
      .queue_set       (queue_set),
      .queue_tag       (queue_tag),
      .queue_entry     (queue_entry),
      .queue_ticket    (queue_ticket),
      .queue_stale     (queue_stale),
      .queue_lines     (queue_lines),
      .queue_end       (queue_end),
      .queue_first     (queue_first),
      .queue_final     (queue_final),
      .queue_part      (queue_part),
      .queue_word      (queue_word),
      .queue_release   (queue_release),
      .view_set        (view_set),
      .view_valid      (view_valid),
      .view_thread     (view_thread),
      .view_tag        (view_tag),
      .view_entry      (view_entry),
      .view_lru        (view_lru),
      .free_valid      (free_valid),
      .free_ways       (free_ways),
      .commit_valid    (commit_valid),
      .commit_lines    (commit_lines),
      .commit_way      (commit_way),
      .commit_thread   (commit_thread),
      .commit_tag      (commit_tag),
      .commit_entry    (commit_entry),
      .commit_end      (commit_end),
      .commit_first    (commit_first),
      .commit_final    (commit_final),
      .held_set        (held_set),
      .lookup_held     (lookup_held),
      .rsp_held        (rsp_held),
      .mode_both       (mode_both),
      .mode_owner      (mode_owner),
      .epoch_next      (epoch_next),
      .cfg_fill_wait   (cfg_fill_wait),
      .rd_request      (rd_request),
      .rd_addr         (rd_addr),
      .rd_grant        (rd_grant),
      .ram_ce          (ram_ce),
      .ram_we          (ram_we),
      .ram_addr        (ram_addr),
      .ram_wdata       (ram_wdata),
      .ev_install_valid(ev_install_valid),
      .ev_stale_valid  (ev_stale_valid),
      .ev_end_thread   (ev_end_thread),
      .busy            (busy),
      .obs_evict_valid (obs_evict_valid),
      .obs_evict_set   (obs_evict_set),
      .obs_evict_ways  (obs_evict_ways),
      .obs_place_valid (obs_place_valid),
      .obs_place_ways  (obs_place_ways),
      .obs_end_valid   (obs_end_valid),
      .obs_end_commit  (obs_end_commit)
  );

  // --------------------------------------------------------------------------
  // Invalidation, flush and epochs
  // --------------------------------------------------------------------------
  kx_uc_inval u_inval (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_inv_valid   (s_inv_valid),
      .s_inv_line    (s_inv_line),
      .s_flush_valid (s_flush_valid),
      .s_flush_all   (s_flush_all),
      .s_flush_thread(s_flush_thread),
      .cfg_active    (cfg_active),
      .kill_inv_valid(kill_inv_valid),
      .kill_inv_line (kill_inv_line),
      .kill_thread   (kill_thread),
      .kill_part     (kill_part),
      .mode_both     (mode_both),
      .mode_owner    (mode_owner),
      .epoch         (epoch),
      .epoch_next    (epoch_next),
      .ev_inv_valid  (ev_inv_valid)
  );

  // --------------------------------------------------------------------------
  // Data RAM
  // --------------------------------------------------------------------------
  kx_uc_ram #(
      .DEPTH(LINES),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk      (clk),
      .ram_ce   (ram_ce),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
  );

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  kx_uc_regs u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_apb_psel      (s_apb_psel),
      .s_apb_penable   (s_apb_penable),
      .s_apb_pwrite    (s_apb_pwrite),
      .s_apb_paddr     (s_apb_paddr),
      .s_apb_pwdata    (s_apb_pwdata),
      .s_apb_pstrb     (s_apb_pstrb),
      .s_apb_pprot     (s_apb_pprot),
      .s_apb_pready    (s_apb_pready),
      .s_apb_prdata    (s_apb_prdata),
      .s_apb_pslverr   (s_apb_pslverr),
      .cfg_en          (cfg_en),
      .cfg_active      (cfg_active),
      .cfg_fill_wait   (cfg_fill_wait),
      .ev_req_valid    (ev_req_valid),
      .ev_req_thread   (ev_req_thread),
      .ev_hit_valid    (ev_hit_valid),
      .ev_hit_thread   (ev_hit_thread),
      .ev_uops_valid   (ev_uops_valid),
      .ev_uops_thread  (ev_uops_thread),
      .ev_uops_count   (ev_uops_count),
      .ev_install_valid(ev_install_valid),
      .ev_stale_valid  (ev_stale_valid),
      .ev_end_thread   (ev_end_thread),
      .ev_drop         (ev_drop),
      .ev_inv_valid    (ev_inv_valid),
      .inv_lines       (inv_lines),
      .busy            (busy),
      .open            (open),
      .epoch           (epoch)
  );

endmodule
