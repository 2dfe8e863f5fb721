// ============================================================================
// fakeram7_256x32.v : Simulation model of the ASAP7 256x32 RAM macro
// ============================================================================

module fakeram7_256x32 (
    input wire clk,

    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [31:0] wd_in,
    output reg  [31:0] rd_out
);

  localparam WORDS = 256;

  reg     [31:0] mem  [0:WORDS-1];
  integer        word;

  // --------------------------------------------------------------------------
  // Contents at start
  // --------------------------------------------------------------------------
  // The macro has no reset, so every word starts random.
  initial begin
    for (word = 0; word < WORDS; word = word + 1) begin
      mem[word] = $random;
    end
  end

  // --------------------------------------------------------------------------
  // Port
  // --------------------------------------------------------------------------
  // The Liberty file times rd_out from the clock edge that samples the
  // address. It defines no read data for a write or an idle cycle, so both
  // leave rd_out unknown.
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out       <= {32{1'bx}};
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {32{1'bx}};
    end
  end

endmodule
