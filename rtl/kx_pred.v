// ============================================================================
// kx_pred.v : Two-slot lookup, override and bump pipeline
// ============================================================================

`include "kx_params.vh"

module kx_pred #(
    parameter SETS      = `KX_SETS,
    parameter FTQ_DEPTH = `KX_FTQ_DEPTH,
    parameter LOG_DEPTH = `KX_LOG_DEPTH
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

    // Main prediction, valid in P2
    input wire [            `KX_SLOTS-1:0] s_main_dir,
    input wire [`KX_SLOTS*`KX_MCONF_W-1:0] s_main_conf,

    // Prediction response
    output wire                       m_rsp_valid,
    output wire                       m_rsp_thread,
    output wire [$clog2(FTQ_DEPTH):0] m_rsp_ftq,
    output wire [      `KX_SLOTS-1:0] m_rsp_hit,
    output wire [      `KX_SLOTS-1:0] m_rsp_override,
    output wire [      `KX_SLOTS-1:0] m_rsp_loop_dir,

    // Redirect squash
    input wire rdr_valid,
    input wire rdr_thread,

    // Control fields
    input wire                             ctrl_en,
    input wire [          `KX_THREADS-1:0] ctrl_ovr_en,
    input wire [           `KX_CONF_W-1:0] conf_limit,
    input wire [`KX_THREADS*`KX_DOM_W-1:0] dom_reg,
    // Only the sign bit of each counter gates overrides.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`KX_THREADS*`KX_USE_W-1:0] useful_next,
    /* verilator lint_on UNUSEDSIGNAL */

    // Log state
    input wire                                       rewind_busy,
    input wire [`KX_THREADS*$clog2(LOG_DEPTH+1)-1:0] log_free,

    // Decoded flush
    input wire [`KX_THREADS-1:0] fl_threads,
    input wire                   fl_dom_valid,
    input wire [  `KX_DOM_W-1:0] fl_domain,

    // Training writes, compared in P1 and substituted in P2
    input wire [                    `KX_LANES-1:0] tw_valid,
    input wire [       `KX_LANES*$clog2(SETS)-1:0] tw_set,
    input wire [           `KX_LANES*`KX_WAYS-1:0] tw_row_valid,
    input wire [           `KX_LANES*`KX_WAYS-1:0] tw_row_thread,
    input wire [ `KX_LANES*`KX_WAYS*`KX_DOM_W-1:0] tw_row_domain,
    input wire [ `KX_LANES*`KX_WAYS*`KX_TAG_W-1:0] tw_row_tag,
    input wire [ `KX_LANES*`KX_WAYS*`KX_CNT_W-1:0] tw_row_trip,
    input wire [`KX_LANES*`KX_WAYS*`KX_CONF_W-1:0] tw_row_conf,
    input wire [           `KX_LANES*`KX_WAYS-1:0] tw_row_gen,
    input wire [           `KX_LANES*`KX_WAYS-1:0] wq_row_dir,
    input wire [           `KX_LANES*`KX_WAYS-1:0] wq_row_gen,
    input wire [           `KX_LANES*`KX_WAYS-1:0] wq_alloc,
    input wire [           `KX_LANES*`KX_WAYS-1:0] wq_invert,

    // Lookup read
    output wire [       `KX_SLOTS*$clog2(SETS)-1:0] lk_set,
    input  wire [           `KX_SLOTS*`KX_WAYS-1:0] lk_valid,
    input  wire [           `KX_SLOTS*`KX_WAYS-1:0] lk_thread,
    input  wire [ `KX_SLOTS*`KX_WAYS*`KX_DOM_W-1:0] lk_domain,
    input  wire [ `KX_SLOTS*`KX_WAYS*`KX_TAG_W-1:0] lk_tag,
    input  wire [           `KX_SLOTS*`KX_WAYS-1:0] lk_dir,
    input  wire [ `KX_SLOTS*`KX_WAYS*`KX_CNT_W-1:0] lk_trip,
    input  wire [`KX_SLOTS*`KX_WAYS*`KX_CONF_W-1:0] lk_conf,
    input  wire [           `KX_SLOTS*`KX_WAYS-1:0] lk_gen,

    // Count read
    output wire [      `KX_SLOTS*$clog2(SETS)-1:0] cr_set,
    input  wire [`KX_SLOTS*`KX_WAYS*`KX_CNT_W-1:0] cr_spec,

    // Record and bump requests
    output wire [                 `KX_SLOTS-1:0] pq_valid,
    output wire                                  pq_thread,
    output wire [           $clog2(FTQ_DEPTH):0] pq_ftq,
    output wire [`KX_SLOTS*($clog2(SETS)+2)-1:0] pq_entry,
    output wire [                 `KX_SLOTS-1:0] pq_gen,
    output wire [       `KX_SLOTS*`KX_CNT_W-1:0] pq_old,
    output wire [       `KX_SLOTS*`KX_CNT_W-1:0] pq_new,
    output wire [                 `KX_SLOTS-1:0] pq_loop_dir,
    output wire [                 `KX_SLOTS-1:0] pq_main_dir,
    output wire [                 `KX_SLOTS-1:0] pq_override,
    output wire [                 `KX_SLOTS-1:0] pq_confident,
    output wire [                 `KX_DOM_W-1:0] pq_domain,
    output wire [                 `KX_SLOTS-1:0] pq_dead,
    input  wire [                 `KX_SLOTS-1:0] pq_landed,

    // Acceptance to kx_iso
    output wire                       p0_fire,
    output wire                       p0_thread,
    output wire [$clog2(FTQ_DEPTH):0] p0_ftq,

    // Debug read
    output wire                    p1_busy,
    input  wire [$clog2(SETS)-1:0] dbg_set,
    input  wire                    dbg_hold
);

  localparam SET_W = $clog2(SETS);
  localparam FTQ_PTR_W = $clog2(FTQ_DEPTH) + 1;
  localparam LOG_CNT_W = $clog2(LOG_DEPTH + 1);
  localparam WAYS = `KX_WAYS;
  localparam WAY_W = `KX_WAY_W;
  localparam ENTRY_W = SET_W + WAY_W;
  localparam SLOTS = `KX_SLOTS;
  localparam DOM_W = `KX_DOM_W;
  localparam TAG_W = `KX_TAG_W;
  localparam CNT_W = `KX_CNT_W;
  localparam CONF_W = `KX_CONF_W;
  localparam MCONF_W = `KX_MCONF_W;
  localparam OFF_W = `KX_OFF_W;
  localparam LANES = `KX_LANES;
  localparam ROW_FIELDS = LANES * WAYS;
  localparam CANDIDATES = 1 + ROW_FIELDS;
  localparam [LOG_CNT_W-1:0] BLOCK_RECORDS = 2;
  localparam [CNT_W-1:0] ONE_COUNT = 1;
  localparam [CNT_W-1:0] INVERT_COUNT = ONE_COUNT;

  `include "kx_func.vh"

  // --------------------------------------------------------------------------
  // Pipeline state
  // --------------------------------------------------------------------------
  reg                              ready_en_reg;

  reg                              p1_busy_reg;
  reg                              p1_valid_reg;
  reg                              p1_thread_reg;
  reg [             FTQ_PTR_W-1:0] p1_ftq_reg;
  reg [                 DOM_W-1:0] p1_domain_reg;
  reg [                 SLOTS-1:0] p1_present_reg;
  reg [           SLOTS*SET_W-1:0] p1_set_reg;
  reg [           SLOTS*TAG_W-1:0] p1_tag_reg;
  reg                              p1_en_reg;
  reg                              p1_ovr_en_reg;
  reg [                CONF_W-1:0] p1_conf_limit_reg;

  reg                              p2_valid_reg;
  reg                              p2_thread_reg;
  reg [             FTQ_PTR_W-1:0] p2_ftq_reg;
  reg [                 DOM_W-1:0] p2_domain_reg;
  reg [                 SLOTS-1:0] p2_present_reg;
  reg [                 SLOTS-1:0] p2_hit_reg;
  reg [         SLOTS*ENTRY_W-1:0] p2_entry_reg;
  reg [                 SLOTS-1:0] p2_gen_reg;
  reg [                 SLOTS-1:0] p2_dir_reg;
  reg [           SLOTS*CNT_W-1:0] p2_count_reg;
  reg [                 SLOTS-1:0] p2_confident_reg;
  reg                              p2_en_reg;
  reg                              p2_ovr_ok_reg;
  reg [          (1<<MCONF_W)-1:0] p2_low_reg;
  reg                              p2_dead_reg;
  reg [      SLOTS*WAYS*CNT_W-1:0] p2_row_count_reg;
  reg [           SLOTS*LANES-1:0] p2_row_hit_reg;
  reg                              p2_same_set_reg;
  reg                              p2_same_way_reg;

  // Compares of P1, selected in P2
  reg [                 SLOTS-1:0] p2_stored_loop_reg;
  reg                              p2_next_stop_reg;
  reg [           SLOTS*SLOTS-1:0] p2_read_forward_reg;
  reg [           SLOTS*SLOTS-1:0] p2_read_bump_off_reg;
  reg [                 SLOTS-1:0] p2_read_nonzero_reg;
  reg                              p2_read_one_reg;
  reg [                 SLOTS-1:0] p2_read_bump_stop_reg;
  reg [      SLOTS*ROW_FIELDS-1:0] p2_row_match_reg;
  reg [SLOTS*ROW_FIELDS*SLOTS-1:0] p2_row_forward_reg;
  reg [      SLOTS*ROW_FIELDS-1:0] p2_row_count_off_reg;
  reg [            ROW_FIELDS-1:0] p2_row_next_stop_reg;
  reg [            ROW_FIELDS-1:0] p2_row_nonzero_reg;
  reg [            ROW_FIELDS-1:0] p2_row_one_reg;
  reg [            ROW_FIELDS-1:0] p2_row_two_reg;
  reg [            ROW_FIELDS-1:0] p2_row_confident_reg;
  reg [      ROW_FIELDS*SLOTS-1:0] p2_row_bump_off_reg;
  reg [      ROW_FIELDS*SLOTS-1:0] p2_row_bump_stop_reg;

  reg [                 SLOTS-1:0] fwd_valid_reg;
  reg [           SLOTS*CNT_W-1:0] fwd_count_reg;
  reg [           SLOTS*CNT_W-1:0] fwd_next_reg;
  reg [                 SLOTS-1:0] fwd_step_reg;

  // --------------------------------------------------------------------------
  // Ready
  // --------------------------------------------------------------------------
  // Held low in the first cycle after reset because every input is ignored
  // then.
  always @(posedge clk) begin
    if (!rst_n) begin
      ready_en_reg <= 1'b0;
    end else begin
      ready_en_reg <= 1'b1;
    end
  end

  // Log room per thread, ahead of the thread select
  wire [`KX_THREADS-1:0] room;

  genvar thread;
  generate
    for (thread = 0; thread < `KX_THREADS; thread = thread + 1) begin : g_room
      wire [LOG_CNT_W-1:0] free = log_free[thread*LOG_CNT_W+:LOG_CNT_W];
      wire [LOG_CNT_W-1:0] reserve_p1 =
          (p1_valid_reg && (p1_thread_reg == thread)) ? BLOCK_RECORDS : {LOG_CNT_W{1'b0}};
      wire [LOG_CNT_W-1:0] reserve_p2 =
          (p2_valid_reg && (p2_thread_reg == thread)) ? BLOCK_RECORDS : {LOG_CNT_W{1'b0}};
      wire [LOG_CNT_W-1:0] need = BLOCK_RECORDS + reserve_p1 + reserve_p2;

      assign room[thread] = (free >= need);
    end
  endgenerate

  assign s_req_ready = rst_n && ready_en_reg && !rewind_busy && !dbg_hold && (s_req_thread ? room[1] : room[0]);

  // --------------------------------------------------------------------------
  // P0 acceptance
  // --------------------------------------------------------------------------
  wire accept = s_req_valid && s_req_ready;
  wire squash_p0 = rdr_valid && (rdr_thread == s_req_thread);
  wire squash_p1 = rdr_valid && (rdr_thread == p1_thread_reg);

  assign p0_fire   = accept;
  assign p0_thread = s_req_thread;
  assign p0_ftq    = s_req_ftq;

  // Slot folds on PC bits 38:1
  wire [SLOTS*SET_W-1:0] p0_set;
  wire [SLOTS*TAG_W-1:0] p0_tag;

  genvar slot;
  genvar way_index;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_fold
      wire [`KX_PC_W-1:0] pc = {s_req_pc, s_req_slot_off[slot*OFF_W+:OFF_W]};

      assign p0_set[slot*SET_W+:SET_W] = kx_fold_set(pc);
      assign p0_tag[slot*TAG_W+:TAG_W] = kx_fold_tag(pc);
    end
  endgenerate

  // A squashed request still counts as busy for the debug read, which
  // waits for a cycle after one without acceptance.
  always @(posedge clk) begin
    if (!rst_n) begin
      p1_busy_reg  <= 1'b0;
      p1_valid_reg <= 1'b0;
    end else begin
      p1_busy_reg  <= accept;
      p1_valid_reg <= accept && !squash_p0;
    end
  end

  assign p1_busy = p1_busy_reg;

  always @(posedge clk) begin
    if (accept) begin
      p1_thread_reg     <= s_req_thread;
      p1_ftq_reg        <= s_req_ftq;
      p1_domain_reg     <= dom_reg[s_req_thread*DOM_W+:DOM_W];
      p1_present_reg    <= s_req_slot_valid;
      p1_set_reg        <= p0_set;
      p1_tag_reg        <= p0_tag;
      p1_en_reg         <= ctrl_en;
      p1_ovr_en_reg     <= ctrl_ovr_en[s_req_thread];
      p1_conf_limit_reg <= conf_limit;
    end
  end

  // --------------------------------------------------------------------------
  // P1 lookup
  // --------------------------------------------------------------------------
  // Slot 1's count read serves the debug read while P1 is empty.
  assign lk_set = p1_set_reg;
  assign cr_set = {p1_busy_reg ? p1_set_reg[SET_W+:SET_W] : dbg_set, p1_set_reg[0+:SET_W]};

  wire [        SLOTS-1:0] p1_hit;
  wire [SLOTS*ENTRY_W-1:0] p1_entry;
  wire [        SLOTS-1:0] p1_gen;
  wire [        SLOTS-1:0] p1_dir;
  wire [  SLOTS*CNT_W-1:0] p1_trip;
  wire [  SLOTS*CNT_W-1:0] p1_count;
  wire [        SLOTS-1:0] p1_confident;
  wire [   SLOTS*WAYS-1:0] p1_way_hot;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_lookup
      wire [ WAYS-1:0] match;
      wire [WAY_W-1:0] way;

      for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin : g_way
        localparam FIELD = slot * WAYS + way_index;

        assign match[way_index] = lk_valid[FIELD] &&
                                  (lk_thread[FIELD] == p1_thread_reg) &&
                                  (lk_domain[FIELD*DOM_W+:DOM_W] == p1_domain_reg) &&
                                  (lk_tag[FIELD*TAG_W+:TAG_W] == p1_tag_reg[slot*TAG_W+:TAG_W]);
      end

      // Lowest matching way. At most one way matches while the table holds
      // no duplicate triple.
      assign way = match[0] ? 2'd0 : match[1] ? 2'd1 : match[2] ? 2'd2 : 2'd3;
      assign p1_way_hot[slot*WAYS+:WAYS] = {
        !(|match[2:0]), match[2] && !(|match[1:0]), match[1] && !match[0], match[0]
      };

      wire [       WAYS-1:0] row_gen = lk_gen[slot*WAYS+:WAYS];
      wire [       WAYS-1:0] row_dir = lk_dir[slot*WAYS+:WAYS];
      wire [ WAYS*CNT_W-1:0] row_trip = lk_trip[slot*WAYS*CNT_W+:WAYS*CNT_W];
      wire [ WAYS*CNT_W-1:0] row_count = cr_spec[slot*WAYS*CNT_W+:WAYS*CNT_W];
      wire [WAYS*CONF_W-1:0] row_conf = lk_conf[slot*WAYS*CONF_W+:WAYS*CONF_W];

      assign p1_hit[slot] = p1_en_reg && p1_present_reg[slot] && (|match);
      assign p1_entry[slot*ENTRY_W+:ENTRY_W] = {p1_set_reg[slot*SET_W+:SET_W], way};
      assign p1_gen[slot] = row_gen[way];
      assign p1_dir[slot] = row_dir[way];
      assign p1_trip[slot*CNT_W+:CNT_W] = row_trip[way*CNT_W+:CNT_W];
      assign p1_count[slot*CNT_W+:CNT_W] = row_count[way*CNT_W+:CNT_W];
      assign p1_confident[slot] = (row_conf[way*CONF_W+:CONF_W] == `KX_CONF_MAX);
    end
  endgenerate

  wire p1_useful_ok = !useful_next[p1_thread_reg*`KX_USE_W+`KX_USE_W-1];

  // Stored count compare of the P1 result, ahead of P2
  wire [SLOTS-1:0] p1_stored_loop;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_stored
      assign p1_stored_loop[slot] = (p1_count[slot*CNT_W+:CNT_W] != p1_trip[slot*CNT_W+:CNT_W]);
    end
  endgenerate

  // Slot 1's advances of the stored counts, for slot 1 on slot 0's entry,
  // so that no adder is left on the P2 path to the response
  wire p1_next_stop = (kx_adv(p1_count[CNT_W+:CNT_W], 1'b1) == p1_trip[CNT_W+:CNT_W]);
  wire [WAYS*CNT_W-1:0] p1_row_next;

  generate
    for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin : g_row_next
      assign p1_row_next[way_index*CNT_W+:CNT_W] = kx_adv(
          cr_spec[(WAYS+way_index)*CNT_W+:CNT_W], 1'b1
      );
    end
  endgenerate

  // Slot sets written by this cycle's T2, substituted in P2
  wire [SLOTS*LANES-1:0] p1_row_hit;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_row_hit
      genvar writer;
      for (writer = 0; writer < LANES; writer = writer + 1) begin : g_writer
        assign p1_row_hit[slot*LANES+writer] =
            tw_valid[writer] && (tw_set[writer*SET_W+:SET_W] == p1_set_reg[slot*SET_W+:SET_W]);
      end
    end
  endgenerate

  // A flush in this cycle comes after the request in order, so the request
  // still sees the entries and only its records are marked dead.
  wire p1_dead = kx_flush_hit(fl_threads, fl_dom_valid, fl_domain, p1_thread_reg, p1_domain_reg);

  // --------------------------------------------------------------------------
  // P1 compares for the P2 selects
  // --------------------------------------------------------------------------
  // Every compare behind the response is made here, on the read row way by
  // way and on every way of both rows that T2 writes in this cycle. The block
  // in P2 bumps its entries at the end of this cycle, and its bump value is
  // the advance or 0 (its advance by one more or 1) as the late final
  // direction decides. Both values are compared here, and fwd_step_reg picks
  // one in P2, so the forwarding needs no stall.
  wire [SLOTS*ENTRY_W-1:0] sub_entry;
  wire [SLOTS-1:0] sub_gen;
  wire [SLOTS*CNT_W-1:0] count_inc;
  wire [SLOTS*CNT_W-1:0] count_inc_next;

  wire [SLOTS*SLOTS-1:0] p1_read_forward;
  wire [SLOTS*SLOTS-1:0] p1_read_bump_off;
  wire [SLOTS-1:0] p1_read_nonzero;
  wire p1_read_one;
  wire [SLOTS-1:0] p1_read_bump_stop;

  genvar bump;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_read_compare
      wire [SET_W-1:0] set = p1_set_reg[slot*SET_W+:SET_W];
      wire [WAYS-1:0] way_hot = p1_way_hot[slot*WAYS+:WAYS];
      wire [WAYS-1:0] nonzero;
      wire [WAYS*SLOTS-1:0] forward;
      wire [WAYS*SLOTS-1:0] bump_off;

      for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin : g_way
        localparam FIELD = slot * WAYS + way_index;
        localparam [WAY_W-1:0] WAY = way_index;

        wire [CNT_W-1:0] trip = lk_trip[FIELD*CNT_W+:CNT_W];

        assign nonzero[way_index] = (trip != {CNT_W{1'b0}});

        for (bump = 0; bump < SLOTS; bump = bump + 1) begin : g_bump
          assign forward[bump*WAYS+way_index] =
              (sub_entry[bump*ENTRY_W+:ENTRY_W] == {set, WAY}) && (sub_gen[bump] == lk_gen[FIELD]);
          assign bump_off[bump*WAYS+way_index] = (count_inc[bump*CNT_W+:CNT_W] != trip);
        end
      end

      assign p1_read_nonzero[slot] = |(way_hot & nonzero);

      for (bump = 0; bump < SLOTS; bump = bump + 1) begin : g_select
        assign p1_read_forward[slot*SLOTS+bump]  = |(way_hot & forward[bump*WAYS+:WAYS]);
        assign p1_read_bump_off[slot*SLOTS+bump] = |(way_hot & bump_off[bump*WAYS+:WAYS]);
      end

      // Slot 1's chain on slot 0's advance
      if (slot == 1) begin : g_chain
        wire [      WAYS-1:0] one;
        wire [WAYS*SLOTS-1:0] bump_stop;

        for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin : g_way
          localparam FIELD = slot * WAYS + way_index;

          wire [CNT_W-1:0] trip = lk_trip[FIELD*CNT_W+:CNT_W];

          assign one[way_index] = (trip == ONE_COUNT);

          for (bump = 0; bump < SLOTS; bump = bump + 1) begin : g_bump
            assign bump_stop[bump*WAYS+way_index] = (count_inc_next[bump*CNT_W+:CNT_W] == trip);
          end
        end

        assign p1_read_one = |(way_hot & one);

        for (bump = 0; bump < SLOTS; bump = bump + 1) begin : g_select
          assign p1_read_bump_stop[bump] = |(way_hot & bump_stop[bump*WAYS+:WAYS]);
        end
      end
    end
  endgenerate

  // Written rows, lane-major and way by way
  wire [      SLOTS*ROW_FIELDS-1:0] p1_row_match;
  wire [SLOTS*ROW_FIELDS*SLOTS-1:0] p1_row_forward;
  wire [      SLOTS*ROW_FIELDS-1:0] p1_row_count_off;
  wire [            ROW_FIELDS-1:0] p1_row_next_stop;
  wire [            ROW_FIELDS-1:0] p1_row_nonzero;
  wire [            ROW_FIELDS-1:0] p1_row_one;
  wire [            ROW_FIELDS-1:0] p1_row_two;
  wire [            ROW_FIELDS-1:0] p1_row_confident;
  wire [      ROW_FIELDS*SLOTS-1:0] p1_row_bump_off;
  wire [      ROW_FIELDS*SLOTS-1:0] p1_row_bump_stop;

  genvar row_field;
  generate
    for (row_field = 0; row_field < ROW_FIELDS; row_field = row_field + 1) begin : g_row_compare
      localparam WAY_INDEX = row_field % WAYS;
      localparam [WAY_W-1:0] WAY = WAY_INDEX[WAY_W-1:0];

      wire [CNT_W-1:0] trip = tw_row_trip[row_field*CNT_W+:CNT_W];

      assign p1_row_nonzero[row_field] = (trip != {CNT_W{1'b0}});
      assign p1_row_one[row_field] = (trip == ONE_COUNT);
      assign p1_row_two[row_field] = (trip == INVERT_COUNT + ONE_COUNT);
      assign p1_row_confident[row_field] = (tw_row_conf[row_field*CONF_W+:CONF_W] == `KX_CONF_MAX);
      assign p1_row_next_stop[row_field] = (p1_row_next[WAY_INDEX*CNT_W+:CNT_W] == trip);

      for (bump = 0; bump < SLOTS; bump = bump + 1) begin : g_bump
        assign p1_row_bump_off[row_field*SLOTS+bump] = (count_inc[bump*CNT_W+:CNT_W] != trip);
        assign p1_row_bump_stop[row_field*SLOTS+bump] = (count_inc_next[bump*CNT_W+:CNT_W] == trip);
      end

      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
        localparam FIELD = slot * ROW_FIELDS + row_field;

        wire [SET_W-1:0] set = p1_set_reg[slot*SET_W+:SET_W];

        assign p1_row_match[FIELD] = tw_row_valid[row_field] &&
                                     (tw_row_thread[row_field] == p1_thread_reg) &&
                                     (tw_row_domain[row_field*DOM_W+:DOM_W] == p1_domain_reg) &&
                                     (tw_row_tag[row_field*TAG_W+:TAG_W] ==
                                      p1_tag_reg[slot*TAG_W+:TAG_W]);
        assign p1_row_count_off[FIELD] = (cr_spec[(slot*WAYS+WAY_INDEX)*CNT_W+:CNT_W] != trip);

        for (bump = 0; bump < SLOTS; bump = bump + 1) begin : g_bump
          assign p1_row_forward[FIELD*SLOTS+bump] =
              (sub_entry[bump*ENTRY_W+:ENTRY_W] == {set, WAY}) &&
              (sub_gen[bump] == tw_row_gen[row_field]);
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      p2_valid_reg <= 1'b0;
    end else begin
      p2_valid_reg <= p1_valid_reg && !squash_p1;
    end
  end

  // Every main confidence is compared with the limit in P1, so that in P2
  // the late main inputs select among flops. Synthesis sees no input
  // arrival times and would otherwise place them deep in a comparator.
  reg [(1<<MCONF_W)-1:0] p1_low;

  always @* begin : low_compare
    integer value;
    for (value = 0; value < (1 << MCONF_W); value = value + 1) begin
      p1_low[value] = ({1'b0, value[MCONF_W-1:0]} < p1_conf_limit_reg);
    end
  end

  always @(posedge clk) begin
    if (p1_valid_reg) begin
      p2_thread_reg         <= p1_thread_reg;
      p2_ftq_reg            <= p1_ftq_reg;
      p2_domain_reg         <= p1_domain_reg;
      p2_present_reg        <= p1_present_reg;
      p2_hit_reg            <= p1_hit;
      p2_entry_reg          <= p1_entry;
      p2_gen_reg            <= p1_gen;
      p2_dir_reg            <= p1_dir;
      p2_count_reg          <= p1_count;
      p2_confident_reg      <= p1_confident;
      p2_en_reg             <= p1_en_reg;
      p2_ovr_ok_reg         <= p1_ovr_en_reg && p1_useful_ok;
      p2_low_reg            <= p1_low;
      p2_dead_reg           <= p1_dead;
      p2_row_count_reg      <= cr_spec;
      p2_row_hit_reg        <= p1_row_hit;
      p2_same_set_reg       <= (p1_set_reg[0+:SET_W] == p1_set_reg[SET_W+:SET_W]);
      p2_same_way_reg       <= (p1_entry[0+:WAY_W] == p1_entry[ENTRY_W+:WAY_W]);

      p2_stored_loop_reg    <= p1_stored_loop;
      p2_next_stop_reg      <= p1_next_stop;
      p2_read_forward_reg   <= p1_read_forward;
      p2_read_bump_off_reg  <= p1_read_bump_off;
      p2_read_nonzero_reg   <= p1_read_nonzero;
      p2_read_one_reg       <= p1_read_one;
      p2_read_bump_stop_reg <= p1_read_bump_stop;
      p2_row_match_reg      <= p1_row_match;
      p2_row_forward_reg    <= p1_row_forward;
      p2_row_count_off_reg  <= p1_row_count_off;
      p2_row_next_stop_reg  <= p1_row_next_stop;
      p2_row_nonzero_reg    <= p1_row_nonzero;
      p2_row_one_reg        <= p1_row_one;
      p2_row_two_reg        <= p1_row_two;
      p2_row_confident_reg  <= p1_row_confident;
      p2_row_bump_off_reg   <= p1_row_bump_off;
      p2_row_bump_stop_reg  <= p1_row_bump_stop;
    end
  end

  // --------------------------------------------------------------------------
  // P2 row substitution and count select
  // --------------------------------------------------------------------------
  // A set that the T2 of the P1 cycle wrote is looked up again in P2 on the
  // written row, lane 1's over lane 0's. A way that the write allocated
  // reads a speculative count of 0, and a way that it inverted reads 1. The
  // count, its advance and the loop direction are formed for the P1 result
  // and for every way of both written rows in parallel, and P2 only selects
  // among them and among the compares of P1. The allocation and inversion
  // of a written way select with wq_alloc and wq_invert, which are
  // registered like the compares.
  wire [           SLOTS-1:0] sub_hit;
  wire [           SLOTS-1:0] sub_confident;
  wire [     SLOTS*CNT_W-1:0] sub_count;
  wire [     SLOTS*CNT_W-1:0] sub_count_inc;
  wire [           SLOTS-1:0] sub_dir;
  wire [           SLOTS-1:0] sub_loop;
  wire [           SLOTS-1:0] sub_chain_loop;
  wire [     SLOTS*CNT_W-1:0] sub_chain_inc;
  wire [SLOTS*CANDIDATES-1:0] sub_pick;

  wire [           CNT_W-1:0] bump_0 = fwd_count_reg[0+:CNT_W];
  wire [           CNT_W-1:0] bump_1 = fwd_count_reg[CNT_W+:CNT_W];
  wire [           CNT_W-1:0] bump_0_inc = fwd_next_reg[0+:CNT_W];
  wire [           CNT_W-1:0] bump_1_inc = fwd_next_reg[CNT_W+:CNT_W];

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_sub
      wire use_1 = p2_row_hit_reg[slot*LANES+1];
      wire use_0 = p2_row_hit_reg[slot*LANES+0] && !use_1;
      wire [SET_W-1:0] set = p2_entry_reg[slot*ENTRY_W+WAY_W+:SET_W];
      wire [WAYS*CNT_W-1:0] read_count = p2_row_count_reg[slot*WAYS*CNT_W+:WAYS*CNT_W];

      // Candidate 0 is the P1 result, candidate 1 + lane * WAYS + way a way
      // of a written row
      wire [CANDIDATES-1:0] pick;
      wire [CANDIDATES*WAY_W-1:0] cand_way;
      wire [CANDIDATES-1:0] cand_gen;
      wire [CANDIDATES-1:0] cand_confident;
      wire [CANDIDATES*CNT_W-1:0] cand_count;
      wire [CANDIDATES*CNT_W-1:0] cand_count_inc;
      wire [CANDIDATES-1:0] cand_dir;
      wire [CANDIDATES-1:0] cand_loop;
      wire [CANDIDATES-1:0] cand_chain_loop;
      wire [CANDIDATES*CNT_W-1:0] cand_chain_inc;
      wire [LANES-1:0] lane_hit;

      assign pick[0] = !use_1 && !use_0;
      assign cand_way[0+:WAY_W] = p2_entry_reg[slot*ENTRY_W+:WAY_W];
      assign cand_gen[0] = p2_gen_reg[slot];
      assign cand_dir[0] = p2_dir_reg[slot];
      assign cand_confident[0] = p2_confident_reg[slot];

      genvar writer;
      for (writer = 0; writer < LANES; writer = writer + 1) begin : g_writer
        wire [WAYS-1:0] match = p2_row_match_reg[slot*ROW_FIELDS+writer*WAYS+:WAYS];
        wire [WAYS-1:0] first;
        wire lane_pick = (writer == 1) ? use_1 : use_0;

        for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin : g_way
          localparam FIELD = writer * WAYS + way_index;
          localparam CAND = 1 + FIELD;
          localparam [WAY_W-1:0] WAY = way_index;

          // Lowest matching way
          if (way_index == 0) begin : g_lowest
            assign first[way_index] = match[way_index];
          end else begin : g_higher
            assign first[way_index] = match[way_index] && !(|match[way_index-1:0]);
          end

          assign pick[CAND] = lane_pick && first[way_index];
          assign cand_way[CAND*WAY_W+:WAY_W] = WAY;
          assign cand_gen[CAND] = wq_row_gen[FIELD];
          assign cand_dir[CAND] = wq_row_dir[FIELD];
          assign cand_confident[CAND] = p2_row_confident_reg[FIELD];
        end

        assign lane_hit[writer] = |match;
      end

      genvar cand;
      for (cand = 0; cand < CANDIDATES; cand = cand + 1) begin : g_cand
        localparam FIELD = cand - 1;
        localparam FIELD_WAY = (cand == 0) ? 0 : FIELD % WAYS;

        wire [CNT_W-1:0] stored;
        wire [SLOTS-1:0] forward;
        wire [SLOTS-1:0] bump_off;
        wire             nonzero;
        wire             stored_loop;

        if (cand == 0) begin : g_read
          assign stored      = p2_count_reg[slot*CNT_W+:CNT_W];
          assign forward     = p2_read_forward_reg[slot*SLOTS+:SLOTS];
          assign bump_off    = p2_read_bump_off_reg[slot*SLOTS+:SLOTS];
          assign nonzero     = p2_read_nonzero_reg[slot];
          assign stored_loop = p2_stored_loop_reg[slot];
        end else begin : g_written
          assign stored = wq_alloc[FIELD] ? {CNT_W{1'b0}} :
                          wq_invert[FIELD] ? INVERT_COUNT : read_count[FIELD_WAY*CNT_W+:CNT_W];
          assign forward = p2_row_forward_reg[(slot*ROW_FIELDS+FIELD)*SLOTS+:SLOTS];
          assign bump_off = p2_row_bump_off_reg[FIELD*SLOTS+:SLOTS];
          assign nonzero = p2_row_nonzero_reg[FIELD];
          assign stored_loop = wq_alloc[FIELD] ? p2_row_nonzero_reg[FIELD] :
                               wq_invert[FIELD] ? !p2_row_one_reg[FIELD] :
                                                  p2_row_count_off_reg[slot*ROW_FIELDS+FIELD];
        end

        wire forward_0 = fwd_valid_reg[0] && forward[0];
        wire forward_1 = fwd_valid_reg[1] && forward[1];

        wire [CNT_W-1:0] stored_inc = kx_adv(stored, 1'b1);

        assign cand_count[cand*CNT_W+:CNT_W] = forward_1 ? bump_1 : forward_0 ? bump_0 : stored;
        assign cand_count_inc[cand*CNT_W+:CNT_W] = forward_1 ? bump_1_inc :
                                                   forward_0 ? bump_0_inc : stored_inc;

        wire from_bump_1 = forward_1;
        wire from_bump_0 = forward_0 && !forward_1;
        wire from_stored = !forward_0 && !forward_1;

        // A forwarded bump is the advance or 0
        wire bump_0_loop = fwd_step_reg[0] ? bump_off[0] : nonzero;
        wire bump_1_loop = fwd_step_reg[1] ? bump_off[1] : nonzero;
        wire off_trip = (from_bump_1 && bump_1_loop) || (from_bump_0 && bump_0_loop) ||
                        (from_stored && stored_loop);

        // The entry's direction away from the trip, its inverse at the trip
        assign cand_loop[cand] = cand_dir[cand] ? off_trip : !off_trip;

        // Slot 1 after a not-taken slot 0 on this candidate. With direction 1
        // the count is 0, and with direction 0 it is slot 0's advance.
        if (slot == 1) begin : g_chain
          wire [SLOTS-1:0] bump_stop;
          wire             one;
          wire             stored_stop;

          if (cand == 0) begin : g_read_next
            assign bump_stop   = p2_read_bump_stop_reg;
            assign one         = p2_read_one_reg;
            assign stored_stop = p2_next_stop_reg;
          end else begin : g_written_next
            assign bump_stop = p2_row_bump_stop_reg[FIELD*SLOTS+:SLOTS];
            assign one = p2_row_one_reg[FIELD];
            assign stored_stop = wq_alloc[FIELD] ? p2_row_one_reg[FIELD] :
                                 wq_invert[FIELD] ? p2_row_two_reg[FIELD] :
                                                    p2_row_next_stop_reg[FIELD];
          end

          // Slot 0's advance reaches the trip. Past a forwarded bump that
          // advance is the bump's advance by one more or 1.
          wire bump_0_stop = fwd_step_reg[0] ? bump_stop[0] : one;
          wire bump_1_stop = fwd_step_reg[1] ? bump_stop[1] : one;
          wire next_stop = (from_bump_1 && bump_1_stop) || (from_bump_0 && bump_0_stop) ||
                           (from_stored && stored_stop);

          assign cand_chain_loop[cand] = cand_dir[cand] ? nonzero : next_stop;
          assign cand_chain_inc[cand*CNT_W+:CNT_W] = kx_adv(
              cand_count_inc[cand*CNT_W+:CNT_W], 1'b1
          );
        end else begin : g_no_chain
          assign cand_chain_loop[cand] = 1'b0;
          assign cand_chain_inc[cand*CNT_W+:CNT_W] = {CNT_W{1'b0}};
        end
      end

      // One-hot select among the candidates
      reg     [WAY_W-1:0] way_sel;
      reg                 gen_sel;
      reg                 dir_sel;
      reg                 chain_loop_sel;
      reg     [CNT_W-1:0] chain_inc_sel;
      reg                 confident_sel;
      reg     [CNT_W-1:0] count_sel;
      reg     [CNT_W-1:0] count_inc_sel;
      reg                 loop_sel;
      integer             index;

      always @* begin
        way_sel        = {WAY_W{1'b0}};
        gen_sel        = 1'b0;
        dir_sel        = 1'b0;
        chain_loop_sel = 1'b0;
        chain_inc_sel  = {CNT_W{1'b0}};
        confident_sel  = 1'b0;
        count_sel      = {CNT_W{1'b0}};
        count_inc_sel  = {CNT_W{1'b0}};
        loop_sel       = 1'b0;
        for (index = 0; index < CANDIDATES; index = index + 1) begin
          way_sel = way_sel | ({WAY_W{pick[index]}} & cand_way[index*WAY_W+:WAY_W]);
          gen_sel = gen_sel | (pick[index] & cand_gen[index]);
          dir_sel = dir_sel | (pick[index] & cand_dir[index]);
          chain_loop_sel = chain_loop_sel | (pick[index] & cand_chain_loop[index]);
          chain_inc_sel = chain_inc_sel |
                          ({CNT_W{pick[index]}} & cand_chain_inc[index*CNT_W+:CNT_W]);
          confident_sel = confident_sel | (pick[index] & cand_confident[index]);
          count_sel = count_sel | ({CNT_W{pick[index]}} & cand_count[index*CNT_W+:CNT_W]);
          count_inc_sel = count_inc_sel |
                          ({CNT_W{pick[index]}} & cand_count_inc[index*CNT_W+:CNT_W]);
          loop_sel = loop_sel | (pick[index] & cand_loop[index]);
        end
      end

      assign sub_hit[slot] = use_1 ? (p2_en_reg && p2_present_reg[slot] && lane_hit[1]) :
                             use_0 ? (p2_en_reg && p2_present_reg[slot] && lane_hit[0]) :
                                     p2_hit_reg[slot];
      assign sub_entry[slot*ENTRY_W+:ENTRY_W] = {set, way_sel};
      assign sub_gen[slot] = gen_sel;
      assign sub_dir[slot] = dir_sel;
      assign sub_chain_loop[slot] = chain_loop_sel;
      assign sub_chain_inc[slot*CNT_W+:CNT_W] = chain_inc_sel;
      assign sub_confident[slot] = confident_sel;
      assign sub_count[slot*CNT_W+:CNT_W] = count_sel;
      assign sub_count_inc[slot*CNT_W+:CNT_W] = count_inc_sel;
      assign sub_loop[slot] = loop_sel;
      assign sub_pick[slot*CANDIDATES+:CANDIDATES] = pick;
    end
  endgenerate

  // Slot 1 on the entry of slot 0 sees the count that a not-taken slot 0
  // leaves, in its response as well as in its record.
  // Both slots on one set substitute the same row, so a chain is either two
  // P1 hits on one way or both slots picking one written way.
  wire [CANDIDATES-1:0] both_pick = sub_pick[0+:CANDIDATES] & sub_pick[CANDIDATES+:CANDIDATES];
  wire chain = p2_same_set_reg &&
               ((both_pick[0] && p2_hit_reg[0] && p2_hit_reg[1] && p2_same_way_reg) ||
                (p2_en_reg && p2_present_reg[0] && p2_present_reg[1] &&
                 (|both_pick[CANDIDATES-1:1])));

  wire [CNT_W-1:0] zero_inc = kx_adv({CNT_W{1'b0}}, 1'b1);
  wire [CNT_W-1:0] chain_count = sub_dir[1] ? {CNT_W{1'b0}} : sub_count_inc[CNT_W+:CNT_W];
  wire [CNT_W-1:0] chain_inc = sub_dir[1] ? zero_inc : sub_chain_inc[CNT_W+:CNT_W];

  wire [SLOTS*CNT_W-1:0] count;
  wire [SLOTS-1:0] loop_dir;

  assign count[0+:CNT_W]         = sub_count[0+:CNT_W];
  assign count_inc[0+:CNT_W]     = sub_count_inc[0+:CNT_W];
  assign loop_dir[0]             = sub_loop[0];
  assign count[CNT_W+:CNT_W]     = chain ? chain_count : sub_count[CNT_W+:CNT_W];
  assign count_inc[CNT_W+:CNT_W] = chain ? chain_inc : sub_count_inc[CNT_W+:CNT_W];
  assign loop_dir[1]             = chain ? sub_chain_loop[1] : sub_loop[1];

  wire unused_chain = ^{sub_chain_loop[0], sub_chain_inc[0+:CNT_W]};

  // --------------------------------------------------------------------------
  // P2 override and final direction
  // --------------------------------------------------------------------------
  // Everything below the main inputs is a select, to keep the late path short.
  // The compare results are read through a tree of selects rather than an
  // index, so that an unknown confidence over equal results stays known in a
  // 4-state simulation.
  function automatic conf_pick;
    input [(1<<MCONF_W)-1:0] values;
    input [MCONF_W-1:0] conf;
    reg [(1<<MCONF_W)-1:0] level;
    integer bit_index;
    integer value;
    begin
      level = values;
      for (bit_index = 0; bit_index < MCONF_W; bit_index = bit_index + 1) begin
        for (value = 0; value < ((1 << MCONF_W) >> (bit_index + 1)); value = value + 1) begin
          level[value] = conf[bit_index] ? level[2*value+1] : level[2*value];
        end
      end
      conf_pick = level[0];
    end
  endfunction

  wire [SLOTS-1:0] override_raw;
  wire [SLOTS-1:0] final_raw;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_override
      wire [MCONF_W-1:0] main_conf = s_main_conf[slot*MCONF_W+:MCONF_W];
      wire               main_low = conf_pick(p2_low_reg, main_conf);
      wire               eligible = sub_hit[slot] && sub_confident[slot] && p2_ovr_ok_reg;

      assign override_raw[slot] = eligible && main_low;
      assign final_raw[slot] = override_raw[slot] ? loop_dir[slot] : s_main_dir[slot];
    end
  endgenerate

  wire [SLOTS-1:0] live;
  assign live[0] = p2_present_reg[0];
  assign live[1] = p2_present_reg[1] && (!p2_present_reg[0] || !final_raw[0]);

  wire [SLOTS-1:0] live_hit = live & sub_hit;
  wire [SLOTS-1:0] live_override = live & override_raw;

  // --------------------------------------------------------------------------
  // Response
  // --------------------------------------------------------------------------
  // Each slot responds as if it is reached, so slot 1 does not see slot 0's
  // main inputs or override, and the only late input of a slot is its own
  // main confidence into its override. The override is built again here
  // rather than taken from override_raw, so that the bump enables in kx_spec
  // do not load the output path.
  wire [SLOTS-1:0] rsp_hit;
  wire [SLOTS-1:0] rsp_eligible;
  wire [SLOTS-1:0] rsp_low;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_rsp
      assign rsp_hit[slot] = p2_valid_reg && sub_hit[slot];
      assign rsp_eligible[slot] = rsp_hit[slot] && sub_confident[slot] && p2_ovr_ok_reg;
      assign rsp_low[slot] = conf_pick(p2_low_reg, s_main_conf[slot*MCONF_W+:MCONF_W]);
    end
  endgenerate

  // Fields are held at 0 between responses so that no unreset state shows.
  assign m_rsp_valid    = p2_valid_reg;
  assign m_rsp_thread   = p2_valid_reg && p2_thread_reg;
  assign m_rsp_ftq      = {FTQ_PTR_W{p2_valid_reg}} & p2_ftq_reg;
  assign m_rsp_hit      = rsp_hit;
  assign m_rsp_override = rsp_eligible & rsp_low;
  assign m_rsp_loop_dir = rsp_hit & loop_dir;

  // --------------------------------------------------------------------------
  // Record and bump requests
  // --------------------------------------------------------------------------
  wire [SLOTS*CNT_W-1:0] count_new;
  wire [SLOTS*CNT_W-1:0] count_new_next;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_bump
      // Both advances are ready before the late final direction selects one
      wire [CNT_W-1:0] inc = count_inc[slot*CNT_W+:CNT_W];
      wire [CNT_W-1:0] if_taken = sub_dir[slot] ? inc : {CNT_W{1'b0}};
      wire [CNT_W-1:0] if_not_taken = sub_dir[slot] ? {CNT_W{1'b0}} : inc;

      assign count_new[slot*CNT_W+:CNT_W] = final_raw[slot] ? if_taken : if_not_taken;

      // Advance of the bump, registered for the forwarding
      wire [CNT_W-1:0] inc_next = kx_adv(inc, 1'b1);
      wire [CNT_W-1:0] next_if_taken = sub_dir[slot] ? inc_next : ONE_COUNT;
      wire [CNT_W-1:0] next_if_not_taken = sub_dir[slot] ? ONE_COUNT : inc_next;

      assign count_inc_next[slot*CNT_W+:CNT_W] = inc_next;

      assign count_new_next[slot*CNT_W+:CNT_W] = final_raw[slot] ? next_if_taken :
                                                                   next_if_not_taken;
    end
  endgenerate

  assign pq_valid     = {SLOTS{p2_valid_reg}} & live_hit;
  assign pq_thread    = p2_thread_reg;
  assign pq_ftq       = p2_ftq_reg;
  assign pq_entry     = sub_entry;
  assign pq_gen       = sub_gen;
  assign pq_old       = count;
  assign pq_new       = count_new;
  assign pq_loop_dir  = loop_dir;
  assign pq_main_dir  = s_main_dir;
  assign pq_override  = live_override;
  assign pq_confident = sub_confident;
  assign pq_domain    = p2_domain_reg;
  assign pq_dead      = {SLOTS{p2_dead_reg}};

  // --------------------------------------------------------------------------
  // Bump forwarding
  // --------------------------------------------------------------------------
  // pq_landed also covers a bump that only a flush of this cycle stopped,
  // because the next request is ordered before that flush.
  wire [SLOTS-1:0] forward_next = pq_landed;

  always @(posedge clk) begin
    if (!rst_n) begin
      fwd_valid_reg <= {SLOTS{1'b0}};
    end else begin
      fwd_valid_reg <= forward_next;
    end
  end

  // The step bit tells whether the bump is the advance rather than 0, which
  // selects between the two compares that the next block made in P1.
  always @(posedge clk) begin
    fwd_count_reg <= count_new;
    fwd_next_reg  <= count_new_next;
    fwd_step_reg  <= ~(final_raw ^ sub_dir);
  end

endmodule
