// ============================================================================
// kx_uc_macro_ram.v : Behavioural single-port RAM macro core
// ============================================================================

module kx_uc_macro_ram #(
    parameter WORDS  = 256,
    parameter BITS   = 256,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ce_in,
    input  wire              we_in,
    input  wire [ADDR_W-1:0] addr_in,
    input  wire [  BITS-1:0] wd_in,
    output reg  [  BITS-1:0] rd_out
);

  // Contents start unknown, as after power-up
  reg [BITS-1:0] mem[0:WORDS-1];

  // Write of the whole word
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  // The Liberty file times rd_out from the rising clock edge only (218 ps)
  // and states no value after a write or a cycle with ce_in low. The output
  // therefore turns unknown after every edge that is not a read, so a design
  // that keeps using the read data one cycle later shows up as a mismatch.
  always @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {BITS{1'bx}};
    end
  end

endmodule
