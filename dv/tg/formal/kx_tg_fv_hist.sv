// ============================================================================
// kx_tg_fv_hist.sv : Formal harness and properties of kx_tg_hist
// ============================================================================

`include "kx_tg_params.vh"

module kx_tg_fv_hist #(
    parameter FTQ_DEPTH = 4,
    parameter IDX_W     = 3,
    parameter HIST_W    = 5,
    parameter LEN1      = 2,
    parameter LEN2      = 3,
    parameter LEN3      = 11,
    parameter LEN4      = 13
) (
    input logic clk,

    // Free inputs
    input logic                                       rst_n,
    input logic                                       req_accept,
    input logic                                       req_thread,
    input logic [               `KX_TG_FTQ_IDX_W-1:0] req_index,
    input logic [                `KX_TG_HCOUNT_W-1:0] req_count,
    input logic                                       req_dir,
    input logic [                 `KX_TG_THREADS-1:0] rdr_take,
    input logic [`KX_TG_THREADS*`KX_TG_FTQ_IDX_W-1:0] rdr_index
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
  localparam int CKPT_ALL = FTQ_DEPTH * HIST_W;

  typedef logic [BUF_N-1:0] bits_t;
  typedef logic [HIST_W-1:0] head_t;

  // ==========================================================================
  // Unit
  // ==========================================================================
  logic [TABLES*IDX_W-1:0] fold_index;
  logic [TABLES*TAG_W-1:0] fold_tag;
  logic [     THREADS-1:0] repair;

  kx_tg_hist #(
      .FTQ_DEPTH(FTQ_DEPTH),
      .IDX_W    (IDX_W),
      .HIST_W   (HIST_W),
      .LEN1     (LEN1),
      .LEN2     (LEN2),
      .LEN3     (LEN3),
      .LEN4     (LEN4)
  ) u_hist (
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
      .repair    (repair)
  );

  // ==========================================================================
  // Input rules
  // ==========================================================================
  // The first cycle is a reset. kx_tg_pred holds the ready of a repairing
  // thread low, so no request of it is accepted.
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb begin
    if (init_reg) assume (!rst_n);
    assume (!(rst_n && req_accept && repair[req_thread]));
  end

  // ==========================================================================
  // Reference folds
  // ==========================================================================
  // Bit k of a fold of width w over L bits is the XOR of every h[j] with
  // j < L and j mod w = k. The selections are constant masks over the window
  // of the LEN4 most recent bits.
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

  // h[j] at bit j
  function automatic logic [LEN4-1:0] window_of(bits_t bits, head_t head);
    logic [LEN4-1:0] window;
    for (int age = 0; age < LEN4; age++) begin
      head_t position = head - head_t'(age + 1);
      window[age] = bits[position];
    end
    return window;
  endfunction

  function automatic logic [FI_ALL-1:0] fi_of(bits_t bits, head_t head);
    logic [  LEN4-1:0] window = window_of(bits, head);
    logic [FI_ALL-1:0] folds;
    for (int b = 0; b < FI_ALL; b++) folds[b] = ^(window & FI_MASK[b]);
    return folds;
  endfunction

  function automatic logic [FT_ALL-1:0] ft_of(bits_t bits, head_t head);
    logic [  LEN4-1:0] window = window_of(bits, head);
    logic [FT_ALL-1:0] folds;
    for (int b = 0; b < FT_ALL; b++) folds[b] = ^(window & FT_MASK[b]);
    return folds;
  endfunction

  function automatic logic [FU_ALL-1:0] fu_of(bits_t bits, head_t head);
    logic [  LEN4-1:0] window = window_of(bits, head);
    logic [FU_ALL-1:0] folds;
    for (int b = 0; b < FU_ALL; b++) folds[b] = ^(window & FU_MASK[b]);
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

  // ==========================================================================
  // Shadow history from the ports
  // ==========================================================================
  logic [THREADS*BUF_N-1:0] shadow_buffer;
  logic [THREADS*HIST_W-1:0] shadow_head;
  logic [THREADS*CKPT_ALL-1:0] shadow_ckpt;
  logic [THREADS*BUF_N-1:0] shadow_buffer_next;
  logic [THREADS*HIST_W-1:0] shadow_head_next;
  logic [THREADS*CKPT_ALL-1:0] shadow_ckpt_next;

  always_comb begin
    shadow_buffer_next = shadow_buffer;
    shadow_head_next   = shadow_head;
    shadow_ckpt_next   = shadow_ckpt;
    for (int t = 0; t < THREADS; t++) begin
      bits_t bits;
      head_t head;
      logic [IDXF_W-1:0] point;
      bits  = shadow_buffer[t*BUF_N+:BUF_N];
      head  = shadow_head[t*HIST_W+:HIST_W];
      point = rdr_index[t*IDXF_W+:IDXF_W];
      if (req_accept && (int'(req_thread) == t)) begin
        if (req_count >= 2'd2) begin
          bits[head] = 1'b0;
          head = head + 1'b1;
        end
        if (req_count != 2'd0) begin
          bits[head] = req_dir;
          head = head + 1'b1;
        end
        for (int e = 0; e < FTQ_DEPTH; e++) begin
          if (int'(req_index) == e) shadow_ckpt_next[(t*FTQ_DEPTH+e)*HIST_W+:HIST_W] = head;
        end
      end
      for (int e = 0; e < FTQ_DEPTH; e++) begin
        if (rdr_take[t] && (int'(point) == e)) head = shadow_ckpt[(t*FTQ_DEPTH+e)*HIST_W+:HIST_W];
      end
      shadow_buffer_next[t*BUF_N+:BUF_N] = bits;
      shadow_head_next[t*HIST_W+:HIST_W] = head;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_buffer <= '0;
      shadow_head   <= '0;
      shadow_ckpt   <= '0;
    end else begin
      shadow_buffer <= shadow_buffer_next;
      shadow_head   <= shadow_head_next;
      shadow_ckpt   <= shadow_ckpt_next;
    end
  end

  // Folds of the request's thread after its insertion
  bits_t lookup_buffer;
  head_t lookup_head;

  always_comb begin
    lookup_buffer = req_thread ? shadow_buffer[BUF_N+:BUF_N] : shadow_buffer[0+:BUF_N];
    lookup_head   = req_thread ? shadow_head[HIST_W+:HIST_W] : shadow_head[0+:HIST_W];
    if (req_count >= 2'd2) begin
      lookup_buffer[lookup_head] = 1'b0;
      lookup_head = lookup_head + 1'b1;
    end
    if (req_count != 2'd0) begin
      lookup_buffer[lookup_head] = req_dir;
      lookup_head = lookup_head + 1'b1;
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
  // Properties
  // ==========================================================================
  // Each is one expression over the present state and inputs. The state and
  // window properties are the invariants that close the induction.
  wire checking = rst_n && !init_reg;
  wire index_match = fold_index == fi_of(lookup_buffer, lookup_head);
  wire tag_match = fold_tag == fc_of(lookup_buffer, lookup_head);

  always_ff @(posedge clk) begin
    if (checking) begin
      // Repair cycles and stages
      assert (repair == (rdr_one_reg | rdr_two_reg));
      assert ((u_hist.rotate_reg == rdr_one_reg) && (u_hist.tree_reg == rdr_two_reg));

      // Lookup folds after the insertion (history invariant)
      assert (!(req_accept && !repair[req_thread]) || (index_match && tag_match));
    end
  end

  for (genvar t = 0; t < THREADS; t++) begin : g_thread
    bits_t unit_buffer;
    head_t unit_head;
    bits_t ref_buffer;
    head_t ref_head;
    logic [FI_ALL-1:0] fi;
    logic [FT_ALL-1:0] ft;
    logic [FU_ALL-1:0] fu;

    assign unit_buffer = u_hist.buffer_reg[t*BUF_N+:BUF_N];
    assign unit_head = u_hist.head_reg[t*HIST_W+:HIST_W];
    assign ref_buffer = shadow_buffer[t*BUF_N+:BUF_N];
    assign ref_head = shadow_head[t*HIST_W+:HIST_W];
    assign fi = u_hist.fi_reg[t*FI_ALL+:FI_ALL];
    assign ft = u_hist.ft_reg[t*FT_ALL+:FT_ALL];
    assign fu = u_hist.fu_reg[t*FU_ALL+:FU_ALL];

    wire state_match = (unit_buffer == ref_buffer) && (unit_head == ref_head) &&
        (u_hist.ckpt_reg[t*CKPT_ALL+:CKPT_ALL] == shadow_ckpt[t*CKPT_ALL+:CKPT_ALL]);
    wire fi_match = fi == fi_of(unit_buffer, unit_head);
    wire ft_match = ft == ft_of(unit_buffer, unit_head);
    wire fu_match = fu == fu_of(unit_buffer, unit_head);
    wire fi_repaired = fi == fi_of(ref_buffer, ref_head);
    wire ft_repaired = ft == ft_of(ref_buffer, ref_head);
    wire fu_repaired = fu == fu_of(ref_buffer, ref_head);
    wire fold_match = fi_match && ft_match && fu_match;
    wire repaired_match = fi_repaired && ft_repaired && fu_repaired;
    wire window_match = u_hist.window_reg[t*LEN4+:LEN4] == window_of(unit_buffer, unit_head);
    wire tree_only = u_hist.tree_reg[t] && !u_hist.rotate_reg[t];
    wire repair_end = repair_reg[t] && !repair[t];

    always_ff @(posedge clk) begin
      if (checking) begin
        // Buffer, head and checkpoints against the shadow
        assert (state_match);

        // Fold registers outside a repair (history invariant)
        assert (repair[t] || fold_match);

        // Rotated window in the tree cycle
        assert (!tree_only || window_match);

        // Folds after a repair against the restored history
        assert (!repair_end || repaired_match);
      end
    end
  end

`ifdef FV_REACH
  // ==========================================================================
  // Reach
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (checking) begin
      cover (repair_reg[0] && !repair[0] && req_accept && !req_thread && (fold_index != '0) &&
             (fold_tag != '0));
      cover (rdr_take[1] && repair[1]);
      cover (&repair);
    end
  end
`endif

endmodule
