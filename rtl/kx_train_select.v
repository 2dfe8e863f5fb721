// ============================================================================
// kx_train_select.v : One-hot select of outcome results
// ============================================================================

module kx_train_select #(
    parameter WIDTH   = 1,
    parameter CHOICES = 2
) (
    input  wire [      CHOICES-1:0] select,
    input  wire [CHOICES*WIDTH-1:0] data,
    output reg  [        WIDTH-1:0] result
);

  integer choice;

  always @* begin
    result = {WIDTH{1'b0}};
    for (choice = 0; choice < CHOICES; choice = choice + 1) begin
      result = result | ({WIDTH{select[choice]}} & data[choice*WIDTH+:WIDTH]);
    end
  end

endmodule
