// ============================================================================
// kx_params.vh : Kalix-LP shared sizes, widths and field codes
// ============================================================================

`ifndef KX_PARAMS_VH
`define KX_PARAMS_VH

// Verible does not align macro values, so the tables below are left out of
// formatting to keep their columns.
// verilog_format: off

// ----------------------------------------------------------------------------
// Default sizes (overridden as parameters of kx_top for formal and layout)
// ----------------------------------------------------------------------------
`define KX_SETS            64
`define KX_WAYS            4
`define KX_FTQ_DEPTH       48
`define KX_LOG_DEPTH       96
`define KX_LOG_BANKS       8

// ----------------------------------------------------------------------------
// Fixed field widths
// ----------------------------------------------------------------------------
`define KX_THREADS         2
`define KX_SLOTS           2
`define KX_LANES           2
`define KX_WAY_W           2
`define KX_TAG_W           12
`define KX_CNT_W           14
`define KX_CNT_MAX         14'd16383
`define KX_CONF_W          3
`define KX_CONF_MAX        3'd7
`define KX_AGE_W           3
`define KX_AGE_MAX         3'd7
`define KX_AGE_INIT        3'd3
`define KX_DOM_W           4
`define KX_GEN_W           1
`define KX_USE_W           8
`define KX_MCONF_W         2
`define KX_BLK_W           34
`define KX_OFF_W           4
`define KX_PC_W            38
`define KX_PC_LSB          1
`define KX_SET_PC_LSB      2
`define KX_TAG_PC_LSB      8
`define KX_PC_MSB          38

// ----------------------------------------------------------------------------
// Flush kinds
// ----------------------------------------------------------------------------
`define KX_FLUSH_THREAD    2'd0
`define KX_FLUSH_DOMAIN    2'd1
`define KX_FLUSH_ALL       2'd2

// ----------------------------------------------------------------------------
// Register map (byte addresses)
// ----------------------------------------------------------------------------
`define KX_APB_ADDR_W      12
`define KX_APB_DATA_W      32
`define KX_REG_ID          12'h000
`define KX_REG_CTRL        12'h004
`define KX_REG_QUOTA       12'h008
`define KX_REG_TOKEN       12'h00C
`define KX_REG_DOMAIN      12'h010
`define KX_REG_STATUS      12'h014
`define KX_REG_USEFUL      12'h018
`define KX_REG_OCCUPANCY   12'h01C
`define KX_REG_OVR_CNT0    12'h020
`define KX_REG_OVR_CNT1    12'h024
`define KX_REG_OVR_OK0     12'h028
`define KX_REG_OVR_OK1     12'h02C
`define KX_REG_DBG_INDEX   12'h030
`define KX_REG_DBG_ENTRY   12'h034
`define KX_REG_DBG_TRIP    12'h038
`define KX_REG_DBG_COUNT   12'h03C

`define KX_ID_VALUE        32'h4B58_0100
`define KX_CTRL_RESET      32'h0000_003F
`define KX_QUOTA_RESET     32'h0000_0422
`define KX_TOKEN_RESET     32'h0000_0804
`define KX_DOMAIN_RESET    32'h0000_0000

// ----------------------------------------------------------------------------
// Debug read
// ----------------------------------------------------------------------------
`define KX_DBG_WAIT        16

// verilog_format: on

`endif
