// ============================================================================
// kx_tg_fv_props.sv : Top-level proof properties as concurrent SVA
// ============================================================================

`include "kx_tg_params.vh"

module kx_tg_fv_props #(
    parameter FTQ_DEPTH = `KX_TG_FTQ_DEPTH,
    parameter IDX_W     = `KX_TG_IDX_W,
    parameter HIST_W    = `KX_TG_HIST_W,
    parameter LEN1      = `KX_TG_LEN1,
    parameter LEN2      = `KX_TG_LEN2,
    parameter LEN3      = `KX_TG_LEN3,
    parameter LEN4      = `KX_TG_LEN4,
    parameter REC_W     = 98
) (
    input logic clk,
    input logic rst_n,

    // Ports of the block
    input logic [ `KX_TG_THREADS-1:0] s_req_ready,
    input logic                       s_req_valid,
    input logic                       s_req_thread,
    input logic [   `KX_TG_FTQ_W-1:0] s_req_ftq,
    input logic [`KX_TG_HCOUNT_W-1:0] s_req_hist_count,
    input logic                       s_req_hist_dir,
    input logic                       s_cmt_valid,
    input logic                       s_cmt_thread,
    input logic [   `KX_TG_FTQ_W-1:0] s_cmt_ftq,
    input logic [ `KX_TG_THREADS-1:0] s_rdr_valid,

    // Lookup enable and tag write of every bank
    input logic [`KX_TG_BANKS-1:0] bank_lk_en,
    input logic [`KX_TG_BANKS-1:0] bank_wr_tag_en,

    // Record write of the prediction pipeline and read of the commit pipeline
    input logic                        meta_wr_en,
    input logic                        meta_wr_thread,
    input logic [`KX_TG_FTQ_IDX_W-1:0] meta_wr_index,
    input logic [           REC_W-1:0] meta_wr_data,
    input logic                        meta_rd_valid,
    input logic [           REC_W-1:0] meta_rd_data,

    // History state and the folds that the prediction pipeline hashes with
    input logic [`KX_TG_THREADS*(2**HIST_W)-1:0] hist_buffer,
    input logic [     `KX_TG_THREADS*HIST_W-1:0] hist_head,
    input logic [       `KX_TG_TABLES*IDX_W-1:0] fold_index,
    input logic [`KX_TG_TABLES*`KX_TG_TAG_W-1:0] fold_tag
);

  localparam int THREADS = `KX_TG_THREADS;
  localparam int TABLES = `KX_TG_TABLES;
  localparam int BANKS = `KX_TG_BANKS;
  localparam int TAG_W = `KX_TG_TAG_W;
  localparam int UTAG_W = `KX_TG_TAG_W - 1;
  localparam int FTQ_W = `KX_TG_FTQ_W;
  localparam int INDEX_W = `KX_TG_FTQ_IDX_W;
  localparam int RECORDS = THREADS * FTQ_DEPTH;
  localparam int BUF_N = 1 << HIST_W;
  localparam int FI_ALL = TABLES * IDX_W;
  localparam int FT_ALL = TABLES * TAG_W;
  localparam int FU_ALL = TABLES * UTAG_W;

  typedef logic [BUF_N-1:0] bits_t;
  typedef logic [HIST_W-1:0] head_t;

  // --------------------------------------------------------------------------
  // Reset seen
  // --------------------------------------------------------------------------
  // The flag starts known so that the cycles before the first reset edge,
  // whose state is random, are never judged.
  // verilator lint_off PROCASSINIT
  logic armed_reg = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk) begin
    if (!rst_n) armed_reg <= 1'b1;
  end

  // --------------------------------------------------------------------------
  // Transactions
  // --------------------------------------------------------------------------
  logic live_reg;

  always_ff @(posedge clk) live_reg <= rst_n;

  wire               live = rst_n && live_reg;
  wire               handshake = s_req_valid && s_req_ready[s_req_thread];
  wire               accept = live && handshake;
  wire [THREADS-1:0] redirect = live ? s_rdr_valid : '0;
  wire               commit = live && s_cmt_valid;

  // ==========================================================================
  // Lookup and allocation write
  // ==========================================================================
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank++) begin : g_bank
      a_lookup_write :
      assert property (@(posedge clk) disable iff (!armed_reg)
                       !(bank_lk_en[bank] && bank_wr_tag_en[bank]));
    end
  endgenerate

  // ==========================================================================
  // Own record of every commit
  // ==========================================================================

  // --------------------------------------------------------------------------
  // Lookup pipeline
  // --------------------------------------------------------------------------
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

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------
  // A record holds the pointer and data of the last response written to it.
  // A commit of that pointer in a later cycle is the commit of the block
  // that wrote the record, whether or not that block is dead or committed.
  logic [RECORDS-1:0]            written_reg;
  logic [RECORDS-1:0][FTQ_W-1:0] owner_ftq_reg;
  logic [RECORDS-1:0][REC_W-1:0] owner_data_reg;

  wire  [INDEX_W-1:0]            cmt_index = s_cmt_ftq[INDEX_W-1:0];
  wire                           cmt_kept = int'(cmt_index) < FTQ_DEPTH;
  int                            cmt_record;

  assign cmt_record = int'(s_cmt_thread) * FTQ_DEPTH + (cmt_kept ? int'(cmt_index) : 0);

  wire cmt_rsp_now = p2_valid_reg && (p2_thread_reg == s_cmt_thread) && (p2_index == cmt_index);
  wire cmt_own = commit && cmt_kept && written_reg[cmt_record] &&
      (owner_ftq_reg[cmt_record] == s_cmt_ftq) && !cmt_rsp_now;
  wire [REC_W-1:0] cmt_expect = owner_data_reg[cmt_record];

  always_ff @(posedge clk) begin
    for (int record = 0; record < RECORDS; record++) begin
      if (!rst_n) begin
        written_reg[record] <= 1'b0;
      end else if (p2_write && (p2_record == record)) begin
        written_reg[record]    <= 1'b1;
        owner_ftq_reg[record]  <= p2_ftq_reg;
        owner_data_reg[record] <= meta_wr_data;
      end
    end
  end

  a_record_write :
  assert property (@(posedge clk) disable iff (!armed_reg)
                   (meta_wr_en == p2_write) &&
                   (!p2_write || ((meta_wr_thread == p2_thread_reg) &&
                                  (meta_wr_index == p2_index))));

  // Record of the last cycle's commit
  logic [REC_W-1:0] expect_reg;

  always_ff @(posedge clk) expect_reg <= cmt_expect;

  a_record_own :
  assert property (@(posedge clk) disable iff (!armed_reg)
                   cmt_own |=> (meta_rd_valid && (meta_rd_data == expect_reg)));

  c_record_own :
  cover property (@(posedge clk) disable iff (!armed_reg) cmt_own);

  // ==========================================================================
  // Lookup folds
  // ==========================================================================
  // Bit k of a fold of width w over L bits is the XOR of every h[j] with
  // j < L and j mod w = k.
  function automatic int len_of(int table_index);
    case (table_index)
      0:       return LEN1;
      1:       return LEN2;
      2:       return LEN3;
      default: return LEN4;
    endcase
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

  // Buffer and head of the request's thread after its own insertion
  bits_t            lookup_buffer;
  head_t            lookup_head;
  logic  [LEN4-1:0] lookup_window;

  always_comb begin
    lookup_buffer = hist_buffer[s_req_thread*BUF_N+:BUF_N];
    lookup_head   = hist_head[s_req_thread*HIST_W+:HIST_W];
    if (s_req_hist_count[1]) begin
      lookup_buffer[lookup_head] = 1'b0;
      lookup_head = lookup_head + 1'b1;
    end
    if (s_req_hist_count != 2'd0) begin
      lookup_buffer[lookup_head] = s_req_hist_dir;
      lookup_head = lookup_head + 1'b1;
    end
    for (int age = 0; age < LEN4; age++) begin
      lookup_window[age] = lookup_buffer[head_t'(lookup_head-head_t'(age+1))];
    end
  end

  logic [FI_ALL-1:0] lookup_fi;
  logic [FT_ALL-1:0] lookup_ft;
  logic [FU_ALL-1:0] lookup_fu;
  logic [FT_ALL-1:0] lookup_fc;

  always_comb begin
    for (int b = 0; b < FI_ALL; b++) lookup_fi[b] = ^(lookup_window & FI_MASK[b]);
    for (int b = 0; b < FT_ALL; b++) lookup_ft[b] = ^(lookup_window & FT_MASK[b]);
    for (int b = 0; b < FU_ALL; b++) lookup_fu[b] = ^(lookup_window & FU_MASK[b]);
    for (int k = 0; k < TABLES; k++) begin
      lookup_fc[k*TAG_W+:TAG_W] = lookup_ft[k*TAG_W+:TAG_W] ^ {lookup_fu[k*UTAG_W+:UTAG_W], 1'b0};
    end
  end

  a_lookup_folds :
  assert property (@(posedge clk) disable iff (!armed_reg)
                   handshake |-> ((fold_index == lookup_fi) && (fold_tag == lookup_fc)));

endmodule

bind kx_tg_top kx_tg_fv_props #(
    .FTQ_DEPTH(FTQ_DEPTH),
    .IDX_W    (IDX_W),
    .HIST_W   (HIST_W),
    .LEN1     (LEN1),
    .LEN2     (LEN2),
    .LEN3     (LEN3),
    .LEN4     (LEN4),
    .REC_W    (REC_W)
) u_fv_props (
    .clk(clk),
    .rst_n(rst_n),
    .s_req_ready(s_req_ready),
    .s_req_valid(s_req_valid),
    .s_req_thread(s_req_thread),
    .s_req_ftq(s_req_ftq),
    .s_req_hist_count(s_req_hist_count),
    .s_req_hist_dir(s_req_hist_dir),
    .s_cmt_valid(s_cmt_valid),
    .s_cmt_thread(s_cmt_thread),
    .s_cmt_ftq(s_cmt_ftq),
    .s_rdr_valid(s_rdr_valid),
    .bank_lk_en({
      g_bank[7].u_bank.lk_en,
      g_bank[6].u_bank.lk_en,
      g_bank[5].u_bank.lk_en,
      g_bank[4].u_bank.lk_en,
      g_bank[3].u_bank.lk_en,
      g_bank[2].u_bank.lk_en,
      g_bank[1].u_bank.lk_en,
      g_bank[0].u_bank.lk_en
    }),
    .bank_wr_tag_en({
      g_bank[7].u_bank.wr_tag_en,
      g_bank[6].u_bank.wr_tag_en,
      g_bank[5].u_bank.wr_tag_en,
      g_bank[4].u_bank.wr_tag_en,
      g_bank[3].u_bank.wr_tag_en,
      g_bank[2].u_bank.wr_tag_en,
      g_bank[1].u_bank.wr_tag_en,
      g_bank[0].u_bank.wr_tag_en
    }),
    .meta_wr_en(u_pred.meta_wr_en),
    .meta_wr_thread(u_pred.meta_wr_thread),
    .meta_wr_index(u_pred.meta_wr_index),
    .meta_wr_data(u_pred.meta_wr_data),
    .meta_rd_valid(u_update.meta_rd_valid),
    .meta_rd_data(u_update.meta_rd_data),
    .hist_buffer(u_hist.buffer_reg),
    .hist_head(u_hist.head_reg),
    .fold_index(u_pred.fold_index),
    .fold_tag(u_pred.fold_tag)
);
