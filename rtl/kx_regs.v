// ============================================================================
// kx_regs.v : APB4 control, status and counter registers
// ============================================================================

`include "kx_params.vh"

module kx_regs #(
    parameter SETS      = `KX_SETS,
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
    input wire [`KX_THREADS*2-1:0] ovr_ok_inc,

    // Debug read
    output wire [       $clog2(SETS)+`KX_WAY_W-1:0] dbg_entry,
    output wire                                     dbg_hold,
    input  wire                                     p1_busy,
    input  wire [                    `KX_LANES-1:0] tr_commit,
    input  wire [           `KX_LANES*`KX_WAYS-1:0] tr_valid,
    input  wire [           `KX_LANES*`KX_WAYS-1:0] tr_thread,
    input  wire [ `KX_LANES*`KX_WAYS*`KX_DOM_W-1:0] tr_domain,
    input  wire [ `KX_LANES*`KX_WAYS*`KX_TAG_W-1:0] tr_tag,
    input  wire [           `KX_LANES*`KX_WAYS-1:0] tr_dir,
    input  wire [ `KX_LANES*`KX_WAYS*`KX_CNT_W-1:0] tr_trip,
    input  wire [`KX_LANES*`KX_WAYS*`KX_CONF_W-1:0] tr_conf,
    input  wire [           `KX_LANES*`KX_WAYS-1:0] tr_gen,
    input  wire [ `KX_LANES*`KX_WAYS*`KX_AGE_W-1:0] tr_age,
    input  wire [          `KX_LANES*`KX_CNT_W-1:0] t1_commit_count,
    input  wire [ `KX_SLOTS*`KX_WAYS*`KX_CNT_W-1:0] cr_spec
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
  localparam [`KX_APB_ADDR_W-1:0] ADDR_DBG_INDEX = `KX_REG_DBG_INDEX;
  localparam [`KX_APB_ADDR_W-1:0] ADDR_DBG_ENTRY = `KX_REG_DBG_ENTRY;
  localparam [`KX_APB_ADDR_W-1:0] ADDR_DBG_TRIP = `KX_REG_DBG_TRIP;
  localparam [`KX_APB_ADDR_W-1:0] ADDR_DBG_COUNT = `KX_REG_DBG_COUNT;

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
  localparam WAYS = `KX_WAYS;
  localparam WAY_W = `KX_WAY_W;
  localparam ENTRY_W = $clog2(SETS) + WAY_W;
  localparam DOM_W = `KX_DOM_W;
  localparam TAG_W = `KX_TAG_W;
  localparam CNT_W = `KX_CNT_W;
  localparam CONF_W = `KX_CONF_W;
  localparam AGE_W = `KX_AGE_W;
  localparam DBG_WAIT = `KX_DBG_WAIT;
  localparam WAIT_W = $clog2(DBG_WAIT + 1);
  localparam [WAIT_W-1:0] WAIT_LAST = DBG_WAIT - 1;
  localparam [QUOTA_W-1:0] QUOTA_FULL = `KX_WAYS;

  function automatic [QUOTA_W-1:0] kx_quota_cap;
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
  wire sel_dbg_index = (word == ADDR_DBG_INDEX[`KX_APB_ADDR_W-1:2]);
  wire sel_dbg_entry = (word == ADDR_DBG_ENTRY[`KX_APB_ADDR_W-1:2]);
  wire sel_dbg_trip = (word == ADDR_DBG_TRIP[`KX_APB_ADDR_W-1:2]);
  wire sel_dbg_count = (word == ADDR_DBG_COUNT[`KX_APB_ADDR_W-1:2]);

  wire mapped = sel_id | sel_ctrl | sel_quota | sel_token | sel_domain | sel_status |
                sel_useful | sel_occupancy | sel_ovr_cnt0 | sel_ovr_cnt1 | sel_ovr_ok0 |
                sel_ovr_ok1 | sel_dbg_index | sel_dbg_entry | sel_dbg_trip | sel_dbg_count;

  wire access = s_apb_psel && s_apb_penable;
  wire write = access && s_apb_pwrite && mapped && live_reg;
  wire read = access && !s_apb_pwrite && mapped;
  wire any_strobe = |s_apb_pstrb;

  // --------------------------------------------------------------------------
  // CTRL
  // --------------------------------------------------------------------------
  reg [CTRL_W-1:0] ctrl_reg;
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
  // DBG_INDEX
  // --------------------------------------------------------------------------
  reg [ENTRY_W-1:0] dbg_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dbg_index_reg <= {ENTRY_W{1'b0}};
    end else if (write && sel_dbg_index && s_apb_pstrb[0]) begin
      dbg_index_reg <= s_apb_pwdata[ENTRY_W-1:0];
    end
  end

  assign dbg_entry = dbg_index_reg;

  // --------------------------------------------------------------------------
  // Debug snapshot
  // --------------------------------------------------------------------------
  // The snapshot is taken in an access cycle in which lane 1 T1 and P1 are
  // both empty, because only then do the borrowed read ports carry
  // dbg_entry. The access completes one cycle later.
  reg                    snap_done_reg;
  reg  [     WAIT_W-1:0] wait_reg;
  reg                    dbg_hold_reg;

  wire                   dbg_read = access && !s_apb_pwrite && sel_dbg_entry;
  wire                   dbg_wait = dbg_read && !snap_done_reg;
  wire                   snap_take = dbg_wait && !tr_commit[1] && !p1_busy;

  wire [      WAY_W-1:0] snap_way = dbg_index_reg[WAY_W-1:0];
  wire [       WAYS-1:0] lane_valid = tr_valid[WAYS+:WAYS];
  wire [       WAYS-1:0] lane_thread = tr_thread[WAYS+:WAYS];
  wire [       WAYS-1:0] lane_gen = tr_gen[WAYS+:WAYS];
  wire [ WAYS*DOM_W-1:0] lane_domain = tr_domain[WAYS*DOM_W+:WAYS*DOM_W];
  wire [ WAYS*TAG_W-1:0] lane_tag = tr_tag[WAYS*TAG_W+:WAYS*TAG_W];
  wire [       WAYS-1:0] lane_dir = tr_dir[WAYS+:WAYS];
  wire [ WAYS*CNT_W-1:0] lane_trip = tr_trip[WAYS*CNT_W+:WAYS*CNT_W];
  wire [WAYS*CONF_W-1:0] lane_conf = tr_conf[WAYS*CONF_W+:WAYS*CONF_W];
  wire [ WAYS*AGE_W-1:0] lane_age = tr_age[WAYS*AGE_W+:WAYS*AGE_W];
  wire [ WAYS*CNT_W-1:0] slot_spec = cr_spec[WAYS*CNT_W+:WAYS*CNT_W];

  reg                    snap_valid_reg;
  reg                    snap_thread_reg;
  reg                    snap_dir_reg;
  reg  [      DOM_W-1:0] snap_domain_reg;
  reg  [      TAG_W-1:0] snap_tag_reg;
  reg  [     CONF_W-1:0] snap_conf_reg;
  reg  [      AGE_W-1:0] snap_age_reg;
  reg                    snap_gen_reg;
  reg  [      CNT_W-1:0] snap_trip_reg;
  reg  [      CNT_W-1:0] snap_spec_reg;
  reg  [      CNT_W-1:0] snap_commit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      snap_valid_reg  <= 1'b0;
      snap_thread_reg <= 1'b0;
      snap_dir_reg    <= 1'b0;
      snap_domain_reg <= {DOM_W{1'b0}};
      snap_tag_reg    <= {TAG_W{1'b0}};
      snap_conf_reg   <= {CONF_W{1'b0}};
      snap_age_reg    <= {AGE_W{1'b0}};
      snap_gen_reg    <= 1'b0;
      snap_trip_reg   <= {CNT_W{1'b0}};
      snap_spec_reg   <= {CNT_W{1'b0}};
      snap_commit_reg <= {CNT_W{1'b0}};
    end else if (snap_take) begin
      snap_valid_reg  <= lane_valid[snap_way];
      snap_thread_reg <= lane_thread[snap_way];
      snap_dir_reg    <= lane_dir[snap_way];
      snap_domain_reg <= lane_domain[snap_way*DOM_W+:DOM_W];
      snap_tag_reg    <= lane_tag[snap_way*TAG_W+:TAG_W];
      snap_conf_reg   <= lane_conf[snap_way*CONF_W+:CONF_W];
      snap_age_reg    <= lane_age[snap_way*AGE_W+:AGE_W];
      snap_gen_reg    <= lane_gen[snap_way];
      snap_trip_reg   <= lane_trip[snap_way*CNT_W+:CNT_W];
      snap_spec_reg   <= slot_spec[snap_way*CNT_W+:CNT_W];
      snap_commit_reg <= t1_commit_count[CNT_W+:CNT_W];
    end
  end

  // Wait bound
  // An abandoned access clears the count, so a later read starts afresh.
  wire wait_full = (wait_reg == WAIT_LAST);
  wire [WAIT_W-1:0] wait_next = !dbg_wait || snap_take ? {WAIT_W{1'b0}} :
                                dbg_hold_reg ? wait_reg : wait_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      snap_done_reg <= 1'b0;
      wait_reg      <= {WAIT_W{1'b0}};
      dbg_hold_reg  <= 1'b0;
    end else begin
      snap_done_reg <= snap_take;
      wait_reg      <= wait_next;
      dbg_hold_reg  <= dbg_wait && !snap_take && (dbg_hold_reg || wait_full);
    end
  end

  assign dbg_hold = dbg_hold_reg;

  wire [DATA_W-1:0] dbg_entry_word = {
    3'd0,
    snap_gen_reg,
    1'b0,
    snap_age_reg,
    1'b0,
    snap_conf_reg,
    snap_tag_reg,
    snap_domain_reg,
    1'b0,
    snap_dir_reg,
    snap_thread_reg,
    snap_valid_reg
  };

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
      sel_dbg_index: read_word = {{(DATA_W - ENTRY_W) {1'b0}}, dbg_index_reg};
      sel_dbg_entry: read_word = dbg_entry_word;
      sel_dbg_trip:  read_word = {{(DATA_W - CNT_W) {1'b0}}, snap_trip_reg};
      sel_dbg_count: read_word = {2'd0, snap_commit_reg, 2'd0, snap_spec_reg};
      default:       read_word = {DATA_W{1'b0}};
    endcase
  end

  // Ready is low only while a DBG_ENTRY read waits for its snapshot.
  assign s_apb_prdata  = (read && !dbg_wait) ? read_word : {DATA_W{1'b0}};
  assign s_apb_pready  = !dbg_wait;
  assign s_apb_pslverr = access && !mapped;

endmodule
