// ============================================================================
// kx_tg_bank_chk.sv : Tagged bank port and contents checker
// ============================================================================

`include "kx_tg_params.vh"

module kx_tg_bank_chk #(
    parameter IDX_W = `KX_TG_IDX_W
) (
    input logic clk,
    input logic rst_n,

    // Lookup
    input logic                    lk_en,
    input logic [       IDX_W-1:0] lk_index,
    input logic [`KX_TG_TAG_W-1:0] lk_tag,
    input logic                    lk_valid,
    input logic [`KX_TG_CTR_W-1:0] lk_ctr,
    input logic                    lk_useful,
    input logic [`KX_TG_GEN_W-1:0] lk_gen,

    // Commit read
    input logic [       IDX_W-1:0] cr_index,
    input logic                    cr_valid,
    input logic [`KX_TG_CTR_W-1:0] cr_ctr,
    input logic                    cr_useful,
    input logic [`KX_TG_GEN_W-1:0] cr_gen,

    // Commit write
    input logic                    wr_en,
    input logic [       IDX_W-1:0] wr_index,
    input logic                    wr_valid,
    input logic [`KX_TG_CTR_W-1:0] wr_ctr,
    input logic                    wr_useful,
    input logic [`KX_TG_GEN_W-1:0] wr_gen,
    input logic                    wr_tag_en,
    input logic [`KX_TG_TAG_W-1:0] wr_tag
);

  localparam ENTRIES = 1 << IDX_W;
  localparam TAG_W = `KX_TG_TAG_W;
  localparam ENTRY_W = 1 + `KX_TG_CTR_W + 1 + `KX_TG_GEN_W;
  localparam VALID_BIT = 0;

  // --------------------------------------------------------------------------
  // Known controls
  // --------------------------------------------------------------------------
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({lk_en, wr_en, wr_tag_en}));

  a_lookup_known :
  assert property (@(posedge clk) disable iff (!rst_n) !lk_en || !$isunknown(lk_index));

  a_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_en || !$isunknown(
      {wr_index, wr_valid, wr_ctr, wr_useful, wr_gen}
  ));

  a_tag_known :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_tag_en || !$isunknown(wr_tag));

  // --------------------------------------------------------------------------
  // Port rules
  // --------------------------------------------------------------------------
  // The tag RAM has one port, so the allocation stall keeps every lookup out
  // of a tag write cycle.
  a_no_lookup_in_tag_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(lk_en && wr_tag_en));

  a_tag_with_write :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_tag_en || wr_en);

  // --------------------------------------------------------------------------
  // Shadow contents
  // --------------------------------------------------------------------------
  // The tag shadow knows a tag only once it has been written since reset,
  // because reset leaves the RAM as it was.
  logic [ENTRY_W-1:0] entry_q       [ENTRIES];
  logic [  TAG_W-1:0] tag_q         [ENTRIES];
  logic [ENTRIES-1:0] tag_written_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        entry_q[entry] <= '0;
      end
      tag_written_q <= '0;
    end else begin
      if (wr_en) begin
        entry_q[wr_index] <= {wr_gen, wr_useful, wr_ctr, wr_valid};
      end
      if (wr_tag_en) begin
        tag_q[wr_index]         <= wr_tag;
        tag_written_q[wr_index] <= 1'b1;
      end
    end
  end

  // An entry turns valid only by an allocation, which writes its tag.
  a_valid_with_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(wr_en && wr_valid && !entry_q[wr_index][VALID_BIT]) || wr_tag_en);

  // --------------------------------------------------------------------------
  // Lookup against the shadow
  // --------------------------------------------------------------------------
  logic               lookup_q;
  logic [ENTRY_W-1:0] lookup_entry_q;
  logic               lookup_tag_known_q;
  logic [  TAG_W-1:0] lookup_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_q           <= 1'b0;
      lookup_entry_q     <= '0;
      lookup_tag_known_q <= 1'b0;
      lookup_tag_q       <= '0;
    end else begin
      lookup_q <= lk_en;
      if (lk_en) begin
        lookup_entry_q     <= entry_q[lk_index];
        lookup_tag_known_q <= tag_written_q[lk_index];
        lookup_tag_q       <= tag_q[lk_index];
      end
    end
  end

  a_lookup_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lookup_q || ({lk_gen, lk_useful, lk_ctr, lk_valid} == lookup_entry_q));

  a_lookup_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(lookup_q && lookup_tag_known_q) || (lk_tag == lookup_tag_q));

  // --------------------------------------------------------------------------
  // Commit read against the shadow
  // --------------------------------------------------------------------------
  a_commit_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      {cr_gen, cr_useful, cr_ctr, cr_valid} == entry_q[cr_index]);

endmodule

bind kx_tg_bank kx_tg_bank_chk #(
    .IDX_W(IDX_W)
) u_bank_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .lk_en    (lk_en),
    .lk_index (lk_index),
    .lk_tag   (lk_tag),
    .lk_valid (lk_valid),
    .lk_ctr   (lk_ctr),
    .lk_useful(lk_useful),
    .lk_gen   (lk_gen),
    .cr_index (cr_index),
    .cr_valid (cr_valid),
    .cr_ctr   (cr_ctr),
    .cr_useful(cr_useful),
    .cr_gen   (cr_gen),
    .wr_en    (wr_en),
    .wr_index (wr_index),
    .wr_valid (wr_valid),
    .wr_ctr   (wr_ctr),
    .wr_useful(wr_useful),
    .wr_gen   (wr_gen),
    .wr_tag_en(wr_tag_en),
    .wr_tag   (wr_tag)
);
