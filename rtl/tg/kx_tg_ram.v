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

endmodule
