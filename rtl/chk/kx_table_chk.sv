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
    input logic [`KX_DOM_W-1:0] fl_domain,

    // Quota eviction
    input logic [SETS*`KX_WAYS-1:0] ev_mask,

    // Entry state
    input logic [          SETS*`KX_WAYS-1:0] ent_valid,
    input logic [          SETS*`KX_WAYS-1:0] ent_thread,
    input logic [          SETS*`KX_WAYS-1:0] ent_gen,
    input logic [SETS*`KX_WAYS*`KX_DOM_W-1:0] ent_domain,
    input logic [SETS*`KX_WAYS*`KX_TAG_W-1:0] ent_tag
);

  localparam SET_W = $clog2(SETS);
  localparam FTQ_DEPTH = `KX_FTQ_DEPTH;
  localparam FTQ_PTR_W = $clog2(FTQ_DEPTH) + 1;
  localparam WAYS = `KX_WAYS;
  localparam DOM_W = `KX_DOM_W;
  localparam TAG_W = `KX_TAG_W;

  `include "kx_func.vh"

  // --------------------------------------------------------------------------
  // Training write sets
  // --------------------------------------------------------------------------
  genvar lane;
  generate
    for (lane = 0; lane < `KX_LANES; lane = lane + 1) begin : g_lane
      wire [SET_W:0] set = {1'b0, tw_set[lane*SET_W+:SET_W]};

      assert_write_set_range :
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

          assert_unique_triple :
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
  logic [  SETS*`KX_WAYS-1:0] evict_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_seen <= 1'b0;
      write_seen <= '0;
      evict_seen <= '0;
    end else begin
      flush_seen <= (fl_threads != '0) || fl_dom_valid;
      write_seen <= tw_valid;
      evict_seen <= ev_mask;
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
        assert_flush_clears :
        assert property (@(posedge clk) disable iff (!rst_n) !(ent_valid[ENTRY] && owner_flushed));

        // An evicted way is left invalid, and without a write its generation
        // is inverted
        assert_evict_clears :
        assert property (@(posedge clk) disable iff (!rst_n) evict_seen[ENTRY] |-> !ent_valid[ENTRY]);

        assert_evict_generation :
        assert property (@(posedge clk) disable iff (!rst_n) ($past(
            rst_n
        ) && !written && evict_seen[ENTRY]) |-> $changed(
            ent_gen[ENTRY]
        ));

        // Without a write, an eviction or a flush, valid and generation hold
        assert_entry_holds :
        assert property (@(posedge clk) disable iff (!rst_n) ($past(
            rst_n
        ) && !written && !evict_seen[ENTRY] && !flush_seen) |-> ($stable(
            ent_valid[ENTRY]
        ) && $stable(
            ent_gen[ENTRY]
        )));

        // A flush that clears a valid entry inverts its generation
        assert_flush_generation :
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

endmodule

bind kx_table kx_table_chk #(
    .SETS(SETS)
) u_kx_table_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .tw_valid  (tw_valid),
    .tw_set    (tw_set),
    .fl_threads  (fl_threads),
    .fl_dom_valid(fl_dom_valid),
    .fl_domain (fl_domain),
    .ev_mask   (ev_mask),
    .ent_valid (ent_valid),
    .ent_thread(ent_thread),
    .ent_gen   (ent_gen),
    .ent_domain(ent_domain),
    .ent_tag   (ent_tag)
);
