// ============================================================================
// kx_train_stage.v : Training C and T1 stages and their T2 registers
// ============================================================================

`include "kx_params.vh"

module kx_train_stage #(
    parameter SETS      = `KX_SETS,
    parameter FTQ_DEPTH = `KX_FTQ_DEPTH
) (
    input wire clk,
    input wire rst_n,

    // Commit ports (C)
    input  wire [         `KX_LANES-1:0] s_cmt_valid,
    input  wire [         `KX_LANES-1:0] s_cmt_thread,
    input  wire [`KX_LANES*`KX_PC_W-1:0] s_cmt_pc,
    input  wire [         `KX_LANES-1:0] s_cmt_taken,
    input  wire [         `KX_LANES-1:0] s_cmt_backward,
    input  wire [         `KX_LANES-1:0] s_cmt_main_dir,
    input  wire                          ctrl_train_en,
    output wire [         `KX_LANES-1:0] cmt_accept,

    // Block domain and retired record (T1)
    input wire [       `KX_LANES*`KX_DOM_W-1:0] t1_domain,
    input wire [                 `KX_LANES-1:0] t1_retire,
    input wire [                 `KX_LANES-1:0] t1_orphan,
    input wire [`KX_LANES*($clog2(SETS)+2)-1:0] t1_rec_entry,
    input wire [                 `KX_LANES-1:0] t1_rec_gen,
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

    // Count writes of this T2
    input wire [          `KX_LANES-1:0] t2_ccnt_we,
    input wire [`KX_LANES*`KX_CNT_W-1:0] t2_ccnt_value,

    // Flush of the T1 cycle
    input wire [`KX_THREADS-1:0] fl_threads,
    input wire                   fl_dom_valid,
    input wire [  `KX_DOM_W-1:0] fl_domain,

    // Debug read set for lane 1
    input wire [$clog2(SETS)-1:0] dbg_set,

    // T2 registers
    output reg [                    `KX_LANES-1:0] t2_valid_reg,
    output reg [                    `KX_LANES-1:0] t2_retire_reg,
    output reg [                    `KX_LANES-1:0] t2_orphan_reg,
    output reg [                    `KX_LANES-1:0] t2_rec_ok_reg,
    output reg [                    `KX_LANES-1:0] t2_gen_ok_reg,
    output reg [                    `KX_LANES-1:0] t2_rec_gen_reg,
    output reg [                    `KX_LANES-1:0] t2_useful_up_reg,
    output reg [                    `KX_LANES-1:0] t2_useful_down_reg,
    output reg [                    `KX_LANES-1:0] t2_ovr_reg,
    output reg [                    `KX_LANES-1:0] t2_ovr_ok_reg,
    output reg [                    `KX_LANES-1:0] t2_thread_reg,
    output reg [                    `KX_LANES-1:0] t2_taken_reg,
    output reg [                    `KX_LANES-1:0] t2_age_rise_reg,
    output reg [                    `KX_LANES-1:0] t2_attempt_enable_reg,
    output reg [       `KX_LANES*$clog2(SETS)-1:0] t2_set_reg,
    output reg [          `KX_LANES*`KX_TAG_W-1:0] t2_tag_reg,
    output reg [          `KX_LANES*`KX_DOM_W-1:0] t2_domain_reg,
    output reg [   `KX_LANES*($clog2(SETS)+2)-1:0] t2_rec_entry_reg,
    output reg [          `KX_LANES*`KX_CNT_W-1:0] t2_count_reg,
    output reg [          `KX_LANES*`KX_CNT_W-1:0] t2_rec_trip_reg,
    output reg [         `KX_LANES*`KX_CONF_W-1:0] t2_rec_conf_reg,
    output reg [                    `KX_LANES-1:0] t2_count_full_reg,
    output reg [                    `KX_LANES-1:0] t2_count_zero_reg,
    output reg                                     t2_count_almost_reg,
    output reg [           `KX_LANES*`KX_WAYS-1:0] t2_way_match_reg,
    output reg [          `KX_LANES*`KX_LANES-1:0] t2_row_hit_reg,
    output reg [          `KX_LANES*`KX_LANES-1:0] t2_row_take_reg,
    output reg [          `KX_LANES*`KX_LANES-1:0] t2_count_hit_reg,
    output reg                                     t2_same_set_reg,
    output reg                                     t2_same_entry_reg,
    output reg                                     t2_same_triple_reg,
    output reg [           `KX_LANES*`KX_WAYS-1:0] t2_row_valid_reg,
    output reg [           `KX_LANES*`KX_WAYS-1:0] t2_row_thread_reg,
    output reg [ `KX_LANES*`KX_WAYS*`KX_DOM_W-1:0] t2_row_domain_reg,
    output reg [ `KX_LANES*`KX_WAYS*`KX_TAG_W-1:0] t2_row_tag_reg,
    output reg [           `KX_LANES*`KX_WAYS-1:0] t2_row_dir_reg,
    output reg [ `KX_LANES*`KX_WAYS*`KX_CNT_W-1:0] t2_row_trip_reg,
    output reg [`KX_LANES*`KX_WAYS*`KX_CONF_W-1:0] t2_row_conf_reg,
    output reg [ `KX_LANES*`KX_WAYS*`KX_AGE_W-1:0] t2_row_age_reg,
    output reg [           `KX_LANES*`KX_WAYS-1:0] t2_row_gen_reg,
    output reg [                  `KX_THREADS-1:0] t2_fl_threads_reg,
    output reg                                     t2_fl_dom_valid_reg,
    output reg [                    `KX_DOM_W-1:0] t2_fl_domain_reg,
    output reg [                    `KX_LANES-1:0] t2_last_we_reg,
    output reg [          `KX_LANES*`KX_CNT_W-1:0] t2_last_count_reg,
    output reg [                    `KX_LANES-1:0] t2_last_full_reg,
    output reg [                    `KX_LANES-1:0] t2_last_zero_reg,
    output reg [                    `KX_LANES-1:0] t2_last_almost_reg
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
  localparam PC_W = `KX_PC_W;

  `include "kx_func.vh"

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

  assign cmt_accept = run_reg ? s_cmt_valid : {LANES{1'b0}};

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


endmodule
