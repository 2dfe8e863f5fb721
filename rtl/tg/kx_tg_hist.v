// ============================================================================
// kx_tg_hist.v : Per-thread speculative global history
// ============================================================================

`include "kx_tg_params.vh"

module kx_tg_hist #(
    parameter FTQ_DEPTH = `KX_TG_FTQ_DEPTH,
    parameter IDX_W     = `KX_TG_IDX_W,
    parameter HIST_W    = `KX_TG_HIST_W,
    parameter LEN1      = `KX_TG_LEN1,
    parameter LEN2      = `KX_TG_LEN2,
    parameter LEN3      = `KX_TG_LEN3,
    parameter LEN4      = `KX_TG_LEN4
) (
    input wire clk,
    input wire rst_n,

    // Accepted request (P0)
    input wire                        req_accept,
    input wire                        req_thread,
    input wire [`KX_TG_FTQ_IDX_W-1:0] req_index,
    input wire [ `KX_TG_HCOUNT_W-1:0] req_count,
    input wire                        req_dir,

    // Folds of the accepted request after its insertion
    output wire [       `KX_TG_TABLES*IDX_W-1:0] fold_index,
    output wire [`KX_TG_TABLES*`KX_TG_TAG_W-1:0] fold_tag,

    // Redirects, one lane per thread
    input wire [                 `KX_TG_THREADS-1:0] rdr_take,
    input wire [`KX_TG_THREADS*`KX_TG_FTQ_IDX_W-1:0] rdr_index,

    // Thread in its repair window (ready low for the repair)
    output wire [`KX_TG_THREADS-1:0] repair
);

  localparam THREADS = `KX_TG_THREADS;
  localparam TABLES = `KX_TG_TABLES;
  localparam TAG_W = `KX_TG_TAG_W;
  localparam UTAG_W = `KX_TG_TAG_W - 1;
  localparam IDXF_W = `KX_TG_FTQ_IDX_W;
  localparam BUF_N = 1 << HIST_W;
  localparam SLOTS = 1 << IDXF_W;
  localparam FI_ALL = TABLES * IDX_W;
  localparam FT_ALL = TABLES * TAG_W;
  localparam FU_ALL = TABLES * UTAG_W;
  localparam CKPT_ALL = FTQ_DEPTH * HIST_W;

  localparam [HIST_W-1:0] HEAD_ONE = 1;
  localparam [HIST_W-1:0] HEAD_TWO = 2;
  localparam [IDXF_W:0] DEPTH = FTQ_DEPTH[IDXF_W:0];

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  reg  [   THREADS*BUF_N-1:0] buffer_reg;
  reg  [  THREADS*HIST_W-1:0] head_reg;
  reg  [THREADS*CKPT_ALL-1:0] ckpt_reg;
  reg  [  THREADS*FI_ALL-1:0] fi_reg;
  reg  [  THREADS*FT_ALL-1:0] ft_reg;
  reg  [  THREADS*FU_ALL-1:0] fu_reg;
  reg  [    THREADS*LEN4-1:0] window_reg;
  reg  [         THREADS-1:0] rotate_reg;
  reg  [         THREADS-1:0] tree_reg;

  wire [   THREADS*BUF_N-1:0] buffer_next;
  wire [  THREADS*HIST_W-1:0] head_next;
  wire [THREADS*CKPT_ALL-1:0] ckpt_next;
  wire [  THREADS*FI_ALL-1:0] fi_next;
  wire [  THREADS*FT_ALL-1:0] ft_next;
  wire [  THREADS*FU_ALL-1:0] fu_next;
  wire [    THREADS*LEN4-1:0] window_next;

  // Folds after the request's insertion, per thread
  wire [  THREADS*FI_ALL-1:0] fi_ins;
  wire [  THREADS*FT_ALL-1:0] fc_ins;

  // Count 3 inserts the same two bits as count 2
  wire                        ins_one = |req_count;
  wire                        ins_two = req_count[1];

  // --------------------------------------------------------------------------
  // Threads
  // --------------------------------------------------------------------------
  genvar t, e, i, s, j, k;
  generate
    for (t = 0; t < THREADS; t = t + 1) begin : g_thread
      localparam [0:0] THREAD = t;

      wire take = req_accept & (req_thread == THREAD);
      wire [BUF_N-1:0] buffer = buffer_reg[t*BUF_N+:BUF_N];
      wire [HIST_W-1:0] head = head_reg[t*HIST_W+:HIST_W];
      wire [IDXF_W-1:0] point = rdr_index[t*IDXF_W+:IDXF_W];

      // Head after the insertion
      wire [HIST_W-1:0] head_ins = ins_two ? head + HEAD_TWO : ins_one ? head + HEAD_ONE : head;
      wire [HIST_W-1:0] head_keep = take ? head_ins : head;

      // Checkpoints
      wire [HIST_W-1:0] ckpt_entry[0:SLOTS-1];
      for (e = 0; e < SLOTS; e = e + 1) begin : g_ckpt
        if (e < FTQ_DEPTH) begin : g_kept
          localparam [IDXF_W-1:0] ENTRY = e;
          wire [HIST_W-1:0] value = ckpt_reg[(t*FTQ_DEPTH+e)*HIST_W+:HIST_W];
          wire write = take & (req_index == ENTRY);
          assign ckpt_entry[e] = value;
          assign ckpt_next[(t*FTQ_DEPTH+e)*HIST_W+:HIST_W] = write ? head_ins : value;
        end else begin : g_none
          assign ckpt_entry[e] = {HIST_W{1'b0}};
        end
      end

      // The redirect reads the checkpoint as it stood before this cycle. An
      // index past the FTQ keeps the head, after the insertion of any request.
      wire restore = rdr_take[t] & ({1'b0, point} < DEPTH);
      assign head_next[t*HIST_W+:HIST_W] = restore ? ckpt_entry[point] : head_keep;

      // Buffer write at head, and at head + 1 for two bits
      for (i = 0; i < BUF_N; i = i + 1) begin : g_bit
        localparam [HIST_W-1:0] AT = i;
        localparam [HIST_W-1:0] BEFORE = (i + BUF_N - 1) % BUF_N;
        wire first = take & ins_one & (head == AT);
        wire second = take & ins_two & (head == BEFORE);
        assign buffer_next[t*BUF_N+i] = second ? req_dir : first ? req_dir & ~ins_two : buffer[i];
      end

      // Repair rotator, a right rotation by the head in HIST_W stages, so
      // bit BUF_N-1-j of the last stage is h[j]
      wire [(HIST_W+1)*BUF_N-1:0] stage;
      assign stage[BUF_N-1:0] = buffer;
      for (s = 0; s < HIST_W; s = s + 1) begin : g_stage
        localparam SHIFT = 1 << s;
        wire [BUF_N-1:0] from = stage[s*BUF_N+:BUF_N];
        wire [BUF_N-1:0] rotated = {from[SHIFT-1:0], from[BUF_N-1:SHIFT]};
        assign stage[(s+1)*BUF_N+:BUF_N] = head[s] ? rotated : from;
      end

      wire [LEN4-1:0] window = window_reg[t*LEN4+:LEN4];
      for (j = 0; j < LEN4; j = j + 1) begin : g_window
        assign window_next[t*LEN4+j] = rotate_reg[t] ? stage[HIST_W*BUF_N+BUF_N-1-j] : window[j];
      end

      // Tables
      for (k = 0; k < TABLES; k = k + 1) begin : g_table
        localparam integer LEN = (k == 0) ? LEN1 : (k == 1) ? LEN2 : (k == 2) ? LEN3 : LEN4;
        localparam integer FI_AT = t * FI_ALL + k * IDX_W;
        localparam integer FT_AT = t * FT_ALL + k * TAG_W;
        localparam integer FU_AT = t * FU_ALL + k * UTAG_W;

        // Bits that leave the window, h[LEN-1] and h[LEN-2], read through
        // fixed rotations of the buffer so that the select is the head alone
        wire [BUF_N-1:0] view_last = {buffer[BUF_N-LEN-1:0], buffer[BUF_N-1:BUF_N-LEN]};
        wire [BUF_N-1:0] view_next = {buffer[BUF_N-LEN:0], buffer[BUF_N-1:BUF_N-LEN+1]};
        wire leave_last = view_last[head];
        wire leave_next = view_next[head];

        wire [IDX_W-1:0] fi_value = fi_reg[FI_AT+:IDX_W];
        wire [TAG_W-1:0] ft_value = ft_reg[FT_AT+:TAG_W];
        wire [UTAG_W-1:0] fu_value = fu_reg[FU_AT+:UTAG_W];
        wire [IDX_W-1:0] fi_step;
        wire [TAG_W-1:0] ft_step;
        wire [UTAG_W-1:0] fu_step;
        wire [IDX_W-1:0] fi_tree;
        wire [TAG_W-1:0] ft_tree;
        wire [UTAG_W-1:0] fu_tree;

        kx_tg_hist_fold #(
            .LEN  (LEN),
            .WIDTH(IDX_W)
        ) u_fi (
            .ins_one   (ins_one),
            .ins_two   (ins_two),
            .ins_dir   (req_dir),
            .fold_value(fi_value),
            .leave_last(leave_last),
            .leave_next(leave_next),
            .window    (window[LEN-1:0]),
            .fold_next (fi_step),
            .fold_tree (fi_tree)
        );

        kx_tg_hist_fold #(
            .LEN  (LEN),
            .WIDTH(TAG_W)
        ) u_ft (
            .ins_one   (ins_one),
            .ins_two   (ins_two),
            .ins_dir   (req_dir),
            .fold_value(ft_value),
            .leave_last(leave_last),
            .leave_next(leave_next),
            .window    (window[LEN-1:0]),
            .fold_next (ft_step),
            .fold_tree (ft_tree)
        );

        kx_tg_hist_fold #(
            .LEN  (LEN),
            .WIDTH(UTAG_W)
        ) u_fu (
            .ins_one   (ins_one),
            .ins_two   (ins_two),
            .ins_dir   (req_dir),
            .fold_value(fu_value),
            .leave_last(leave_last),
            .leave_next(leave_next),
            .window    (window[LEN-1:0]),
            .fold_next (fu_step),
            .fold_tree (fu_tree)
        );

        // The tree write of the last repair cycle wins, because no request of
        // the thread is accepted in it
        assign fi_next[FI_AT+:IDX_W] = tree_reg[t] ? fi_tree : take ? fi_step : fi_value;
        assign ft_next[FT_AT+:TAG_W] = tree_reg[t] ? ft_tree : take ? ft_step : ft_value;
        assign fu_next[FU_AT+:UTAG_W] = tree_reg[t] ? fu_tree : take ? fu_step : fu_value;

        assign fi_ins[FI_AT+:IDX_W] = fi_step;
        assign fc_ins[t*FT_ALL+k*TAG_W+:TAG_W] = ft_step ^ {fu_step, 1'b0};
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      buffer_reg <= {(THREADS * BUF_N) {1'b0}};
      head_reg   <= {(THREADS * HIST_W) {1'b0}};
      ckpt_reg   <= {(THREADS * CKPT_ALL) {1'b0}};
      fi_reg     <= {(THREADS * FI_ALL) {1'b0}};
      ft_reg     <= {(THREADS * FT_ALL) {1'b0}};
      fu_reg     <= {(THREADS * FU_ALL) {1'b0}};
      rotate_reg <= {THREADS{1'b0}};
      tree_reg   <= {THREADS{1'b0}};
    end else begin
      buffer_reg <= buffer_next;
      head_reg   <= head_next;
      ckpt_reg   <= ckpt_next;
      fi_reg     <= fi_next;
      ft_reg     <= ft_next;
      fu_reg     <= fu_next;
      rotate_reg <= rdr_take;
      tree_reg   <= rotate_reg;
    end
  end

  // Loaded in the rotate cycle and read only in the tree cycle after it
  always @(posedge clk) begin
    window_reg <= window_next;
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign fold_index = req_thread ? fi_ins[FI_ALL+:FI_ALL] : fi_ins[0+:FI_ALL];
  assign fold_tag = req_thread ? fc_ins[FT_ALL+:FT_ALL] : fc_ins[0+:FT_ALL];
  assign repair = rotate_reg | tree_reg;

endmodule
