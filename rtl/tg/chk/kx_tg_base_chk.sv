// ============================================================================
// kx_tg_base_chk.sv : Base table port and contents checker
// ============================================================================

`include "kx_tg_params.vh"

module kx_tg_base_chk #(
    parameter BASE_W = `KX_TG_BASE_W
) (
    input logic clk,
    input logic rst_n,

    input logic                                      lk_en,
    input logic [           `KX_TG_SLOTS*BASE_W-1:0] lk_index,
    input logic [`KX_TG_SLOTS*`KX_TG_BASE_CTR_W-1:0] lk_ctr,
    input logic [           `KX_TG_SLOTS*BASE_W-1:0] cr_index,
    input logic [`KX_TG_SLOTS*`KX_TG_BASE_CTR_W-1:0] cr_ctr,
    input logic [                  `KX_TG_SLOTS-1:0] wr_en,
    input logic [           `KX_TG_SLOTS*BASE_W-1:0] wr_index,
    input logic [`KX_TG_SLOTS*`KX_TG_BASE_CTR_W-1:0] wr_ctr
);

  localparam SLOTS = `KX_TG_SLOTS;
  localparam COUNTERS = 1 << BASE_W;
  localparam CTR_W = `KX_TG_BASE_CTR_W;

  // --------------------------------------------------------------------------
  // Known controls
  // --------------------------------------------------------------------------
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({lk_en, wr_en}));

  a_lookup_known :
  assert property (@(posedge clk) disable iff (!rst_n) !lk_en || !$isunknown(lk_index));

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_write_known
    a_write_known :
    assert property (@(posedge clk) disable iff (!rst_n) !wr_en[slot] || !$isunknown(
        {wr_index[slot*BASE_W+:BASE_W], wr_ctr[slot*CTR_W+:CTR_W]}
    ));
  end

  // --------------------------------------------------------------------------
  // Shadow counters
  // --------------------------------------------------------------------------
  // Slot 1 is applied after slot 0, so it wins on an equal index.
  logic [CTR_W-1:0] ctr_q[COUNTERS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int counter = 0; counter < COUNTERS; counter++) begin
        ctr_q[counter] <= `KX_TG_BASE_RESET;
      end
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (wr_en[slot]) begin
          ctr_q[wr_index[slot*BASE_W+:BASE_W]] <= wr_ctr[slot*CTR_W+:CTR_W];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reads against the shadow
  // --------------------------------------------------------------------------
  logic                   lookup_q;
  logic [SLOTS*CTR_W-1:0] lookup_ctr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_q     <= 1'b0;
      lookup_ctr_q <= '0;
    end else begin
      lookup_q <= lk_en;
      if (lk_en) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          lookup_ctr_q[slot*CTR_W+:CTR_W] <= ctr_q[lk_index[slot*BASE_W+:BASE_W]];
        end
      end
    end
  end

  a_lookup_ctr :
  assert property (@(posedge clk) disable iff (!rst_n) !lookup_q || (lk_ctr == lookup_ctr_q));

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_commit_read
    a_commit_ctr :
    assert property (@(posedge clk) disable iff (!rst_n)
        cr_ctr[slot*CTR_W+:CTR_W] == ctr_q[cr_index[slot*BASE_W+:BASE_W]]);
  end

endmodule

bind kx_tg_base kx_tg_base_chk #(
    .BASE_W(BASE_W)
) u_base_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .lk_en   (lk_en),
    .lk_index(lk_index),
    .lk_ctr  (lk_ctr),
    .cr_index(cr_index),
    .cr_ctr  (cr_ctr),
    .wr_en   (wr_en),
    .wr_index(wr_index),
    .wr_ctr  (wr_ctr)
);
