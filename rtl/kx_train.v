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
  localparam FTQ_PTR_W = $clog2(FTQ_DEPTH) + 1;
  localparam LANES = `KX_LANES;
  localparam WAYS = `KX_WAYS;
  localparam WAY_W = `KX_WAY_W;
  localparam DOM_W = `KX_DOM_W;
  localparam TAG_W = `KX_TAG_W;
  localparam CNT_W = `KX_CNT_W;
  localparam CONF_W = `KX_CONF_W;
  localparam AGE_W = `KX_AGE_W;
  localparam USE_W = `KX_USE_W;
  localparam PC_W = `KX_PC_W;
  localparam THREADS_USE_W = `KX_THREADS * USE_W;
  localparam [USE_W-1:0] USE_MAX = {1'b0, {USE_W - 1{1'b1}}};
  localparam [USE_W-1:0] USE_MIN = {1'b1, {USE_W - 1{1'b0}}};

  `include "kx_func.vh"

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
  // C stage
  // --------------------------------------------------------------------------
  // Inputs are ignored in the first cycle after reset.
  reg run_reg;
  reg [LANES-1:0] c_valid_reg;
  reg [LANES-1:0] c_thread_reg;
  reg [LANES-1:0] c_taken_reg;
  reg [LANES-1:0] c_backward_reg;
  reg [LANES-1:0] c_main_dir_reg;
  reg [LANES*SET_W-1:0] c_set_reg;
  reg [LANES*TAG_W-1:0] c_tag_reg;
  reg c_train_en_reg;

  wire [LANES-1:0] cmt_accept = run_reg ? s_cmt_valid : {LANES{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg        <= 1'b0;
      c_valid_reg    <= {LANES{1'b0}};
      c_train_en_reg <= 1'b0;
    end else begin
      run_reg        <= 1'b1;
      c_valid_reg    <= cmt_accept;
      c_train_en_reg <= ctrl_train_en;
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_c
      always @(posedge clk) begin
        c_thread_reg[lane]           <= s_cmt_thread[lane];
        c_taken_reg[lane]            <= s_cmt_taken[lane];
        c_backward_reg[lane]         <= s_cmt_backward[lane];
        c_main_dir_reg[lane]         <= s_cmt_main_dir[lane];
        c_set_reg[lane*SET_W+:SET_W] <= kx_fold_set(s_cmt_pc[lane*PC_W+:PC_W]);
        c_tag_reg[lane*TAG_W+:TAG_W] <= kx_fold_tag(s_cmt_pc[lane*PC_W+:PC_W]);
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // T2 registers
  // --------------------------------------------------------------------------
  reg [LANES-1:0] t2_valid_reg;
  reg [LANES-1:0] t2_retire_reg;
  reg [LANES-1:0] t2_orphan_reg;
  reg [LANES-1:0] t2_rec_ok_reg;
  reg [LANES-1:0] t2_gen_ok_reg;
  reg [LANES-1:0] t2_rec_gen_reg;
  reg [LANES-1:0] t2_useful_up_reg;
  reg [LANES-1:0] t2_useful_down_reg;
  reg [LANES-1:0] t2_ovr_reg;
  reg [LANES-1:0] t2_ovr_ok_reg;
  reg [LANES-1:0] t2_thread_reg;
  reg [LANES-1:0] t2_taken_reg;
  reg [LANES-1:0] t2_age_rise_reg;
  reg [LANES-1:0] t2_attempt_enable_reg;
  reg [LANES*SET_W-1:0] t2_set_reg;
  reg [LANES*TAG_W-1:0] t2_tag_reg;
  reg [LANES*DOM_W-1:0] t2_domain_reg;
  reg [LANES*ENTRY_W-1:0] t2_rec_entry_reg;
  reg [LANES*CNT_W-1:0] t2_count_reg;
  reg [LANES*CNT_W-1:0] t2_rec_trip_reg;
  reg [LANES*CONF_W-1:0] t2_rec_conf_reg;
  reg [LANES-1:0] t2_count_full_reg;
  reg [LANES-1:0] t2_count_zero_reg;
  reg t2_count_almost_reg;
  reg [LANES*WAYS-1:0] t2_way_match_reg;
  reg [LANES*LANES-1:0] t2_row_hit_reg;
  reg [LANES*LANES-1:0] t2_row_take_reg;
  reg [LANES*LANES-1:0] t2_count_hit_reg;
  reg t2_same_set_reg;
  reg t2_same_entry_reg;
  reg t2_same_triple_reg;

  reg [LANES*WAYS-1:0] t2_row_valid_reg;
  reg [LANES*WAYS-1:0] t2_row_thread_reg;
  reg [LANES*WAYS*DOM_W-1:0] t2_row_domain_reg;
  reg [LANES*WAYS*TAG_W-1:0] t2_row_tag_reg;
  reg [LANES*WAYS-1:0] t2_row_dir_reg;
  reg [LANES*WAYS*CNT_W-1:0] t2_row_trip_reg;
  reg [LANES*WAYS*CONF_W-1:0] t2_row_conf_reg;
  reg [LANES*WAYS*AGE_W-1:0] t2_row_age_reg;
  reg [LANES*WAYS-1:0] t2_row_gen_reg;

  reg [`KX_THREADS-1:0] t2_fl_threads_reg;
  reg t2_fl_dom_valid_reg;
  reg [DOM_W-1:0] t2_fl_domain_reg;

  // Committed count writes of the last T2
  reg [LANES-1:0] t2_last_we_reg;
  reg [LANES*CNT_W-1:0] t2_last_count_reg;
  reg [LANES-1:0] t2_last_full_reg;
  reg [LANES-1:0] t2_last_zero_reg;
  reg [LANES-1:0] t2_last_almost_reg;

  // --------------------------------------------------------------------------
  // T1 stage
  // --------------------------------------------------------------------------
  // Lane 1's read port serves the debug read in every cycle without a lane 1
  // commit in T1.
  assign tr_commit = c_valid_reg;
  assign tr_set = {c_valid_reg[1] ? c_set_reg[SET_W+:SET_W] : dbg_set, c_set_reg[0+:SET_W]};

  wire [       LANES-1:0] t1_rec_ok;
  wire [       LANES-1:0] t1_gen_ok;
  wire [       LANES-1:0] t1_useful_up;
  wire [       LANES-1:0] t1_useful_down;
  wire [       LANES-1:0] t1_ovr;
  wire [       LANES-1:0] t1_ovr_ok;
  wire [       LANES-1:0] t1_age_rise;
  wire [       LANES-1:0] t1_attempt_enable;
  wire [  LANES*WAYS-1:0] t1_way_match;
  wire [ LANES*LANES-1:0] t1_row_hit;
  wire [ LANES*LANES-1:0] t1_count_hit;
  wire [ LANES*CNT_W-1:0] t1_rec_trip;
  wire [LANES*CONF_W-1:0] t1_rec_conf;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_t1
      wire [ENTRY_W-1:0] rec_entry = t1_rec_entry[lane*ENTRY_W+:ENTRY_W];
      wire [  SET_W-1:0] rec_set = rec_entry[ENTRY_W-1:WAY_W];
      wire [  WAY_W-1:0] rec_way = rec_entry[WAY_W-1:0];
      wire [   WAYS-1:0] row_gen = tr_gen[lane*WAYS+:WAYS];
      wire [  SET_W-1:0] cmt_set = c_set_reg[lane*SET_W+:SET_W];
      wire               retire = c_valid_reg[lane] && t1_retire[lane];
      wire               loop_right = (t1_rec_loop_dir[lane] == c_taken_reg[lane]);
      wire               main_right = (t1_rec_main_dir[lane] == c_taken_reg[lane]);
      wire               disagree = (t1_rec_loop_dir[lane] != t1_rec_main_dir[lane]);

      // Record entry outside the commit's set is treated as dead. The
      // generation test on the read row is used only without a substitution.
      assign t1_rec_ok[lane] = retire && !t1_rec_dead[lane] && (rec_set == cmt_set);
      assign t1_gen_ok[lane] = (row_gen[rec_way] == t1_rec_gen[lane]);
      wire [ WAYS*CNT_W-1:0] row_trip = tr_trip[lane*WAYS*CNT_W+:WAYS*CNT_W];
      wire [WAYS*CONF_W-1:0] row_conf = tr_conf[lane*WAYS*CONF_W+:WAYS*CONF_W];

      assign t1_rec_trip[lane*CNT_W+:CNT_W] = row_trip[rec_way*CNT_W+:CNT_W];
      assign t1_rec_conf[lane*CONF_W+:CONF_W] = row_conf[rec_way*CONF_W+:CONF_W];

      assign t1_useful_up[lane] = retire && t1_rec_confident[lane] && disagree && loop_right;
      assign t1_useful_down[lane] = retire && t1_rec_confident[lane] && disagree && !loop_right;
      assign t1_ovr[lane] = retire && t1_rec_override[lane];
      assign t1_ovr_ok[lane] = retire && t1_rec_override[lane] && loop_right;
      assign t1_age_rise[lane] = t1_rec_override[lane] && loop_right && !main_right;

      assign t1_attempt_enable[lane] = c_backward_reg[lane] &&
                                       (c_main_dir_reg[lane] != c_taken_reg[lane]) &&
                                       c_train_en_reg;

      genvar way;
      for (way = 0; way < WAYS; way = way + 1) begin : g_match
        assign t1_way_match[lane*WAYS+way] =
            (tr_thread[lane*WAYS+way] == c_thread_reg[lane]) &&
            (tr_domain[(lane*WAYS+way)*DOM_W+:DOM_W] == t1_domain[lane*DOM_W+:DOM_W]) &&
            (tr_tag[(lane*WAYS+way)*TAG_W+:TAG_W] == c_tag_reg[lane*TAG_W+:TAG_W]);
      end

      // Set and entry matches against this cycle's T2 writes
      genvar writer;
      for (writer = 0; writer < LANES; writer = writer + 1) begin : g_hit
        assign t1_row_hit[lane*LANES+writer] = (t2_set_reg[writer*SET_W+:SET_W] == cmt_set);
        assign t1_count_hit[lane*LANES+writer] =
            (t2_rec_entry_reg[writer*ENTRY_W+:ENTRY_W] == rec_entry);
      end
    end
  endgenerate

  // Count compares ahead of T2, so the overflow and inversion tests do not
  // start the T2 chain
  wire [LANES-1:0] t1_count_full;
  wire [LANES-1:0] t1_count_zero = {
    t1_commit_count[CNT_W+:CNT_W] == {CNT_W{1'b0}}, t1_commit_count[0+:CNT_W] == {CNT_W{1'b0}}
  };
  wire t1_count_almost = (t1_commit_count[0+:CNT_W] == `KX_CNT_MAX - 1'b1);

  assign t1_count_full[0] = (t1_commit_count[0+:CNT_W] == `KX_CNT_MAX);
  assign t1_count_full[1] = (t1_commit_count[CNT_W+:CNT_W] == `KX_CNT_MAX);

  // Lane pair relations
  wire t1_same_set = (c_set_reg[0+:SET_W] == c_set_reg[SET_W+:SET_W]);
  wire t1_same_entry = (t1_rec_entry[0+:ENTRY_W] == t1_rec_entry[ENTRY_W+:ENTRY_W]);
  wire t1_same_triple = (c_thread_reg[0] == c_thread_reg[1]) &&
                        (t1_domain[0+:DOM_W] == t1_domain[DOM_W+:DOM_W]) &&
                        (c_tag_reg[0+:TAG_W] == c_tag_reg[TAG_W+:TAG_W]);

  // Limit compares of the written counts, registered with them
  wire [LANES-1:0] last_full;
  wire [LANES-1:0] last_almost;
  wire [LANES-1:0] last_zero;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_last
      assign last_full[lane]   = (t2_ccnt_value[lane*CNT_W+:CNT_W] == `KX_CNT_MAX);
      assign last_almost[lane] = (t2_ccnt_value[lane*CNT_W+:CNT_W] == `KX_CNT_MAX - 1'b1);
      assign last_zero[lane]   = (t2_ccnt_value[lane*CNT_W+:CNT_W] == {CNT_W{1'b0}});
    end
  endgenerate

  // --------------------------------------------------------------------------
  // T1 to T2 registers
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      t2_valid_reg        <= {LANES{1'b0}};
      t2_retire_reg       <= {LANES{1'b0}};
      t2_orphan_reg       <= {LANES{1'b0}};
      t2_rec_ok_reg       <= {LANES{1'b0}};
      t2_ovr_reg          <= {LANES{1'b0}};
      t2_ovr_ok_reg       <= {LANES{1'b0}};
      t2_fl_threads_reg   <= {`KX_THREADS{1'b0}};
      t2_fl_dom_valid_reg <= 1'b0;
      t2_last_we_reg      <= {LANES{1'b0}};
    end else begin
      t2_valid_reg        <= c_valid_reg;
      t2_retire_reg       <= c_valid_reg & t1_retire;
      t2_orphan_reg       <= c_valid_reg & t1_orphan;
      t2_rec_ok_reg       <= t1_rec_ok;
      t2_ovr_reg          <= t1_ovr;
      t2_ovr_ok_reg       <= t1_ovr_ok;
      t2_fl_threads_reg   <= fl_threads;
      t2_fl_dom_valid_reg <= fl_dom_valid;
      t2_last_we_reg      <= t2_ccnt_we;
    end
  end

  always @(posedge clk) begin
    t2_gen_ok_reg         <= t1_gen_ok;
    t2_rec_gen_reg        <= t1_rec_gen;
    t2_useful_up_reg      <= t1_useful_up;
    t2_useful_down_reg    <= t1_useful_down;
    t2_thread_reg         <= c_thread_reg;
    t2_taken_reg          <= c_taken_reg;
    t2_age_rise_reg       <= t1_age_rise;
    t2_attempt_enable_reg <= t1_attempt_enable;
    t2_set_reg            <= c_set_reg;
    t2_tag_reg            <= c_tag_reg;
    t2_domain_reg         <= t1_domain;
    t2_rec_entry_reg      <= t1_rec_entry;
    t2_count_reg          <= t1_commit_count;
    t2_rec_trip_reg       <= t1_rec_trip;
    t2_rec_conf_reg       <= t1_rec_conf;
    t2_count_full_reg     <= t1_count_full;
    t2_count_zero_reg     <= t1_count_zero;
    t2_count_almost_reg   <= t1_count_almost;
    t2_way_match_reg      <= t1_way_match;
    t2_row_hit_reg        <= t1_row_hit;
    t2_row_take_reg       <= t1_row_hit & {LANES{t2_valid_reg}};
    t2_count_hit_reg      <= t1_count_hit;
    t2_same_set_reg       <= t1_same_set;
    t2_same_entry_reg     <= t1_same_entry;
    t2_same_triple_reg    <= t1_same_triple;
    t2_row_valid_reg      <= tr_valid;
    t2_row_thread_reg     <= tr_thread;
    t2_row_domain_reg     <= tr_domain;
    t2_row_tag_reg        <= tr_tag;
    t2_row_dir_reg        <= tr_dir;
    t2_row_trip_reg       <= tr_trip;
    t2_row_conf_reg       <= tr_conf;
    t2_row_age_reg        <= tr_age;
    t2_row_gen_reg        <= tr_gen;
    t2_fl_domain_reg      <= fl_domain;
    t2_last_count_reg     <= t2_ccnt_value;
    t2_last_full_reg      <= last_full;
    t2_last_zero_reg      <= last_zero;
    t2_last_almost_reg    <= last_almost;
  end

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
  localparam CHOICES = WAYS + 1;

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
  // Lane 1 runs once for every lane 0 outcome (allocation of a way, ageing or
  // neither), and lane 0's one-hot outcome then selects one result. Only a
  // select follows lane 0's pick, instead of a second candidate query and
  // pick.
  wire [WAY_W-1:0] rec1_way = t2_rec_entry_reg[ENTRY_W+:WAY_W];
  wire [SET_W-1:0] rec1_set = t2_rec_entry_reg[ENTRY_W+WAY_W+:SET_W];
  wire rec1_in_set0 = (rec1_set == t2_set_reg[0+:SET_W]);

  wire lane1_chained = lane_learn_we[0] && t2_same_entry_reg;
  wire [CNT_W-1:0] count0 = in_count[0+:CNT_W];
  wire [CNT_W-1:0] trip0 = in_rec_trip[0+:CNT_W];
  wire [CONF_W-1:0] conf0 = in_rec_conf[0+:CONF_W];

  // Lane 1 on lane 0's learned entry, derived from lane 0's own compares
  wire [CNT_W-1:0] chain_count = stay0 ? in_count_inc[0+:CNT_W] : {CNT_W{1'b0}};
  wire [CNT_W-1:0] chain_count_inc = stay0 ? in_count_inc2 : {{CNT_W - 1{1'b0}}, 1'b1};
  wire [CNT_W-1:0] chain_trip = (stay0 || trip_equal[0]) ? trip0 : count0;
  wire [CONF_W-1:0] chain_conf = stay0 ? (count_ge_trip[0] ? {CONF_W{1'b0}} : conf0) :
                                 !trip_equal[0] ? {CONF_W{1'b0}} :
                                 (conf0 == `KX_CONF_MAX) ? conf0 : conf0 + 1'b1;
  wire chain_zero = trip_equal[0] ? trip_zero0 : count_zero[0];
  wire chain_equal = stay0 ? trip_plus0 : chain_zero;
  wire chain_ge = stay0 ? (count_ge_trip[0] || trip_plus0) : chain_zero;

  wire [CNT_W-1:0] lane1_count = lane1_chained ? chain_count : in_count[CNT_W+:CNT_W];
  wire [CNT_W-1:0] lane1_count_inc = lane1_chained ? chain_count_inc : in_count_inc[CNT_W+:CNT_W];
  wire [CNT_W-1:0] lane1_rec_trip = lane1_chained ? chain_trip : in_rec_trip[CNT_W+:CNT_W];
  wire [CONF_W-1:0] lane1_rec_conf = lane1_chained ? chain_conf : in_rec_conf[CONF_W+:CONF_W];
  wire lane1_equal = lane1_chained ? chain_equal : trip_equal[1];
  wire lane1_ge = lane1_chained ? chain_ge : count_ge_trip[1];

  // Lane 0 leaves the count full only by a continuing step from one below
  wire lane1_count_full = lane1_chained ? (stay0 && in_count_almost) : in_count_full[1];
  wire lane1_count_zero = lane1_chained ? !stay0 : count_zero[1];

  wire share_row = t2_same_set_reg && t2_valid_reg[0];


  wire [OUTCOMES*WAYS-1:0] try_valid;
  wire [OUTCOMES*WAYS-1:0] try_thread;
  wire [OUTCOMES*WAYS*DOM_W-1:0] try_domain;
  wire [OUTCOMES*WAYS*TAG_W-1:0] try_tag;
  wire [OUTCOMES*WAYS-1:0] try_dir;
  wire [OUTCOMES*WAYS*CNT_W-1:0] try_trip;
  wire [OUTCOMES*WAYS*CONF_W-1:0] try_conf;
  wire [OUTCOMES*WAYS*AGE_W-1:0] try_age;
  wire [OUTCOMES*WAYS-1:0] try_gen;
  wire [OUTCOMES*WAYS-1:0] try_flushed_valid;
  wire [OUTCOMES*WAYS-1:0] try_flushed_gen;
  wire [OUTCOMES*WAYS-1:0] try_state_valid;
  wire [OUTCOMES*WAYS-1:0] try_state_gen;
  wire [OUTCOMES*WAYS-1:0] try_share_valid;
  wire [OUTCOMES*WAYS-1:0] try_share_owner;
  wire [OUTCOMES-1:0] try_attempt;
  wire [OUTCOMES-1:0] try_learn_we;
  wire [OUTCOMES*CNT_W-1:0] try_learn_count;
  wire [OUTCOMES-1:0] try_inval;
  wire [OUTCOMES-1:0] try_invert;
  wire [OUTCOMES-1:0] try_alloc;
  wire [OUTCOMES*WAY_W-1:0] try_alloc_way;
  wire [OUTCOMES-1:0] try_kill_valid;
  wire [OUTCOMES*WAY_W-1:0] try_kill_way;
  wire [OUTCOMES-1:0] try_live;
  wire [OUTCOMES*WAYS-1:0] try_alloc_ways;

  genvar try;
  generate
    for (try = 0; try < OUTCOMES; try = try + 1) begin : g_lane1
      localparam CHOICE = (try < CHOICES) ? try : WAYS;

      wire [4*WAYS-1:0] query_valid;
      wire [  WAYS-1:0] query_owner;

      kx_train_try #(
          .TRY(try)
      ) u_try (
          .share_row        (share_row),
          .lane0_valid      (lane0_alt_valid[try*WAYS+:WAYS]),
          .lane0_thread     (lane0_alt_thread[try*WAYS+:WAYS]),
          .lane0_domain     (lane0_alt_domain[try*WAYS*DOM_W+:WAYS*DOM_W]),
          .lane0_tag        (lane0_alt_tag[try*WAYS*TAG_W+:WAYS*TAG_W]),
          .lane0_dir        (lane0_alt_dir[try*WAYS+:WAYS]),
          .lane0_trip       (lane0_alt_trip[try*WAYS*CNT_W+:WAYS*CNT_W]),
          .lane0_conf       (lane0_alt_conf[try*WAYS*CONF_W+:WAYS*CONF_W]),
          .lane0_age        (lane0_alt_age[try*WAYS*AGE_W+:WAYS*AGE_W]),
          .lane0_gen        (lane0_alt_gen[try*WAYS+:WAYS]),
          .lane0_read_valid (in_row_valid[0+:WAYS]),
          .lane0_overflow   (lane0_overflow),
          .lane0_renew      (lane_inval[0] || lane_invert[0]),
          .lane0_rec_ways   (rec0_ways),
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
          .same_triple      (t2_same_triple_reg),
          .same_entry       (t2_same_entry_reg),
          .rec_in_set0      (rec1_in_set0),
          .cmt_valid        (t2_valid_reg[1]),
          .cmt_thread       (t2_thread_reg[1]),
          .cmt_domain       (t2_domain_reg[DOM_W+:DOM_W]),
          .cmt_tag          (t2_tag_reg[TAG_W+:TAG_W]),
          .attempt_enable   (t2_attempt_enable_reg[1]),
          .rec_live_in      (in_live[1]),
          .rec_way          (rec1_way),
          .rec_ways         (rec1_ways),
          .rec_count        (lane1_count),
          .rec_count_inc    (lane1_count_inc),
          .rec_count_full   (lane1_count_full),
          .rec_count_zero   (lane1_count_zero),
          .rec_stay         (in_rec_stay[1]),
          .rec_age_rise     (t2_age_rise_reg[1]),
          .rec_trip         (lane1_rec_trip),
          .rec_conf         (lane1_rec_conf),
          .trip_equal       (lane1_equal),
          .count_ge_trip    (lane1_ge),
          .query_valid      (query_valid),
          .query_owner      (query_owner),
          .query_mask       (cq_mask[(2+CHOICE*4)*WAYS+:4*WAYS]),
          .token_ready      (tk_ready1[(try==WAYS)?0 : 1]),
          .held_fl_threads  (t2_fl_threads_reg),
          .held_fl_dom_valid(t2_fl_dom_valid_reg),
          .held_fl_domain   (t2_fl_domain_reg),
          .now_fl_threads   (fl_threads),
          .now_fl_dom_valid (fl_dom_valid),
          .now_fl_domain    (fl_domain),
          .live             (try_live[try]),
          .row_valid        (try_valid[try*WAYS+:WAYS]),
          .row_thread       (try_thread[try*WAYS+:WAYS]),
          .row_domain       (try_domain[try*WAYS*DOM_W+:WAYS*DOM_W]),
          .row_tag          (try_tag[try*WAYS*TAG_W+:WAYS*TAG_W]),
          .row_dir          (try_dir[try*WAYS+:WAYS]),
          .row_trip         (try_trip[try*WAYS*CNT_W+:WAYS*CNT_W]),
          .row_conf         (try_conf[try*WAYS*CONF_W+:WAYS*CONF_W]),
          .row_age          (try_age[try*WAYS*AGE_W+:WAYS*AGE_W]),
          .row_gen          (try_gen[try*WAYS+:WAYS]),
          .flushed_valid    (try_flushed_valid[try*WAYS+:WAYS]),
          .flushed_gen      (try_flushed_gen[try*WAYS+:WAYS]),
          .state_valid      (try_state_valid[try*WAYS+:WAYS]),
          .state_gen        (try_state_gen[try*WAYS+:WAYS]),
          .share_valid      (try_share_valid[try*WAYS+:WAYS]),
          .share_owner      (try_share_owner[try*WAYS+:WAYS]),
          .share_attempt    (try_attempt[try]),
          .learn_we         (try_learn_we[try]),
          .learn_count      (try_learn_count[try*CNT_W+:CNT_W]),
          .inval            (try_inval[try]),
          .invert           (try_invert[try]),
          .alloc            (try_alloc[try]),
          .alloc_way        (try_alloc_way[try*WAY_W+:WAY_W]),
          .alloc_ways       (try_alloc_ways[try*WAYS+:WAYS]),
          .kill_valid       (try_kill_valid[try]),
          .kill_way         (try_kill_way[try*WAY_W+:WAY_W])
      );

      // Outcomes 4 and 5 leave lane 1 the same row and share one query set
      if (try < CHOICES) begin : g_query
        assign cq_thread[2+try*4+:4] = {4{t2_thread_reg[1]}};
        assign cq_valid[(2+try*4)*WAYS+:4*WAYS] = query_valid;
        assign cq_owner[(2+try*4)*WAYS+:4*WAYS] = {4{query_owner}};
      end else begin : g_shared
        wire unused_query = ^{query_valid, query_owner};
      end
    end
  endgenerate

  // Lane 1's grants come from the outcome's bucket state, not from tk_grant
  wire unused_tries = ^tk_grant;

  // Lane 0 outcome selects lane 1
  localparam ROW_BITS = WAYS * (3 + DOM_W + TAG_W + CNT_W + CONF_W + AGE_W);
  localparam RESULT_W = ROW_BITS + 4 * WAYS + CNT_W + 2 * WAY_W + 7;

  wire [OUTCOMES*RESULT_W-1:0] try_results;

  generate
    for (try = 0; try < OUTCOMES; try = try + 1) begin : g_result
      assign try_results[try*RESULT_W+:RESULT_W] = {
        try_valid[try*WAYS+:WAYS],
        try_thread[try*WAYS+:WAYS],
        try_domain[try*WAYS*DOM_W+:WAYS*DOM_W],
        try_tag[try*WAYS*TAG_W+:WAYS*TAG_W],
        try_dir[try*WAYS+:WAYS],
        try_trip[try*WAYS*CNT_W+:WAYS*CNT_W],
        try_conf[try*WAYS*CONF_W+:WAYS*CONF_W],
        try_age[try*WAYS*AGE_W+:WAYS*AGE_W],
        try_gen[try*WAYS+:WAYS],
        try_share_valid[try*WAYS+:WAYS],
        try_share_owner[try*WAYS+:WAYS],
        try_alloc_ways[try*WAYS+:WAYS],
        try_live[try],
        try_attempt[try],
        try_learn_we[try],
        try_learn_count[try*CNT_W+:CNT_W],
        try_inval[try],
        try_invert[try],
        try_alloc[try],
        try_alloc_way[try*WAY_W+:WAY_W],
        try_kill_valid[try],
        try_kill_way[try*WAY_W+:WAY_W]
      };
    end
  endgenerate

  wire [RESULT_W-1:0] lane1_result;

  kx_train_select #(
      .WIDTH  (RESULT_W),
      .CHOICES(OUTCOMES)
  ) u_lane1_select (
      .select(lane0_outcome),
      .data  (try_results),
      .result(lane1_result)
  );

  wire [WAYS-1:0] lane1_valid;
  wire [WAYS-1:0] lane1_thread;
  wire [WAYS*DOM_W-1:0] lane1_domain;
  wire [WAYS*TAG_W-1:0] lane1_tag;
  wire [WAYS-1:0] lane1_dir;
  wire [WAYS*CNT_W-1:0] lane1_trip;
  wire [WAYS*CONF_W-1:0] lane1_conf;
  wire [WAYS*AGE_W-1:0] lane1_age;
  wire [WAYS-1:0] lane1_gen;
  wire [WAYS-1:0] lane1_alloc_ways;
  wire lane1_live;

  assign {
    lane1_valid,
    lane1_thread,
    lane1_domain,
    lane1_tag,
    lane1_dir,
    lane1_trip,
    lane1_conf,
    lane1_age,
    lane1_gen,
    cd_valid[WAYS+:WAYS],
    cd_owner[WAYS+:WAYS],
    lane1_alloc_ways,
    lane1_live,
    tk_attempt[1],
    lane_learn_we[1],
    lane_learn_count[CNT_W+:CNT_W],
    lane_inval[1],
    lane_invert[1],
    lane_alloc[1],
    lane_alloc_way[WAY_W+:WAY_W],
    lane_kill_valid[1],
    lane_kill_way[WAY_W+:WAY_W]
  } = lane1_result;

  assign cd_thread = t2_thread_reg;
  assign tk_commit = t2_valid_reg;
  assign tk_thread = t2_thread_reg;

  // --------------------------------------------------------------------------
  // Row writes with the flushes
  // --------------------------------------------------------------------------
  // The T1 snapshot and a substituted row predate the flushes of the T1 and
  // T2 cycles, which are younger than these commits, so each lane applies
  // them to its own row. Lane 1's rows then wait only for lane 0's outcome.
  wire [OUTCOMES*4*WAYS-1:0] try_flush_rows;

  generate
    for (try = 0; try < OUTCOMES; try = try + 1) begin : g_try_rows
      assign try_flush_rows[try*4*WAYS+:4*WAYS] = {
        try_state_valid[try*WAYS+:WAYS],
        try_state_gen[try*WAYS+:WAYS],
        try_flushed_valid[try*WAYS+:WAYS],
        try_flushed_gen[try*WAYS+:WAYS]
      };
    end
  endgenerate

  kx_train_select #(
      .WIDTH  (4 * WAYS),
      .CHOICES(OUTCOMES)
  ) u_write_select (
      .select(lane0_outcome),
      .data  (try_flush_rows),
      .result({tw_next_valid[WAYS+:WAYS], tw_next_gen[WAYS+:WAYS], write_valid1, write_gen1})
  );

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

  // Rows before the flush are read by the bound checker only
  wire unused_rows = ^{lane0_valid, lane1_valid, lane0_gen, lane1_gen};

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
  // Usefulness
  // --------------------------------------------------------------------------
  reg     [THREADS_USE_W-1:0] useful_reg;
  reg     [THREADS_USE_W-1:0] useful_after;
  reg     [        USE_W-1:0] useful_value;
  integer                     thread_index;
  integer                     lane_index;

  // Lane 0 then lane 1, each saturating on its own
  always @* begin
    useful_after = useful_reg;
    for (thread_index = 0; thread_index < `KX_THREADS; thread_index = thread_index + 1) begin
      useful_value = useful_reg[thread_index*USE_W+:USE_W];
      for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
        if (t2_valid_reg[lane_index] && (t2_thread_reg[lane_index] == thread_index[0])) begin
          if (t2_useful_up_reg[lane_index] && (useful_value != USE_MAX)) begin
            useful_value = useful_value + 1'b1;
          end
          if (t2_useful_down_reg[lane_index] && (useful_value != USE_MIN)) begin
            useful_value = useful_value - 1'b1;
          end
        end
      end
      useful_after[thread_index*USE_W+:USE_W] = useful_value;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      useful_reg <= {THREADS_USE_W{1'b0}};
    end else begin
      useful_reg <= useful_after;
    end
  end

  assign useful_next = useful_after;
  assign useful      = useful_reg;

  // --------------------------------------------------------------------------
  // Override counts
  // --------------------------------------------------------------------------
  wire [1:0] ovr_lane0_t0 = {1'b0, t2_ovr_reg[0] && !t2_thread_reg[0]};
  wire [1:0] ovr_lane1_t0 = {1'b0, t2_ovr_reg[1] && !t2_thread_reg[1]};
  wire [1:0] ovr_lane0_t1 = {1'b0, t2_ovr_reg[0] && t2_thread_reg[0]};
  wire [1:0] ovr_lane1_t1 = {1'b0, t2_ovr_reg[1] && t2_thread_reg[1]};
  wire [1:0] ok_lane0_t0 = {1'b0, t2_ovr_ok_reg[0] && !t2_thread_reg[0]};
  wire [1:0] ok_lane1_t0 = {1'b0, t2_ovr_ok_reg[1] && !t2_thread_reg[1]};
  wire [1:0] ok_lane0_t1 = {1'b0, t2_ovr_ok_reg[0] && t2_thread_reg[0]};
  wire [1:0] ok_lane1_t1 = {1'b0, t2_ovr_ok_reg[1] && t2_thread_reg[1]};

  assign ovr_inc = {ovr_lane0_t1 + ovr_lane1_t1, ovr_lane0_t0 + ovr_lane1_t0};
  assign ovr_ok_inc = {ok_lane0_t1 + ok_lane1_t1, ok_lane0_t0 + ok_lane1_t0};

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
