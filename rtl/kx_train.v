// ============================================================================
// kx_train.v : Commit training pipeline
// ============================================================================

`include "kx_params.vh"

module kx_train #(
    parameter SETS      = `KX_SETS,
    parameter FTQ_DEPTH = `KX_FTQ_DEPTH,
    parameter LOG_DEPTH = `KX_LOG_DEPTH,
    parameter QUERIES   = 2 + 4 * (`KX_WAYS + 1)
) (
    input wire clk,
    input wire rst_n,

    // Commit ports (C)
    input wire [                      `KX_LANES-1:0] s_cmt_valid,
    input wire [                      `KX_LANES-1:0] s_cmt_thread,
    input wire [`KX_LANES*($clog2(FTQ_DEPTH)+1)-1:0] s_cmt_ftq,
    input wire [                      `KX_LANES-1:0] s_cmt_slot,
    input wire [             `KX_LANES*`KX_PC_W-1:0] s_cmt_pc,
    input wire [                      `KX_LANES-1:0] s_cmt_taken,
    input wire [                      `KX_LANES-1:0] s_cmt_backward,
    input wire [                      `KX_LANES-1:0] s_cmt_main_dir,
    input wire                                       ctrl_train_en,

    // Block domain and retired record (T1)
    input wire [       `KX_LANES*`KX_DOM_W-1:0] t1_domain,
    input wire [                 `KX_LANES-1:0] t1_retire,
    input wire [                 `KX_LANES-1:0] t1_orphan,
    input wire [`KX_LANES*($clog2(SETS)+2)-1:0] t1_rec_entry,
    input wire [                 `KX_LANES-1:0] t1_rec_gen,
    input wire [       `KX_LANES*`KX_CNT_W-1:0] t1_rec_old,
    input wire [                 `KX_LANES-1:0] t1_rec_loop_dir,
    input wire [                 `KX_LANES-1:0] t1_rec_main_dir,
    input wire [                 `KX_LANES-1:0] t1_rec_override,
    input wire [                 `KX_LANES-1:0] t1_rec_confident,
    input wire [                 `KX_LANES-1:0] t1_rec_dead,
    input wire [       `KX_LANES*`KX_CNT_W-1:0] t1_commit_count,

    // Training read (T1)
    output wire [                    `KX_LANES-1:0] tr_commit,
    output wire [       `KX_LANES*$clog2(SETS)-1:0] tr_set,
    input  wire [           `KX_LANES*`KX_WAYS-1:0] tr_valid,
    input  wire [           `KX_LANES*`KX_WAYS-1:0] tr_thread,
    input  wire [ `KX_LANES*`KX_WAYS*`KX_DOM_W-1:0] tr_domain,
    input  wire [ `KX_LANES*`KX_WAYS*`KX_TAG_W-1:0] tr_tag,
    input  wire [           `KX_LANES*`KX_WAYS-1:0] tr_dir,
    input  wire [ `KX_LANES*`KX_WAYS*`KX_CNT_W-1:0] tr_trip,
    input  wire [`KX_LANES*`KX_WAYS*`KX_CONF_W-1:0] tr_conf,
    input  wire [           `KX_LANES*`KX_WAYS-1:0] tr_gen,
    input  wire [ `KX_LANES*`KX_WAYS*`KX_AGE_W-1:0] tr_age,

    // Training row write (T2)
    output wire [                    `KX_LANES-1:0] tw_valid,
    output wire [       `KX_LANES*$clog2(SETS)-1:0] tw_set,
    output wire [           `KX_LANES*`KX_WAYS-1:0] tw_row_valid,
    output wire [           `KX_LANES*`KX_WAYS-1:0] tw_row_thread,
    output wire [ `KX_LANES*`KX_WAYS*`KX_DOM_W-1:0] tw_row_domain,
    output wire [ `KX_LANES*`KX_WAYS*`KX_TAG_W-1:0] tw_row_tag,
    output wire [           `KX_LANES*`KX_WAYS-1:0] tw_row_dir,
    output wire [ `KX_LANES*`KX_WAYS*`KX_CNT_W-1:0] tw_row_trip,
    output wire [`KX_LANES*`KX_WAYS*`KX_CONF_W-1:0] tw_row_conf,
    output wire [ `KX_LANES*`KX_WAYS*`KX_AGE_W-1:0] tw_row_age,
    output wire [           `KX_LANES*`KX_WAYS-1:0] tw_row_gen,
    output wire [           `KX_LANES*`KX_WAYS-1:0] tw_next_valid,
    output wire [           `KX_LANES*`KX_WAYS-1:0] tw_next_gen,
    output wire [           `KX_LANES*`KX_WAYS-1:0] tw_alloc,
    output wire [           `KX_LANES*`KX_WAYS-1:0] tw_invert,

    // Training writes of the T1 cycle, substituted in T2
    input wire [                    `KX_LANES-1:0] wq_valid,
    input wire [           `KX_LANES*`KX_WAYS-1:0] wq_row_valid,
    input wire [           `KX_LANES*`KX_WAYS-1:0] wq_row_thread,
    input wire [ `KX_LANES*`KX_WAYS*`KX_DOM_W-1:0] wq_row_domain,
    input wire [ `KX_LANES*`KX_WAYS*`KX_TAG_W-1:0] wq_row_tag,
    input wire [           `KX_LANES*`KX_WAYS-1:0] wq_row_dir,
    input wire [ `KX_LANES*`KX_WAYS*`KX_CNT_W-1:0] wq_row_trip,
    input wire [`KX_LANES*`KX_WAYS*`KX_CONF_W-1:0] wq_row_conf,
    input wire [ `KX_LANES*`KX_WAYS*`KX_AGE_W-1:0] wq_row_age,
    input wire [           `KX_LANES*`KX_WAYS-1:0] wq_row_gen,
    input wire [           `KX_LANES*`KX_WAYS-1:0] wq_alloc,
    input wire [           `KX_LANES*`KX_WAYS-1:0] wq_invert,

    // Count writes and kills (T2)
    output wire [                 `KX_LANES-1:0] t2_ccnt_we,
    output wire [`KX_LANES*($clog2(SETS)+2)-1:0] t2_ccnt_entry,
    output wire [       `KX_LANES*`KX_CNT_W-1:0] t2_ccnt_value,
    output wire [                 `KX_LANES-1:0] t2_kill_valid,
    output wire [`KX_LANES*($clog2(SETS)+2)-1:0] t2_kill_entry,
    output wire [                 `KX_LANES-1:0] t2_alloc_valid,
    output wire [                 `KX_LANES-1:0] t2_invert_valid,

    // Flush of the T1 cycle
    input wire [`KX_THREADS-1:0] fl_threads,
    input wire                   fl_dom_valid,
    input wire [  `KX_DOM_W-1:0] fl_domain,

    // Debug read set for lane 1
    input wire [$clog2(SETS)-1:0] dbg_set,

    // Sharing (T2)
    output wire [         `KX_LANES-1:0] cd_thread,
    output wire [`KX_LANES*`KX_WAYS-1:0] cd_valid,
    output wire [`KX_LANES*`KX_WAYS-1:0] cd_owner,
    input  wire [`KX_LANES*`KX_WAYS-1:0] cd_mask,
    input  wire [     `KX_THREADS*3-1:0] cd_quota,
    output wire [           QUERIES-1:0] cq_thread,
    output wire [  QUERIES*`KX_WAYS-1:0] cq_valid,
    output wire [  QUERIES*`KX_WAYS-1:0] cq_owner,
    input  wire [  QUERIES*`KX_WAYS-1:0] cq_mask,
    output wire [         `KX_LANES-1:0] tk_commit,
    output wire [         `KX_LANES-1:0] tk_thread,
    output wire [         `KX_LANES-1:0] tk_attempt,
    input  wire [         `KX_LANES-1:0] tk_grant,
    input  wire [       `KX_LANES*4-1:0] tk_level,
    input  wire [                   1:0] tk_ready1,

    // Usefulness and override counts
    output wire [`KX_THREADS*`KX_USE_W-1:0] useful_next,
    output wire [`KX_THREADS*`KX_USE_W-1:0] useful,
    output wire [        `KX_THREADS*2-1:0] ovr_inc,
    output wire [        `KX_THREADS*2-1:0] ovr_ok_inc,

    // Observation
    output wire [                 `KX_LANES-1:0] obs_cmt_valid,
    output wire [                 `KX_LANES-1:0] obs_cmt_retire,
    output wire [                 `KX_LANES-1:0] obs_cmt_orphan,
    output wire [                 `KX_LANES-1:0] obs_cmt_live,
    output wire [`KX_LANES*($clog2(SETS)+2)-1:0] obs_cmt_entry,
    output wire [       `KX_LANES*`KX_CNT_W-1:0] obs_cmt_count,
    output wire [                 `KX_LANES-1:0] obs_cmt_inval,
    output wire [                 `KX_LANES-1:0] obs_cmt_invert,
    output wire [                 `KX_LANES-1:0] obs_cmt_attempt,
    output wire [                 `KX_LANES-1:0] obs_cmt_alloc,
    output wire [`KX_LANES*($clog2(SETS)+2)-1:0] obs_cmt_alloc_entry
);

  localparam SET_W = $clog2(SETS);
  localparam ENTRY_W = SET_W + 2;
  localparam LANES = `KX_LANES;
  localparam WAYS = `KX_WAYS;
  localparam WAY_W = `KX_WAY_W;
  localparam DOM_W = `KX_DOM_W;
  localparam TAG_W = `KX_TAG_W;
  localparam CNT_W = `KX_CNT_W;
  localparam CONF_W = `KX_CONF_W;
  localparam AGE_W = `KX_AGE_W;

  // --------------------------------------------------------------------------
  // Unused inputs
  // --------------------------------------------------------------------------
  // Pointer, slot and old count are consumed by kx_spec, the quota copy, lane
  // 1's bucket level and the candidate masks of the actual rows only by the
  // bound checker, and LOG_DEPTH is kept for a uniform parameter list.
  wire unused_inputs = ^{
    s_cmt_ftq, s_cmt_slot, t1_rec_old, cd_quota, tk_level[4+:4], cd_mask, LOG_DEPTH[0]
  };

  // --------------------------------------------------------------------------
  // T2 registers of kx_train_stage
  // --------------------------------------------------------------------------
  wire [LANES-1:0] t2_valid_reg;
  wire [LANES-1:0] t2_retire_reg;
  wire [LANES-1:0] t2_orphan_reg;
  wire [LANES-1:0] t2_rec_ok_reg;
  wire [LANES-1:0] t2_gen_ok_reg;
  wire [LANES-1:0] t2_rec_gen_reg;
  wire [LANES-1:0] t2_useful_up_reg;
  wire [LANES-1:0] t2_useful_down_reg;
  wire [LANES-1:0] t2_ovr_reg;
  wire [LANES-1:0] t2_ovr_ok_reg;
  wire [LANES-1:0] t2_thread_reg;
  wire [LANES-1:0] t2_taken_reg;
  wire [LANES-1:0] t2_age_rise_reg;
  wire [LANES-1:0] t2_attempt_enable_reg;
  wire [LANES*SET_W-1:0] t2_set_reg;
  wire [LANES*TAG_W-1:0] t2_tag_reg;
  wire [LANES*DOM_W-1:0] t2_domain_reg;
  wire [LANES*ENTRY_W-1:0] t2_rec_entry_reg;
  wire [LANES*CNT_W-1:0] t2_count_reg;
  wire [LANES*CNT_W-1:0] t2_rec_trip_reg;
  wire [LANES*CONF_W-1:0] t2_rec_conf_reg;
  wire [LANES-1:0] t2_count_full_reg;
  wire [LANES-1:0] t2_count_zero_reg;
  wire t2_count_almost_reg;
  wire [LANES*WAYS-1:0] t2_way_match_reg;
  wire [LANES*LANES-1:0] t2_row_hit_reg;
  wire [LANES*LANES-1:0] t2_row_take_reg;
  wire [LANES*LANES-1:0] t2_count_hit_reg;
  wire t2_same_set_reg;
  wire t2_same_entry_reg;
  wire t2_same_triple_reg;

  wire [LANES*WAYS-1:0] t2_row_valid_reg;
  wire [LANES*WAYS-1:0] t2_row_thread_reg;
  wire [LANES*WAYS*DOM_W-1:0] t2_row_domain_reg;
  wire [LANES*WAYS*TAG_W-1:0] t2_row_tag_reg;
  wire [LANES*WAYS-1:0] t2_row_dir_reg;
  wire [LANES*WAYS*CNT_W-1:0] t2_row_trip_reg;
  wire [LANES*WAYS*CONF_W-1:0] t2_row_conf_reg;
  wire [LANES*WAYS*AGE_W-1:0] t2_row_age_reg;
  wire [LANES*WAYS-1:0] t2_row_gen_reg;

  wire [`KX_THREADS-1:0] t2_fl_threads_reg;
  wire t2_fl_dom_valid_reg;
  wire [DOM_W-1:0] t2_fl_domain_reg;

  wire [LANES-1:0] t2_last_we_reg;
  wire [LANES*CNT_W-1:0] t2_last_count_reg;
  wire [LANES-1:0] t2_last_full_reg;
  wire [LANES-1:0] t2_last_zero_reg;
  wire [LANES-1:0] t2_last_almost_reg;

  // --------------------------------------------------------------------------
  // C and T1 stages
  // --------------------------------------------------------------------------
  wire [LANES-1:0] cmt_accept;

  kx_train_stage #(
      .SETS     (SETS),
      .FTQ_DEPTH(FTQ_DEPTH)
  ) u_stage (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_cmt_valid          (s_cmt_valid),
      .s_cmt_thread         (s_cmt_thread),
      .s_cmt_pc             (s_cmt_pc),
      .s_cmt_taken          (s_cmt_taken),
      .s_cmt_backward       (s_cmt_backward),
      .s_cmt_main_dir       (s_cmt_main_dir),
      .ctrl_train_en        (ctrl_train_en),
      .cmt_accept           (cmt_accept),
      .t1_domain            (t1_domain),
      .t1_retire            (t1_retire),
      .t1_orphan            (t1_orphan),
      .t1_rec_entry         (t1_rec_entry),
      .t1_rec_gen           (t1_rec_gen),
      .t1_rec_loop_dir      (t1_rec_loop_dir),
      .t1_rec_main_dir      (t1_rec_main_dir),
      .t1_rec_override      (t1_rec_override),
      .t1_rec_confident     (t1_rec_confident),
      .t1_rec_dead          (t1_rec_dead),
      .t1_commit_count      (t1_commit_count),
      .tr_commit            (tr_commit),
      .tr_set               (tr_set),
      .tr_valid             (tr_valid),
      .tr_thread            (tr_thread),
      .tr_domain            (tr_domain),
      .tr_tag               (tr_tag),
      .tr_dir               (tr_dir),
      .tr_trip              (tr_trip),
      .tr_conf              (tr_conf),
      .tr_gen               (tr_gen),
      .tr_age               (tr_age),
      .t2_ccnt_we           (t2_ccnt_we),
      .t2_ccnt_value        (t2_ccnt_value),
      .fl_threads           (fl_threads),
      .fl_dom_valid         (fl_dom_valid),
      .fl_domain            (fl_domain),
      .dbg_set              (dbg_set),
      .t2_valid_reg         (t2_valid_reg),
      .t2_retire_reg        (t2_retire_reg),
      .t2_orphan_reg        (t2_orphan_reg),
      .t2_rec_ok_reg        (t2_rec_ok_reg),
      .t2_gen_ok_reg        (t2_gen_ok_reg),
      .t2_rec_gen_reg       (t2_rec_gen_reg),
      .t2_useful_up_reg     (t2_useful_up_reg),
      .t2_useful_down_reg   (t2_useful_down_reg),
      .t2_ovr_reg           (t2_ovr_reg),
      .t2_ovr_ok_reg        (t2_ovr_ok_reg),
      .t2_thread_reg        (t2_thread_reg),
      .t2_taken_reg         (t2_taken_reg),
      .t2_age_rise_reg      (t2_age_rise_reg),
      .t2_attempt_enable_reg(t2_attempt_enable_reg),
      .t2_set_reg           (t2_set_reg),
      .t2_tag_reg           (t2_tag_reg),
      .t2_domain_reg        (t2_domain_reg),
      .t2_rec_entry_reg     (t2_rec_entry_reg),
      .t2_count_reg         (t2_count_reg),
      .t2_rec_trip_reg      (t2_rec_trip_reg),
      .t2_rec_conf_reg      (t2_rec_conf_reg),
      .t2_count_full_reg    (t2_count_full_reg),
      .t2_count_zero_reg    (t2_count_zero_reg),
      .t2_count_almost_reg  (t2_count_almost_reg),
      .t2_way_match_reg     (t2_way_match_reg),
      .t2_row_hit_reg       (t2_row_hit_reg),
      .t2_row_take_reg      (t2_row_take_reg),
      .t2_count_hit_reg     (t2_count_hit_reg),
      .t2_same_set_reg      (t2_same_set_reg),
      .t2_same_entry_reg    (t2_same_entry_reg),
      .t2_same_triple_reg   (t2_same_triple_reg),
      .t2_row_valid_reg     (t2_row_valid_reg),
      .t2_row_thread_reg    (t2_row_thread_reg),
      .t2_row_domain_reg    (t2_row_domain_reg),
      .t2_row_tag_reg       (t2_row_tag_reg),
      .t2_row_dir_reg       (t2_row_dir_reg),
      .t2_row_trip_reg      (t2_row_trip_reg),
      .t2_row_conf_reg      (t2_row_conf_reg),
      .t2_row_age_reg       (t2_row_age_reg),
      .t2_row_gen_reg       (t2_row_gen_reg),
      .t2_fl_threads_reg    (t2_fl_threads_reg),
      .t2_fl_dom_valid_reg  (t2_fl_dom_valid_reg),
      .t2_fl_domain_reg     (t2_fl_domain_reg),
      .t2_last_we_reg       (t2_last_we_reg),
      .t2_last_count_reg    (t2_last_count_reg),
      .t2_last_full_reg     (t2_last_full_reg),
      .t2_last_zero_reg     (t2_last_zero_reg),
      .t2_last_almost_reg   (t2_last_almost_reg)
  );

  // --------------------------------------------------------------------------
  // T2 substitution of the T1 cycle's writes
  // --------------------------------------------------------------------------
  wire [       LANES*WAYS-1:0] in_row_valid;
  wire [       LANES*WAYS-1:0] in_row_thread;
  wire [ LANES*WAYS*DOM_W-1:0] in_row_domain;
  wire [ LANES*WAYS*TAG_W-1:0] in_row_tag;
  wire [       LANES*WAYS-1:0] in_row_dir;
  wire [            LANES-1:0] in_rec_stay;
  wire [ LANES*WAYS*CNT_W-1:0] in_row_trip;
  wire [LANES*WAYS*CONF_W-1:0] in_row_conf;
  wire [ LANES*WAYS*AGE_W-1:0] in_row_age;
  wire [       LANES*WAYS-1:0] in_row_gen;
  wire [       LANES*WAYS-1:0] in_way_match;
  wire [            LANES-1:0] in_live;
  wire [      LANES*CNT_W-1:0] in_count;
  wire [      LANES*CNT_W-1:0] in_count_inc;
  wire [            CNT_W-1:0] in_count_inc2;
  wire [      LANES*CNT_W-1:0] in_rec_trip;
  wire [     LANES*CONF_W-1:0] in_rec_conf;
  wire [            LANES-1:0] in_count_full;
  wire [            LANES-1:0] count_zero;
  wire                         in_count_almost;


  kx_train_sub u_sub (
      .wq_valid         (wq_valid),
      .wq_row_valid     (wq_row_valid),
      .wq_row_thread    (wq_row_thread),
      .wq_row_domain    (wq_row_domain),
      .wq_row_tag       (wq_row_tag),
      .wq_row_dir       (wq_row_dir),
      .wq_row_trip      (wq_row_trip),
      .wq_row_conf      (wq_row_conf),
      .wq_row_age       (wq_row_age),
      .wq_row_gen       (wq_row_gen),
      .wq_alloc         (wq_alloc),
      .wq_invert        (wq_invert),
      .row_hit          (t2_row_hit_reg),
      .row_take         (t2_row_take_reg),
      .count_hit        (t2_count_hit_reg),
      .cmt_thread       (t2_thread_reg),
      .cmt_taken        (t2_taken_reg),
      .cmt_domain       (t2_domain_reg),
      .cmt_tag          (t2_tag_reg),
      .rec_ok           (t2_rec_ok_reg),
      .rec_gen          (t2_rec_gen_reg),
      .rec_way          ({t2_rec_entry_reg[ENTRY_W+:WAY_W], t2_rec_entry_reg[0+:WAY_W]}),
      .read_valid       (t2_row_valid_reg),
      .read_thread      (t2_row_thread_reg),
      .read_domain      (t2_row_domain_reg),
      .read_tag         (t2_row_tag_reg),
      .read_dir         (t2_row_dir_reg),
      .read_trip        (t2_row_trip_reg),
      .read_conf        (t2_row_conf_reg),
      .read_age         (t2_row_age_reg),
      .read_gen         (t2_row_gen_reg),
      .read_match       (t2_way_match_reg),
      .read_gen_ok      (t2_gen_ok_reg),
      .read_rec_trip    (t2_rec_trip_reg),
      .read_rec_conf    (t2_rec_conf_reg),
      .read_count_in    (t2_count_reg),
      .read_count_full  (t2_count_full_reg),
      .read_count_zero  (t2_count_zero_reg),
      .read_count_almost(t2_count_almost_reg),
      .last_we          (t2_last_we_reg),
      .last_count       (t2_last_count_reg),
      .last_full        (t2_last_full_reg),
      .last_zero        (t2_last_zero_reg),
      .last_almost      (t2_last_almost_reg),
      .row_valid        (in_row_valid),
      .row_thread       (in_row_thread),
      .row_domain       (in_row_domain),
      .row_tag          (in_row_tag),
      .row_dir          (in_row_dir),
      .row_trip         (in_row_trip),
      .row_conf         (in_row_conf),
      .row_age          (in_row_age),
      .row_gen          (in_row_gen),
      .way_match        (in_way_match),
      .live             (in_live),
      .rec_stay         (in_rec_stay),
      .rec_trip         (in_rec_trip),
      .rec_conf         (in_rec_conf),
      .count            (in_count),
      .count_inc        (in_count_inc),
      .count_inc2       (in_count_inc2),
      .count_full       (in_count_full),
      .count_zero       (count_zero),
      .count_almost     (in_count_almost)
  );

  // Count and trip compares of both lanes
  wire [LANES-1:0] trip_equal;
  wire [LANES-1:0] count_ge_trip;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_compare
      assign trip_equal[lane] = (in_count[lane*CNT_W+:CNT_W] == in_rec_trip[lane*CNT_W+:CNT_W]);
      assign count_ge_trip[lane] = (in_count[lane*CNT_W+:CNT_W] >= in_rec_trip[lane*CNT_W+:CNT_W]);
    end
  endgenerate

  wire                   trip_plus0 = (in_count_inc[0+:CNT_W] == in_rec_trip[0+:CNT_W]);
  wire                   trip_zero0 = (in_rec_trip[0+:CNT_W] == {CNT_W{1'b0}});

  // --------------------------------------------------------------------------
  // T2 lane 0
  // --------------------------------------------------------------------------
  wire [       WAYS-1:0] lane0_valid;
  wire [       WAYS-1:0] lane0_thread;
  wire [ WAYS*DOM_W-1:0] lane0_domain;
  wire [ WAYS*TAG_W-1:0] lane0_tag;
  wire [       WAYS-1:0] lane0_dir;
  wire [ WAYS*CNT_W-1:0] lane0_trip;
  wire [WAYS*CONF_W-1:0] lane0_conf;
  wire [ WAYS*AGE_W-1:0] lane0_age;
  wire [       WAYS-1:0] lane0_gen;
  wire [       WAYS-1:0] write_valid0;
  wire [       WAYS-1:0] write_gen0;
  wire [       WAYS-1:0] write_valid1;
  wire [       WAYS-1:0] write_gen1;

  localparam OUTCOMES = WAYS + 2;

  wire [       OUTCOMES*WAYS-1:0] lane0_alt_valid;
  wire [       OUTCOMES*WAYS-1:0] lane0_alt_thread;
  wire [ OUTCOMES*WAYS*DOM_W-1:0] lane0_alt_domain;
  wire [ OUTCOMES*WAYS*TAG_W-1:0] lane0_alt_tag;
  wire [       OUTCOMES*WAYS-1:0] lane0_alt_dir;
  wire [ OUTCOMES*WAYS*CNT_W-1:0] lane0_alt_trip;
  wire [OUTCOMES*WAYS*CONF_W-1:0] lane0_alt_conf;
  wire [ OUTCOMES*WAYS*AGE_W-1:0] lane0_alt_age;
  wire [       OUTCOMES*WAYS-1:0] lane0_alt_gen;
  // Lane 1's query and token ports are packed with lane 0's, so Verilator
  // sees a loop at vector granularity. No bit depends on itself.
  /* verilator lint_off UNOPTFLAT */
  wire [            OUTCOMES-1:0] lane0_outcome;
  /* verilator lint_on UNOPTFLAT */

  wire [               LANES-1:0] lane_learn_we;
  wire [         LANES*CNT_W-1:0] lane_learn_count;
  wire [               LANES-1:0] lane_inval;
  wire [               LANES-1:0] lane_invert;
  wire [               LANES-1:0] lane_alloc;
  wire [         LANES*WAY_W-1:0] lane_alloc_way;
  wire [               LANES-1:0] lane_kill_valid;
  wire [         LANES*WAY_W-1:0] lane_kill_way;

  // Decision variants of lane 0, without and with its overflow
  localparam [WAYS-1:0] WAY_ONE = 1;

  wire [WAYS-1:0] rec0_ways = WAY_ONE << t2_rec_entry_reg[0+:WAY_W];
  wire [WAYS-1:0] rec1_ways = WAY_ONE << t2_rec_entry_reg[ENTRY_W+:WAY_W];
  wire stay0 = in_rec_stay[0];
  wire lane0_overflow = in_live[0] && stay0 && in_count_full[0];
  wire [2*WAYS-1:0] lane0_var_valid = {in_row_valid[0+:WAYS] & ~rec0_ways, in_row_valid[0+:WAYS]};

  assign cq_thread[1:0] = {2{t2_thread_reg[0]}};
  assign cq_valid[0+:2*WAYS] = lane0_var_valid;
  assign cq_owner[0+:2*WAYS] = {2{in_row_thread[0+:WAYS]}};

  kx_train_lane u_lane0 (
      .row_valid_in     (in_row_valid[0+:WAYS]),
      .row_thread_in    (in_row_thread[0+:WAYS]),
      .row_domain_in    (in_row_domain[0+:WAYS*DOM_W]),
      .row_tag_in       (in_row_tag[0+:WAYS*TAG_W]),
      .row_dir_in       (in_row_dir[0+:WAYS]),
      .row_trip_in      (in_row_trip[0+:WAYS*CNT_W]),
      .row_conf_in      (in_row_conf[0+:WAYS*CONF_W]),
      .row_age_in       (in_row_age[0+:WAYS*AGE_W]),
      .row_gen_in       (in_row_gen[0+:WAYS]),
      .way_match        (in_way_match[0+:WAYS]),
      .cmt_valid        (t2_valid_reg[0]),
      .cmt_thread       (t2_thread_reg[0]),
      .cmt_domain       (t2_domain_reg[0+:DOM_W]),
      .cmt_tag          (t2_tag_reg[0+:TAG_W]),
      .attempt_enable   (t2_attempt_enable_reg[0]),
      .rec_live         (in_live[0]),
      .rec_way          (t2_rec_entry_reg[0+:WAY_W]),
      .rec_count        (in_count[0+:CNT_W]),
      .rec_count_inc    (in_count_inc[0+:CNT_W]),
      .rec_count_full   (in_count_full[0]),
      .rec_count_zero   (count_zero[0]),
      .rec_stay         (in_rec_stay[0]),
      .rec_age_rise     (t2_age_rise_reg[0]),
      .rec_trip         (in_rec_trip[0+:CNT_W]),
      .rec_conf         (in_rec_conf[0+:CONF_W]),
      .trip_equal       (trip_equal[0]),
      .count_ge_trip    (count_ge_trip[0]),
      .share_valid      (cd_valid[0+:WAYS]),
      .share_owner      (cd_owner[0+:WAYS]),
      .share_attempt    (tk_attempt[0]),
      .var_valid        (lane0_var_valid),
      .var_mask         (cq_mask[0+:2*WAYS]),
      .var_select       ({lane0_overflow, !lane0_overflow}),
      .token_ready      (tk_commit[0] && (tk_level[0+:4] != 4'd0)),
      .held_fl_threads  (t2_fl_threads_reg),
      .held_fl_dom_valid(t2_fl_dom_valid_reg),
      .held_fl_domain   (t2_fl_domain_reg),
      .now_fl_threads   (fl_threads),
      .now_fl_dom_valid (fl_dom_valid),
      .now_fl_domain    (fl_domain),
      .alt_valid        (lane0_alt_valid),
      .alt_thread       (lane0_alt_thread),
      .alt_domain       (lane0_alt_domain),
      .alt_tag          (lane0_alt_tag),
      .alt_dir          (lane0_alt_dir),
      .alt_trip         (lane0_alt_trip),
      .alt_conf         (lane0_alt_conf),
      .alt_age          (lane0_alt_age),
      .alt_gen          (lane0_alt_gen),
      .outcome          (lane0_outcome),
      .row_valid_out    (lane0_valid),
      .row_thread_out   (lane0_thread),
      .row_domain_out   (lane0_domain),
      .row_tag_out      (lane0_tag),
      .row_dir_out      (lane0_dir),
      .row_trip_out     (lane0_trip),
      .row_conf_out     (lane0_conf),
      .row_age_out      (lane0_age),
      .row_gen_out      (lane0_gen),
      .flushed_valid    (write_valid0),
      .flushed_gen      (write_gen0),
      .state_valid      (tw_next_valid[0+:WAYS]),
      .state_gen        (tw_next_gen[0+:WAYS]),
      .learn_we         (lane_learn_we[0]),
      .learn_count      (lane_learn_count[0+:CNT_W]),
      .inval            (lane_inval[0]),
      .invert           (lane_invert[0]),
      .alloc            (lane_alloc[0]),
      .alloc_way        (lane_alloc_way[0+:WAY_W]),
      .kill_valid       (lane_kill_valid[0]),
      .kill_way         (lane_kill_way[0+:WAY_W])
  );

  // --------------------------------------------------------------------------
  // Lane 1 on the state that lane 0 leaves
  // --------------------------------------------------------------------------
  wire [       WAYS-1:0] lane1_valid;
  wire [       WAYS-1:0] lane1_thread;
  wire [ WAYS*DOM_W-1:0] lane1_domain;
  wire [ WAYS*TAG_W-1:0] lane1_tag;
  wire [       WAYS-1:0] lane1_dir;
  wire [ WAYS*CNT_W-1:0] lane1_trip;
  wire [WAYS*CONF_W-1:0] lane1_conf;
  wire [ WAYS*AGE_W-1:0] lane1_age;
  wire [       WAYS-1:0] lane1_gen;
  wire [       WAYS-1:0] lane1_alloc_ways;
  wire                   lane1_live;

  wire                   share_row = t2_same_set_reg && t2_valid_reg[0];

  kx_train_lane1 #(
      .SETS(SETS)
  ) u_lane1 (
      .share_row        (share_row),
      .lane0_alt_valid  (lane0_alt_valid),
      .lane0_alt_thread (lane0_alt_thread),
      .lane0_alt_domain (lane0_alt_domain),
      .lane0_alt_tag    (lane0_alt_tag),
      .lane0_alt_dir    (lane0_alt_dir),
      .lane0_alt_trip   (lane0_alt_trip),
      .lane0_alt_conf   (lane0_alt_conf),
      .lane0_alt_age    (lane0_alt_age),
      .lane0_alt_gen    (lane0_alt_gen),
      .lane0_outcome    (lane0_outcome),
      .lane0_read_valid (in_row_valid[0+:WAYS]),
      .lane0_overflow   (lane0_overflow),
      .lane0_learn_we   (lane_learn_we[0]),
      .lane0_inval      (lane_inval[0]),
      .lane0_invert     (lane_invert[0]),
      .rec0_ways        (rec0_ways),
      .lane0_set        (t2_set_reg[0+:SET_W]),
      .in_count         (in_count),
      .in_count_inc     (in_count_inc),
      .in_count_inc2    (in_count_inc2),
      .in_rec_trip      (in_rec_trip),
      .in_rec_conf      (in_rec_conf),
      .in_count_almost  (in_count_almost),
      .count_zero       (count_zero),
      .trip_equal       (trip_equal),
      .count_ge_trip    (count_ge_trip),
      .trip_plus0       (trip_plus0),
      .trip_zero0       (trip_zero0),
      .stay0            (stay0),
      .own_valid        (in_row_valid[WAYS+:WAYS]),
      .own_thread       (in_row_thread[WAYS+:WAYS]),
      .own_domain       (in_row_domain[WAYS*DOM_W+:WAYS*DOM_W]),
      .own_tag          (in_row_tag[WAYS*TAG_W+:WAYS*TAG_W]),
      .own_dir          (in_row_dir[WAYS+:WAYS]),
      .own_trip         (in_row_trip[WAYS*CNT_W+:WAYS*CNT_W]),
      .own_conf         (in_row_conf[WAYS*CONF_W+:WAYS*CONF_W]),
      .own_age          (in_row_age[WAYS*AGE_W+:WAYS*AGE_W]),
      .own_gen          (in_row_gen[WAYS+:WAYS]),
      .own_match        (in_way_match[WAYS+:WAYS]),
      .own_count_full   (in_count_full[1]),
      .own_live         (in_live[1]),
      .own_stay         (in_rec_stay[1]),
      .same_triple      (t2_same_triple_reg),
      .same_entry       (t2_same_entry_reg),
      .rec_entry        (t2_rec_entry_reg[ENTRY_W+:ENTRY_W]),
      .rec1_ways        (rec1_ways),
      .cmt_valid        (t2_valid_reg[1]),
      .cmt_thread       (t2_thread_reg[1]),
      .cmt_domain       (t2_domain_reg[DOM_W+:DOM_W]),
      .cmt_tag          (t2_tag_reg[TAG_W+:TAG_W]),
      .attempt_enable   (t2_attempt_enable_reg[1]),
      .age_rise         (t2_age_rise_reg[1]),
      .cq_thread        (cq_thread[QUERIES-1:2]),
      .cq_valid         (cq_valid[QUERIES*WAYS-1:2*WAYS]),
      .cq_owner         (cq_owner[QUERIES*WAYS-1:2*WAYS]),
      .cq_mask          (cq_mask[QUERIES*WAYS-1:2*WAYS]),
      .tk_ready1        (tk_ready1),
      .share_valid      (cd_valid[WAYS+:WAYS]),
      .share_owner      (cd_owner[WAYS+:WAYS]),
      .share_attempt    (tk_attempt[1]),
      .held_fl_threads  (t2_fl_threads_reg),
      .held_fl_dom_valid(t2_fl_dom_valid_reg),
      .held_fl_domain   (t2_fl_domain_reg),
      .fl_threads       (fl_threads),
      .fl_dom_valid     (fl_dom_valid),
      .fl_domain        (fl_domain),
      .row_valid_out    (lane1_valid),
      .row_thread_out   (lane1_thread),
      .row_domain_out   (lane1_domain),
      .row_tag_out      (lane1_tag),
      .row_dir_out      (lane1_dir),
      .row_trip_out     (lane1_trip),
      .row_conf_out     (lane1_conf),
      .row_age_out      (lane1_age),
      .row_gen_out      (lane1_gen),
      .next_valid       (tw_next_valid[WAYS+:WAYS]),
      .next_gen         (tw_next_gen[WAYS+:WAYS]),
      .write_valid      (write_valid1),
      .write_gen        (write_gen1),
      .alloc_ways       (lane1_alloc_ways),
      .live             (lane1_live),
      .learn_we         (lane_learn_we[1]),
      .learn_count      (lane_learn_count[CNT_W+:CNT_W]),
      .inval            (lane_inval[1]),
      .invert           (lane_invert[1]),
      .alloc            (lane_alloc[1]),
      .alloc_way        (lane_alloc_way[WAY_W+:WAY_W]),
      .kill_valid       (lane_kill_valid[1]),
      .kill_way         (lane_kill_way[WAY_W+:WAY_W])
  );

  // Lane 1's grants come from the outcome's bucket state, not from tk_grant
  wire unused_tries = ^tk_grant;

  assign cd_thread = t2_thread_reg;
  assign tk_commit = t2_valid_reg;
  assign tk_thread = t2_thread_reg;

  // --------------------------------------------------------------------------
  // Row writes
  // --------------------------------------------------------------------------

  // Ways allocated in each written row. Lane 1's row carries lane 0's
  // allocation too when both lanes write one set.
  wire [WAYS-1:0] lane0_alloc_ways = lane0_outcome[WAYS-1:0];

  assign tw_alloc = {
    lane1_alloc_ways | (share_row ? lane0_alloc_ways : {WAYS{1'b0}}), lane0_alloc_ways
  };

  // Ways renewed by an inversion, carried the same way
  wire [WAYS-1:0] lane0_invert_ways = {WAYS{lane_invert[0]}} & rec0_ways;
  wire [WAYS-1:0] lane1_invert_ways = {WAYS{lane_invert[1]}} & rec1_ways;

  assign tw_invert = {
    lane1_invert_ways | (share_row ? lane0_invert_ways : {WAYS{1'b0}}), lane0_invert_ways
  };

  // Rows before the flush and the accepted commits are read by the bound
  // checker only
  wire unused_rows = ^{lane0_valid, lane1_valid, lane0_gen, lane1_gen, cmt_accept};

  assign tw_valid      = t2_valid_reg;
  assign tw_set        = t2_set_reg;
  assign tw_row_valid  = {write_valid1, write_valid0};
  assign tw_row_thread = {lane1_thread, lane0_thread};
  assign tw_row_domain = {lane1_domain, lane0_domain};
  assign tw_row_tag    = {lane1_tag, lane0_tag};
  assign tw_row_dir    = {lane1_dir, lane0_dir};
  assign tw_row_trip   = {lane1_trip, lane0_trip};
  assign tw_row_conf   = {lane1_conf, lane0_conf};
  assign tw_row_age    = {lane1_age, lane0_age};
  assign tw_row_gen    = {write_gen1, write_gen0};

  // --------------------------------------------------------------------------
  // Count writes and kills
  // --------------------------------------------------------------------------
  wire [LANES-1:0] lane_live = {lane1_live, in_live[0]};

  assign t2_ccnt_we = lane_learn_we;
  assign t2_ccnt_entry = t2_rec_entry_reg;
  assign t2_ccnt_value = lane_learn_count;
  assign t2_kill_valid = lane_kill_valid;
  assign t2_kill_entry = {
    t2_set_reg[SET_W+:SET_W],
    lane_kill_way[WAY_W+:WAY_W],
    t2_set_reg[0+:SET_W],
    lane_kill_way[0+:WAY_W]
  };
  assign t2_alloc_valid = lane_alloc;
  assign t2_invert_valid = lane_invert;

  // --------------------------------------------------------------------------
  // Usefulness and override counts
  // --------------------------------------------------------------------------
  kx_train_useful u_useful (
      .clk        (clk),
      .rst_n      (rst_n),
      .cmt_valid  (t2_valid_reg),
      .cmt_thread (t2_thread_reg),
      .useful_up  (t2_useful_up_reg),
      .useful_down(t2_useful_down_reg),
      .ovr        (t2_ovr_reg),
      .ovr_ok     (t2_ovr_ok_reg),
      .useful_next(useful_next),
      .useful     (useful),
      .ovr_inc    (ovr_inc),
      .ovr_ok_inc (ovr_ok_inc)
  );

  // --------------------------------------------------------------------------
  // Observation
  // --------------------------------------------------------------------------
  assign obs_cmt_valid = t2_valid_reg;
  assign obs_cmt_retire = t2_retire_reg;
  assign obs_cmt_orphan = t2_orphan_reg;
  assign obs_cmt_live = lane_live;
  assign obs_cmt_entry = t2_rec_entry_reg;
  assign obs_cmt_count = lane_learn_count;
  assign obs_cmt_inval = lane_inval;
  assign obs_cmt_invert = lane_invert;
  assign obs_cmt_attempt = tk_attempt & tk_grant;
  assign obs_cmt_alloc = lane_alloc;
  assign obs_cmt_alloc_entry = {
    t2_set_reg[SET_W+:SET_W],
    lane_alloc_way[WAY_W+:WAY_W],
    t2_set_reg[0+:SET_W],
    lane_alloc_way[0+:WAY_W]
  };

endmodule
