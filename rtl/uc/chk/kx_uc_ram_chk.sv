// ============================================================================
// kx_uc_ram_chk.sv : Data RAM port checker
// ============================================================================

module kx_uc_ram_chk #(
    parameter DEPTH = 256,
    parameter WIDTH = 417
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     ram_ce,
    input logic                     ram_we,
    input logic [$clog2(DEPTH)-1:0] ram_addr,
    input logic [        WIDTH-1:0] ram_wdata,
    input logic [        WIDTH-1:0] ram_rdata
);

  // --------------------------------------------------------------------------
  // Known controls
  // --------------------------------------------------------------------------
  a_ce_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ram_ce));

  a_access_known :
  assert property (@(posedge clk) disable iff (!rst_n) ram_ce |-> !$isunknown({ram_we, ram_addr}));

  a_write_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) (ram_ce && ram_we) |-> !$isunknown(
      ram_wdata
  ));

  // --------------------------------------------------------------------------
  // Reads of written words
  // --------------------------------------------------------------------------
  // The RAM is not cleared, so a read is of a word written since reset, and
  // its data is known in the next cycle.
  logic [DEPTH-1:0] written_q;
  logic             read_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q <= '0;
      read_q    <= 1'b0;
    end else begin
      if (ram_ce && ram_we) begin
        written_q[ram_addr] <= 1'b1;
      end
      read_q <= ram_ce && !ram_we;
    end
  end

  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n) (ram_ce && !ram_we) |-> written_q[ram_addr]);

  a_read_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) read_q |-> !$isunknown(ram_rdata));

endmodule

// The wrapper has no reset, so the checker is bound where the RAM is placed.
bind kx_uc_top kx_uc_ram_chk #(
    .DEPTH(LINES),
    .WIDTH(WORD_W)
) u_kx_uc_ram_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .ram_ce   (ram_ce),
    .ram_we   (ram_we),
    .ram_addr (ram_addr),
    .ram_wdata(ram_wdata),
    .ram_rdata(ram_rdata)
);
