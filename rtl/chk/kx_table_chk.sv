// ============================================================================
// kx_table_chk.sv : Entry storage checker
// ============================================================================

`include "kx_params.vh"

module kx_table_chk #(
    parameter SETS = `KX_SETS
) (
    input logic clk,
    input logic rst_n,

    // Training row write
    input logic [             `KX_LANES-1:0] tw_valid,
    input logic [`KX_LANES*$clog2(SETS)-1:0] tw_set,

    // Decoded flush
    input logic [`KX_THREADS-1:0] fl_threads,
    input logic                   fl_dom_valid,
    input logic [  `KX_DOM_W-1:0] fl_domain,

    // Written rows of the last cycle
    input logic [                    `KX_LANES-1:0] wq_valid,
    input logic [       `KX_LANES*$clog2(SETS)-1:0] wq_set,
    input logic [           `KX_LANES*`KX_WAYS-1:0] wq_row_valid,
    input logic [           `KX_LANES*`KX_WAYS-1:0] wq_row_thread,
    input logic [ `KX_LANES*`KX_WAYS*`KX_DOM_W-1:0] wq_row_domain,
    input logic [ `KX_LANES*`KX_WAYS*`KX_TAG_W-1:0] wq_row_tag,
    input logic [           `KX_LANES*`KX_WAYS-1:0] wq_row_dir,
    input logic [ `KX_LANES*`KX_WAYS*`KX_CNT_W-1:0] wq_row_trip,
    input logic [`KX_LANES*`KX_WAYS*`KX_CONF_W-1:0] wq_row_conf,
    input logic [ `KX_LANES*`KX_WAYS*`KX_AGE_W-1:0] wq_row_age,
    input logic [           `KX_LANES*`KX_WAYS-1:0] wq_row_gen,

    // Entry state
    input logic [           SETS*`KX_WAYS-1:0] ent_valid,
    input logic [           SETS*`KX_WAYS-1:0] ent_thread,
    input logic [           SETS*`KX_WAYS-1:0] ent_gen,
    input logic [ SETS*`KX_WAYS*`KX_DOM_W-1:0] ent_domain,
    input logic [ SETS*`KX_WAYS*`KX_TAG_W-1:0] ent_tag,
    input logic [           SETS*`KX_WAYS-1:0] ent_dir,
    input logic [ SETS*`KX_WAYS*`KX_CNT_W-1:0] ent_trip,
    input logic [SETS*`KX_WAYS*`KX_CONF_W-1:0] ent_conf,
    input logic [ SETS*`KX_WAYS*`KX_AGE_W-1:0] ent_age
);

  localparam SET_W = $clog2(SETS);
  localparam FTQ_DEPTH = `KX_FTQ_DEPTH;
  localparam FTQ_PTR_W = $clog2(FTQ_DEPTH) + 1;
  localparam WAYS = `KX_WAYS;
  localparam DOM_W = `KX_DOM_W;
  localparam TAG_W = `KX_TAG_W;
  localparam CNT_W = `KX_CNT_W;
  localparam CONF_W = `KX_CONF_W;
  localparam AGE_W = `KX_AGE_W;

  `include "kx_func.vh"

  // --------------------------------------------------------------------------
  // Training write sets
  // --------------------------------------------------------------------------
  genvar lane;
  generate
    for (lane = 0; lane < `KX_LANES; lane = lane + 1) begin : g_lane
      wire [SET_W:0] set = {1'b0, tw_set[lane*SET_W+:SET_W]};

      a_write_set_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          tw_valid[lane] |-> (set < SETS[SET_W:0]));
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Unique triples per set
  // --------------------------------------------------------------------------
  genvar set_index;
  genvar way_a;
  genvar way_b;
  generate
    for (set_index = 0; set_index < SETS; set_index = set_index + 1) begin : g_set
      for (way_a = 0; way_a < WAYS - 1; way_a = way_a + 1) begin : g_way_a
        for (way_b = way_a + 1; way_b < WAYS; way_b = way_b + 1) begin : g_way_b
          localparam ENTRY_A = set_index * WAYS + way_a;
          localparam ENTRY_B = set_index * WAYS + way_b;

          wire same_owner = (ent_thread[ENTRY_A] == ent_thread[ENTRY_B]) &&
                            (ent_domain[ENTRY_A*DOM_W+:DOM_W] == ent_domain[ENTRY_B*DOM_W+:DOM_W]);
          wire same_tag = (ent_tag[ENTRY_A*TAG_W+:TAG_W] == ent_tag[ENTRY_B*TAG_W+:TAG_W]);

          a_unique_triple :
          assert property (@(posedge clk) disable iff (!rst_n)
              !(ent_valid[ENTRY_A] && ent_valid[ENTRY_B] && same_owner && same_tag));
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Flush and hold
  // --------------------------------------------------------------------------
  logic                       flush_seen;
  logic [    `KX_THREADS-1:0] flush_threads;
  logic                       flush_dom_valid;
  logic [          DOM_W-1:0] flush_domain;
  logic [      `KX_LANES-1:0] write_seen;
  logic [`KX_LANES*SET_W-1:0] write_set;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_seen <= 1'b0;
      write_seen <= '0;
    end else begin
      flush_seen <= (fl_threads != '0) || fl_dom_valid;
      write_seen <= tw_valid;
    end
  end

  always_ff @(posedge clk) begin
    flush_threads   <= fl_threads;
    flush_dom_valid <= fl_dom_valid;
    flush_domain <= fl_domain;
    write_set    <= tw_set;
  end

  genvar way;
  generate
    for (set_index = 0; set_index < SETS; set_index = set_index + 1) begin : g_hold
      wire [SET_W-1:0] set = set_index;
      wire written = (write_seen[0] && (write_set[0+:SET_W] == set)) ||
                     (write_seen[1] && (write_set[SET_W+:SET_W] == set));

      for (way = 0; way < WAYS; way = way + 1) begin : g_way
        localparam ENTRY = set_index * WAYS + way;

        wire owner_flushed = kx_flush_hit(
            flush_threads,
            flush_dom_valid,
            flush_domain,
            ent_thread[ENTRY],
            ent_domain[ENTRY*DOM_W+:DOM_W]
        );

        // A flush leaves no matching valid entry, also over a row written in
        // the same cycle.
        a_flush_clears :
        assert property (@(posedge clk) disable iff (!rst_n) !(ent_valid[ENTRY] && owner_flushed));

        // Without a write or a flush, valid and generation hold
        a_entry_holds :
        assert property (@(posedge clk) disable iff (!rst_n) ($past(
            rst_n
        ) && !written && !flush_seen) |-> ($stable(
            ent_valid[ENTRY]
        ) && $stable(
            ent_gen[ENTRY]
        )));

        // A flush that clears a valid entry inverts its generation
        a_flush_generation :
        assert property (@(posedge clk) disable iff (!rst_n) ($past(
            rst_n
        ) && !written && flush_seen && $fell(
            ent_valid[ENTRY]
        )) |-> $changed(
            ent_gen[ENTRY]
        ));
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Substituted rows
  // --------------------------------------------------------------------------
  // The registered copy of a write, with the flush of its own cycle applied,
  // is the table's row of that set. Lane 0's copy is the row only when lane 1
  // wrote another set.
  for (genvar lane_q = 0; lane_q < `KX_LANES; lane_q++) begin : g_copy
    wire [SET_W-1:0] set = wq_set[lane_q*SET_W+:SET_W];
    wire current = wq_valid[lane_q] &&
                   ((lane_q == 1) || !(wq_valid[1] && (wq_set[SET_W+:SET_W] == set)));

    for (genvar way_q = 0; way_q < WAYS; way_q++) begin : g_way
      localparam FIELD = lane_q * WAYS + way_q;

      localparam [1:0] WAY_BITS = way_q;

      wire [SET_W+1:0] entry = {set, WAY_BITS};
      wire hit = wq_row_valid[FIELD] && kx_flush_hit(
          flush_threads,
          flush_dom_valid,
          flush_domain,
          wq_row_thread[FIELD],
          wq_row_domain[FIELD*DOM_W+:DOM_W]
      );
      wire same_state = (ent_valid[entry] == (wq_row_valid[FIELD] && !hit)) &&
                        (ent_gen[entry] == (wq_row_gen[FIELD] ^ hit));
      wire same_fields = (ent_thread[entry] == wq_row_thread[FIELD]) &&
                         (ent_domain[entry*DOM_W+:DOM_W] == wq_row_domain[FIELD*DOM_W+:DOM_W]) &&
                         (ent_tag[entry*TAG_W+:TAG_W] == wq_row_tag[FIELD*TAG_W+:TAG_W]) &&
                         (ent_dir[entry] == wq_row_dir[FIELD]) &&
                         (ent_trip[entry*CNT_W+:CNT_W] == wq_row_trip[FIELD*CNT_W+:CNT_W]) &&
                         (ent_conf[entry*CONF_W+:CONF_W] == wq_row_conf[FIELD*CONF_W+:CONF_W]) &&
                         (ent_age[entry*AGE_W+:AGE_W] == wq_row_age[FIELD*AGE_W+:AGE_W]);

      a_copy_state :
      assert property (@(posedge clk) disable iff (!rst_n) current |-> same_state);

      a_copy_fields :
      assert property (@(posedge clk) disable iff (!rst_n)
          current && ent_valid[entry] |-> same_fields);
    end
  end

endmodule

bind kx_table kx_table_chk #(
    .SETS(SETS)
) u_kx_table_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .tw_valid     (tw_valid),
    .tw_set       (tw_set),
    .fl_threads   (fl_threads),
    .fl_dom_valid (fl_dom_valid),
    .fl_domain    (fl_domain),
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
