// ============================================================================
// kx_tg_regs_chk.sv : APB4 and counter checker for kx_tg_regs
// ============================================================================

`include "kx_tg_params.vh"

module kx_tg_regs_chk #(
    parameter COUNTERS = `KX_TG_TABLES + 1 + `KX_TG_THREADS * `KX_TG_THREAD_CNTS
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input logic                           s_apb_psel,
    input logic                           s_apb_penable,
    input logic                           s_apb_pwrite,
    input logic [  `KX_TG_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [  `KX_TG_APB_DATA_W-1:0] s_apb_pwdata,
    input logic [`KX_TG_APB_DATA_W/8-1:0] s_apb_pstrb,
    input logic [                    2:0] s_apb_pprot,
    input logic                           s_apb_pready,
    input logic [  `KX_TG_APB_DATA_W-1:0] s_apb_prdata,
    input logic                           s_apb_pslverr,

    // Control and status
    input logic                                       ctrl_en,
    input logic [                 `KX_TG_THREADS-1:0] repair,
    input logic                                       stall,
    input logic [`KX_TG_THREADS*`KX_TG_USE_ALT_W-1:0] use_alt,

    // Response events
    input logic                                  rsp_valid,
    input logic                                  rsp_thread,
    input logic [              `KX_TG_SLOTS-1:0] rsp_slot_valid,
    input logic [`KX_TG_SLOTS*`KX_TG_PROV_W-1:0] rsp_provider,
    input logic [              `KX_TG_SLOTS-1:0] rsp_alt,

    // Training and redirect events
    input logic                      ev_valid,
    input logic                      ev_thread,
    input logic [  `KX_TG_SLOTS-1:0] ev_train,
    input logic [  `KX_TG_SLOTS-1:0] ev_misp,
    input logic [  `KX_TG_SLOTS-1:0] ev_alloc,
    input logic [  `KX_TG_SLOTS-1:0] ev_fail,
    input logic [`KX_TG_THREADS-1:0] rdr_take,

    // Counter state
    input logic [COUNTERS*`KX_TG_CNT_W-1:0] count_reg
);

  localparam THREADS = `KX_TG_THREADS;
  localparam SLOTS = `KX_TG_SLOTS;
  localparam PROV_W = `KX_TG_PROV_W;
  localparam COUNT_W = `KX_TG_CNT_W;
  localparam PROVIDERS = `KX_TG_TABLES + 1;
  localparam THREAD_CNTS = `KX_TG_THREAD_CNTS;
  localparam WORD_W = `KX_TG_APB_ADDR_W - 2;

  // --------------------------------------------------------------------------
  // Decode, written independently of the slave
  // --------------------------------------------------------------------------
  // Counter number of every word, -1 where the word holds no counter
  function automatic int counter_of(logic [WORD_W-1:0] word);
    int byte_addr;
    byte_addr = int'(word) * 4;
    if ((byte_addr >= 'h010) && (byte_addr < 'h010 + 4 * PROVIDERS)) begin
      return (byte_addr - 'h010) / 4;
    end
    for (int thread = 0; thread < THREADS; thread++) begin
      int base;
      base = 'h040 + 'h040 * thread;
      if ((byte_addr >= base) && (byte_addr < base + 4 * THREAD_CNTS)) begin
        return PROVIDERS + thread * THREAD_CNTS + (byte_addr - base) / 4;
      end
    end
    return -1;
  endfunction

  wire [WORD_W-1:0] word = s_apb_paddr[`KX_TG_APB_ADDR_W-1:2];
  wire access = s_apb_psel && s_apb_penable;
  wire setup = s_apb_psel && !s_apb_penable;
  wire read = access && !s_apb_pwrite;
  int read_counter;
  wire mapped = (word < 10'h004) || (read_counter >= 0);
  always_comb read_counter = counter_of(word);

  wire  write_ctrl = access && s_apb_pwrite && (word == 10'h001);
  wire  clear = write_ctrl && s_apb_pwdata[`KX_TG_CTRL_CLR];

  // --------------------------------------------------------------------------
  // Master protocol
  // --------------------------------------------------------------------------
  // A transfer cut by a reset is not judged.
  logic live_q;

  always_ff @(posedge clk) begin
    live_q <= rst_n;
  end

  a_enable_with_sel :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_penable |-> s_apb_psel);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> access);

  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n || !live_q) access |-> $past(setup));

  a_stable_in_access :
  assert property (@(posedge clk) disable iff (!rst_n || !live_q) access |-> $stable(
      {s_apb_paddr, s_apb_pwrite, s_apb_pwdata, s_apb_pstrb, s_apb_pprot}
  ));

  // --------------------------------------------------------------------------
  // Slave response
  // --------------------------------------------------------------------------
  a_ready_high :
  assert property (@(posedge clk) s_apb_pready);

  a_error_exact :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr == (access && !mapped));

  a_data_in_mapped_read :
  assert property (@(posedge clk) disable iff (!rst_n) (s_apb_prdata != '0) |-> read && mapped);

  a_id_value :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (read && (word == 10'h000)) |-> (s_apb_prdata == `KX_TG_ID_VALUE));

  a_ctrl_read :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (read && (word == 10'h001)) |-> (s_apb_prdata == {31'd0, ctrl_en}));

  a_status_read :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (read && (word == 10'h002)) |-> (s_apb_prdata == {29'd0, stall, repair}));

  a_use_alt_read :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (read && (word == 10'h003)) |-> (s_apb_prdata == {24'd0, use_alt}));

  a_counter_read :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (read && (read_counter >= 0)) |->
                   (s_apb_prdata == count_reg[read_counter*COUNT_W+:COUNT_W]));

  // --------------------------------------------------------------------------
  // CTRL writes land at the end of the access cycle
  // --------------------------------------------------------------------------
  a_ctrl_write :
  assert property (@(posedge clk) disable iff (!rst_n) write_ctrl |=> (ctrl_en == $past(
      s_apb_pwdata[`KX_TG_CTRL_EN]
  )));

  a_ctrl_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !write_ctrl |=> $stable(ctrl_en));

  a_reset_values :
  assert property (@(posedge clk) !rst_n |=> ctrl_en && (count_reg == '0));

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  // Expected steps, from the event table of the register section
  logic [COUNT_W-1:0] expect_step[COUNTERS];

  always_comb begin
    for (int counter = 0; counter < COUNTERS; counter++) begin
      expect_step[counter] = '0;
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (rsp_valid && rsp_slot_valid[slot]) begin
        if (int'(rsp_provider[slot*PROV_W+:PROV_W]) < PROVIDERS) begin
          expect_step[int'(rsp_provider[slot*PROV_W+:PROV_W])] += 1;
        end
        expect_step[PROVIDERS+int'(rsp_thread)*THREAD_CNTS+0] += 1;
        expect_step[PROVIDERS+int'(rsp_thread)*THREAD_CNTS+1] += COUNT_W'(rsp_alt[slot]);
      end
      if (ev_valid) begin
        expect_step[PROVIDERS+int'(ev_thread)*THREAD_CNTS+2] += COUNT_W'(ev_train[slot]);
        expect_step[PROVIDERS+int'(ev_thread)*THREAD_CNTS+3] += COUNT_W'(ev_misp[slot]);
        expect_step[PROVIDERS+int'(ev_thread)*THREAD_CNTS+4] += COUNT_W'(ev_alloc[slot]);
        expect_step[PROVIDERS+int'(ev_thread)*THREAD_CNTS+5] += COUNT_W'(ev_fail[slot]);
      end
    end
    for (int thread = 0; thread < THREADS; thread++) begin
      expect_step[PROVIDERS+thread*THREAD_CNTS+6] += COUNT_W'(rdr_take[thread]);
    end
  end

  // Registered history stands in for $past over generate nets.
  logic [COUNTERS*COUNT_W-1:0] count_q;
  logic [         COUNT_W-1:0] step_q    [COUNTERS];
  logic                        clear_q;
  logic                        history_q;

  always_ff @(posedge clk) begin
    count_q   <= count_reg;
    step_q    <= expect_step;
    clear_q   <= clear;
    history_q <= rst_n;
  end

  genvar counter;
  generate
    for (counter = 0; counter < COUNTERS; counter++) begin : g_counter
      wire [COUNT_W-1:0] value = count_reg[counter*COUNT_W+:COUNT_W];
      wire [COUNT_W-1:0] value_q = count_q[counter*COUNT_W+:COUNT_W];

      a_count_step :
      assert property (@(posedge clk) disable iff (!rst_n)
                       (history_q && !clear_q) |-> (value == value_q + step_q[counter]));

      a_count_clear :
      assert property (@(posedge clk) disable iff (!rst_n) (history_q && clear_q) |-> (value == '0));
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Event sources
  // --------------------------------------------------------------------------
  a_provider_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid |-> (rsp_provider[0+:PROV_W] < PROVIDERS) &&
                   (rsp_provider[PROV_W+:PROV_W] < PROVIDERS));

  a_misp_trained :
  assert property (@(posedge clk) disable iff (!rst_n) ev_valid |-> ((ev_misp & ~ev_train) == '0));

  a_alloc_or_fail :
  assert property (@(posedge clk) disable iff (!rst_n) ev_valid |-> ((ev_alloc & ev_fail) == '0));

  a_alloc_mispredicted :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ev_valid |-> (((ev_alloc | ev_fail) & ~ev_misp) == '0));

  // --------------------------------------------------------------------------
  // Known outputs
  // --------------------------------------------------------------------------
  a_known_outputs :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_apb_prdata, s_apb_pready, s_apb_pslverr, ctrl_en}
  ));

endmodule

bind kx_tg_regs kx_tg_regs_chk #(
    .COUNTERS(COUNTERS)
) u_regs_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_apb_psel    (s_apb_psel),
    .s_apb_penable (s_apb_penable),
    .s_apb_pwrite  (s_apb_pwrite),
    .s_apb_paddr   (s_apb_paddr),
    .s_apb_pwdata  (s_apb_pwdata),
    .s_apb_pstrb   (s_apb_pstrb),
    .s_apb_pprot   (s_apb_pprot),
    .s_apb_pready  (s_apb_pready),
    .s_apb_prdata  (s_apb_prdata),
    .s_apb_pslverr (s_apb_pslverr),
    .ctrl_en       (ctrl_en),
    .repair        (repair),
    .stall         (stall),
    .use_alt       (use_alt),
    .rsp_valid     (rsp_valid),
    .rsp_thread    (rsp_thread),
    .rsp_slot_valid(rsp_slot_valid),
    .rsp_provider  (rsp_provider),
    .rsp_alt       (rsp_alt),
    .ev_valid      (ev_valid),
    .ev_thread     (ev_thread),
    .ev_train      (ev_train),
    .ev_misp       (ev_misp),
    .ev_alloc      (ev_alloc),
    .ev_fail       (ev_fail),
    .rdr_take      (rdr_take),
    .count_reg     (count_reg)
);
