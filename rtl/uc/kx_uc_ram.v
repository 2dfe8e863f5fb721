// ============================================================================
// kx_uc_ram.v : Single-port micro-op data RAM wrapper
// ============================================================================

module kx_uc_ram #(
    parameter DEPTH = 256,
    parameter WIDTH = 417
) (
    input wire clk,

    input  wire                     ram_ce,
    input  wire                     ram_we,
    input  wire [$clog2(DEPTH)-1:0] ram_addr,
    input  wire [        WIDTH-1:0] ram_wdata,
    output wire [        WIDTH-1:0] ram_rdata
);

`ifdef KX_UC_RAM_MACRO

  // --------------------------------------------------------------------------
  // ASAP7 macros
  // --------------------------------------------------------------------------
  // Two 256-bit macros side by side hold one word. They have no write mask,
  // so every write stores the whole word, and the upper macro's spare bits
  // are written as zero.
  localparam MACRO_W = 256;
  localparam PAD_W = 2 * MACRO_W - WIDTH;

  wire [2*MACRO_W-1:0] macro_wdata = {{PAD_W{1'b0}}, ram_wdata};
  wire [2*MACRO_W-1:0] macro_rdata;

  generate
    if ((DEPTH == 256) && (WIDTH <= 2 * MACRO_W)) begin : g_macro_256
      fakeram7_256x256 u_low (
          .clk    (clk),
          .ce_in  (ram_ce),
          .we_in  (ram_we),
          .addr_in(ram_addr),
          .wd_in  (macro_wdata[0+:MACRO_W]),
          .rd_out (macro_rdata[0+:MACRO_W])
      );

      fakeram7_256x256 u_high (
          .clk    (clk),
          .ce_in  (ram_ce),
          .we_in  (ram_we),
          .addr_in(ram_addr),
          .wd_in  (macro_wdata[MACRO_W+:MACRO_W]),
          .rd_out (macro_rdata[MACRO_W+:MACRO_W])
      );
    end else if ((DEPTH == 64) && (WIDTH <= 2 * MACRO_W)) begin : g_macro_64
      fakeram7_64x256 u_low (
          .clk    (clk),
          .ce_in  (ram_ce),
          .we_in  (ram_we),
          .addr_in(ram_addr),
          .wd_in  (macro_wdata[0+:MACRO_W]),
          .rd_out (macro_rdata[0+:MACRO_W])
      );

      fakeram7_64x256 u_high (
          .clk    (clk),
          .ce_in  (ram_ce),
          .we_in  (ram_we),
          .addr_in(ram_addr),
          .wd_in  (macro_wdata[MACRO_W+:MACRO_W]),
          .rd_out (macro_rdata[MACRO_W+:MACRO_W])
      );
    end else begin : g_macro_none
      // No macro of this shape, so the build stops at this missing module.
      kx_uc_ram_no_macro_for_this_depth u_none ();
    end
  endgenerate

  assign ram_rdata = macro_rdata[WIDTH-1:0];

`else

  // --------------------------------------------------------------------------
  // Behavioural model
  // --------------------------------------------------------------------------
  // The array is not reset, because a word is read only for a valid line,
  // which was written first.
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
