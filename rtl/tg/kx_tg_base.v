// ============================================================================
// kx_tg_base.v : Base table of two-bit counters
// ============================================================================

`include "kx_tg_params.vh"

module kx_tg_base #(
    parameter BASE_W = `KX_TG_BASE_W
) (
    input wire clk,
    input wire rst_n,

    // Lookup of both slots, index in P1 and counter in P2
    input  wire                                      lk_en,
    input  wire [           `KX_TG_SLOTS*BASE_W-1:0] lk_index,
    output wire [`KX_TG_SLOTS*`KX_TG_BASE_CTR_W-1:0] lk_ctr,

    // Commit read of both slots, same cycle
    input  wire [           `KX_TG_SLOTS*BASE_W-1:0] cr_index,
    output wire [`KX_TG_SLOTS*`KX_TG_BASE_CTR_W-1:0] cr_ctr,

    // Commit writes, slot 1 last
    input wire [                  `KX_TG_SLOTS-1:0] wr_en,
    input wire [           `KX_TG_SLOTS*BASE_W-1:0] wr_index,
    input wire [`KX_TG_SLOTS*`KX_TG_BASE_CTR_W-1:0] wr_ctr
);

  localparam SLOTS = `KX_TG_SLOTS;
  localparam COUNTERS = 1 << BASE_W;
  localparam CTR_W = `KX_TG_BASE_CTR_W;

  // Index decode in two halves, so each counter needs one AND of two lines
  localparam LOW_W = BASE_W / 2;
  localparam HIGH_W = BASE_W - LOW_W;
  localparam LOW_LINES = 1 << LOW_W;
  localparam HIGH_LINES = 1 << HIGH_W;

  // --------------------------------------------------------------------------
  // Write decode
  // --------------------------------------------------------------------------
  wire [ SLOTS*LOW_LINES-1:0] wr_low_sel;
  wire [SLOTS*HIGH_LINES-1:0] wr_high_sel;

  genvar slot;
  genvar line;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_decode
      wire [BASE_W-1:0] index = wr_index[slot*BASE_W+:BASE_W];

      for (line = 0; line < LOW_LINES; line = line + 1) begin : g_low_sel
        assign wr_low_sel[slot*LOW_LINES+line] = (index[0+:LOW_W] == line);
      end

      for (line = 0; line < HIGH_LINES; line = line + 1) begin : g_high_sel
        assign wr_high_sel[slot*HIGH_LINES+line] = wr_en[slot] && (index[LOW_W+:HIGH_W] == line);
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  reg [CTR_W-1:0] ctr_reg[0:COUNTERS-1];

  wire [CTR_W-1:0] wr_ctr_0 = wr_ctr[0+:CTR_W];
  wire [CTR_W-1:0] wr_ctr_1 = wr_ctr[CTR_W+:CTR_W];

  genvar counter;
  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_counter
      localparam LOW = counter & (LOW_LINES - 1);
      localparam HIGH = counter >> LOW_W;

      wire write_0 = wr_high_sel[HIGH] && wr_low_sel[LOW];
      wire write_1 = wr_high_sel[HIGH_LINES+HIGH] && wr_low_sel[LOW_LINES+LOW];

      // Slot 1 is written last, so it wins on an equal index.
      always @(posedge clk) begin
        if (!rst_n) begin
          ctr_reg[counter] <= `KX_TG_BASE_RESET;
        end else if (write_1) begin
          ctr_reg[counter] <= wr_ctr_1;
        end else if (write_0) begin
          ctr_reg[counter] <= wr_ctr_0;
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Reads
  // --------------------------------------------------------------------------
  // Each of the four read ports decodes its index to one select line per
  // counter and ORs the selected bits, which maps to fewer cells than a
  // multiplexer tree per bit. Ports 0 and 1 are the lookups of slots 0 and 1,
  // ports 2 and 3 the commit reads.
  localparam PORTS = 2 * SLOTS;

  wire [CTR_W*COUNTERS-1:0] plane;

  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_plane
      assign plane[counter]          = ctr_reg[counter][0];
      assign plane[COUNTERS+counter] = ctr_reg[counter][1];
    end
  endgenerate

  wire [PORTS*BASE_W-1:0] rd_index = {cr_index, lk_index};
  wire [ PORTS*CTR_W-1:0] rd_ctr;

  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      wire [    BASE_W-1:0] index = rd_index[port*BASE_W+:BASE_W];
      wire [ LOW_LINES-1:0] low_sel;
      wire [HIGH_LINES-1:0] high_sel;
      wire [  COUNTERS-1:0] sel;

      for (line = 0; line < LOW_LINES; line = line + 1) begin : g_low_sel
        assign low_sel[line] = (index[0+:LOW_W] == line);
      end

      for (line = 0; line < HIGH_LINES; line = line + 1) begin : g_high_sel
        assign high_sel[line] = (index[LOW_W+:HIGH_W] == line);
      end

      for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_sel
        assign sel[counter] = high_sel[counter>>LOW_W] && low_sel[counter&(LOW_LINES-1)];
      end

      assign rd_ctr[port*CTR_W+:CTR_W] = {
        |(sel & plane[COUNTERS+:COUNTERS]), |(sel & plane[0+:COUNTERS])
      };
    end
  endgenerate

  wire [SLOTS*CTR_W-1:0] lk_ctr_next = rd_ctr[0+:SLOTS*CTR_W];

  assign cr_ctr = rd_ctr[SLOTS*CTR_W+:SLOTS*CTR_W];

  reg [SLOTS*CTR_W-1:0] lk_ctr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lk_ctr_reg <= {SLOTS{`KX_TG_BASE_RESET}};
    end else if (lk_en) begin
      lk_ctr_reg <= lk_ctr_next;
    end
  end

  assign lk_ctr = lk_ctr_reg;

endmodule
