// ============================================================================
// kx_regs.v : APB4 control, status and counter registers
// ============================================================================

`include "kx_params.vh"

module kx_regs #(
    parameter LOG_DEPTH = `KX_LOG_DEPTH
) (
    input wire clk,
    input wire rst_n,

    // APB4 slave
    input  wire                        s_apb_psel,
    input  wire                        s_apb_penable,
    input  wire                        s_apb_pwrite,
    input  wire [  `KX_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [  `KX_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [`KX_APB_DATA_W/8-1:0] s_apb_pstrb,
    input  wire [                 2:0] s_apb_pprot,
    output wire [  `KX_APB_DATA_W-1:0] s_apb_prdata,
    output wire                        s_apb_pready,
    output wire                        s_apb_pslverr,

    // Control fields
    output wire                     ctrl_en,
    output wire [  `KX_THREADS-1:0] ctrl_ovr_en,
    output wire                     ctrl_train_en,
    output wire [  `KX_THREADS-1:0] ctrl_active,
    output wire [`KX_THREADS*3-1:0] quota,
    output wire [              2:0] conf_limit,
    output wire [              3:0] tok_depth,
    output wire [              7:0] tok_refill,
    output wire                     tok_wr,
    output wire [  `KX_THREADS-1:0] mode_flush,

    // Domain registers in kx_iso
    output wire [          `KX_THREADS-1:0] dom_we,
    output wire [`KX_THREADS*`KX_DOM_W-1:0] dom_wdata,
    input  wire [`KX_THREADS*`KX_DOM_W-1:0] dom_reg,

    // Status sources
    input wire                                       rewind_busy,
    input wire [                    `KX_THREADS-1:0] pending,
    input wire [`KX_THREADS*$clog2(LOG_DEPTH+1)-1:0] log_occ,
    input wire [                      `KX_LANES-1:0] t1_orphan,
    input wire [          `KX_THREADS*`KX_USE_W-1:0] useful,
    input wire [                  `KX_THREADS*9-1:0] occupancy,

    // Counter increments from T2
    input wire [`KX_THREADS*2-1:0] ovr_inc,
    input wire [`KX_THREADS*2-1:0] ovr_ok_inc
);

  // --------------------------------------------------------------------------
  // Map and fields
  // --------------------------------------------------------------------------
  localparam LOG_CNT_W = $clog2(LOG_DEPTH + 1);
  localparam DATA_W = `KX_APB_DATA_W;
  localparam WORD_W = `KX_APB_ADDR_W - 2;
  localparam COUNT_W = 32;

  localparam [`KX_APB_ADDR_W-1:0] ADDR_ID = `KX_REG_ID;
  localparam [`KX_APB_ADDR_W-1:0] ADDR_CTRL = `KX_REG_CTRL;
  localparam [`KX_APB_ADDR_W-1:0] ADDR_QUOTA = `KX_REG_QUOTA;
  localparam [`KX_APB_ADDR_W-1:0] ADDR_TOKEN = `KX_REG_TOKEN;
  localparam [`KX_APB_ADDR_W-1:0] ADDR_DOMAIN = `KX_REG_DOMAIN;
  localparam [`KX_APB_ADDR_W-1:0] ADDR_STATUS = `KX_REG_STATUS;
  localparam [`KX_APB_ADDR_W-1:0] ADDR_USEFUL = `KX_REG_USEFUL;
  localparam [`KX_APB_ADDR_W-1:0] ADDR_OCCUPANCY = `KX_REG_OCCUPANCY;
  localparam [`KX_APB_ADDR_W-1:0] ADDR_OVR_CNT0 = `KX_REG_OVR_CNT0;
  localparam [`KX_APB_ADDR_W-1:0] ADDR_OVR_CNT1 = `KX_REG_OVR_CNT1;
  localparam [`KX_APB_ADDR_W-1:0] ADDR_OVR_OK0 = `KX_REG_OVR_OK0;
  localparam [`KX_APB_ADDR_W-1:0] ADDR_OVR_OK1 = `KX_REG_OVR_OK1;

  localparam [DATA_W-1:0] ID_VALUE = `KX_ID_VALUE;
  localparam [DATA_W-1:0] CTRL_RESET = `KX_CTRL_RESET;
  localparam [DATA_W-1:0] QUOTA_RESET = `KX_QUOTA_RESET;
  localparam [DATA_W-1:0] TOKEN_RESET = `KX_TOKEN_RESET;

  localparam CTRL_W = 6;
  localparam CTRL_EN = 0;
  localparam CTRL_OVR_EN_LSB = 1;
  localparam CTRL_TRAIN_EN = 3;
  localparam CTRL_ACTIVE_LSB = 4;
  localparam QUOTA_W = 3;
  localparam Q0_LSB = 0;
  localparam Q1_LSB = 4;
  localparam LIMIT_LSB = 8;
  localparam DEPTH_W = 4;
  localparam DEPTH_LSB = 0;
  localparam REFILL_W = 8;
  localparam REFILL_LSB = 8;
  localparam OCC_FIELD_W = 7;
  localparam ORPHAN_W = 8;
  localparam [ORPHAN_W-1:0] ORPHAN_MAX = {ORPHAN_W{1'b1}};
  localparam COUNT_HOLD = 2'd2;
  localparam [QUOTA_W-1:0] QUOTA_FULL = `KX_WAYS;

  function [QUOTA_W-1:0] kx_quota_cap;
    input [QUOTA_W-1:0] value;
    begin
      kx_quota_cap = (value > QUOTA_FULL) ? QUOTA_FULL : value;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Reset release
  // --------------------------------------------------------------------------
  // Accesses are ignored in the first cycle after reset, like every input.
  reg live_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= 1'b0;
    end else begin
      live_reg <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Access decode
  // --------------------------------------------------------------------------
  wire [WORD_W-1:0] word = s_apb_paddr[`KX_APB_ADDR_W-1:2];

  wire sel_id = (word == ADDR_ID[`KX_APB_ADDR_W-1:2]);
  wire sel_ctrl = (word == ADDR_CTRL[`KX_APB_ADDR_W-1:2]);
  wire sel_quota = (word == ADDR_QUOTA[`KX_APB_ADDR_W-1:2]);
  wire sel_token = (word == ADDR_TOKEN[`KX_APB_ADDR_W-1:2]);
  wire sel_domain = (word == ADDR_DOMAIN[`KX_APB_ADDR_W-1:2]);
  wire sel_status = (word == ADDR_STATUS[`KX_APB_ADDR_W-1:2]);
  wire sel_useful = (word == ADDR_USEFUL[`KX_APB_ADDR_W-1:2]);
  wire sel_occupancy = (word == ADDR_OCCUPANCY[`KX_APB_ADDR_W-1:2]);
  wire sel_ovr_cnt0 = (word == ADDR_OVR_CNT0[`KX_APB_ADDR_W-1:2]);
  wire sel_ovr_cnt1 = (word == ADDR_OVR_CNT1[`KX_APB_ADDR_W-1:2]);
  wire sel_ovr_ok0 = (word == ADDR_OVR_OK0[`KX_APB_ADDR_W-1:2]);
  wire sel_ovr_ok1 = (word == ADDR_OVR_OK1[`KX_APB_ADDR_W-1:2]);

  wire mapped = sel_id | sel_ctrl | sel_quota | sel_token | sel_domain | sel_status |
                sel_useful | sel_occupancy | sel_ovr_cnt0 | sel_ovr_cnt1 | sel_ovr_ok0 |
                sel_ovr_ok1;

  wire access = s_apb_psel && s_apb_penable;
  wire write = access && s_apb_pwrite && mapped && live_reg;
  wire read = access && !s_apb_pwrite && mapped;
  wire any_strobe = |s_apb_pstrb;

  // --------------------------------------------------------------------------
  // CTRL
  // --------------------------------------------------------------------------
  reg  [CTRL_W-1:0] ctrl_reg;
  wire [CTRL_W-1:0] ctrl_next = (write && sel_ctrl && s_apb_pstrb[0]) ? s_apb_pwdata[CTRL_W-1:0]
                                                                      : ctrl_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_reg <= CTRL_RESET[CTRL_W-1:0];
    end else begin
      ctrl_reg <= ctrl_next;
    end
  end

  assign ctrl_en       = ctrl_reg[CTRL_EN];
  assign ctrl_ovr_en   = ctrl_reg[CTRL_OVR_EN_LSB+:`KX_THREADS];
  assign ctrl_train_en = ctrl_reg[CTRL_TRAIN_EN];
  assign ctrl_active   = ctrl_reg[CTRL_ACTIVE_LSB+:`KX_THREADS];

  // --------------------------------------------------------------------------
  // QUOTA
  // --------------------------------------------------------------------------
  reg  [QUOTA_W-1:0] quota0_reg;
  reg  [QUOTA_W-1:0] quota1_reg;
  reg  [QUOTA_W-1:0] conf_limit_reg;

  wire               quota_we = write && sel_quota && s_apb_pstrb[0];
  wire               limit_we = write && sel_quota && s_apb_pstrb[1];
  wire [QUOTA_W-1:0] quota0_next = quota_we ? s_apb_pwdata[Q0_LSB+:QUOTA_W] : quota0_reg;
  wire [QUOTA_W-1:0] quota1_next = quota_we ? s_apb_pwdata[Q1_LSB+:QUOTA_W] : quota1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      quota0_reg     <= QUOTA_RESET[Q0_LSB+:QUOTA_W];
      quota1_reg     <= QUOTA_RESET[Q1_LSB+:QUOTA_W];
      conf_limit_reg <= QUOTA_RESET[LIMIT_LSB+:QUOTA_W];
    end else begin
      quota0_reg <= quota0_next;
      quota1_reg <= quota1_next;
      if (limit_we) begin
        conf_limit_reg <= s_apb_pwdata[LIMIT_LSB+:QUOTA_W];
      end
    end
  end

  assign quota      = {quota1_reg, quota0_reg};
  assign conf_limit = conf_limit_reg;

  // --------------------------------------------------------------------------
  // Mode-change flush
  // --------------------------------------------------------------------------
  // The next-state values equal the current ones unless a CTRL or QUOTA
  // write completes, so the compare needs no address qualifier.
  wire [`KX_THREADS-1:0] active_now = ctrl_reg[CTRL_ACTIVE_LSB+:`KX_THREADS];
  wire [`KX_THREADS-1:0] active_next = ctrl_next[CTRL_ACTIVE_LSB+:`KX_THREADS];

  wire [QUOTA_W-1:0] eff_quota0_now = active_now[1] ? kx_quota_cap(quota0_reg) : QUOTA_FULL;
  wire [QUOTA_W-1:0] eff_quota1_now = active_now[0] ? kx_quota_cap(quota1_reg) : QUOTA_FULL;
  wire [QUOTA_W-1:0] eff_quota0_next = active_next[1] ? kx_quota_cap(quota0_next) : QUOTA_FULL;
  wire [QUOTA_W-1:0] eff_quota1_next = active_next[0] ? kx_quota_cap(quota1_next) : QUOTA_FULL;

  wire [`KX_THREADS-1:0] quota_drop = {
    eff_quota1_next < eff_quota1_now, eff_quota0_next < eff_quota0_now
  };
  wire [`KX_THREADS-1:0] mode_flush_next = (active_now & ~active_next) | quota_drop;

  reg [`KX_THREADS-1:0] mode_flush_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mode_flush_reg <= {`KX_THREADS{1'b0}};
    end else begin
      mode_flush_reg <= mode_flush_next;
    end
  end

  assign mode_flush = mode_flush_reg;

  // --------------------------------------------------------------------------
  // TOKEN
  // --------------------------------------------------------------------------
  reg [ DEPTH_W-1:0] tok_depth_reg;
  reg [REFILL_W-1:0] tok_refill_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tok_depth_reg  <= TOKEN_RESET[DEPTH_LSB+:DEPTH_W];
      tok_refill_reg <= TOKEN_RESET[REFILL_LSB+:REFILL_W];
    end else if (write && sel_token) begin
      if (s_apb_pstrb[0]) begin
        tok_depth_reg <= s_apb_pwdata[DEPTH_LSB+:DEPTH_W];
      end
      if (s_apb_pstrb[1]) begin
        tok_refill_reg <= s_apb_pwdata[REFILL_LSB+:REFILL_W];
      end
    end
  end

  // tok_wr is asserted in the access cycle, one cycle before tok_depth and
  // tok_refill hold the written values.
  assign tok_depth  = tok_depth_reg;
  assign tok_refill = tok_refill_reg;
  assign tok_wr     = write && sel_token && any_strobe;

  // --------------------------------------------------------------------------
  // DOMAIN
  // --------------------------------------------------------------------------
  assign dom_we     = {`KX_THREADS{write && sel_domain && s_apb_pstrb[0]}};
  assign dom_wdata  = s_apb_pwdata[`KX_THREADS*`KX_DOM_W-1:0];

  // --------------------------------------------------------------------------
  // STATUS
  // --------------------------------------------------------------------------
  reg  [ORPHAN_W-1:0] orphan_reg;
  wire [  ORPHAN_W:0] orphan_sum = {1'b0, orphan_reg} + t1_orphan[0] + t1_orphan[1];

  always @(posedge clk) begin
    if (!rst_n) begin
      orphan_reg <= {ORPHAN_W{1'b0}};
    end else if (orphan_sum[ORPHAN_W]) begin
      orphan_reg <= ORPHAN_MAX;
    end else begin
      orphan_reg <= orphan_sum[ORPHAN_W-1:0];
    end
  end

  wire [OCC_FIELD_W-1:0] occ0;
  wire [OCC_FIELD_W-1:0] occ1;

  generate
    if (LOG_CNT_W < OCC_FIELD_W) begin : g_occ_pad
      assign occ0 = {{(OCC_FIELD_W - LOG_CNT_W) {1'b0}}, log_occ[0+:LOG_CNT_W]};
      assign occ1 = {{(OCC_FIELD_W - LOG_CNT_W) {1'b0}}, log_occ[LOG_CNT_W+:LOG_CNT_W]};
    end else begin : g_occ_full
      assign occ0 = log_occ[0+:OCC_FIELD_W];
      assign occ1 = log_occ[LOG_CNT_W+:OCC_FIELD_W];
    end
  endgenerate

  wire [DATA_W-1:0] status_word = {orphan_reg, 1'b0, occ1, 1'b0, occ0, 5'd0, pending, rewind_busy};

  // --------------------------------------------------------------------------
  // Override counters
  // --------------------------------------------------------------------------
  // A clear drops the increments of its own cycle and the next two, because
  // those come from commits accepted up to the clear.
  wire [3:0] count_clear = {4{write && any_strobe}} &
                           {sel_ovr_ok1, sel_ovr_ok0, sel_ovr_cnt1, sel_ovr_cnt0};
  wire [7:0] count_inc = {ovr_ok_inc, ovr_inc};

  reg [4*COUNT_W-1:0] count_reg;
  reg [4*2-1:0] hold_reg;

  genvar counter;
  generate
    for (counter = 0; counter < 4; counter = counter + 1) begin : g_count
      wire [1:0] hold = hold_reg[counter*2+:2];
      wire [COUNT_W-1:0] count = count_reg[counter*COUNT_W+:COUNT_W];
      wire [COUNT_W-1:0] count_sum = count + {{(COUNT_W - 2) {1'b0}}, count_inc[counter*2+:2]};

      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg[counter*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
          hold_reg[counter*2+:2]              <= 2'd0;
        end else if (count_clear[counter]) begin
          count_reg[counter*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
          hold_reg[counter*2+:2]              <= COUNT_HOLD;
        end else if (hold != 2'd0) begin
          hold_reg[counter*2+:2] <= hold - 2'd1;
        end else begin
          count_reg[counter*COUNT_W+:COUNT_W] <= count_sum;
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------
  reg [DATA_W-1:0] read_word;

  always @(*) begin
    read_word = {DATA_W{1'b0}};
    case (1'b1)
      sel_id:        read_word = ID_VALUE;
      sel_ctrl:      read_word = {{(DATA_W - CTRL_W) {1'b0}}, ctrl_reg};
      sel_quota:     read_word = {21'd0, conf_limit_reg, 1'b0, quota1_reg, 1'b0, quota0_reg};
      sel_token:     read_word = {16'd0, tok_refill_reg, 4'd0, tok_depth_reg};
      sel_domain:    read_word = {24'd0, dom_reg};
      sel_status:    read_word = status_word;
      sel_useful:    read_word = {16'd0, useful};
      sel_occupancy: read_word = {7'd0, occupancy[9+:9], 7'd0, occupancy[0+:9]};
      sel_ovr_cnt0:  read_word = count_reg[0*COUNT_W+:COUNT_W];
      sel_ovr_cnt1:  read_word = count_reg[1*COUNT_W+:COUNT_W];
      sel_ovr_ok0:   read_word = count_reg[2*COUNT_W+:COUNT_W];
      sel_ovr_ok1:   read_word = count_reg[3*COUNT_W+:COUNT_W];
      default:       read_word = {DATA_W{1'b0}};
    endcase
  end

  assign s_apb_prdata  = read ? read_word : {DATA_W{1'b0}};
  assign s_apb_pready  = 1'b1;
  assign s_apb_pslverr = access && !mapped;

endmodule
