// ============================================================================
// kx_uc_regs.v : APB4 control, status and counter registers
// ============================================================================

`include "kx_uc_params.vh"

module kx_uc_regs (
    input wire clk,
    input wire rst_n,

    // APB4 slave
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [  `KX_UC_APB_AW-1:0] s_apb_paddr,
    input  wire [  `KX_UC_APB_DW-1:0] s_apb_pwdata,
    input  wire [`KX_UC_APB_DW/8-1:0] s_apb_pstrb,
    input  wire [                2:0] s_apb_pprot,
    output wire                       s_apb_pready,
    output wire [  `KX_UC_APB_DW-1:0] s_apb_prdata,
    output wire                       s_apb_pslverr,

    // Control fields
    output wire                          cfg_en,
    output wire [    `KX_UC_THREADS-1:0] cfg_active,
    output wire [`KX_UC_FILL_WAIT_W-1:0] cfg_fill_wait,

    // Counter events
    input wire                                    ev_req_valid,
    input wire                                    ev_req_thread,
    input wire                                    ev_hit_valid,
    input wire                                    ev_hit_thread,
    input wire                                    ev_uops_valid,
    input wire                                    ev_uops_thread,
    input wire [                `KX_UC_CNT_W-1:0] ev_uops_count,
    input wire                                    ev_install_valid,
    input wire                                    ev_stale_valid,
    input wire                                    ev_end_thread,
    input wire [`KX_UC_THREADS*`KX_UC_CAUSES-1:0] ev_drop,
    input wire                                    ev_inv_valid,
    input wire [                             4:0] inv_lines,

    // Status sources
    input wire                                     busy,
    input wire [               `KX_UC_THREADS-1:0] open,
    input wire [`KX_UC_THREADS*`KX_UC_EPOCH_W-1:0] epoch
);

  // --------------------------------------------------------------------------
  // Map
  // --------------------------------------------------------------------------
  localparam DATA_W = `KX_UC_APB_DW;
  localparam WORD_W = `KX_UC_APB_AW - 2;
  localparam COUNT_W = `KX_UC_COUNT_W;
  localparam THREADS = `KX_UC_THREADS;
  localparam CAUSES = `KX_UC_CAUSES;
  localparam WAIT_W = `KX_UC_FILL_WAIT_W;
  localparam EPOCH_W = `KX_UC_EPOCH_W;
  localparam INC_W = 5;

  localparam [WORD_W-1:0] WORD_ID = 10'h000;
  localparam [WORD_W-1:0] WORD_CTRL = 10'h001;
  localparam [WORD_W-1:0] WORD_FILL_WAIT = 10'h002;
  localparam [WORD_W-1:0] WORD_STATUS = 10'h003;
  localparam [WORD_W-1:0] WORD_INV_COUNT = 10'h004;
  localparam [WORD_W-1:0] WORD_INV_LINES = 10'h005;

  // Thread t counters lie at word 0x10 * (t + 1), in the order below
  localparam THREAD_COUNTERS = 4 + CAUSES;
  localparam SLOT_REQ = 0;
  localparam SLOT_HIT = 1;
  localparam SLOT_UOPS = 2;
  localparam SLOT_INSTALL = 3;
  localparam SLOT_DROP = 4;
  localparam SLOT_W = 4;
  localparam PAGE_W = WORD_W - SLOT_W;
  localparam [PAGE_W-1:0] PAGE_THREAD0 = 1;
  localparam [PAGE_W-1:0] PAGE_THREAD1 = 2;

  localparam COUNTERS = THREADS * THREAD_COUNTERS + 2;
  localparam INDEX_INV_COUNT = THREADS * THREAD_COUNTERS;
  localparam INDEX_INV_LINES = INDEX_INV_COUNT + 1;

  // --------------------------------------------------------------------------
  // Fields and reset values
  // --------------------------------------------------------------------------
  localparam [DATA_W-1:0] ID_VALUE = `KX_UC_ID_VALUE;
  localparam CTRL_EN = 0;
  localparam CTRL_ACTIVE_LSB = 1;
  localparam CTRL_CLEAR = 8;
  localparam CTRL_W = 3;
  localparam [CTRL_W-1:0] CTRL_RESET = 3'b111;
  localparam [WAIT_W-1:0] FILL_WAIT_RESET = `KX_UC_FILL_WAIT_RST;
  localparam STATUS_EPOCH_LSB = 8;

  // --------------------------------------------------------------------------
  // Access decode
  // --------------------------------------------------------------------------
  wire [WORD_W-1:0] word = s_apb_paddr[`KX_UC_APB_AW-1:2];
  wire [SLOT_W-1:0] slot = word[SLOT_W-1:0];
  wire [PAGE_W-1:0] page = word[WORD_W-1:SLOT_W];

  wire sel_id = (word == WORD_ID);
  wire sel_ctrl = (word == WORD_CTRL);
  wire sel_fill_wait = (word == WORD_FILL_WAIT);
  wire sel_status = (word == WORD_STATUS);
  wire sel_inv_count = (word == WORD_INV_COUNT);
  wire sel_inv_lines = (word == WORD_INV_LINES);
  wire sel_thread0 = (page == PAGE_THREAD0) && (slot < THREAD_COUNTERS);
  wire sel_thread1 = (page == PAGE_THREAD1) && (slot < THREAD_COUNTERS);

  wire mapped = sel_id | sel_ctrl | sel_fill_wait | sel_status | sel_inv_count | sel_inv_lines |
                sel_thread0 | sel_thread1;

  wire access = s_apb_psel && s_apb_penable;
  wire write = access && s_apb_pwrite;
  wire read = access && !s_apb_pwrite && mapped;

  // --------------------------------------------------------------------------
  // CTRL and FILL_WAIT
  // --------------------------------------------------------------------------
  reg [CTRL_W-1:0] ctrl_reg;
  reg [WAIT_W-1:0] fill_wait_reg;
  wire clear = write && sel_ctrl && s_apb_pwdata[CTRL_CLEAR];

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_reg      <= CTRL_RESET;
      fill_wait_reg <= FILL_WAIT_RESET;
    end else begin
      if (write && sel_ctrl) begin
        ctrl_reg <= s_apb_pwdata[CTRL_W-1:0];
      end
      if (write && sel_fill_wait) begin
        fill_wait_reg <= s_apb_pwdata[WAIT_W-1:0];
      end
    end
  end

  assign cfg_en        = ctrl_reg[CTRL_EN];
  assign cfg_active    = ctrl_reg[CTRL_ACTIVE_LSB+:THREADS];
  assign cfg_fill_wait = fill_wait_reg;

  // --------------------------------------------------------------------------
  // Counter increments
  // --------------------------------------------------------------------------
  wire [COUNTERS*INC_W-1:0] inc;

  genvar thread;
  genvar cause;
  generate
    for (thread = 0; thread < THREADS; thread = thread + 1) begin : g_inc
      localparam BASE = thread * THREAD_COUNTERS;
      localparam [0:0] THREAD = thread;

      wire req_hit = ev_req_valid && (ev_req_thread == THREAD);
      wire hit_hit = ev_hit_valid && (ev_hit_thread == THREAD);
      wire uops_hit = ev_uops_valid && (ev_uops_thread == THREAD);
      wire end_hit = ev_end_thread == THREAD;

      assign inc[(BASE+SLOT_REQ)*INC_W+:INC_W] = {4'd0, req_hit};
      assign inc[(BASE+SLOT_HIT)*INC_W+:INC_W] = {4'd0, hit_hit};
      assign inc[(BASE+SLOT_UOPS)*INC_W+:INC_W] = uops_hit ? {2'd0, ev_uops_count} : 5'd0;
      assign inc[(BASE+SLOT_INSTALL)*INC_W+:INC_W] = {4'd0, ev_install_valid && end_hit};

      for (cause = 0; cause < CAUSES; cause = cause + 1) begin : g_drop
        if (cause == `KX_UC_DROP_STALE) begin : g_stale
          // An install can end stale in the cycle of a stale last beat.
          assign inc[(BASE+SLOT_DROP+cause)*INC_W+:INC_W] =
              {4'd0, ev_drop[thread*CAUSES+cause]} + {4'd0, ev_stale_valid && end_hit};
        end else begin : g_beat
          assign inc[(BASE+SLOT_DROP+cause)*INC_W+:INC_W] = {4'd0, ev_drop[thread*CAUSES+cause]};
        end
      end
    end
  endgenerate

  assign inc[INDEX_INV_COUNT*INC_W+:INC_W] = {4'd0, ev_inv_valid};
  assign inc[INDEX_INV_LINES*INC_W+:INC_W] = ev_inv_valid ? inv_lines : 5'd0;

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  // A clear wins over the events of its own cycle.
  reg [COUNTERS*COUNT_W-1:0] count_reg;

  // INV_LINES takes its step one cycle late and a read adds the held step,
  // because the line compare and count of an invalidation leave no time for
  // the add in their own cycle. The value read is the same.
  reg [INC_W-1:0] inv_lines_step_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      inv_lines_step_reg <= {INC_W{1'b0}};
    end else begin
      inv_lines_step_reg <= inc[INDEX_INV_LINES*INC_W+:INC_W];
    end
  end

  wire [COUNT_W-1:0] inv_lines_count = count_reg[INDEX_INV_LINES*COUNT_W+:COUNT_W] +
                                       {{(COUNT_W - INC_W) {1'b0}}, inv_lines_step_reg};

  genvar counter;
  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_count
      wire [COUNT_W-1:0] count = count_reg[counter*COUNT_W+:COUNT_W];
      wire [  INC_W-1:0] step = (counter == INDEX_INV_LINES) ? inv_lines_step_reg :
                                                               inc[counter*INC_W+:INC_W];
      wire [COUNT_W-1:0] count_next = count + {{(COUNT_W - INC_W) {1'b0}}, step};

      always @(posedge clk) begin
        if (!rst_n || clear) begin
          count_reg[counter*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
        end else begin
          count_reg[counter*COUNT_W+:COUNT_W] <= count_next;
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------
  wire [DATA_W-1:0] status_word = {
    {(DATA_W - STATUS_EPOCH_LSB - THREADS * EPOCH_W) {1'b0}},
    epoch,
    {(STATUS_EPOCH_LSB - THREADS - 1) {1'b0}},
    open,
    busy
  };

  // Read select
  // The selects are one-hot, so the word is an OR of masked values rather
  // than a priority chain.
  reg [DATA_W-1:0] read_word;
  integer index;

  always @(*) begin
    read_word = ({DATA_W{sel_id}} & ID_VALUE) |
                ({DATA_W{sel_ctrl}} & {{(DATA_W - CTRL_W) {1'b0}}, ctrl_reg}) |
                ({DATA_W{sel_fill_wait}} & {{(DATA_W - WAIT_W) {1'b0}}, fill_wait_reg}) |
                ({DATA_W{sel_status}} & status_word) |
                ({DATA_W{sel_inv_count}} & count_reg[INDEX_INV_COUNT*COUNT_W+:COUNT_W]) |
                ({DATA_W{sel_inv_lines}} & inv_lines_count);
    for (index = 0; index < THREAD_COUNTERS; index = index + 1) begin
      read_word = read_word |
                  ({DATA_W{sel_thread0 && (slot == index[SLOT_W-1:0])}} &
                   count_reg[index*COUNT_W+:COUNT_W]) |
                  ({DATA_W{sel_thread1 && (slot == index[SLOT_W-1:0])}} &
                   count_reg[(THREAD_COUNTERS+index)*COUNT_W+:COUNT_W]);
    end
  end

  assign s_apb_pready  = 1'b1;
  assign s_apb_prdata  = read ? read_word : {DATA_W{1'b0}};
  assign s_apb_pslverr = access && !mapped;

endmodule
