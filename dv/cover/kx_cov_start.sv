// ============================================================================
// kx_cov_start.sv : Toggle counts start at the end of reset
// ============================================================================

// Every flop starts from a random value, and its reset would count as a
// toggle of each bit that started at 1. The counts are therefore cleared in
// the first cycle after the first reset, so that only toggles of operation
// are counted.
module kx_cov_start (
    input logic clk,
    input logic rst_n
);
  import "DPI-C" context function void kx_cov_zero();

  bit started = 1'b0;

  always @(posedge clk) begin
    if (rst_n && !started) begin
      started <= 1'b1;
      kx_cov_zero();
    end
  end
endmodule

bind kx_top kx_cov_start u_cov_start (
    .clk  (clk),
    .rst_n(rst_n)
);
