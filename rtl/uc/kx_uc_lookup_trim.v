// ============================================================================
// kx_uc_lookup_trim.v : L3 trim of a line to the exit
// ============================================================================

`include "kx_uc_params.vh"

module kx_uc_lookup_trim (
    // Line and request
    input wire [`KX_UC_WORD_W-1:0] word,
    input wire                     hit,
    input wire                     last,
    input wire [ `KX_UC_OFF_W-1:0] exit_offset,
    input wire [ `KX_UC_END_W-1:0] run_end,

    // Trimmed response
    output wire [            `KX_UC_CNT_W-1:0] count,
    output wire [`KX_UC_UOPS*`KX_UC_UOP_W-1:0] uop,
    output wire [`KX_UC_UOPS*`KX_UC_OFF_W-1:0] uop_off,
    output wire [            `KX_UC_END_W-1:0] end_offset
);

  localparam UOPS = `KX_UC_UOPS;
  localparam UOP_W = `KX_UC_UOP_W;
  localparam OFF_W = `KX_UC_OFF_W;
  localparam END_W = `KX_UC_END_W;
  localparam CNT_W = `KX_UC_CNT_W;
  localparam SLOT_W = `KX_UC_SLOT_W;

  // --------------------------------------------------------------------------
  // Slots kept
  // --------------------------------------------------------------------------
  // Offsets never decrease within a line, so the kept slots form a prefix and
  // the count is a thermometer decode.
  wire [CNT_W-1:0] line_count = word[`KX_UC_WORD_CNT_LSB+:CNT_W];
  wire [ UOPS-1:0] occupied;
  wire [ UOPS-1:0] below_exit;
  wire [ UOPS-1:0] keep;
  wire [ UOPS-1:0] first_drop;

  genvar slot;
  generate
    for (slot = 0; slot < UOPS; slot = slot + 1) begin : g_keep
      localparam [CNT_W-1:0] SLOT_INDEX = slot;

      wire [OFF_W-1:0] offset = word[slot*SLOT_W+`KX_UC_SLOT_OFF_LSB+:OFF_W];

      assign occupied[slot]   = SLOT_INDEX < line_count;
      assign below_exit[slot] = offset <= exit_offset;

      if (slot == 0) begin : g_head
        assign keep[slot]       = hit && occupied[slot] && below_exit[slot];
        assign first_drop[slot] = hit && occupied[slot] && !below_exit[slot];
      end else begin : g_tail
        assign keep[slot]       = keep[slot-1] && occupied[slot] && below_exit[slot];
        assign first_drop[slot] = keep[slot-1] && occupied[slot] && !below_exit[slot];
      end

      assign uop[slot*UOP_W+:UOP_W] =
          word[slot*SLOT_W+`KX_UC_SLOT_PAY_LSB+:UOP_W] & {UOP_W{keep[slot]}};
      assign uop_off[slot*OFF_W+:OFF_W] = offset & {OFF_W{keep[slot]}};
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Count
  // --------------------------------------------------------------------------
  assign count[2] = keep[3];
  assign count[1] = (keep[1] && !keep[3]) || keep[5];
  assign count[0] = (keep[0] && !keep[1]) || (keep[2] && !keep[3]) || (keep[4] && !keep[5]);

  // --------------------------------------------------------------------------
  // End offset
  // --------------------------------------------------------------------------
  reg [OFF_W-1:0] drop_offset;

  always @* begin : drop_select
    integer drop_slot;
    drop_offset = {OFF_W{1'b0}};
    for (drop_slot = 0; drop_slot < UOPS; drop_slot = drop_slot + 1) begin
      drop_offset = drop_offset |
          (word[drop_slot*SLOT_W+`KX_UC_SLOT_OFF_LSB+:OFF_W] & {OFF_W{first_drop[drop_slot]}});
    end
  end

  wire dropped = |first_drop;

  assign end_offset = !(hit && last) ? {END_W{1'b0}} : dropped ? {1'b0, drop_offset} : run_end;

endmodule
