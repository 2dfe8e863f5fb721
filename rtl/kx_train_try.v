// ============================================================================
// kx_train_try.v : Lane 1 for one lane 0 outcome
// ============================================================================

`include "kx_params.vh"

module kx_train_try #(
    parameter TRY = 0
) (
    // Lane 0's row for this outcome, used when both lanes share the set
    input wire                           share_row,
    input wire [           `KX_WAYS-1:0] lane0_valid,
    input wire [           `KX_WAYS-1:0] lane0_thread,
    input wire [ `KX_WAYS*`KX_DOM_W-1:0] lane0_domain,
    input wire [ `KX_WAYS*`KX_TAG_W-1:0] lane0_tag,
    input wire [           `KX_WAYS-1:0] lane0_dir,
    input wire [ `KX_WAYS*`KX_CNT_W-1:0] lane0_trip,
    input wire [`KX_WAYS*`KX_CONF_W-1:0] lane0_conf,
    input wire [ `KX_WAYS*`KX_AGE_W-1:0] lane0_age,
    input wire [           `KX_WAYS-1:0] lane0_gen,
    input wire [           `KX_WAYS-1:0] lane0_read_valid,
    input wire                           lane0_overflow,
    input wire                           lane0_renew,
    input wire [           `KX_WAYS-1:0] lane0_rec_ways,

    // Lane 1's own substituted row
    input wire [           `KX_WAYS-1:0] own_valid,
    input wire [           `KX_WAYS-1:0] own_thread,
    input wire [ `KX_WAYS*`KX_DOM_W-1:0] own_domain,
    input wire [ `KX_WAYS*`KX_TAG_W-1:0] own_tag,
    input wire [           `KX_WAYS-1:0] own_dir,
    input wire [ `KX_WAYS*`KX_CNT_W-1:0] own_trip,
    input wire [`KX_WAYS*`KX_CONF_W-1:0] own_conf,
    input wire [ `KX_WAYS*`KX_AGE_W-1:0] own_age,
    input wire [           `KX_WAYS-1:0] own_gen,
    input wire [           `KX_WAYS-1:0] own_match,

    // Lane pair relations
    input wire same_triple,
    input wire same_entry,
    input wire rec_in_set0,

    // Commit and record of lane 1
    input wire                  cmt_valid,
    input wire                  cmt_thread,
    input wire [ `KX_DOM_W-1:0] cmt_domain,
    input wire [ `KX_TAG_W-1:0] cmt_tag,
    input wire                  attempt_enable,
    input wire                  rec_live_in,
    input wire [ `KX_WAY_W-1:0] rec_way,
    input wire [  `KX_WAYS-1:0] rec_ways,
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

    // Candidate queries of the four overflow variants
    output wire [4*`KX_WAYS-1:0] query_valid,
    output wire [  `KX_WAYS-1:0] query_owner,
    input  wire [4*`KX_WAYS-1:0] query_mask,
    input  wire                  token_ready,

    // Flushes of the T1 cycle and of this cycle
    input wire [`KX_THREADS-1:0] held_fl_threads,
    input wire                   held_fl_dom_valid,
    input wire [  `KX_DOM_W-1:0] held_fl_domain,
    input wire [`KX_THREADS-1:0] now_fl_threads,
    input wire                   now_fl_dom_valid,
    input wire [  `KX_DOM_W-1:0] now_fl_domain,

    // Results for this outcome
    output wire                           live,
    output wire [           `KX_WAYS-1:0] row_valid,
    output wire [           `KX_WAYS-1:0] row_thread,
    output wire [ `KX_WAYS*`KX_DOM_W-1:0] row_domain,
    output wire [ `KX_WAYS*`KX_TAG_W-1:0] row_tag,
    output wire [           `KX_WAYS-1:0] row_dir,
    output wire [ `KX_WAYS*`KX_CNT_W-1:0] row_trip,
    output wire [`KX_WAYS*`KX_CONF_W-1:0] row_conf,
    output wire [ `KX_WAYS*`KX_AGE_W-1:0] row_age,
    output wire [           `KX_WAYS-1:0] row_gen,
    output wire [           `KX_WAYS-1:0] flushed_valid,
    output wire [           `KX_WAYS-1:0] flushed_gen,
    output wire [           `KX_WAYS-1:0] state_valid,
    output wire [           `KX_WAYS-1:0] state_gen,
    output wire [           `KX_WAYS-1:0] share_valid,
    output wire [           `KX_WAYS-1:0] share_owner,
    output wire                           share_attempt,
    output wire                           learn_we,
    output wire [          `KX_CNT_W-1:0] learn_count,
    output wire                           inval,
    output wire                           invert,
    output wire                           alloc,
    output wire [          `KX_WAY_W-1:0] alloc_way,
    output wire [           `KX_WAYS-1:0] alloc_ways,
    output wire                           kill_valid,
    output wire [          `KX_WAY_W-1:0] kill_way
);

  localparam WAYS = `KX_WAYS;
  localparam WAY_W = `KX_WAY_W;
  localparam DOM_W = `KX_DOM_W;
  localparam TAG_W = `KX_TAG_W;
  localparam CNT_W = `KX_CNT_W;
  localparam CONF_W = `KX_CONF_W;
  localparam AGE_W = `KX_AGE_W;
  localparam OUTCOMES = WAYS + 2;
  localparam TRY_INDEX = TRY % WAYS;
  localparam [WAY_W-1:0] TRY_WAY = TRY_INDEX[WAY_W-1:0];
  localparam [WAYS-1:0] WAY_ONE = 1;

  // --------------------------------------------------------------------------
  // Row entering lane 1
  // --------------------------------------------------------------------------
  // Lane 0 kills lane 1's record by invalidating, inverting or allocating
  // its entry
  wire killed = (lane0_renew && same_entry) || ((TRY < WAYS) && rec_in_set0 && (rec_way == TRY_WAY));

  // Way taken by lane 0 holds lane 0's triple
  reg [WAYS-1:0] match_after;
  integer way_index;

  always @* begin
    match_after = own_match;
    for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin
      if (way_index == TRY) begin
        match_after[way_index] = same_triple;
      end
    end
  end

  wire [WAYS-1:0] in_valid = share_row ? lane0_valid : own_valid;
  wire [WAYS-1:0] in_thread = share_row ? lane0_thread : own_thread;
  wire [WAYS*DOM_W-1:0] in_domain = share_row ? lane0_domain : own_domain;
  wire [WAYS*TAG_W-1:0] in_tag = share_row ? lane0_tag : own_tag;
  wire [WAYS-1:0] in_dir = share_row ? lane0_dir : own_dir;
  wire [WAYS*CNT_W-1:0] in_trip = share_row ? lane0_trip : own_trip;
  wire [WAYS*CONF_W-1:0] in_conf = share_row ? lane0_conf : own_conf;
  wire [WAYS*AGE_W-1:0] in_age = share_row ? lane0_age : own_age;
  wire [WAYS-1:0] in_gen = share_row ? lane0_gen : own_gen;
  wire [WAYS-1:0] in_match = share_row ? match_after : own_match;

  assign live = rec_live_in && !killed;

  // --------------------------------------------------------------------------
  // Decision variants
  // --------------------------------------------------------------------------
  // Index 2 * lane 0 overflow + lane 1 overflow
  wire [WAYS-1:0] taken_way = (TRY < WAYS) ? (WAY_ONE << TRY_INDEX) : {WAYS{1'b0}};
  wire [WAYS-1:0] base_keep = share_row ? (lane0_read_valid | taken_way) : own_valid;
  wire [WAYS-1:0] base_drop = share_row ? ((lane0_read_valid & ~lane0_rec_ways) | taken_way)
                                        : own_valid;
  wire overflow = live && rec_stay && rec_count_full;

  assign query_valid = {base_drop & ~rec_ways, base_drop, base_keep & ~rec_ways, base_keep};
  assign query_owner = in_thread;

  wire [3:0] var_select = {
    lane0_overflow && overflow,
    lane0_overflow && !overflow,
    !lane0_overflow && overflow,
    !lane0_overflow && !overflow
  };

  // --------------------------------------------------------------------------
  // Lane 1
  // --------------------------------------------------------------------------
  wire [OUTCOMES*WAYS-1:0] alt_valid;
  wire [OUTCOMES*WAYS-1:0] alt_thread;
  wire [OUTCOMES*WAYS*DOM_W-1:0] alt_domain;
  wire [OUTCOMES*WAYS*TAG_W-1:0] alt_tag;
  wire [OUTCOMES*WAYS-1:0] alt_dir;
  wire [OUTCOMES*WAYS*CNT_W-1:0] alt_trip;
  wire [OUTCOMES*WAYS*CONF_W-1:0] alt_conf;
  wire [OUTCOMES*WAYS*AGE_W-1:0] alt_age;
  wire [OUTCOMES*WAYS-1:0] alt_gen;
  wire [OUTCOMES-1:0] outcome;

  kx_train_lane #(
      .VARIANTS(4)
  ) u_lane1 (
      .row_valid_in     (in_valid),
      .row_thread_in    (in_thread),
      .row_domain_in    (in_domain),
      .row_tag_in       (in_tag),
      .row_dir_in       (in_dir),
      .row_trip_in      (in_trip),
      .row_conf_in      (in_conf),
      .row_age_in       (in_age),
      .row_gen_in       (in_gen),
      .way_match        (in_match),
      .cmt_valid        (cmt_valid),
      .cmt_thread       (cmt_thread),
      .cmt_domain       (cmt_domain),
      .cmt_tag          (cmt_tag),
      .attempt_enable   (attempt_enable),
      .rec_live         (live),
      .rec_way          (rec_way),
      .rec_count        (rec_count),
      .rec_count_inc    (rec_count_inc),
      .rec_count_full   (rec_count_full),
      .rec_count_zero   (rec_count_zero),
      .rec_stay         (rec_stay),
      .rec_trip         (rec_trip),
      .rec_conf         (rec_conf),
      .trip_equal       (trip_equal),
      .count_ge_trip    (count_ge_trip),
      .rec_age_rise     (rec_age_rise),
      .share_valid      (share_valid),
      .share_owner      (share_owner),
      .share_attempt    (share_attempt),
      .var_valid        (query_valid),
      .var_mask         (query_mask),
      .var_select       (var_select),
      .token_ready      (token_ready),
      .held_fl_threads  (held_fl_threads),
      .held_fl_dom_valid(held_fl_dom_valid),
      .held_fl_domain   (held_fl_domain),
      .now_fl_threads   (now_fl_threads),
      .now_fl_dom_valid (now_fl_dom_valid),
      .now_fl_domain    (now_fl_domain),
      .alt_valid        (alt_valid),
      .alt_thread       (alt_thread),
      .alt_domain       (alt_domain),
      .alt_tag          (alt_tag),
      .alt_dir          (alt_dir),
      .alt_trip         (alt_trip),
      .alt_conf         (alt_conf),
      .alt_age          (alt_age),
      .alt_gen          (alt_gen),
      .outcome          (outcome),
      .row_valid_out    (row_valid),
      .row_thread_out   (row_thread),
      .row_domain_out   (row_domain),
      .row_tag_out      (row_tag),
      .row_dir_out      (row_dir),
      .row_trip_out     (row_trip),
      .row_conf_out     (row_conf),
      .row_age_out      (row_age),
      .row_gen_out      (row_gen),
      .flushed_valid    (flushed_valid),
      .flushed_gen      (flushed_gen),
      .state_valid      (state_valid),
      .state_gen        (state_gen),
      .learn_we         (learn_we),
      .learn_count      (learn_count),
      .inval            (inval),
      .invert           (invert),
      .alloc            (alloc),
      .alloc_way        (alloc_way),
      .kill_valid       (kill_valid),
      .kill_way         (kill_way)
  );

  assign alloc_ways = outcome[WAYS-1:0];

  // Lane 1's outcome rows are its own and leave only through the selected row
  wire unused_rows = ^{
    alt_valid, alt_thread, alt_domain, alt_tag, alt_dir, alt_trip, alt_conf, alt_age, alt_gen,
    outcome[OUTCOMES-1:WAYS]
  };

endmodule
