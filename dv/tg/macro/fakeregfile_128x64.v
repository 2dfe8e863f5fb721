// ============================================================================
// fakeregfile_128x64.v : Simulation model of the ASAP7 128x64 register file
// ============================================================================

module fakeregfile_128x64 (
    // Read port
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out,

    // Write port
    input wire        wclk,
    input wire        wen_in,
    input wire [ 6:0] waddr_in,
    input wire [63:0] wdata_in,
    input wire [63:0] wmask_in
);

  localparam WORDS = 128;

  reg     [63:0] mem  [0:WORDS-1];
  integer        word;

  // --------------------------------------------------------------------------
  // Contents at start
  // --------------------------------------------------------------------------
  // The register file has no reset, so every word starts random.
  initial begin
    for (word = 0; word < WORDS; word = word + 1) begin
      mem[word] = {$random, $random};
    end
  end

  // --------------------------------------------------------------------------
  // Write port
  // --------------------------------------------------------------------------
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // --------------------------------------------------------------------------
  // Read port
  // --------------------------------------------------------------------------
  // Read data follows the clock edge that samples the address, as the
  // Liberty file times it. A read of the word written at the same edge, or a
  // cycle without a read, leaves rdata_out unknown, because the Liberty file
  // defines neither. The collision check assumes that rclk and wclk are one
  // clock.
  always @(posedge rclk) begin
    if (ren_in && wen_in && (raddr_in == waddr_in)) begin
      rdata_out <= {64{1'bx}};
    end else if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= {64{1'bx}};
    end
  end

endmodule
