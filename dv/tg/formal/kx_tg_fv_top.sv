// ============================================================================
// kx_tg_fv_top.sv : Formal harness of kx_tg_top at the small size
// ============================================================================

`include "kx_tg_params.vh"

module kx_tg_fv_top #(
    parameter FTQ_DEPTH = 4,
    parameter BASE_W    = 4,
    parameter IDX_W     = 3,
    parameter HIST_W    = 5,
    parameter LEN1      = 2,
    parameter LEN2      = 3,
    parameter LEN3      = 5,
    parameter LEN4      = 8
) (
    input logic clk,
    input logic rst_n,

    // Free inputs of the block
    input logic                                 s_req_valid,
    input logic                                 s_req_thread,
    input logic [             `KX_TG_FTQ_W-1:0] s_req_ftq,
    input logic [           `KX_TG_BLOCK_W-1:0] s_req_pc,
    input logic [             `KX_TG_SLOTS-1:0] s_req_slot_valid,
    input logic [`KX_TG_SLOTS*`KX_TG_OFF_W-1:0] s_req_slot_off,
    input logic [          `KX_TG_HCOUNT_W-1:0] s_req_hist_count,
    input logic                                 s_req_hist_dir,

    input logic                                 s_cmt_valid,
    input logic                                 s_cmt_thread,
    input logic [             `KX_TG_FTQ_W-1:0] s_cmt_ftq,
    input logic [           `KX_TG_BLOCK_W-1:0] s_cmt_pc,
    input logic [             `KX_TG_SLOTS-1:0] s_cmt_slot_valid,
    input logic [`KX_TG_SLOTS*`KX_TG_OFF_W-1:0] s_cmt_slot_off,
    input logic [             `KX_TG_SLOTS-1:0] s_cmt_taken,

    input logic [             `KX_TG_THREADS-1:0] s_rdr_valid,
    input logic [`KX_TG_THREADS*`KX_TG_FTQ_W-1:0] s_rdr_ftq,

    input logic                           s_apb_psel,
    input logic                           s_apb_penable,
    input logic                           s_apb_pwrite,
    input logic [  `KX_TG_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [  `KX_TG_APB_DATA_W-1:0] s_apb_pwdata,
    input logic [`KX_TG_APB_DATA_W/8-1:0] s_apb_pstrb,
    input logic [                    2:0] s_apb_pprot
);

  localparam int THREADS = `KX_TG_THREADS;
  localparam int TABLES = `KX_TG_TABLES;
  localparam int BANKS = `KX_TG_BANKS;
  localparam int TAG_W = `KX_TG_TAG_W;
  localparam int UTAG_W = `KX_TG_TAG_W - 1;
  localparam int FTQ_W = `KX_TG_FTQ_W;
  localparam int INDEX_W = `KX_TG_FTQ_IDX_W;
  localparam int REC_W = `KX_TG_REC_FOLD_LSB + TABLES * (IDX_W + TAG_W);
  localparam int RECORDS = THREADS * FTQ_DEPTH;
  localparam int BUF_N = 1 << HIST_W;
  localparam int FI_ALL = TABLES * IDX_W;
  localparam int FT_ALL = TABLES * TAG_W;
  localparam int FU_ALL = TABLES * UTAG_W;

  typedef logic [BUF_N-1:0] bits_t;
  typedef logic [HIST_W-1:0] head_t;

  // ==========================================================================
  // Block
  // ==========================================================================
  logic [                   THREADS-1:0] s_req_ready;
  logic                                  m_rsp_valid;
  logic                                  m_rsp_thread;
  logic [                     FTQ_W-1:0] m_rsp_ftq;
  logic [              `KX_TG_SLOTS-1:0] m_rsp_dir;
  logic [`KX_TG_SLOTS*`KX_TG_CONF_W-1:0] m_rsp_conf;
  logic [`KX_TG_SLOTS*`KX_TG_PROV_W-1:0] m_rsp_provider;
  logic [              `KX_TG_SLOTS-1:0] m_rsp_alt;
  logic                                  s_apb_pready;
  logic [         `KX_TG_APB_DATA_W-1:0] s_apb_prdata;
  logic                                  s_apb_pslverr;

  kx_tg_top #(
      .FTQ_DEPTH(FTQ_DEPTH),
      .BASE_W   (BASE_W),
      .IDX_W    (IDX_W),
      .HIST_W   (HIST_W),
      .LEN1     (LEN1),
      .LEN2     (LEN2),
      .LEN3     (LEN3),
      .LEN4     (LEN4)
  ) u_top (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_req_valid     (s_req_valid),
      .s_req_ready     (s_req_ready),
      .s_req_thread    (s_req_thread),
      .s_req_ftq       (s_req_ftq),
      .s_req_pc        (s_req_pc),
      .s_req_slot_valid(s_req_slot_valid),
      .s_req_slot_off  (s_req_slot_off),
      .s_req_hist_count(s_req_hist_count),
      .s_req_hist_dir  (s_req_hist_dir),
      .m_rsp_valid     (m_rsp_valid),
      .m_rsp_thread    (m_rsp_thread),
      .m_rsp_ftq       (m_rsp_ftq),
      .m_rsp_dir       (m_rsp_dir),
      .m_rsp_conf      (m_rsp_conf),
      .m_rsp_provider  (m_rsp_provider),
      .m_rsp_alt       (m_rsp_alt),
      .s_cmt_valid     (s_cmt_valid),
      .s_cmt_thread    (s_cmt_thread),
      .s_cmt_ftq       (s_cmt_ftq),
      .s_cmt_pc        (s_cmt_pc),
      .s_cmt_slot_valid(s_cmt_slot_valid),
      .s_cmt_slot_off  (s_cmt_slot_off),
      .s_cmt_taken     (s_cmt_taken),
      .s_rdr_valid     (s_rdr_valid),
      .s_rdr_ftq       (s_rdr_ftq),
      .s_apb_psel      (s_apb_psel),
      .s_apb_penable   (s_apb_penable),
      .s_apb_pwrite    (s_apb_pwrite),
      .s_apb_paddr     (s_apb_paddr),
      .s_apb_pwdata    (s_apb_pwdata),
      .s_apb_pstrb     (s_apb_pstrb),
      .s_apb_pprot     (s_apb_pprot),
      .s_apb_pready    (s_apb_pready),
      .s_apb_prdata    (s_apb_prdata),
      .s_apb_pslverr   (s_apb_pslverr)
  );

  // ==========================================================================
  // Input rules
  // ==========================================================================
  // The first cycle is a reset. Every other input stays free, reset
  // included.
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb begin
    if (init_reg) assume (!rst_n);
  end

  wire  checking = !init_reg;

  // ==========================================================================
  // Transactions at the ports
  // ==========================================================================
  // The ports ignore their inputs in cycle 0 after reset.
  logic live_reg;

  always_ff @(posedge clk) live_reg <= rst_n;

  wire                live = rst_n && live_reg;
  wire                handshake = s_req_valid && s_req_ready[s_req_thread];
  wire                accept = live && handshake;
  wire  [THREADS-1:0] redirect = live ? s_rdr_valid : '0;
  wire                commit = live && s_cmt_valid;

  // Redirects of the last three cycles, and a request held by a low ready
  logic [THREADS-1:0] redirect_one_reg;
  logic [THREADS-1:0] redirect_two_reg;
  logic [THREADS-1:0] redirect_three_reg;
  logic               wait_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      redirect_one_reg   <= '0;
      redirect_two_reg   <= '0;
      redirect_three_reg <= '0;
      wait_reg           <= 1'b0;
    end else begin
      redirect_one_reg   <= redirect;
      redirect_two_reg   <= redirect_one_reg;
      redirect_three_reg <= redirect_two_reg;
      wait_reg           <= live && s_req_valid && !s_req_ready[s_req_thread];
    end
  end

  // ==========================================================================
  // Lookup and allocation write per bank
  // ==========================================================================
  logic [BANKS-1:0] bank_lookup;
  logic [BANKS-1:0] bank_tag_write;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign bank_lookup[bank]    = u_top.g_bank[bank].u_bank.lk_en;
    assign bank_tag_write[bank] = u_top.g_bank[bank].u_bank.wr_tag_en;
  end

