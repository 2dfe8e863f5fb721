// ============================================================================
// kx_tg_ram.v : Single-port tag RAM wrapper
// ============================================================================

module kx_tg_ram #(
    parameter DEPTH = 256,
    parameter WIDTH = 12
) (
    input wire clk,

    input  wire                     ram_ce,
    input  wire                     ram_we,
    input  wire [$clog2(DEPTH)-1:0] ram_addr,
    input  wire [        WIDTH-1:0] ram_wdata,
    output wire [        WIDTH-1:0] ram_rdata
);

`ifdef KX_TG_MACRO

  // --------------------------------------------------------------------------
  // ASAP7 macro
  // --------------------------------------------------------------------------
  // One entry per 32-bit word. The macro has no write mask, so the spare bits
  // are written as zero, and a bank smaller than 256 entries keeps the top
  // address bits at zero.
  localparam ADDR_W = $clog2(DEPTH);
  localparam MACRO_DEPTH = 256;
  localparam MACRO_ADDR_W = 8;
  localparam MACRO_W = 32;

  wire [MACRO_ADDR_W-1:0] macro_addr;
  wire [     MACRO_W-1:0] macro_wdata;
  wire [     MACRO_W-1:0] macro_rdata;

  generate
    if ((DEPTH <= MACRO_DEPTH) && (WIDTH <= MACRO_W)) begin : g_macro
      if (DEPTH < MACRO_DEPTH) begin : g_pad_addr
        assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, ram_addr};
      end else begin : g_full_addr
        assign macro_addr = ram_addr;
      end

      if (WIDTH < MACRO_W) begin : g_pad_data
        assign macro_wdata = {{(MACRO_W - WIDTH) {1'b0}}, ram_wdata};
      end else begin : g_full_data
        assign macro_wdata = ram_wdata;
      end

      fakeram7_256x32 u_macro (
          .clk    (clk),
          .ce_in  (ram_ce),
          .we_in  (ram_we),
          .addr_in(macro_addr),
          .wd_in  (macro_wdata),
          .rd_out (macro_rdata)
      );
    end else begin : g_macro_none
      // No macro of this shape, so the build stops at this missing module.
      kx_tg_ram_no_macro_for_this_shape u_none ();
    end
  endgenerate

  assign ram_rdata = macro_rdata[WIDTH-1:0];

`else

  // --------------------------------------------------------------------------
  // Behavioural model
  // --------------------------------------------------------------------------
  // The array is not reset. A tag is used only with a valid entry, whose
  // allocation wrote it.
  reg [WIDTH-1:0] mem       [0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  always @(posedge clk) begin
    if (ram_ce) begin
      if (ram_we) begin
        mem[ram_addr] <= ram_wdata;
      end else begin
        rdata_reg <= mem[ram_addr];
      end
    end
  end

  assign ram_rdata = rdata_reg;

`endif

endmodule
