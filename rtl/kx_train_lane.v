// ============================================================================
// kx_train_lane.v : T2 learning and allocation of one lane
// ============================================================================

`include "kx_params.vh"

module kx_train_lane #(
    parameter VARIANTS = 2
) (
    // Row entering this lane
    input wire [           `KX_WAYS-1:0] row_valid_in,
    input wire [           `KX_WAYS-1:0] row_thread_in,
    input wire [ `KX_WAYS*`KX_DOM_W-1:0] row_domain_in,
    input wire [ `KX_WAYS*`KX_TAG_W-1:0] row_tag_in,
    input wire [           `KX_WAYS-1:0] row_dir_in,
    input wire [ `KX_WAYS*`KX_CNT_W-1:0] row_trip_in,
    input wire [`KX_WAYS*`KX_CONF_W-1:0] row_conf_in,
    input wire [ `KX_WAYS*`KX_AGE_W-1:0] row_age_in,
    input wire [           `KX_WAYS-1:0] row_gen_in,
    input wire [           `KX_WAYS-1:0] way_match,

    // Commit
    input wire                 cmt_valid,
    input wire                 cmt_thread,
    input wire [`KX_DOM_W-1:0] cmt_domain,
    input wire [`KX_TAG_W-1:0] cmt_tag,
    input wire                 attempt_enable,

    // Retired record
    input wire                  rec_live,
    input wire [ `KX_WAY_W-1:0] rec_way,
    input wire [ `KX_CNT_W-1:0] rec_count,
    input wire [ `KX_CNT_W-1:0] rec_count_inc,
    input wire                  rec_count_full,
    input wire                  rec_count_zero,
    input wire                  rec_stay,
    input wire                  rec_age_rise,
    input wire [ `KX_CNT_W-1:0] rec_trip,
    input wire [`KX_CONF_W-1:0] rec_conf,
    input wire                  trip_equal,
    input wire                  count_ge_trip,

    // Decision variants: valid bits after learning and their candidate ways
    // for every combination of overflows, and the one that holds
    input wire [VARIANTS*`KX_WAYS-1:0] var_valid,
    input wire [VARIANTS*`KX_WAYS-1:0] var_mask,
    input wire [         VARIANTS-1:0] var_select,
    input wire                         token_ready,

    // Flushes of the T1 cycle and of this cycle
    input wire [`KX_THREADS-1:0] held_fl_threads,
    input wire                   held_fl_dom_valid,
    input wire [  `KX_DOM_W-1:0] held_fl_domain,
    input wire [`KX_THREADS-1:0] now_fl_threads,
    input wire                   now_fl_dom_valid,
    input wire [  `KX_DOM_W-1:0] now_fl_domain,

    // Sharing
    output wire [`KX_WAYS-1:0] share_valid,
    output wire [`KX_WAYS-1:0] share_owner,
    output wire                share_attempt,

    // Row leaving this lane for each outcome
    output reg  [           (`KX_WAYS+2)*`KX_WAYS-1:0] alt_valid,
    output reg  [           (`KX_WAYS+2)*`KX_WAYS-1:0] alt_thread,
    output reg  [ (`KX_WAYS+2)*`KX_WAYS*`KX_DOM_W-1:0] alt_domain,
    output reg  [ (`KX_WAYS+2)*`KX_WAYS*`KX_TAG_W-1:0] alt_tag,
    output reg  [           (`KX_WAYS+2)*`KX_WAYS-1:0] alt_dir,
    output reg  [ (`KX_WAYS+2)*`KX_WAYS*`KX_CNT_W-1:0] alt_trip,
    output reg  [(`KX_WAYS+2)*`KX_WAYS*`KX_CONF_W-1:0] alt_conf,
    output reg  [ (`KX_WAYS+2)*`KX_WAYS*`KX_AGE_W-1:0] alt_age,
    output reg  [           (`KX_WAYS+2)*`KX_WAYS-1:0] alt_gen,
    output wire [                        `KX_WAYS+1:0] outcome,

    // Row leaving this lane
    output wire [           `KX_WAYS-1:0] row_valid_out,
    output wire [           `KX_WAYS-1:0] row_thread_out,
    output wire [ `KX_WAYS*`KX_DOM_W-1:0] row_domain_out,
    output wire [ `KX_WAYS*`KX_TAG_W-1:0] row_tag_out,
    output wire [           `KX_WAYS-1:0] row_dir_out,
    output wire [ `KX_WAYS*`KX_CNT_W-1:0] row_trip_out,
    output wire [`KX_WAYS*`KX_CONF_W-1:0] row_conf_out,
    output wire [ `KX_WAYS*`KX_AGE_W-1:0] row_age_out,
    output wire [           `KX_WAYS-1:0] row_gen_out,

    // Valid and gen of the row leaving, after the T1 flush and after both
    output wire [`KX_WAYS-1:0] flushed_valid,
    output wire [`KX_WAYS-1:0] flushed_gen,
    output wire [`KX_WAYS-1:0] state_valid,
    output wire [`KX_WAYS-1:0] state_gen,

    // Results
    output wire                 learn_we,
    output wire [`KX_CNT_W-1:0] learn_count,
    output wire                 inval,
    output wire                 invert,
    output wire                 alloc,
    output wire [`KX_WAY_W-1:0] alloc_way,
    output wire                 kill_valid,
    output wire [`KX_WAY_W-1:0] kill_way
);

  localparam WAYS = `KX_WAYS;
  localparam CNT_W = `KX_CNT_W;
  localparam CONF_W = `KX_CONF_W;
  localparam AGE_W = `KX_AGE_W;
  localparam DOM_W = `KX_DOM_W;
  localparam TAG_W = `KX_TAG_W;
  localparam OUTCOMES = WAYS + 2;
  localparam AGE_DOWN_INDEX = WAYS + 1;
  localparam [CNT_W-1:0] INVERT_COUNT = 1;
  // Sizes for kx_func.vh, of which only the flush match is used here
  localparam SET_W = $clog2(`KX_SETS);
  localparam FTQ_DEPTH = `KX_FTQ_DEPTH;
  localparam FTQ_PTR_W = $clog2(FTQ_DEPTH) + 1;

  `include "kx_func.vh"

  // --------------------------------------------------------------------------
  // Learning
  // --------------------------------------------------------------------------
  // Trip, confidence and their compares with the count arrive precomputed
  wire [AGE_W-1:0] rec_age = row_age_in[rec_way*AGE_W+:AGE_W];

  wire             conf_full = (rec_conf == `KX_CONF_MAX);
  wire             age_full = (rec_age == `KX_AGE_MAX);

  // rec_stay is set when the outcome continues the loop
  wire             overflow = rec_live && rec_stay && rec_count_full;

  // An exit at count 0 renews the way in the other direction. Its commit
  // counts as the first iteration there.
  assign invert = rec_live && !rec_stay && rec_count_zero;

  reg [ CNT_W-1:0] new_trip;
  reg [CONF_W-1:0] new_conf;
  reg [ CNT_W-1:0] new_count;

  always @* begin
    new_trip  = rec_trip;
    new_conf  = rec_conf;
    new_count = {CNT_W{1'b0}};
    if (rec_stay) begin
      new_count = rec_count_inc;
      // count + 1 exceeds the trip exactly when count >= trip
      if (count_ge_trip) begin
        new_conf = {CONF_W{1'b0}};
      end
    end else if (rec_count_zero) begin
      new_trip  = {CNT_W{1'b0}};
      new_conf  = {CONF_W{1'b0}};
      new_count = INVERT_COUNT;
    end else if (trip_equal) begin
      new_conf = conf_full ? rec_conf : rec_conf + 1'b1;
    end else begin
      new_trip = rec_count;
      new_conf = {CONF_W{1'b0}};
    end
  end

  wire [      AGE_W-1:0] new_age = (rec_age_rise && !age_full) ? rec_age + 1'b1 : rec_age;

  // --------------------------------------------------------------------------
  // Row after learning
  // --------------------------------------------------------------------------
  reg  [       WAYS-1:0] learned_valid;
  reg  [       WAYS-1:0] learned_gen;
  reg  [       WAYS-1:0] learned_dir;
  reg  [ WAYS*CNT_W-1:0] learned_trip;
  reg  [WAYS*CONF_W-1:0] learned_conf;
  reg  [ WAYS*AGE_W-1:0] learned_age;

  always @* begin
    learned_valid = row_valid_in;
    learned_gen   = row_gen_in;
    learned_dir   = row_dir_in;
    learned_trip  = row_trip_in;
    learned_conf  = row_conf_in;
    learned_age   = row_age_in;
    if (rec_live) begin
      learned_age[rec_way*AGE_W+:AGE_W] = new_age;
      if (overflow) begin
        learned_valid[rec_way] = 1'b0;
        learned_gen[rec_way]   = ~row_gen_in[rec_way];
      end else begin
        learned_trip[rec_way*CNT_W+:CNT_W]   = new_trip;
        learned_conf[rec_way*CONF_W+:CONF_W] = new_conf;
      end
      if (invert) begin
        learned_dir[rec_way] = ~row_dir_in[rec_way];
        learned_gen[rec_way] = ~row_gen_in[rec_way];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Victim pick
  // --------------------------------------------------------------------------
  reg [WAYS-1:0] age_zero;
  integer zero_way;

  always @* begin
    for (zero_way = 0; zero_way < WAYS; zero_way = zero_way + 1) begin
      age_zero[zero_way] = (learned_age[zero_way*AGE_W+:AGE_W] == {AGE_W{1'b0}});
    end
  end

  // Attempt and pick are evaluated for every variant from early valid bits,
  // and the late overflows only select one. The lowest-numbered way wins.
  reg [VARIANTS-1:0] var_attempt;
  reg [VARIANTS-1:0] var_any;
  reg [VARIANTS*`KX_WAY_W-1:0] var_way;
  reg [VARIANTS*WAYS-1:0] var_hot;
  reg [WAYS-1:0] lower_taken;
  reg [WAYS-1:0] valid_v;
  reg [WAYS-1:0] mask_v;
  reg [WAYS-1:0] invalid_pick;
  reg [WAYS-1:0] pick_vector;
  integer variant;
  integer pick_index;

  always @* begin
    for (variant = 0; variant < VARIANTS; variant = variant + 1) begin
      valid_v = var_valid[variant*WAYS+:WAYS];
      mask_v = var_mask[variant*WAYS+:WAYS];
      invalid_pick = mask_v & ~valid_v;
      pick_vector = (|invalid_pick) ? invalid_pick : (mask_v & valid_v & age_zero);
      var_attempt[variant] = cmt_valid && attempt_enable && !(|(valid_v & way_match));
      var_any[variant] = |pick_vector;
      var_way[variant*`KX_WAY_W+:`KX_WAY_W] = {`KX_WAY_W{1'b0}};
      for (pick_index = WAYS - 1; pick_index >= 0; pick_index = pick_index - 1) begin
        if (pick_vector[pick_index]) begin
          var_way[variant*`KX_WAY_W+:`KX_WAY_W] = pick_index[`KX_WAY_W-1:0];
        end
      end
      lower_taken = {WAYS{1'b0}};
      for (pick_index = 1; pick_index < WAYS; pick_index = pick_index + 1) begin
        lower_taken[pick_index] = lower_taken[pick_index-1] | pick_vector[pick_index-1];
      end
      var_hot[variant*WAYS+:WAYS] = pick_vector & ~lower_taken;
    end
  end

  reg                     attempt_sel;
  reg                     any_sel;
  reg     [`KX_WAY_W-1:0] way_sel;
  reg     [     WAYS-1:0] mask_sel;
  reg     [     WAYS-1:0] hot_sel;
  integer                 choice;

  always @* begin
    attempt_sel = 1'b0;
    any_sel     = 1'b0;
    way_sel     = {`KX_WAY_W{1'b0}};
    mask_sel    = {WAYS{1'b0}};
    hot_sel     = {WAYS{1'b0}};
    for (choice = 0; choice < VARIANTS; choice = choice + 1) begin
      attempt_sel = attempt_sel | (var_select[choice] & var_attempt[choice]);
      any_sel = any_sel | (var_select[choice] & var_any[choice]);
      way_sel = way_sel | ({`KX_WAY_W{var_select[choice]}} & var_way[choice*`KX_WAY_W+:`KX_WAY_W]);
      mask_sel = mask_sel | ({WAYS{var_select[choice]}} & var_mask[choice*WAYS+:WAYS]);
      hot_sel = hot_sel | ({WAYS{var_select[choice]}} & var_hot[choice*WAYS+:WAYS]);
    end
  end

  // An overflow or an inversion needs the lane's kill for the record's way,
  // so the commit makes no attempt beside it
  wire attempt = attempt_sel && !overflow && !invert;

  assign share_valid   = learned_valid;
  assign share_owner   = row_thread_in;
  assign share_attempt = attempt;

  // The bucket state and the attempts share vectors in kx_share, so lint
  // sees a loop at vector granularity. No bit depends on itself.
  /* verilator lint_off UNOPTFLAT */
  wire token_used = attempt && token_ready;
  /* verilator lint_on UNOPTFLAT */

  assign alloc     = token_used && any_sel;
  assign alloc_way = way_sel;

  wire age_down = token_used && !any_sel;

  // --------------------------------------------------------------------------
  // Row after allocation or ageing
  // --------------------------------------------------------------------------
  // Outcome w is an allocation of way w. Every outcome row is built here, so
  // that lane 1 can start on each of them before lane 0 has picked.
  reg [WAYS-1:0] next_valid;
  reg [WAYS-1:0] next_thread;
  reg [WAYS*DOM_W-1:0] next_domain;
  reg [WAYS*TAG_W-1:0] next_tag;
  reg [WAYS-1:0] next_dir;
  reg [WAYS*CNT_W-1:0] next_trip;
  reg [WAYS*CONF_W-1:0] next_conf;
  reg [WAYS*AGE_W-1:0] next_age;
  reg [WAYS-1:0] next_gen;
  integer row_outcome;
  integer write_way;

  always @* begin
    for (row_outcome = 0; row_outcome < OUTCOMES; row_outcome = row_outcome + 1) begin
      next_valid  = learned_valid;
      next_thread = row_thread_in;
      next_domain = row_domain_in;
      next_tag    = row_tag_in;
      next_dir    = learned_dir;
      next_trip   = learned_trip;
      next_conf   = learned_conf;
      next_age    = learned_age;
      next_gen    = learned_gen;
      for (write_way = 0; write_way < WAYS; write_way = write_way + 1) begin
        if ((row_outcome == AGE_DOWN_INDEX) && mask_sel[write_way] && !age_zero[write_way]) begin
          next_age[write_way*AGE_W+:AGE_W] = learned_age[write_way*AGE_W+:AGE_W] - 1'b1;
        end
        if (row_outcome == write_way) begin
          next_valid[write_way]               = 1'b1;
          next_thread[write_way]              = cmt_thread;
          next_domain[write_way*DOM_W+:DOM_W] = cmt_domain;
          next_tag[write_way*TAG_W+:TAG_W]    = cmt_tag;
          next_dir[write_way]                 = 1'b1;
          next_trip[write_way*CNT_W+:CNT_W]   = {CNT_W{1'b0}};
          next_conf[write_way*CONF_W+:CONF_W] = {CONF_W{1'b0}};
          next_age[write_way*AGE_W+:AGE_W]    = `KX_AGE_INIT;
          next_gen[write_way]                 = ~learned_gen[write_way];
        end
      end
      alt_valid[row_outcome*WAYS+:WAYS]              = next_valid;
      alt_thread[row_outcome*WAYS+:WAYS]             = next_thread;
      alt_domain[row_outcome*WAYS*DOM_W+:WAYS*DOM_W] = next_domain;
      alt_tag[row_outcome*WAYS*TAG_W+:WAYS*TAG_W]    = next_tag;
      alt_dir[row_outcome*WAYS+:WAYS]                = next_dir;
      alt_trip[row_outcome*WAYS*CNT_W+:WAYS*CNT_W]   = next_trip;
      alt_conf[row_outcome*WAYS*CONF_W+:WAYS*CONF_W] = next_conf;
      alt_age[row_outcome*WAYS*AGE_W+:WAYS*AGE_W]    = next_age;
      alt_gen[row_outcome*WAYS+:WAYS]                = next_gen;
    end
  end

  // One-hot outcome: allocation of way w, neither, ageing
  assign outcome = {age_down, !token_used, {WAYS{alloc}} & hot_sel};

  kx_train_select #(
      .WIDTH  (WAYS),
      .CHOICES(OUTCOMES)
  ) u_valid_out (
      .select(outcome),
      .data  (alt_valid),
      .result(row_valid_out)
  );

  kx_train_select #(
      .WIDTH  (WAYS),
      .CHOICES(OUTCOMES)
  ) u_thread_out (
      .select(outcome),
      .data  (alt_thread),
      .result(row_thread_out)
  );

  kx_train_select #(
      .WIDTH  (WAYS * DOM_W),
      .CHOICES(OUTCOMES)
  ) u_domain_out (
      .select(outcome),
      .data  (alt_domain),
      .result(row_domain_out)
  );

  kx_train_select #(
      .WIDTH  (WAYS * TAG_W),
      .CHOICES(OUTCOMES)
  ) u_tag_out (
      .select(outcome),
      .data  (alt_tag),
      .result(row_tag_out)
  );

  kx_train_select #(
      .WIDTH  (WAYS),
      .CHOICES(OUTCOMES)
  ) u_dir_out (
      .select(outcome),
      .data  (alt_dir),
      .result(row_dir_out)
  );

  kx_train_select #(
      .WIDTH  (WAYS * CNT_W),
      .CHOICES(OUTCOMES)
  ) u_trip_out (
      .select(outcome),
      .data  (alt_trip),
      .result(row_trip_out)
  );

  kx_train_select #(
      .WIDTH  (WAYS * CONF_W),
      .CHOICES(OUTCOMES)
  ) u_conf_out (
      .select(outcome),
      .data  (alt_conf),
      .result(row_conf_out)
  );

  kx_train_select #(
      .WIDTH  (WAYS * AGE_W),
      .CHOICES(OUTCOMES)
  ) u_age_out (
      .select(outcome),
      .data  (alt_age),
      .result(row_age_out)
  );

  kx_train_select #(
      .WIDTH  (WAYS),
      .CHOICES(OUTCOMES)
  ) u_gen_out (
      .select(outcome),
      .data  (alt_gen),
      .result(row_gen_out)
  );

  // --------------------------------------------------------------------------
  // Flushes of the row leaving
  // --------------------------------------------------------------------------
  // A commit is older than the flushes of its T1 and T2 cycles, so both are
  // applied to the row that it writes. A way leaves with the owner of the
  // row entering or, when it is allocated, with the commit's, so the matches
  // are taken on those and not on the outcome rows, and only the outcome
  // select follows them.
  wire held_alloc_hit = kx_flush_hit(
      held_fl_threads, held_fl_dom_valid, held_fl_domain, cmt_thread, cmt_domain
  );
  wire now_alloc_hit = kx_flush_hit(
      now_fl_threads, now_fl_dom_valid, now_fl_domain, cmt_thread, cmt_domain
  );

  reg [WAYS-1:0] held_keep_hit;
  reg [WAYS-1:0] now_keep_hit;
  reg [OUTCOMES*4*WAYS-1:0] flush_rows;
  reg held_hit;
  reg any_hit;
  reg way_valid;
  reg way_gen;
  integer flush_way;
  integer flush_outcome;

  always @* begin
    for (flush_way = 0; flush_way < WAYS; flush_way = flush_way + 1) begin
      held_keep_hit[flush_way] = kx_flush_hit(
        held_fl_threads,
        held_fl_dom_valid,
        held_fl_domain,
        row_thread_in[flush_way],
        row_domain_in[flush_way*DOM_W+:DOM_W]
      );
      now_keep_hit[flush_way] = kx_flush_hit(
        now_fl_threads,
        now_fl_dom_valid,
        now_fl_domain,
        row_thread_in[flush_way],
        row_domain_in[flush_way*DOM_W+:DOM_W]
      );
    end
    for (flush_outcome = 0; flush_outcome < OUTCOMES; flush_outcome = flush_outcome + 1) begin
      for (flush_way = 0; flush_way < WAYS; flush_way = flush_way + 1) begin
        way_valid = alt_valid[flush_outcome*WAYS+flush_way];
        way_gen = alt_gen[flush_outcome*WAYS+flush_way];
        held_hit  = way_valid && ((flush_outcome == flush_way) ? held_alloc_hit :
                                                                held_keep_hit[flush_way]);
        any_hit   = way_valid && ((flush_outcome == flush_way) ?
                                  (held_alloc_hit || now_alloc_hit) :
                                  (held_keep_hit[flush_way] || now_keep_hit[flush_way]));
        flush_rows[flush_outcome*4*WAYS+flush_way] = way_gen ^ held_hit;
        flush_rows[flush_outcome*4*WAYS+WAYS+flush_way] = way_valid && !held_hit;
        flush_rows[flush_outcome*4*WAYS+2*WAYS+flush_way] = way_gen ^ any_hit;
        flush_rows[flush_outcome*4*WAYS+3*WAYS+flush_way] = way_valid && !any_hit;
      end
    end
  end

  kx_train_select #(
      .WIDTH  (4 * WAYS),
      .CHOICES(OUTCOMES)
  ) u_flush_out (
      .select(outcome),
      .data  (flush_rows),
      .result({state_valid, state_gen, flushed_valid, flushed_gen})
  );

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------
  assign learn_we    = rec_live && !overflow;
  assign learn_count = overflow ? rec_count : new_count;
  assign inval       = overflow;

  // One kill per lane, which an allocation never shares with an overflow or
  // an inversion
  assign kill_valid  = alloc || overflow || invert;
  assign kill_way    = alloc ? alloc_way : rec_way;

endmodule