`ifdef FV_LOOKUP_WRITE
  always_ff @(posedge clk) begin
    if (checking) begin
      assert ((bank_lookup & bank_tag_write) == '0);
    end
  end
`endif

  // ==========================================================================
  // Shadow lookup pipeline
  // ==========================================================================
  // A request accepted in cycle a responds in a + 2 unless a redirect of its
  // thread arrives in a or a + 1.
  logic             p1_valid_reg;
  logic             p1_thread_reg;
  logic [FTQ_W-1:0] p1_ftq_reg;
  logic             p2_valid_reg;
  logic             p2_thread_reg;
  logic [FTQ_W-1:0] p2_ftq_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_reg <= 1'b0;
      p2_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= accept && !redirect[s_req_thread];
      p2_valid_reg <= p1_valid_reg && !redirect[p1_thread_reg];
    end
    p1_thread_reg <= s_req_thread;
    p1_ftq_reg    <= s_req_ftq;
    p2_thread_reg <= p1_thread_reg;
    p2_ftq_reg    <= p1_ftq_reg;
  end

  wire [INDEX_W-1:0] p2_index = p2_ftq_reg[INDEX_W-1:0];
  wire               p2_kept = int'(p2_index) < FTQ_DEPTH;
  wire               p2_write = p2_valid_reg && p2_kept;
  int                p2_record;

  assign p2_record = int'(p2_thread_reg) * FTQ_DEPTH + (p2_kept ? int'(p2_index) : 0);

  // ==========================================================================
  // Shadow records
  // ==========================================================================
  // Each record keeps the pointer and data of the last response written to
  // it. A commit of that pointer in a later cycle is the commit of the block
  // that wrote the record. Neither a redirect nor a commit retires the
  // record here, because the record file acts on neither, so the commit of
  // a dead or committed block is checked as well.
  wire                           write_en = u_top.u_pred.meta_wr_en;
  wire                           write_thread = u_top.u_pred.meta_wr_thread;
  wire  [INDEX_W-1:0]            write_index = u_top.u_pred.meta_wr_index;
  wire  [  REC_W-1:0]            write_data = u_top.u_pred.meta_wr_data;
  wire                           read_en = u_top.u_update.meta_rd_en;
  wire                           read_thread = u_top.u_update.meta_rd_thread;
  wire  [INDEX_W-1:0]            read_index = u_top.u_update.meta_rd_index;
  wire                           read_valid = u_top.u_update.meta_rd_valid;
  wire  [  REC_W-1:0]            read_data = u_top.u_update.meta_rd_data;

  logic [RECORDS-1:0]            written_reg;
  logic [RECORDS-1:0][FTQ_W-1:0] owner_ftq_reg;
  logic [RECORDS-1:0][REC_W-1:0] owner_data_reg;

  wire  [INDEX_W-1:0]            cmt_index = s_cmt_ftq[INDEX_W-1:0];
  wire                           cmt_kept = int'(cmt_index) < FTQ_DEPTH;
  int                            cmt_record;

  assign cmt_record = int'(s_cmt_thread) * FTQ_DEPTH + (cmt_kept ? int'(cmt_index) : 0);
  wire cmt_rsp_now = p2_valid_reg && (p2_thread_reg == s_cmt_thread) && (p2_index == cmt_index);

  // The commit of a block whose own response wrote the record
  wire cmt_own = commit && cmt_kept && written_reg[cmt_record] &&
      (owner_ftq_reg[cmt_record] == s_cmt_ftq) && !cmt_rsp_now;

  always_ff @(posedge clk) begin
    for (int record = 0; record < RECORDS; record++) begin
      if (!rst_n) begin
        written_reg[record] <= 1'b0;
      end else if (p2_write && (p2_record == record)) begin
        written_reg[record]    <= 1'b1;
        owner_ftq_reg[record]  <= p2_ftq_reg;
        owner_data_reg[record] <= write_data;
      end
    end
  end

  // Commit of the last cycle and the record its block's response wrote
  logic             own_reg;
  logic [REC_W-1:0] expect_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      own_reg <= 1'b0;
    end else begin
      own_reg <= cmt_own;
    end
    expect_reg <= owner_data_reg[cmt_record];
  end

