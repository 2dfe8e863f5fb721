// ============================================================================
// kx_tg_bank.v : One tagged bank of one table and slot
// ============================================================================

`include "kx_tg_params.vh"

module kx_tg_bank #(
    parameter IDX_W = `KX_TG_IDX_W
) (
    input wire clk,
    input wire rst_n,

    // Lookup, address in P1 and entry in P2
    input  wire                    lk_en,
    input  wire [       IDX_W-1:0] lk_index,
    output wire [`KX_TG_TAG_W-1:0] lk_tag,
    output wire                    lk_valid,
    output wire [`KX_TG_CTR_W-1:0] lk_ctr,
    output wire                    lk_useful,
    output wire [`KX_TG_GEN_W-1:0] lk_gen,

    // Commit read, same cycle
    input  wire [       IDX_W-1:0] cr_index,
    output wire                    cr_valid,
    output wire [`KX_TG_CTR_W-1:0] cr_ctr,
    output wire                    cr_useful,
    output wire [`KX_TG_GEN_W-1:0] cr_gen,

    // Commit write of one entry, with the tag on an allocation
    input wire                    wr_en,
    input wire [       IDX_W-1:0] wr_index,
    input wire                    wr_valid,
    input wire [`KX_TG_CTR_W-1:0] wr_ctr,
    input wire                    wr_useful,
    input wire [`KX_TG_GEN_W-1:0] wr_gen,
    input wire                    wr_tag_en,
    input wire [`KX_TG_TAG_W-1:0] wr_tag
);

  // --------------------------------------------------------------------------
  // Entry layout
  // --------------------------------------------------------------------------
  localparam ENTRIES = 1 << IDX_W;
  localparam TAG_W = `KX_TG_TAG_W;
  localparam CTR_W = `KX_TG_CTR_W;
  localparam GEN_W = `KX_TG_GEN_W;

  // Flop fields of one entry, valid at bit 0
  localparam VALID_BIT = 0;
  localparam CTR_LSB = 1;
  localparam USEFUL_BIT = CTR_LSB + CTR_W;
  localparam GEN_LSB = USEFUL_BIT + 1;
  localparam ENTRY_W = GEN_LSB + GEN_W;

  // Index decode in two halves, so each entry needs one AND of two lines
  localparam LOW_W = IDX_W / 2;
  localparam HIGH_W = IDX_W - LOW_W;
  localparam LOW_LINES = 1 << LOW_W;
  localparam HIGH_LINES = 1 << HIGH_W;

  // --------------------------------------------------------------------------
  // Entry flops
  // --------------------------------------------------------------------------
  reg [ENTRY_W-1:0] entry_reg[0:ENTRIES-1];

  wire [ENTRY_W-1:0] wr_entry = {wr_gen, wr_useful, wr_ctr, wr_valid};

  wire [LOW_LINES-1:0] wr_low_sel;
  wire [HIGH_LINES-1:0] wr_high_sel;

  genvar line;
  generate
    for (line = 0; line < LOW_LINES; line = line + 1) begin : g_low_sel
      assign wr_low_sel[line] = (wr_index[0+:LOW_W] == line);
    end

    for (line = 0; line < HIGH_LINES; line = line + 1) begin : g_high_sel
      assign wr_high_sel[line] = wr_en && (wr_index[LOW_W+:HIGH_W] == line);
    end
  endgenerate

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      localparam LOW = entry & (LOW_LINES - 1);
      localparam HIGH = entry >> LOW_W;

      wire entry_write = wr_high_sel[HIGH] && wr_low_sel[LOW];

      always @(posedge clk) begin
        if (!rst_n) begin
          entry_reg[entry] <= {ENTRY_W{1'b0}};
        end else if (entry_write) begin
          entry_reg[entry] <= wr_entry;
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Read ports
  // --------------------------------------------------------------------------
  // Each port decodes its index to one select line per entry and ORs the
  // selected bits of every field plane, which maps to fewer cells than a
  // multiplexer tree per bit.
  wire [ENTRY_W*ENTRIES-1:0] plane;

  wire [ENTRIES-1:0] lk_sel;
  wire [ENTRIES-1:0] cr_sel;

  wire [LOW_LINES-1:0] lk_low_sel;
  wire [HIGH_LINES-1:0] lk_high_sel;
  wire [LOW_LINES-1:0] cr_low_sel;
  wire [HIGH_LINES-1:0] cr_high_sel;

  generate
    for (line = 0; line < LOW_LINES; line = line + 1) begin : g_read_low_sel
      assign lk_low_sel[line] = (lk_index[0+:LOW_W] == line);
      assign cr_low_sel[line] = (cr_index[0+:LOW_W] == line);
    end

    for (line = 0; line < HIGH_LINES; line = line + 1) begin : g_read_high_sel
      assign lk_high_sel[line] = (lk_index[LOW_W+:HIGH_W] == line);
      assign cr_high_sel[line] = (cr_index[LOW_W+:HIGH_W] == line);
    end

    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_read_sel
      localparam LOW = entry & (LOW_LINES - 1);
      localparam HIGH = entry >> LOW_W;

      assign lk_sel[entry] = lk_high_sel[HIGH] && lk_low_sel[LOW];
      assign cr_sel[entry] = cr_high_sel[HIGH] && cr_low_sel[LOW];
    end
  endgenerate

  wire [ENTRY_W-1:0] lk_entry;
  wire [ENTRY_W-1:0] cr_entry;

  genvar field_bit;
  generate
    for (field_bit = 0; field_bit < ENTRY_W; field_bit = field_bit + 1) begin : g_plane
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry_bit
        assign plane[field_bit*ENTRIES+entry] = entry_reg[entry][field_bit];
      end

      assign lk_entry[field_bit] = |(lk_sel & plane[field_bit*ENTRIES+:ENTRIES]);
      assign cr_entry[field_bit] = |(cr_sel & plane[field_bit*ENTRIES+:ENTRIES]);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Lookup
  // --------------------------------------------------------------------------
  reg [ENTRY_W-1:0] lk_entry_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lk_entry_reg <= {ENTRY_W{1'b0}};
    end else if (lk_en) begin
      lk_entry_reg <= lk_entry;
    end
  end

  assign lk_valid  = lk_entry_reg[VALID_BIT];
  assign lk_ctr    = lk_entry_reg[CTR_LSB+:CTR_W];
  assign lk_useful = lk_entry_reg[USEFUL_BIT];
  assign lk_gen    = lk_entry_reg[GEN_LSB+:GEN_W];

  // --------------------------------------------------------------------------
  // Commit read
  // --------------------------------------------------------------------------
  assign cr_valid  = cr_entry[VALID_BIT];
  assign cr_ctr    = cr_entry[CTR_LSB+:CTR_W];
  assign cr_useful = cr_entry[USEFUL_BIT];
  assign cr_gen    = cr_entry[GEN_LSB+:GEN_W];

  // --------------------------------------------------------------------------
  // Tag RAM
  // --------------------------------------------------------------------------
  // A lookup and a tag write never share a cycle, so the address is chosen
  // by the early lookup enable rather than the late tag write enable.
  wire [IDX_W-1:0] ram_addr = lk_en ? lk_index : wr_index;

  kx_tg_ram #(
      .DEPTH(ENTRIES),
      .WIDTH(TAG_W)
  ) u_ram (
      .clk      (clk),
      .ram_ce   (lk_en || wr_tag_en),
      .ram_we   (wr_tag_en),
      .ram_addr (ram_addr),
      .ram_wdata(wr_tag),
      .ram_rdata(lk_tag)
  );

endmodule
