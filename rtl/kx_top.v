// ============================================================================
// kx_top.v : Kalix-LP loop predictor top level
// ============================================================================

`include "kx_params.vh"

module kx_top #(
    parameter SETS      = `KX_SETS,
    parameter FTQ_DEPTH = `KX_FTQ_DEPTH,
    parameter LOG_DEPTH = `KX_LOG_DEPTH,
    parameter LOG_BANKS = `KX_LOG_BANKS
) (
    input wire clk,
    input wire rst_n,

    // Prediction request
    input  wire                           s_req_valid,
    output wire                           s_req_ready,
    input  wire                           s_req_thread,
    input  wire [    $clog2(FTQ_DEPTH):0] s_req_ftq,
    input  wire [          `KX_BLK_W-1:0] s_req_pc,
    input  wire [          `KX_SLOTS-1:0] s_req_slot_valid,
    input  wire [`KX_SLOTS*`KX_OFF_W-1:0] s_req_slot_off,

    // Main prediction
    input wire [            `KX_SLOTS-1:0] s_main_dir,
    input wire [`KX_SLOTS*`KX_MCONF_W-1:0] s_main_conf,

    // Prediction response
    output wire                       m_rsp_valid,
    output wire                       m_rsp_thread,
    output wire [$clog2(FTQ_DEPTH):0] m_rsp_ftq,
    output wire [      `KX_SLOTS-1:0] m_rsp_hit,
    output wire [      `KX_SLOTS-1:0] m_rsp_override,
    output wire [      `KX_SLOTS-1:0] m_rsp_loop_dir,

    // Commit
    input wire [                      `KX_LANES-1:0] s_cmt_valid,
    input wire [                      `KX_LANES-1:0] s_cmt_thread,
    input wire [`KX_LANES*($clog2(FTQ_DEPTH)+1)-1:0] s_cmt_ftq,
    input wire [                      `KX_LANES-1:0] s_cmt_slot,
    input wire [             `KX_LANES*`KX_PC_W-1:0] s_cmt_pc,
    input wire [                      `KX_LANES-1:0] s_cmt_taken,
    input wire [                      `KX_LANES-1:0] s_cmt_backward,
    input wire [                      `KX_LANES-1:0] s_cmt_main_dir,

    // Redirect
    input wire                       s_rdr_valid,
    input wire                       s_rdr_thread,
    input wire [$clog2(FTQ_DEPTH):0] s_rdr_ftq,
    input wire                       s_rdr_slot,
    input wire                       s_rdr_mispredict,
    input wire                       s_rdr_taken,

    // Flush
    input wire                 s_flush_valid,
    input wire [          1:0] s_flush_kind,
    input wire                 s_flush_thread,
    input wire [`KX_DOM_W-1:0] s_flush_domain,

    // APB4 slave
    input  wire                        s_apb_psel,
    input  wire                        s_apb_penable,
    input  wire                        s_apb_pwrite,
    input  wire [  `KX_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [  `KX_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [`KX_APB_DATA_W/8-1:0] s_apb_pstrb,
    input  wire [                 2:0] s_apb_pprot,
    output wire [  `KX_APB_DATA_W-1:0] s_apb_prdata,
    output wire                        s_apb_pready,
    output wire                        s_apb_pslverr
);

  // --------------------------------------------------------------------------
  // Derived sizes
  // --------------------------------------------------------------------------
  localparam WAYS = `KX_WAYS;
  localparam SET_W = $clog2(SETS);
  localparam ENTRY_W = SET_W + `KX_WAY_W;
  localparam ENTRIES = SETS * WAYS;
  localparam FTQ_PTR_W = $clog2(FTQ_DEPTH) + 1;
  localparam LOG_CNT_W = $clog2(LOG_DEPTH + 1);
  localparam QUOTA_W = 3;
  localparam TOKEN_W = 4;
  localparam REFILL_W = 8;
  localparam OCC_W = 9;

  // --------------------------------------------------------------------------
  // Register fields
  // --------------------------------------------------------------------------
  wire                                 ctrl_en;
  wire [              `KX_THREADS-1:0] ctrl_ovr_en;
  wire                                 ctrl_train_en;
  wire [              `KX_THREADS-1:0] ctrl_active;
  wire [      `KX_THREADS*QUOTA_W-1:0] quota;
  wire [                  QUOTA_W-1:0] conf_limit;
  wire [                  TOKEN_W-1:0] tok_depth;
  wire [                 REFILL_W-1:0] tok_refill;
  wire                                 tok_wr;
  wire [              `KX_THREADS-1:0] dom_we;
  wire [    `KX_THREADS*`KX_DOM_W-1:0] dom_wdata;
  wire [    `KX_THREADS*`KX_DOM_W-1:0] dom_reg;

  // --------------------------------------------------------------------------
  // Flush decode
  // --------------------------------------------------------------------------
  wire [              `KX_THREADS-1:0] fl_threads;
  wire                                 fl_dom_valid;
  wire [              `KX_THREADS-1:0] mode_flush;
  wire [                `KX_DOM_W-1:0] fl_domain;

  // --------------------------------------------------------------------------
  // Debug read
  // --------------------------------------------------------------------------
  wire [                  ENTRY_W-1:0] dbg_entry;
  wire [                    SET_W-1:0] dbg_set = dbg_entry[ENTRY_W-1:`KX_WAY_W];
  wire                                 dbg_hold;
  wire                                 p1_busy;

  // --------------------------------------------------------------------------
  // Lookup and count read
  // --------------------------------------------------------------------------
  wire [          `KX_SLOTS*SET_W-1:0] lk_set;
  wire [           `KX_SLOTS*WAYS-1:0] lk_valid;
  wire [           `KX_SLOTS*WAYS-1:0] lk_thread;
  wire [ `KX_SLOTS*WAYS*`KX_DOM_W-1:0] lk_domain;
  wire [ `KX_SLOTS*WAYS*`KX_TAG_W-1:0] lk_tag;
  wire [           `KX_SLOTS*WAYS-1:0] lk_dir;
  wire [ `KX_SLOTS*WAYS*`KX_CNT_W-1:0] lk_trip;
  wire [`KX_SLOTS*WAYS*`KX_CONF_W-1:0] lk_conf;
  wire [           `KX_SLOTS*WAYS-1:0] lk_gen;
  wire [          `KX_SLOTS*SET_W-1:0] cr_set;
  wire [ `KX_SLOTS*WAYS*`KX_CNT_W-1:0] cr_spec;

  // --------------------------------------------------------------------------
  // Record and bump requests
  // --------------------------------------------------------------------------
  wire [                `KX_SLOTS-1:0] pq_valid;
  wire                                 pq_thread;
  wire [                FTQ_PTR_W-1:0] pq_ftq;
  wire [        `KX_SLOTS*ENTRY_W-1:0] pq_entry;
  wire [                `KX_SLOTS-1:0] pq_gen;
  wire [      `KX_SLOTS*`KX_CNT_W-1:0] pq_old;
  wire [      `KX_SLOTS*`KX_CNT_W-1:0] pq_new;
  wire [                `KX_SLOTS-1:0] pq_loop_dir;
  wire [                `KX_SLOTS-1:0] pq_main_dir;
  wire [                `KX_SLOTS-1:0] pq_override;
  wire [                `KX_SLOTS-1:0] pq_confident;
  wire [                `KX_DOM_W-1:0] pq_domain;
  wire [                `KX_SLOTS-1:0] pq_dead;
  wire [                `KX_SLOTS-1:0] pq_landed;
  wire                                 p0_fire;
  wire                                 p0_thread;
  wire [                FTQ_PTR_W-1:0] p0_ftq;

  // --------------------------------------------------------------------------
  // Commit pipeline
  // --------------------------------------------------------------------------
  wire [      `KX_LANES*`KX_DOM_W-1:0] t1_domain;
  wire [                `KX_LANES-1:0] t1_retire;
  wire [                `KX_LANES-1:0] t1_orphan;
  wire [        `KX_LANES*ENTRY_W-1:0] t1_rec_entry;
  wire [                `KX_LANES-1:0] t1_rec_gen;
  wire [      `KX_LANES*`KX_CNT_W-1:0] t1_rec_old;
  wire [                `KX_LANES-1:0] t1_rec_loop_dir;
  wire [                `KX_LANES-1:0] t1_rec_main_dir;
  wire [                `KX_LANES-1:0] t1_rec_override;
  wire [                `KX_LANES-1:0] t1_rec_confident;
  wire [                `KX_LANES-1:0] t1_rec_dead;
  wire [      `KX_LANES*`KX_CNT_W-1:0] t1_commit_count;

  wire [                `KX_LANES-1:0] tr_commit;
  wire [          `KX_LANES*SET_W-1:0] tr_set;
  wire [           `KX_LANES*WAYS-1:0] tr_valid;
  wire [           `KX_LANES*WAYS-1:0] tr_thread;
  wire [ `KX_LANES*WAYS*`KX_DOM_W-1:0] tr_domain;
  wire [ `KX_LANES*WAYS*`KX_TAG_W-1:0] tr_tag;
  wire [           `KX_LANES*WAYS-1:0] tr_dir;
  wire [ `KX_LANES*WAYS*`KX_CNT_W-1:0] tr_trip;
  wire [`KX_LANES*WAYS*`KX_CONF_W-1:0] tr_conf;
  wire [           `KX_LANES*WAYS-1:0] tr_gen;
  wire [ `KX_LANES*WAYS*`KX_AGE_W-1:0] tr_age;

  wire [                `KX_LANES-1:0] tw_valid;
  wire [          `KX_LANES*SET_W-1:0] tw_set;
  wire [           `KX_LANES*WAYS-1:0] tw_row_valid;
  wire [           `KX_LANES*WAYS-1:0] tw_row_thread;
  wire [ `KX_LANES*WAYS*`KX_DOM_W-1:0] tw_row_domain;
  wire [ `KX_LANES*WAYS*`KX_TAG_W-1:0] tw_row_tag;
  wire [           `KX_LANES*WAYS-1:0] tw_row_dir;
  wire [ `KX_LANES*WAYS*`KX_CNT_W-1:0] tw_row_trip;
  wire [`KX_LANES*WAYS*`KX_CONF_W-1:0] tw_row_conf;
  wire [ `KX_LANES*WAYS*`KX_AGE_W-1:0] tw_row_age;
  wire [           `KX_LANES*WAYS-1:0] tw_row_gen;
  wire [           `KX_LANES*WAYS-1:0] tw_next_valid;
  wire [           `KX_LANES*WAYS-1:0] tw_next_gen;
  wire [           `KX_LANES*WAYS-1:0] tw_alloc;
  wire [           `KX_LANES*WAYS-1:0] tw_invert;

  wire [                `KX_LANES-1:0] wq_valid;
  wire [          `KX_LANES*SET_W-1:0] wq_set;
  wire [           `KX_LANES*WAYS-1:0] wq_row_valid;
  wire [           `KX_LANES*WAYS-1:0] wq_row_thread;
  wire [ `KX_LANES*WAYS*`KX_DOM_W-1:0] wq_row_domain;
  wire [ `KX_LANES*WAYS*`KX_TAG_W-1:0] wq_row_tag;
  wire [           `KX_LANES*WAYS-1:0] wq_row_dir;
  wire [ `KX_LANES*WAYS*`KX_CNT_W-1:0] wq_row_trip;
  wire [`KX_LANES*WAYS*`KX_CONF_W-1:0] wq_row_conf;
  wire [ `KX_LANES*WAYS*`KX_AGE_W-1:0] wq_row_age;
  wire [           `KX_LANES*WAYS-1:0] wq_row_gen;
  wire [           `KX_LANES*WAYS-1:0] wq_alloc;
  wire [           `KX_LANES*WAYS-1:0] wq_invert;

  wire [                `KX_LANES-1:0] t2_ccnt_we;
  wire [        `KX_LANES*ENTRY_W-1:0] t2_ccnt_entry;
  wire [      `KX_LANES*`KX_CNT_W-1:0] t2_ccnt_value;
  wire [                `KX_LANES-1:0] t2_kill_valid;
  wire [        `KX_LANES*ENTRY_W-1:0] t2_kill_entry;
  wire [                `KX_LANES-1:0] t2_alloc_valid;
  wire [                `KX_LANES-1:0] t2_invert_valid;

  // --------------------------------------------------------------------------
  // Sharing
  // --------------------------------------------------------------------------
  wire [                `KX_LANES-1:0] cd_thread;
  wire [           `KX_LANES*WAYS-1:0] cd_valid;
  wire [           `KX_LANES*WAYS-1:0] cd_owner;
  wire [           `KX_LANES*WAYS-1:0] cd_mask;
  wire [      `KX_THREADS*QUOTA_W-1:0] cd_quota;
  localparam QUERIES = 2 + 4 * (WAYS + 1);

  wire [              QUERIES-1:0] cq_thread;
  wire [         QUERIES*WAYS-1:0] cq_valid;
  wire [         QUERIES*WAYS-1:0] cq_owner;
  wire [         QUERIES*WAYS-1:0] cq_mask;
  wire [            `KX_LANES-1:0] tk_commit;
  wire [            `KX_LANES-1:0] tk_thread;
  wire [            `KX_LANES-1:0] tk_attempt;
  wire [            `KX_LANES-1:0] tk_grant;
  wire [    `KX_LANES*TOKEN_W-1:0] tk_level;
  wire [                      1:0] tk_ready1;
  wire [  `KX_THREADS*TOKEN_W-1:0] tokens;
  wire [    `KX_THREADS*OCC_W-1:0] occupancy;

  // --------------------------------------------------------------------------
  // Status and usefulness
  // --------------------------------------------------------------------------
  wire                             rewind_busy;
  wire [          `KX_THREADS-1:0] pending;
  wire [`KX_THREADS*LOG_CNT_W-1:0] log_free;
  wire [`KX_THREADS*LOG_CNT_W-1:0] log_occ;
  wire [`KX_THREADS*`KX_USE_W-1:0] useful_next;
  wire [`KX_THREADS*`KX_USE_W-1:0] useful;
  wire [        `KX_THREADS*2-1:0] ovr_inc;
  wire [        `KX_THREADS*2-1:0] ovr_ok_inc;

  // --------------------------------------------------------------------------
  // Entry state
  // --------------------------------------------------------------------------
  wire [              ENTRIES-1:0] ent_valid;
  wire [              ENTRIES-1:0] ent_thread;
  wire [              ENTRIES-1:0] ent_gen;
  wire [    ENTRIES*`KX_DOM_W-1:0] ent_domain;
  wire [    ENTRIES*`KX_TAG_W-1:0] ent_tag;
  wire [              ENTRIES-1:0] ent_dir;
  wire [    ENTRIES*`KX_CNT_W-1:0] ent_trip;
  wire [   ENTRIES*`KX_CONF_W-1:0] ent_conf;
  wire [    ENTRIES*`KX_AGE_W-1:0] ent_age;
  wire [    ENTRIES*`KX_CNT_W-1:0] ent_spec;
  wire [    ENTRIES*`KX_CNT_W-1:0] ent_commit;

  // --------------------------------------------------------------------------
  // Observation nets
  // --------------------------------------------------------------------------
  // Read by bound monitors and checkers only.
  wire [            `KX_LANES-1:0] obs_cmt_valid;
  wire [            `KX_LANES-1:0] obs_cmt_retire;
  wire [            `KX_LANES-1:0] obs_cmt_orphan;
  wire [            `KX_LANES-1:0] obs_cmt_live;
  wire [    `KX_LANES*ENTRY_W-1:0] obs_cmt_entry;
  wire [  `KX_LANES*`KX_CNT_W-1:0] obs_cmt_count;
  wire [            `KX_LANES-1:0] obs_cmt_inval;
  wire [            `KX_LANES-1:0] obs_cmt_invert;
  wire [            `KX_LANES-1:0] obs_cmt_attempt;
  wire [            `KX_LANES-1:0] obs_cmt_alloc;
  wire [    `KX_LANES*ENTRY_W-1:0] obs_cmt_alloc_entry;

  wire [              ENTRIES-1:0] obs_valid;
  wire [              ENTRIES-1:0] obs_thread;
  wire [              ENTRIES-1:0] obs_dir;
  wire [    ENTRIES*`KX_DOM_W-1:0] obs_domain;
  wire [    ENTRIES*`KX_TAG_W-1:0] obs_tag;
  wire [    ENTRIES*`KX_CNT_W-1:0] obs_trip;
  wire [   ENTRIES*`KX_CONF_W-1:0] obs_conf;
  wire [    ENTRIES*`KX_AGE_W-1:0] obs_age;
  wire [              ENTRIES-1:0] obs_gen;
  wire [    ENTRIES*`KX_CNT_W-1:0] obs_spec;
  wire [    ENTRIES*`KX_CNT_W-1:0] obs_commit;
  wire                             obs_busy;

  assign obs_valid  = ent_valid;
  assign obs_thread = ent_thread;
  assign obs_dir    = ent_dir;
  assign obs_domain = ent_domain;
  assign obs_tag    = ent_tag;
  assign obs_trip   = ent_trip;
  assign obs_conf   = ent_conf;
  assign obs_age    = ent_age;
  assign obs_gen    = ent_gen;
  assign obs_spec   = ent_spec;
  assign obs_commit = ent_commit;
  assign obs_busy   = rewind_busy;

  // --------------------------------------------------------------------------
  // Entry table
  // --------------------------------------------------------------------------
  kx_table #(
      .SETS(SETS)
  ) u_table (
      .clk          (clk),
      .rst_n        (rst_n),
      .lk_set       (lk_set),
      .lk_valid     (lk_valid),
      .lk_thread    (lk_thread),
      .lk_domain    (lk_domain),
      .lk_tag       (lk_tag),
      .lk_dir       (lk_dir),
      .lk_trip      (lk_trip),
      .lk_conf      (lk_conf),
      .lk_gen       (lk_gen),
      .tr_set       (tr_set),
      .tr_valid     (tr_valid),
      .tr_thread    (tr_thread),
      .tr_domain    (tr_domain),
      .tr_tag       (tr_tag),
      .tr_dir       (tr_dir),
      .tr_trip      (tr_trip),
      .tr_conf      (tr_conf),
      .tr_gen       (tr_gen),
      .tr_age       (tr_age),
      .tw_valid     (tw_valid),
      .tw_set       (tw_set),
      .tw_row_valid (tw_row_valid),
      .tw_row_thread(tw_row_thread),
      .tw_row_domain(tw_row_domain),
      .tw_row_tag   (tw_row_tag),
      .tw_row_dir   (tw_row_dir),
      .tw_row_trip  (tw_row_trip),
      .tw_row_conf  (tw_row_conf),
      .tw_row_age   (tw_row_age),
      .tw_row_gen   (tw_row_gen),
      .tw_next_valid(tw_next_valid),
      .tw_next_gen  (tw_next_gen),
      .tw_alloc     (tw_alloc),
      .tw_invert    (tw_invert),
      .wq_valid     (wq_valid),
      .wq_set       (wq_set),
      .wq_row_valid (wq_row_valid),
      .wq_row_thread(wq_row_thread),
      .wq_row_domain(wq_row_domain),
      .wq_row_tag   (wq_row_tag),
      .wq_row_dir   (wq_row_dir),
      .wq_row_trip  (wq_row_trip),
      .wq_row_conf  (wq_row_conf),
      .wq_row_age   (wq_row_age),
      .wq_row_gen   (wq_row_gen),
      .wq_alloc     (wq_alloc),
      .wq_invert    (wq_invert),
      .fl_threads   (fl_threads),
      .fl_dom_valid (fl_dom_valid),
      .fl_domain    (fl_domain),
      .ent_valid    (ent_valid),
      .ent_thread   (ent_thread),
      .ent_gen      (ent_gen),
      .ent_domain   (ent_domain),
      .ent_tag      (ent_tag),
      .ent_dir      (ent_dir),
      .ent_trip     (ent_trip),
      .ent_conf     (ent_conf),
      .ent_age      (ent_age)
  );

  // --------------------------------------------------------------------------
  // Counts, logs and rewind
  // --------------------------------------------------------------------------
  kx_spec #(
      .SETS     (SETS),
      .FTQ_DEPTH(FTQ_DEPTH),
      .LOG_DEPTH(LOG_DEPTH),
      .LOG_BANKS(LOG_BANKS)
  ) u_spec (
      .clk             (clk),
      .rst_n           (rst_n),
      .cr_set          (cr_set),
      .cr_spec         (cr_spec),
      .pq_valid        (pq_valid),
      .pq_thread       (pq_thread),
      .pq_ftq          (pq_ftq),
      .pq_entry        (pq_entry),
      .pq_gen          (pq_gen),
      .pq_old          (pq_old),
      .pq_new          (pq_new),
      .pq_loop_dir     (pq_loop_dir),
      .pq_main_dir     (pq_main_dir),
      .pq_override     (pq_override),
      .pq_confident    (pq_confident),
      .pq_domain       (pq_domain),
      .pq_dead         (pq_dead),
      .pq_landed       (pq_landed),
      .p0_fire         (p0_fire),
      .p0_thread       (p0_thread),
      .p0_ftq          (p0_ftq),
      .cmt_valid       (s_cmt_valid),
      .cmt_thread      (s_cmt_thread),
      .cmt_ftq         (s_cmt_ftq),
      .cmt_slot        (s_cmt_slot),
      .rdr_valid       (s_rdr_valid),
      .rdr_thread      (s_rdr_thread),
      .rdr_ftq         (s_rdr_ftq),
      .rdr_slot        (s_rdr_slot),
      .rdr_mispredict  (s_rdr_mispredict),
      .rdr_taken       (s_rdr_taken),
      .t1_retire       (t1_retire),
      .t1_orphan       (t1_orphan),
      .t1_rec_entry    (t1_rec_entry),
      .t1_rec_gen      (t1_rec_gen),
      .t1_rec_old      (t1_rec_old),
      .t1_rec_loop_dir (t1_rec_loop_dir),
      .t1_rec_main_dir (t1_rec_main_dir),
      .t1_rec_override (t1_rec_override),
      .t1_rec_confident(t1_rec_confident),
      .t1_rec_dead     (t1_rec_dead),
      .t1_commit_count (t1_commit_count),
      .dbg_entry       (dbg_entry),
      .t2_ccnt_we      (t2_ccnt_we),
      .t2_ccnt_entry   (t2_ccnt_entry),
      .t2_ccnt_value   (t2_ccnt_value),
      .t2_kill_valid   (t2_kill_valid),
      .t2_kill_entry   (t2_kill_entry),
      .t2_alloc_valid  (t2_alloc_valid),
      .t2_invert_valid (t2_invert_valid),
      .fl_threads      (fl_threads),
      .fl_dom_valid    (fl_dom_valid),
      .fl_domain       (fl_domain),
      .ent_gen         (ent_gen),
      .ent_dir         (ent_dir),
      .rewind_busy     (rewind_busy),
      .pending         (pending),
      .log_free        (log_free),
      .log_occ         (log_occ),
      .ent_spec        (ent_spec),
      .ent_commit      (ent_commit)
  );

  // --------------------------------------------------------------------------
  // Prediction pipeline
  // --------------------------------------------------------------------------
  kx_pred #(
      .SETS     (SETS),
      .FTQ_DEPTH(FTQ_DEPTH),
      .LOG_DEPTH(LOG_DEPTH)
  ) u_pred (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_req_valid     (s_req_valid),
      .s_req_ready     (s_req_ready),
      .s_req_thread    (s_req_thread),
      .s_req_ftq       (s_req_ftq),
      .s_req_pc        (s_req_pc),
      .s_req_slot_valid(s_req_slot_valid),
      .s_req_slot_off  (s_req_slot_off),
      .s_main_dir      (s_main_dir),
      .s_main_conf     (s_main_conf),
      .m_rsp_valid     (m_rsp_valid),
      .m_rsp_thread    (m_rsp_thread),
      .m_rsp_ftq       (m_rsp_ftq),
      .m_rsp_hit       (m_rsp_hit),
      .m_rsp_override  (m_rsp_override),
      .m_rsp_loop_dir  (m_rsp_loop_dir),
      .rdr_valid       (s_rdr_valid),
      .rdr_thread      (s_rdr_thread),
      .ctrl_en         (ctrl_en),
      .ctrl_ovr_en     (ctrl_ovr_en),
      .conf_limit      (conf_limit),
      .dom_reg         (dom_reg),
      .useful_next     (useful_next),
      .rewind_busy     (rewind_busy),
      .log_free        (log_free),
      .fl_threads      (fl_threads),
      .fl_dom_valid    (fl_dom_valid),
      .fl_domain       (fl_domain),
      .tw_valid        (tw_valid),
      .tw_set          (tw_set),
      .tw_row_valid    (tw_row_valid),
      .tw_row_thread   (tw_row_thread),
      .tw_row_domain   (tw_row_domain),
      .tw_row_tag      (tw_row_tag),
      .tw_row_trip     (tw_row_trip),
      .tw_row_conf     (tw_row_conf),
      .tw_row_gen      (tw_row_gen),
      .wq_row_dir      (wq_row_dir),
      .wq_row_gen      (wq_row_gen),
      .wq_alloc        (wq_alloc),
      .wq_invert       (wq_invert),
      .lk_set          (lk_set),
      .lk_valid        (lk_valid),
      .lk_thread       (lk_thread),
      .lk_domain       (lk_domain),
      .lk_tag          (lk_tag),
      .lk_dir          (lk_dir),
      .lk_trip         (lk_trip),
      .lk_conf         (lk_conf),
      .lk_gen          (lk_gen),
      .cr_set          (cr_set),
      .cr_spec         (cr_spec),
      .pq_valid        (pq_valid),
      .pq_thread       (pq_thread),
      .pq_ftq          (pq_ftq),
      .pq_entry        (pq_entry),
      .pq_gen          (pq_gen),
      .pq_old          (pq_old),
      .pq_new          (pq_new),
      .pq_loop_dir     (pq_loop_dir),
      .pq_main_dir     (pq_main_dir),
      .pq_override     (pq_override),
      .pq_confident    (pq_confident),
      .pq_domain       (pq_domain),
      .pq_dead         (pq_dead),
      .pq_landed       (pq_landed),
      .p0_fire         (p0_fire),
      .p0_thread       (p0_thread),
      .p0_ftq          (p0_ftq),
      .p1_busy         (p1_busy),
      .dbg_set         (dbg_set),
      .dbg_hold        (dbg_hold)
  );

  // --------------------------------------------------------------------------
  // Training pipeline
  // --------------------------------------------------------------------------
  kx_train #(
      .SETS     (SETS),
      .FTQ_DEPTH(FTQ_DEPTH),
      .LOG_DEPTH(LOG_DEPTH),
      .QUERIES  (QUERIES)
  ) u_train (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_cmt_valid        (s_cmt_valid),
      .s_cmt_thread       (s_cmt_thread),
      .s_cmt_ftq          (s_cmt_ftq),
      .s_cmt_slot         (s_cmt_slot),
      .s_cmt_pc           (s_cmt_pc),
      .s_cmt_taken        (s_cmt_taken),
      .s_cmt_backward     (s_cmt_backward),
      .s_cmt_main_dir     (s_cmt_main_dir),
      .ctrl_train_en      (ctrl_train_en),
      .t1_domain          (t1_domain),
      .t1_retire          (t1_retire),
      .t1_orphan          (t1_orphan),
      .t1_rec_entry       (t1_rec_entry),
      .t1_rec_gen         (t1_rec_gen),
      .t1_rec_old         (t1_rec_old),
      .t1_rec_loop_dir    (t1_rec_loop_dir),
      .t1_rec_main_dir    (t1_rec_main_dir),
      .t1_rec_override    (t1_rec_override),
      .t1_rec_confident   (t1_rec_confident),
      .t1_rec_dead        (t1_rec_dead),
      .t1_commit_count    (t1_commit_count),
      .tr_commit          (tr_commit),
      .tr_set             (tr_set),
      .tr_valid           (tr_valid),
      .tr_thread          (tr_thread),
      .tr_domain          (tr_domain),
      .tr_tag             (tr_tag),
      .tr_dir             (tr_dir),
      .tr_trip            (tr_trip),
      .tr_conf            (tr_conf),
      .tr_gen             (tr_gen),
      .tr_age             (tr_age),
      .tw_valid           (tw_valid),
      .tw_set             (tw_set),
      .tw_row_valid       (tw_row_valid),
      .tw_row_thread      (tw_row_thread),
      .tw_row_domain      (tw_row_domain),
      .tw_row_tag         (tw_row_tag),
      .tw_row_dir         (tw_row_dir),
      .tw_row_trip        (tw_row_trip),
      .tw_row_conf        (tw_row_conf),
      .tw_row_age         (tw_row_age),
      .tw_row_gen         (tw_row_gen),
      .tw_next_valid      (tw_next_valid),
      .tw_next_gen        (tw_next_gen),
      .tw_alloc           (tw_alloc),
      .tw_invert          (tw_invert),
      .wq_valid           (wq_valid),
      .wq_row_valid       (wq_row_valid),
      .wq_row_thread      (wq_row_thread),
      .wq_row_domain      (wq_row_domain),
      .wq_row_tag         (wq_row_tag),
      .wq_row_dir         (wq_row_dir),
      .wq_row_trip        (wq_row_trip),
      .wq_row_conf        (wq_row_conf),
      .wq_row_age         (wq_row_age),
      .wq_row_gen         (wq_row_gen),
      .wq_alloc           (wq_alloc),
      .wq_invert          (wq_invert),
      .t2_ccnt_we         (t2_ccnt_we),
      .t2_ccnt_entry      (t2_ccnt_entry),
      .t2_ccnt_value      (t2_ccnt_value),
      .t2_kill_valid      (t2_kill_valid),
      .t2_kill_entry      (t2_kill_entry),
      .t2_alloc_valid     (t2_alloc_valid),
      .t2_invert_valid    (t2_invert_valid),
      .fl_threads         (fl_threads),
      .fl_dom_valid       (fl_dom_valid),
      .fl_domain          (fl_domain),
      .dbg_set            (dbg_set),
      .cd_thread          (cd_thread),
      .cd_valid           (cd_valid),
      .cd_owner           (cd_owner),
      .cd_mask            (cd_mask),
      .cd_quota           (cd_quota),
      .cq_thread          (cq_thread),
      .cq_valid           (cq_valid),
      .cq_owner           (cq_owner),
      .cq_mask            (cq_mask),
      .tk_commit          (tk_commit),
      .tk_thread          (tk_thread),
      .tk_attempt         (tk_attempt),
      .tk_grant           (tk_grant),
      .tk_level           (tk_level),
      .tk_ready1          (tk_ready1),
      .useful_next        (useful_next),
      .useful             (useful),
      .ovr_inc            (ovr_inc),
      .ovr_ok_inc         (ovr_ok_inc),
      .obs_cmt_valid      (obs_cmt_valid),
      .obs_cmt_retire     (obs_cmt_retire),
      .obs_cmt_orphan     (obs_cmt_orphan),
      .obs_cmt_live       (obs_cmt_live),
      .obs_cmt_entry      (obs_cmt_entry),
      .obs_cmt_count      (obs_cmt_count),
      .obs_cmt_inval      (obs_cmt_inval),
      .obs_cmt_invert     (obs_cmt_invert),
      .obs_cmt_attempt    (obs_cmt_attempt),
      .obs_cmt_alloc      (obs_cmt_alloc),
      .obs_cmt_alloc_entry(obs_cmt_alloc_entry)
  );

  // --------------------------------------------------------------------------
  // Quotas and token buckets
  // --------------------------------------------------------------------------
  kx_share #(
      .SETS   (SETS),
      .QUERIES(QUERIES)
  ) u_share (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctrl_active(ctrl_active),
      .quota      (quota),
      .tok_depth  (tok_depth),
      .tok_refill (tok_refill),
      .tok_wr     (tok_wr),
      .ent_valid  (ent_valid),
      .ent_thread (ent_thread),
      .cd_thread  (cd_thread),
      .cd_valid   (cd_valid),
      .cd_owner   (cd_owner),
      .cd_mask    (cd_mask),
      .cd_quota   (cd_quota),
      .cq_thread  (cq_thread),
      .cq_valid   (cq_valid),
      .cq_owner   (cq_owner),
      .cq_mask    (cq_mask),
      .tk_commit  (tk_commit),
      .tk_thread  (tk_thread),
      .tk_attempt (tk_attempt),
      .tk_grant   (tk_grant),
      .tk_level   (tk_level),
      .tk_ready1  (tk_ready1),
      .tokens     (tokens),
      .occupancy  (occupancy)
  );

  // --------------------------------------------------------------------------
  // Domains and flush decode
  // --------------------------------------------------------------------------
  kx_iso #(
      .FTQ_DEPTH(FTQ_DEPTH)
  ) u_iso (
      .clk           (clk),
      .rst_n         (rst_n),
      .dom_we        (dom_we),
      .dom_wdata     (dom_wdata),
      .dom_reg       (dom_reg),
      .p0_fire       (p0_fire),
      .p0_thread     (p0_thread),
      .p0_ftq        (p0_ftq),
      .cmt_valid     (s_cmt_valid),
      .cmt_thread    (s_cmt_thread),
      .cmt_ftq       (s_cmt_ftq),
      .t1_domain     (t1_domain),
      .s_flush_valid (s_flush_valid),
      .s_flush_kind  (s_flush_kind),
      .s_flush_thread(s_flush_thread),
      .s_flush_domain(s_flush_domain),
      .mode_flush    (mode_flush),
      .fl_threads    (fl_threads),
      .fl_dom_valid  (fl_dom_valid),
      .fl_domain     (fl_domain)
  );

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  kx_regs #(
      .SETS     (SETS),
      .LOG_DEPTH(LOG_DEPTH)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_apb_psel     (s_apb_psel),
      .s_apb_penable  (s_apb_penable),
      .s_apb_pwrite   (s_apb_pwrite),
      .s_apb_paddr    (s_apb_paddr),
      .s_apb_pwdata   (s_apb_pwdata),
      .s_apb_pstrb    (s_apb_pstrb),
      .s_apb_pprot    (s_apb_pprot),
      .s_apb_prdata   (s_apb_prdata),
      .s_apb_pready   (s_apb_pready),
      .s_apb_pslverr  (s_apb_pslverr),
      .ctrl_en        (ctrl_en),
      .ctrl_ovr_en    (ctrl_ovr_en),
      .ctrl_train_en  (ctrl_train_en),
      .ctrl_active    (ctrl_active),
      .quota          (quota),
      .conf_limit     (conf_limit),
      .tok_depth      (tok_depth),
      .tok_refill     (tok_refill),
      .tok_wr         (tok_wr),
      .mode_flush     (mode_flush),
      .dom_we         (dom_we),
      .dom_wdata      (dom_wdata),
      .dom_reg        (dom_reg),
      .rewind_busy    (rewind_busy),
      .pending        (pending),
      .log_occ        (log_occ),
      .t1_orphan      (t1_orphan),
      .useful         (useful),
      .occupancy      (occupancy),
      .ovr_inc        (ovr_inc),
      .ovr_ok_inc     (ovr_ok_inc),
      .dbg_entry      (dbg_entry),
      .dbg_hold       (dbg_hold),
      .p1_busy        (p1_busy),
      .tr_commit      (tr_commit),
      .tr_valid       (tr_valid),
      .tr_thread      (tr_thread),
      .tr_domain      (tr_domain),
      .tr_tag         (tr_tag),
      .tr_dir         (tr_dir),
      .tr_trip        (tr_trip),
      .tr_conf        (tr_conf),
      .tr_gen         (tr_gen),
      .tr_age         (tr_age),
      .t1_commit_count(t1_commit_count),
      .cr_spec        (cr_spec)
  );

endmodule