`ifdef FV_RECORD
  always_ff @(posedge clk) begin
    if (checking) begin
      // Response and record write against the shadow pipeline
      assert (m_rsp_valid == p2_valid_reg);
      assert (!p2_valid_reg || ((m_rsp_thread == p2_thread_reg) && (m_rsp_ftq == p2_ftq_reg)));
      assert (write_en == p2_write);
      assert (!p2_write || ((write_thread == p2_thread_reg) && (write_index == p2_index)));

      // Lookup pipeline registers against the shadow
      assert (u_top.u_pred.live_reg == live_reg);
      assert (u_top.u_pred.p1_valid_reg == p1_valid_reg);
      assert (!p1_valid_reg ||
              ((u_top.u_pred.p1_thread_reg == p1_thread_reg) &&
               (u_top.u_pred.p1_ftq_reg == p1_ftq_reg)));
      assert (u_top.u_pred.p2_valid_reg == p2_valid_reg);
      assert (!p2_valid_reg ||
              ((u_top.u_pred.p2_thread_reg == p2_thread_reg) &&
               (u_top.u_pred.p2_ftq_reg == p2_ftq_reg) && (u_top.u_pred.p2_record_reg == p2_kept)));

      // Record read of the commit
      assert (!commit || (read_en && (read_thread == s_cmt_thread) && (read_index == cmt_index)));

      // The record of a commit's own block, valid and exact
      assert (!own_reg || read_valid);
      assert (!(own_reg && read_valid) || (read_data == expect_reg));
    end
  end

  // Record file contents against the shadow, which close the induction
  for (genvar thread = 0; thread < THREADS; thread++) begin : g_record_thread
    for (genvar index = 0; index < FTQ_DEPTH; index++) begin : g_record
      localparam int RECORD = thread * FTQ_DEPTH + index;

      always_ff @(posedge clk) begin
        if (checking) begin
          assert (u_top.u_meta.valid_reg[RECORD] == written_reg[RECORD]);
          assert (!written_reg[RECORD] ||
                  (u_top.u_meta.g_store[thread].mem[index] == owner_data_reg[RECORD]));
        end
      end
    end
  end
`endif

  // ==========================================================================
  // Reference folds
  // ==========================================================================
  // Bit k of a fold of width w over L bits is the XOR of every h[j] with
  // j < L and j mod w = k, taken from the window of the LEN4 most recent
  // bits.
  function automatic int len_of(int table_index);
    case (table_index)
      0:       return LEN1;
      1:       return LEN2;
      2:       return LEN3;
      default: return LEN4;
    endcase
  endfunction

  function automatic logic [LEN4-1:0] window_of(bits_t bits, head_t head);
    logic [LEN4-1:0] window;
    for (int age = 0; age < LEN4; age++) begin
      window[age] = bits[head_t'(head-head_t'(age+1))];
    end
    return window;
  endfunction

  function automatic logic [LEN4-1:0] mask_of(int table_index, int width, int position);
    logic [LEN4-1:0] mask = '0;
    for (int age = 0; age < len_of(table_index); age++) begin
      if (age % width == position) mask[age] = 1'b1;
    end
    return mask;
  endfunction

  function automatic logic [FI_ALL-1:0][LEN4-1:0] fi_masks();
    logic [FI_ALL-1:0][LEN4-1:0] masks;
    for (int k = 0; k < TABLES; k++) begin
      for (int b = 0; b < IDX_W; b++) masks[k*IDX_W+b] = mask_of(k, IDX_W, b);
    end
    return masks;
  endfunction

  function automatic logic [FT_ALL-1:0][LEN4-1:0] ft_masks();
    logic [FT_ALL-1:0][LEN4-1:0] masks;
    for (int k = 0; k < TABLES; k++) begin
      for (int b = 0; b < TAG_W; b++) masks[k*TAG_W+b] = mask_of(k, TAG_W, b);
    end
    return masks;
  endfunction

  function automatic logic [FU_ALL-1:0][LEN4-1:0] fu_masks();
    logic [FU_ALL-1:0][LEN4-1:0] masks;
    for (int k = 0; k < TABLES; k++) begin
      for (int b = 0; b < UTAG_W; b++) masks[k*UTAG_W+b] = mask_of(k, UTAG_W, b);
    end
    return masks;
  endfunction

  localparam logic [FI_ALL-1:0][LEN4-1:0] FI_MASK = fi_masks();
  localparam logic [FT_ALL-1:0][LEN4-1:0] FT_MASK = ft_masks();
  localparam logic [FU_ALL-1:0][LEN4-1:0] FU_MASK = fu_masks();

  function automatic logic [FI_ALL-1:0] fi_of(logic [LEN4-1:0] window);
    logic [FI_ALL-1:0] folds;
    for (int b = 0; b < FI_ALL; b++) folds[b] = ^(window & FI_MASK[b]);
    return folds;
  endfunction

  function automatic logic [FT_ALL-1:0] ft_of(logic [LEN4-1:0] window);
    logic [FT_ALL-1:0] folds;
    for (int b = 0; b < FT_ALL; b++) folds[b] = ^(window & FT_MASK[b]);
    return folds;
  endfunction

  function automatic logic [FU_ALL-1:0] fu_of(logic [LEN4-1:0] window);
    logic [FU_ALL-1:0] folds;
    for (int b = 0; b < FU_ALL; b++) folds[b] = ^(window & FU_MASK[b]);
    return folds;
  endfunction

  // Combined tag fold FC = FT ^ (FU << 1)
  function automatic logic [FT_ALL-1:0] fc_of(logic [LEN4-1:0] window);
    logic [FT_ALL-1:0] ft = ft_of(window);
    logic [FU_ALL-1:0] fu = fu_of(window);
    logic [FT_ALL-1:0] folds;
    for (int k = 0; k < TABLES; k++) begin
      folds[k*TAG_W+:TAG_W] = ft[k*TAG_W+:TAG_W] ^ {fu[k*UTAG_W+:UTAG_W], 1'b0};
    end
    return folds;
  endfunction

  // ==========================================================================
  // Lookup folds
  // ==========================================================================
  // The request's thread buffer and head after its own insertion
  bits_t lookup_buffer;
  head_t lookup_head;

  always_comb begin
    lookup_buffer = u_top.u_hist.buffer_reg[s_req_thread*BUF_N+:BUF_N];
    lookup_head   = u_top.u_hist.head_reg[s_req_thread*HIST_W+:HIST_W];
    if (s_req_hist_count[1]) begin
      lookup_buffer[lookup_head] = 1'b0;
      lookup_head = lookup_head + 1'b1;
    end
    if (s_req_hist_count != 2'd0) begin
      lookup_buffer[lookup_head] = s_req_hist_dir;
      lookup_head = lookup_head + 1'b1;
    end
  end

  wire [LEN4-1:0] lookup_window = window_of(lookup_buffer, lookup_head);
  wire lookup_index_match = u_top.u_pred.fold_index == fi_of(lookup_window);
  wire lookup_tag_match = u_top.u_pred.fold_tag == fc_of(lookup_window);

`ifdef FV_FOLDS
  always_ff @(posedge clk) begin
    if (checking) begin
      // Folds of every accepted request
      assert (!handshake || (lookup_index_match && lookup_tag_match));

      // Repair window and ready
      assert (u_top.u_hist.rotate_reg == u_top.u_pred.rdr_prev_reg);
      assert ((s_req_ready & u_top.u_hist.repair) == '0);
    end
  end

  // Fold registers and the repair window, which close the induction
  for (genvar thread = 0; thread < THREADS; thread++) begin : g_fold_thread
    bits_t            buffer;
    head_t            head;
    logic  [LEN4-1:0] window;

    assign buffer = u_top.u_hist.buffer_reg[thread*BUF_N+:BUF_N];
    assign head   = u_top.u_hist.head_reg[thread*HIST_W+:HIST_W];
    assign window = window_of(buffer, head);

    wire fi_match = u_top.u_hist.fi_reg[thread*FI_ALL+:FI_ALL] == fi_of(window);
    wire ft_match = u_top.u_hist.ft_reg[thread*FT_ALL+:FT_ALL] == ft_of(window);
    wire fu_match = u_top.u_hist.fu_reg[thread*FU_ALL+:FU_ALL] == fu_of(window);
    wire window_match = u_top.u_hist.window_reg[thread*LEN4+:LEN4] == window;
    wire tree_only = u_top.u_hist.tree_reg[thread] && !u_top.u_hist.rotate_reg[thread];

    always_ff @(posedge clk) begin
      if (checking) begin
        assert (u_top.u_hist.repair[thread] || (fi_match && ft_match && fu_match));
        assert (!tree_only || window_match);
      end
    end
  end
`endif

`ifdef FV_REACH
  // ==========================================================================
  // Reach
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (checking && rst_n) begin
      // Allocation write, and one in the cycle after a held request
      cover (bank_tag_write != '0);
      cover ((bank_tag_write != '0) && wait_reg);

      // Commit of a block that responded, with its record
      cover (own_reg && read_valid);

      // Lookup right after a repair, with history in its folds
      cover (accept && redirect_three_reg[s_req_thread] && !redirect_two_reg[s_req_thread] &&
             !redirect_one_reg[s_req_thread] && (u_top.u_pred.fold_index != '0) &&
             (u_top.u_pred.fold_tag != '0));
    end
  end
`endif

endmodule
