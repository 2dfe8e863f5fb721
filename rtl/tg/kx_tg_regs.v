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
    input wire [                 `KX_TG_THREADS-1:0] repair,
    input wire                                       stall,
    input wire [`KX_TG_THREADS*`KX_TG_USE_ALT_W-1:0] use_alt,

    // Response events
    input wire                                  rsp_valid,
    input wire                                  rsp_thread,
    input wire [              `KX_TG_SLOTS-1:0] rsp_slot_valid,
    input wire [`KX_TG_SLOTS*`KX_TG_PROV_W-1:0] rsp_provider,
    input wire [              `KX_TG_SLOTS-1:0] rsp_alt,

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

  // --------------------------------------------------------------------------
  // Map
  // --------------------------------------------------------------------------
  localparam DATA_W = `KX_TG_APB_DATA_W;
  localparam ADDR_W = `KX_TG_APB_ADDR_W;
  localparam WORD_W = ADDR_W - 2;
  localparam COUNT_W = `KX_TG_CNT_W;
  localparam THREADS = `KX_TG_THREADS;
  localparam PROV_W = `KX_TG_PROV_W;
  localparam UA_W = `KX_TG_USE_ALT_W;
  localparam PROVIDERS = `KX_TG_TABLES + 1;
  localparam THREAD_CNTS = `KX_TG_THREAD_CNTS;
  localparam COUNTERS = PROVIDERS + THREADS * THREAD_CNTS;

  localparam [ADDR_W-1:0] ADDR_ID = `KX_TG_REG_ID;
  localparam [ADDR_W-1:0] ADDR_CTRL = `KX_TG_REG_CTRL;
  localparam [ADDR_W-1:0] ADDR_STATUS = `KX_TG_REG_STATUS;
  localparam [ADDR_W-1:0] ADDR_USE_ALT = `KX_TG_REG_USE_ALT;
  localparam [ADDR_W-1:0] ADDR_PROV = `KX_TG_REG_PROV;
  localparam [ADDR_W-1:0] ADDR_THREAD = `KX_TG_REG_THREAD;
  localparam [ADDR_W-1:0] ADDR_THREAD_SP = `KX_TG_REG_THREAD_SP;

  // Counter numbers: PROV[k] is k, counter j of thread t is PROVIDERS + t*7 + j
  localparam CNT_PRED = `KX_TG_CNT_PRED / 4;
  localparam CNT_ALT = `KX_TG_CNT_ALT / 4;
  localparam CNT_TRAIN = `KX_TG_CNT_TRAIN / 4;
  localparam CNT_MISP = `KX_TG_CNT_MISP / 4;
  localparam CNT_ALLOC = `KX_TG_CNT_ALLOC / 4;
  localparam CNT_FAIL = `KX_TG_CNT_FAIL / 4;
  localparam CNT_RDR = `KX_TG_CNT_RDR / 4;

  // --------------------------------------------------------------------------
  // Fields and reset values
  // --------------------------------------------------------------------------
  localparam [DATA_W-1:0] ID_VALUE = `KX_TG_ID_VALUE;
  localparam [DATA_W-1:0] CTRL_RESET = `KX_TG_CTRL_RESET;
  localparam CTRL_EN = `KX_TG_CTRL_EN;
  localparam CTRL_CLR = `KX_TG_CTRL_CLR;

  // --------------------------------------------------------------------------
  // Access decode
  // --------------------------------------------------------------------------
  // Address bits 1:0 take no part in the decode.
  wire [WORD_W-1:0] word = s_apb_paddr[ADDR_W-1:2];

  wire sel_id = (word == ADDR_ID[ADDR_W-1:2]);
  wire sel_ctrl = (word == ADDR_CTRL[ADDR_W-1:2]);
  wire sel_status = (word == ADDR_STATUS[ADDR_W-1:2]);
  wire sel_use_alt = (word == ADDR_USE_ALT[ADDR_W-1:2]);
  wire [COUNTERS-1:0] sel_count;

  wire mapped = sel_id | sel_ctrl | sel_status | sel_use_alt | (|sel_count);

  wire access = rst_n && s_apb_psel && s_apb_penable;
  wire write = access && s_apb_pwrite;
  wire read = access && !s_apb_pwrite && mapped;

  // --------------------------------------------------------------------------
  // CTRL
  // --------------------------------------------------------------------------
  reg ctrl_en_reg;
  wire clear = write && sel_ctrl && s_apb_pwdata[CTRL_CLR];

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_en_reg <= CTRL_RESET[CTRL_EN];
    end else if (write && sel_ctrl) begin
      ctrl_en_reg <= s_apb_pwdata[CTRL_EN];
    end
  end

  assign ctrl_en = ctrl_en_reg;

  // --------------------------------------------------------------------------
  // Counter events
  // --------------------------------------------------------------------------
  // Each counter takes at most one event per slot, so a cycle adds 0, 1 or 2.
  wire [COUNTERS-1:0] event_slot0;
  wire [COUNTERS-1:0] event_slot1;

  wire rsp_slot0 = rsp_valid && rsp_slot_valid[0];
  wire rsp_slot1 = rsp_valid && rsp_slot_valid[1];

  genvar provider;
  genvar thread;
  generate
    for (provider = 0; provider < PROVIDERS; provider = provider + 1) begin : g_prov_event
      localparam [PROV_W-1:0] CODE = provider;

      assign event_slot0[provider] = rsp_slot0 && (rsp_provider[0+:PROV_W] == CODE);
      assign event_slot1[provider] = rsp_slot1 && (rsp_provider[PROV_W+:PROV_W] == CODE);
    end

    for (thread = 0; thread < THREADS; thread = thread + 1) begin : g_thread_event
      localparam BASE = PROVIDERS + thread * THREAD_CNTS;
      localparam [0:0] THREAD = thread;

      wire rsp_mine = (rsp_thread == THREAD);
      wire ev_mine = ev_valid && (ev_thread == THREAD);

      assign event_slot0[BASE+CNT_PRED]  = rsp_slot0 && rsp_mine;
      assign event_slot1[BASE+CNT_PRED]  = rsp_slot1 && rsp_mine;
      assign event_slot0[BASE+CNT_ALT]   = rsp_slot0 && rsp_mine && rsp_alt[0];
      assign event_slot1[BASE+CNT_ALT]   = rsp_slot1 && rsp_mine && rsp_alt[1];
      assign event_slot0[BASE+CNT_TRAIN] = ev_mine && ev_train[0];
      assign event_slot1[BASE+CNT_TRAIN] = ev_mine && ev_train[1];
      assign event_slot0[BASE+CNT_MISP]  = ev_mine && ev_misp[0];
      assign event_slot1[BASE+CNT_MISP]  = ev_mine && ev_misp[1];
      assign event_slot0[BASE+CNT_ALLOC] = ev_mine && ev_alloc[0];
      assign event_slot1[BASE+CNT_ALLOC] = ev_mine && ev_alloc[1];
      assign event_slot0[BASE+CNT_FAIL]  = ev_mine && ev_fail[0];
      assign event_slot1[BASE+CNT_FAIL]  = ev_mine && ev_fail[1];
      assign event_slot0[BASE+CNT_RDR]   = rdr_take[thread];
      assign event_slot1[BASE+CNT_RDR]   = 1'b0;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  // The events come late in the cycle from the response and training logic,
  // so the sums count + 1 and count + 2 are formed from the flops ahead of
  // them and the events only pick one. A clear wins over the events of its
  // own cycle.
  reg [COUNTERS*COUNT_W-1:0] count_reg;

  genvar counter;
  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_count
      wire [COUNT_W-1:0] count = count_reg[counter*COUNT_W+:COUNT_W];
      wire [COUNT_W-1:0] count_one = count + 1'b1;
      wire [COUNT_W-1:0] count_two = {count[COUNT_W-1:1] + 1'b1, count[0]};
      wire               step_one = event_slot0[counter] ^ event_slot1[counter];
      wire               step_two = event_slot0[counter] & event_slot1[counter];

      always @(posedge clk) begin
        if (!rst_n || clear) begin
          count_reg[counter*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
        end else if (step_two) begin
          count_reg[counter*COUNT_W+:COUNT_W] <= count_two;
        end else if (step_one) begin
          count_reg[counter*COUNT_W+:COUNT_W] <= count_one;
        end
      end
    end
  endgenerate

  // Counter selects
  generate
    for (provider = 0; provider < PROVIDERS; provider = provider + 1) begin : g_prov_sel
      localparam [ADDR_W-1:0] ADDR = ADDR_PROV + 4 * provider;

      assign sel_count[provider] = (word == ADDR[ADDR_W-1:2]);
    end

    for (counter = 0; counter < THREADS * THREAD_CNTS; counter = counter + 1) begin : g_thread_sel
      localparam THREAD_NUM = counter / THREAD_CNTS;
      localparam SLOT_NUM = counter % THREAD_CNTS;
      localparam [ADDR_W-1:0] ADDR = ADDR_THREAD + ADDR_THREAD_SP * THREAD_NUM + 4 * SLOT_NUM;

      assign sel_count[PROVIDERS+counter] = (word == ADDR[ADDR_W-1:2]);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------
  wire [DATA_W-1:0] ctrl_word = {{(DATA_W - 1) {1'b0}}, ctrl_en_reg} << CTRL_EN;
  wire [DATA_W-1:0] status_word = {{(DATA_W - THREADS - 1) {1'b0}}, stall, repair};
  wire [DATA_W-1:0] use_alt_word = {{(DATA_W - THREADS * UA_W) {1'b0}}, use_alt};

  // The selects are one-hot, so the word is an OR of masked values.
  reg [DATA_W-1:0] read_word;
  integer index;

  always @(*) begin
    read_word = ({DATA_W{sel_id}} & ID_VALUE) | ({DATA_W{sel_ctrl}} & ctrl_word) |
                ({DATA_W{sel_status}} & status_word) | ({DATA_W{sel_use_alt}} & use_alt_word);
    for (index = 0; index < COUNTERS; index = index + 1) begin
      read_word = read_word | ({DATA_W{sel_count[index]}} & count_reg[index*COUNT_W+:COUNT_W]);
    end
  end

  assign s_apb_pready  = 1'b1;
  assign s_apb_prdata  = read ? read_word : {DATA_W{1'b0}};
  assign s_apb_pslverr = access && !mapped;

endmodule
