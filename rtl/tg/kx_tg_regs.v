// ============================================================================
// kx_tg_regs.v : APB4 control, status and counters
// ============================================================================

`include "kx_tg_params.vh"

module kx_tg_regs (
    input wire clk,
    input wire rst_n,

    // APB4 slave
    input  wire                           s_apb_psel,
    input  wire                           s_apb_penable,
    input  wire                           s_apb_pwrite,
    input  wire [  `KX_TG_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [  `KX_TG_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [`KX_TG_APB_DATA_W/8-1:0] s_apb_pstrb,
    input  wire [                    2:0] s_apb_pprot,
    output wire                           s_apb_pready,
    output wire [  `KX_TG_APB_DATA_W-1:0] s_apb_prdata,
    output wire                           s_apb_pslverr,

    // Control
    output wire ctrl_en,

    // Status
    input wire [                     `KX_TG_THREADS-1:0] repair,
    input wire                                            stall,
    input wire [`KX_TG_THREADS*`KX_TG_USE_ALT_W-1:0] use_alt,

    // Response events
    input wire                                  rsp_valid,
    input wire                                  rsp_thread,
    input wire [                `KX_TG_SLOTS-1:0] rsp_slot_valid,
    input wire [`KX_TG_SLOTS*`KX_TG_PROV_W-1:0] rsp_provider,
    input wire [                `KX_TG_SLOTS-1:0] rsp_alt,

    // Training events
    input wire                    ev_valid,
    input wire                    ev_thread,
    input wire [`KX_TG_SLOTS-1:0] ev_train,
    input wire [`KX_TG_SLOTS-1:0] ev_misp,
    input wire [`KX_TG_SLOTS-1:0] ev_alloc,
    input wire [`KX_TG_SLOTS-1:0] ev_fail,

    // Redirect events
    input wire [`KX_TG_THREADS-1:0] rdr_take
);

endmodule
