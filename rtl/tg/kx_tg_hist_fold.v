// ============================================================================
// kx_tg_hist_fold.v : One folded history, insertion and repair tree
// ============================================================================

module kx_tg_hist_fold #(
    parameter LEN   = 8,
    parameter WIDTH = 8
) (
    // Insertion of the accepted request
    input wire             ins_one,
    input wire             ins_two,
    input wire             ins_dir,
    input wire [WIDTH-1:0] fold_value,
    input wire             leave_last,
    input wire             leave_next,

    // Window of the restored history, bit j is h[j]
    input wire [LEN-1:0] window,

    output wire [WIDTH-1:0] fold_next,
    output wire [WIDTH-1:0] fold_tree
);

  // Positions that h[LEN-1] reaches after one and after two shifts
  localparam integer POS_ONE = LEN % WIDTH;
  localparam integer POS_TWO = (LEN + 1) % WIDTH;

  // A fold wider than its window keeps its upper bits at zero
  localparam [WIDTH-1:0] LIVE = (LEN >= WIDTH) ? {WIDTH{1'b1}} : ({WIDTH{1'b1}} >> (WIDTH - LEN));

  localparam [WIDTH-1:0] BIT_ZERO = {{(WIDTH - 1) {1'b0}}, 1'b1};

  function [LEN-1:0] tree_mask;
    input integer position;
    integer j;
    begin
      tree_mask = {LEN{1'b0}};
      for (j = 0; j < LEN; j = j + 1) begin
        tree_mask[j] = ((j % WIDTH) == position);
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Insertion
  // --------------------------------------------------------------------------
  // The bits that leave the window are cancelled where the rotation carries
  // them. With two bits the first one inserted is always 0.
  wire [WIDTH-1:0] held = fold_value & LIVE;
  wire [WIDTH-1:0] last_one = {{(WIDTH - 1) {1'b0}}, leave_last} << POS_ONE;
  wire [WIDTH-1:0] last_two = {{(WIDTH - 1) {1'b0}}, leave_last} << POS_TWO;
  wire [WIDTH-1:0] next_two = {{(WIDTH - 1) {1'b0}}, leave_next} << POS_ONE;

  wire [WIDTH-1:0] shift_one = {held[WIDTH-2:0], held[WIDTH-1]} ^ last_one;
  wire [WIDTH-1:0] shift_two = {held[WIDTH-3:0], held[WIDTH-1:WIDTH-2]} ^ last_two ^ next_two;

  wire [WIDTH-1:0] shifted = ins_two ? shift_two : ins_one ? shift_one : held;
  wire [WIDTH-1:0] new_bit = (ins_one & ins_dir) ? BIT_ZERO : {WIDTH{1'b0}};

  assign fold_next = (shifted ^ new_bit) & LIVE;

  // --------------------------------------------------------------------------
  // Repair tree
  // --------------------------------------------------------------------------
  genvar k;
  generate
    for (k = 0; k < WIDTH; k = k + 1) begin : g_tree
      localparam [LEN-1:0] MASK = tree_mask(k);
      assign fold_tree[k] = ^(window & MASK);
    end
  endgenerate

endmodule
