// ============================================================================
// kx_tg_hist_chk.sv : Global history folds, repair and invariant checker
// ============================================================================

`include "kx_tg_params.vh"

module kx_tg_hist_chk #(
    parameter FTQ_DEPTH = `KX_TG_FTQ_DEPTH,
    parameter IDX_W     = `KX_TG_IDX_W,
    parameter HIST_W    = `KX_TG_HIST_W,
    parameter LEN1      = `KX_TG_LEN1,
    parameter LEN2      = `KX_TG_LEN2,
    parameter LEN3      = `KX_TG_LEN3,
    parameter LEN4      = `KX_TG_LEN4
) (
    input logic clk,
    input logic rst_n,

    // Ports of the unit
    input logic                                       req_accept,
    input logic                                       req_thread,
    input logic [               `KX_TG_FTQ_IDX_W-1:0] req_index,
    input logic [                `KX_TG_HCOUNT_W-1:0] req_count,
    input logic                                       req_dir,
    input logic [            `KX_TG_TABLES*IDX_W-1:0] fold_index,
    input logic [     `KX_TG_TABLES*`KX_TG_TAG_W-1:0] fold_tag,
    input logic [                 `KX_TG_THREADS-1:0] rdr_take,
    input logic [`KX_TG_THREADS*`KX_TG_FTQ_IDX_W-1:0] rdr_index,
    input logic [                 `KX_TG_THREADS-1:0] repair,

    // State of the unit
    input logic [                   `KX_TG_THREADS*(1<<HIST_W)-1:0] buffer_reg,
    input logic [                        `KX_TG_THREADS*HIST_W-1:0] head_reg,
    input logic [              `KX_TG_THREADS*FTQ_DEPTH*HIST_W-1:0] ckpt_reg,
    input logic [           `KX_TG_THREADS*`KX_TG_TABLES*IDX_W-1:0] fi_reg,
    input logic [    `KX_TG_THREADS*`KX_TG_TABLES*`KX_TG_TAG_W-1:0] ft_reg,
    input logic [`KX_TG_THREADS*`KX_TG_TABLES*(`KX_TG_TAG_W-1)-1:0] fu_reg,
    input logic [                          `KX_TG_THREADS*LEN4-1:0] window_reg,
    input logic [                               `KX_TG_THREADS-1:0] rotate_reg,
    input logic [                               `KX_TG_THREADS-1:0] tree_reg
);

  localparam int THREADS = `KX_TG_THREADS;
  localparam int TABLES = `KX_TG_TABLES;
  localparam int TAG_W = `KX_TG_TAG_W;
  localparam int UTAG_W = `KX_TG_TAG_W - 1;
  localparam int IDXF_W = `KX_TG_FTQ_IDX_W;
  localparam int BUF_N = 1 << HIST_W;
  localparam int FI_ALL = TABLES * IDX_W;
  localparam int FT_ALL = TABLES * TAG_W;
  localparam int FU_ALL = TABLES * UTAG_W;

  // Sequence store of the invariant, several buffers deep so that a legal
  // redirect never reaches a bit that it has overwritten
  localparam int SEQ_N = 4 * BUF_N;

  typedef logic [BUF_N-1:0] bits_t;
  typedef logic [HIST_W-1:0] head_t;

  // ==========================================================================
  // Reference folds
  // ==========================================================================
  function automatic int len_of(int table_index);
    case (table_index)
      0:       return LEN1;
      1:       return LEN2;
      2:       return LEN3;
      default: return LEN4;
    endcase
  endfunction

  function automatic logic bit_of(bits_t bits, head_t head, int age);
    return bits[(int'(head)-1-age)&(BUF_N-1)];
  endfunction

  // Bit k of a fold of width w over L bits is the XOR of every h[j] with
  // j < L and j mod w = k
  function automatic logic [FI_ALL-1:0] fi_of(bits_t bits, head_t head);
    logic [FI_ALL-1:0] folds = '0;
    for (int k = 0; k < TABLES; k++) begin
      for (int age = 0; age < len_of(k); age++) begin
        folds[k*IDX_W+age%IDX_W] ^= bit_of(bits, head, age);
      end
    end
    return folds;
  endfunction

  function automatic logic [FT_ALL-1:0] ft_of(bits_t bits, head_t head);
    logic [FT_ALL-1:0] folds = '0;
    for (int k = 0; k < TABLES; k++) begin
      for (int age = 0; age < len_of(k); age++) begin
        folds[k*TAG_W+age%TAG_W] ^= bit_of(bits, head, age);
      end
    end
    return folds;
  endfunction

  function automatic logic [FU_ALL-1:0] fu_of(bits_t bits, head_t head);
    logic [FU_ALL-1:0] folds = '0;
    for (int k = 0; k < TABLES; k++) begin
      for (int age = 0; age < len_of(k); age++) begin
        folds[k*UTAG_W+age%UTAG_W] ^= bit_of(bits, head, age);
      end
    end
    return folds;
  endfunction

  // Combined tag fold FC = FT ^ (FU << 1)
  function automatic logic [FT_ALL-1:0] fc_of(bits_t bits, head_t head);
    logic [FT_ALL-1:0] ft = ft_of(bits, head);
    logic [FU_ALL-1:0] fu = fu_of(bits, head);
    logic [FT_ALL-1:0] folds;
    for (int k = 0; k < TABLES; k++) begin
      folds[k*TAG_W+:TAG_W] = ft[k*TAG_W+:TAG_W] ^ {fu[k*UTAG_W+:UTAG_W], 1'b0};
    end
    return folds;
  endfunction

  function automatic logic [LEN4-1:0] window_of(bits_t bits, head_t head);
    logic [LEN4-1:0] window;
    for (int age = 0; age < LEN4; age++) window[age] = bit_of(bits, head, age);
    return window;
  endfunction

  // ==========================================================================
  // Shadow buffer, head and checkpoints from the ports
  // ==========================================================================
  bits_t shadow_buffer[THREADS];
  head_t shadow_head[THREADS];
  head_t shadow_ckpt[THREADS][FTQ_DEPTH];
  bits_t shadow_buffer_next[THREADS];
  head_t shadow_head_next[THREADS];
  head_t shadow_ckpt_next[THREADS][FTQ_DEPTH];

  // Request index as an integer, compared with the FTQ depth
  int entry;

  assign entry = int'(req_index);

  // History of the request's thread after its insertion
  bits_t lookup_buffer;
  head_t lookup_head;
  logic [FI_ALL-1:0] lookup_index;
  logic [FT_ALL-1:0] lookup_tag;

  function automatic void insert(inout bits_t bits, inout head_t head, input logic [1:0] count,
                                 input logic dir);
    if (count >= 2'd2) begin
      bits[head] = 1'b0;
      head = head + 1'b1;
    end
    if (count != 2'd0) begin
      bits[head] = dir;
      head = head + 1'b1;
    end
  endfunction

  always_comb begin
    lookup_buffer = shadow_buffer[req_thread];
    lookup_head   = shadow_head[req_thread];
    insert(lookup_buffer, lookup_head, req_count, req_dir);
    lookup_index = fi_of(lookup_buffer, lookup_head);
    lookup_tag   = fc_of(lookup_buffer, lookup_head);
  end

  // Redirects read the checkpoints before the request writes its own, and an
  // index past the FTQ keeps the head after the insertion
  always_comb begin
    for (int t = 0; t < THREADS; t++) begin
      int point;
      shadow_buffer_next[t] = shadow_buffer[t];
      shadow_head_next[t]   = shadow_head[t];
      shadow_ckpt_next[t]   = shadow_ckpt[t];
      if (req_accept && (int'(req_thread) == t)) begin
        insert(shadow_buffer_next[t], shadow_head_next[t], req_count, req_dir);
        if (entry < FTQ_DEPTH) shadow_ckpt_next[t][entry] = shadow_head_next[t];
      end
      point = int'(rdr_index[t*IDXF_W+:IDXF_W]);
      if (rdr_take[t] && (point < FTQ_DEPTH)) shadow_head_next[t] = shadow_ckpt[t][point];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < THREADS; t++) begin
        shadow_buffer[t] <= '0;
        shadow_head[t]   <= '0;
        for (int e = 0; e < FTQ_DEPTH; e++) shadow_ckpt[t][e] <= '0;
      end
    end else begin
      shadow_buffer <= shadow_buffer_next;
      shadow_head   <= shadow_head_next;
      shadow_ckpt   <= shadow_ckpt_next;
    end
  end

  // ==========================================================================
  // Repair cycles
  // ==========================================================================
  logic [THREADS-1:0] rdr_one_reg;
  logic [THREADS-1:0] rdr_two_reg;
  logic [THREADS-1:0] repair_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rdr_one_reg <= '0;
      rdr_two_reg <= '0;
      repair_reg  <= '0;
    end else begin
      rdr_one_reg <= rdr_take;
      rdr_two_reg <= rdr_one_reg;
      repair_reg  <= repair;
    end
  end

  // ==========================================================================
  // Unit state seen per thread
  // ==========================================================================
  bits_t unit_buffer[THREADS];
  head_t unit_head[THREADS];
  logic [THREADS-1:0] state_match;
  logic [THREADS-1:0] fold_match;
  logic [THREADS-1:0] window_match;
  logic [THREADS-1:0] repaired_match;

  always_comb begin
    for (int t = 0; t < THREADS; t++) begin
      logic [FI_ALL-1:0] fi;
      logic [FT_ALL-1:0] ft;
      logic [FU_ALL-1:0] fu;
      unit_buffer[t] = buffer_reg[t*BUF_N+:BUF_N];
      unit_head[t] = head_reg[t*HIST_W+:HIST_W];
      fi = fi_reg[t*FI_ALL+:FI_ALL];
      ft = ft_reg[t*FT_ALL+:FT_ALL];
      fu = fu_reg[t*FU_ALL+:FU_ALL];

      state_match[t] = (unit_buffer[t] == shadow_buffer[t]) && (unit_head[t] == shadow_head[t]);
      for (int e = 0; e < FTQ_DEPTH; e++) begin
        if (ckpt_reg[(t*FTQ_DEPTH+e)*HIST_W+:HIST_W] != shadow_ckpt[t][e]) state_match[t] = 1'b0;
      end

      fold_match[t] = (fi == fi_of(unit_buffer[t], unit_head[t])) && (
          ft == ft_of(unit_buffer[t], unit_head[t])) && (fu == fu_of(unit_buffer[t], unit_head[t]));

      window_match[t] = window_reg[t*LEN4+:LEN4] == window_of(unit_buffer[t], unit_head[t]);

      repaired_match[t] = (fi == fi_of(shadow_buffer[t], shadow_head[t])) &&
          (ft == ft_of(shadow_buffer[t], shadow_head[t])) &&
          (fu == fu_of(shadow_buffer[t], shadow_head[t]));
    end
  end

  // ==========================================================================
  // Sequence of inserted bits
  // ==========================================================================
  // Each thread keeps the bits of its surviving path and the length of the
  // path after every request. A redirect cuts the path back to the length of
  // its point. The invariant holds for legal traffic only, so it is switched
  // off for the thread until reset by a redirect that the sequence cannot
  // place: an index past the FTQ, an index not requested since a cut below
  // its length, or a point so far back that the unit's buffer has been
  // written over it since.
  logic [SEQ_N-1:0] seq_bits[THREADS];
  int seq_len[THREADS];
  int seq_high[THREADS];
  int seq_point[THREADS][FTQ_DEPTH];
  logic [FTQ_DEPTH-1:0] seq_known[THREADS];
  logic [THREADS-1:0] seq_on;

  logic [SEQ_N-1:0] seq_bits_next[THREADS];
  int seq_len_next[THREADS];
  int seq_high_next[THREADS];
  int seq_point_next[THREADS][FTQ_DEPTH];
  logic [FTQ_DEPTH-1:0] seq_known_next[THREADS];
  logic [THREADS-1:0] seq_on_next;
  logic [THREADS-1:0] seq_match;

  always_comb begin
    for (int t = 0; t < THREADS; t++) begin
      int   point;
      int   cut;
      logic placed;
      seq_bits_next[t]  = seq_bits[t];
      seq_len_next[t]   = seq_len[t];
      seq_high_next[t]  = seq_high[t];
      seq_point_next[t] = seq_point[t];
      seq_known_next[t] = seq_known[t];
      seq_on_next[t]    = seq_on[t];

      point = int'(rdr_index[t*IDXF_W+:IDXF_W]);
      placed = (point < FTQ_DEPTH) && seq_known[t][point];
      cut = placed ? seq_point[t][point] : 0;

      if (req_accept && (int'(req_thread) == t)) begin
        if (req_count >= 2'd2) begin
          seq_bits_next[t][seq_len_next[t]%SEQ_N] = 1'b0;
          seq_len_next[t]++;
        end
        if (req_count != 2'd0) begin
          seq_bits_next[t][seq_len_next[t]%SEQ_N] = req_dir;
          seq_len_next[t]++;
        end
        if (seq_len_next[t] > seq_high_next[t]) seq_high_next[t] = seq_len_next[t];
        if (entry < FTQ_DEPTH) begin
          seq_point_next[t][entry] = seq_len_next[t];
          seq_known_next[t][entry] = 1'b1;
        end
      end

      if (rdr_take[t]) begin
        if (!placed || (seq_high_next[t] - cut > BUF_N - LEN4)) begin
          seq_on_next[t] = 1'b0;
        end else begin
          seq_len_next[t] = cut;
          for (int e = 0; e < FTQ_DEPTH; e++) begin
            if (seq_point_next[t][e] > cut) seq_known_next[t][e] = 1'b0;
          end
        end
      end

      // Most recent LEN4 bits of the unit against the path, zeros before it
      seq_match[t] = (int'(unit_head[t]) == (seq_len[t] % BUF_N));
      for (int age = 0; age < LEN4; age++) begin
        automatic int   position = seq_len[t] - 1 - age;
        automatic logic expect_bit = (position >= 0) ? seq_bits[t][position%SEQ_N] : 1'b0;
        if (bit_of(unit_buffer[t], unit_head[t], age) != expect_bit) seq_match[t] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < THREADS; t++) begin
        seq_bits[t]  <= '0;
        seq_len[t]   <= 0;
        seq_high[t]  <= 0;
        seq_known[t] <= '0;
        for (int e = 0; e < FTQ_DEPTH; e++) seq_point[t][e] <= 0;
      end
      seq_on <= '1;
    end else begin
      seq_bits  <= seq_bits_next;
      seq_len   <= seq_len_next;
      seq_high  <= seq_high_next;
      seq_point <= seq_point_next;
      seq_known <= seq_known_next;
      seq_on    <= seq_on_next;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // kx_tg_pred holds the thread's ready low for the repair
  a_accept_repair :
  assert property (@(posedge clk) disable iff (!rst_n) req_accept |-> !repair[req_thread])
  else $error("kx_tg_hist: request of thread %0d accepted during its repair", req_thread);

  a_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_accept && !repair[req_thread] |->
      (fold_index == lookup_index) && (fold_tag == lookup_tag))
  else
    $error(
        "kx_tg_hist: folds of thread %0d are %h %h, expected %h %h",
        req_thread,
        fold_index,
        fold_tag,
        lookup_index,
        lookup_tag
    );

  a_repair_window :
  assert property (@(posedge clk) disable iff (!rst_n) repair == (rdr_one_reg | rdr_two_reg))
  else $error("kx_tg_hist: repair %b, expected %b", repair, rdr_one_reg | rdr_two_reg);

  a_repair_stages :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rotate_reg == rdr_one_reg) && (tree_reg == rdr_two_reg))
  else $error("kx_tg_hist: repair stages %b %b", rotate_reg, tree_reg);

  for (genvar t = 0; t < THREADS; t++) begin : g_thread
    a_state :
    assert property (@(posedge clk) disable iff (!rst_n) state_match[t])
    else $error("kx_tg_hist: buffer, head or checkpoint of thread %0d differs from its ports", t);

    a_fold_regs :
    assert property (@(posedge clk) disable iff (!rst_n) !repair[t] |-> fold_match[t])
    else $error("kx_tg_hist: fold registers of thread %0d differ from its buffer and head", t);

    a_window :
    assert property (@(posedge clk) disable iff (!rst_n)
      tree_reg[t] && !rotate_reg[t] |-> window_match[t])
    else $error("kx_tg_hist: repair window of thread %0d differs from its buffer and head", t);

    a_repaired :
    assert property (@(posedge clk) disable iff (!rst_n)
      repair_reg[t] && !repair[t] |-> repaired_match[t])
    else $error("kx_tg_hist: folds of thread %0d after its repair differ from the history", t);

    a_sequence :
    assert property (@(posedge clk) disable iff (!rst_n)
      req_accept && (int'(req_thread) == t) && seq_on[t] |-> seq_match[t])
    else $error("kx_tg_hist: history of thread %0d differs from its surviving path", t);

    c_restart :
    cover property (@(posedge clk) disable iff (!rst_n) rdr_take[t] && repair[t]);
  end

  c_both_threads :
  cover property (@(posedge clk) disable iff (!rst_n) &rdr_take);

endmodule

bind kx_tg_hist kx_tg_hist_chk #(
    .FTQ_DEPTH(FTQ_DEPTH),
    .IDX_W    (IDX_W),
    .HIST_W   (HIST_W),
    .LEN1     (LEN1),
    .LEN2     (LEN2),
    .LEN3     (LEN3),
    .LEN4     (LEN4)
) u_hist_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .req_accept(req_accept),
    .req_thread(req_thread),
    .req_index (req_index),
    .req_count (req_count),
    .req_dir   (req_dir),
    .fold_index(fold_index),
    .fold_tag  (fold_tag),
    .rdr_take  (rdr_take),
    .rdr_index (rdr_index),
    .repair    (repair),
    .buffer_reg(buffer_reg),
    .head_reg  (head_reg),
    .ckpt_reg  (ckpt_reg),
    .fi_reg    (fi_reg),
    .ft_reg    (ft_reg),
    .fu_reg    (fu_reg),
    .window_reg(window_reg),
    .rotate_reg(rotate_reg),
    .tree_reg  (tree_reg)
);
