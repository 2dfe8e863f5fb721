// ============================================================================
// kx_tg_meta_chk.sv : Metadata record file checker
// ============================================================================

`include "kx_tg_params.vh"

module kx_tg_meta_chk #(
    parameter FTQ_DEPTH = `KX_TG_FTQ_DEPTH,
    parameter REC_W     = 98
) (
    input logic clk,
    input logic rst_n,

    input logic                        wr_en,
    input logic                        wr_thread,
    input logic [`KX_TG_FTQ_IDX_W-1:0] wr_index,
    input logic [           REC_W-1:0] wr_data,
    input logic                        rd_en,
    input logic                        rd_thread,
    input logic [`KX_TG_FTQ_IDX_W-1:0] rd_index,
    input logic                        rd_valid,
    input logic [           REC_W-1:0] rd_data
);

  localparam THREADS = `KX_TG_THREADS;
  localparam INDICES = 1 << `KX_TG_FTQ_IDX_W;

  // --------------------------------------------------------------------------
  // Known controls and write range
  // --------------------------------------------------------------------------
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({wr_en, rd_en}));

  a_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_en || !$isunknown(
      {wr_thread, wr_index, wr_data}
  ));

  a_read_known :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_en || !$isunknown(
      {rd_thread, rd_index}
  ));

  a_write_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_en || (int'(wr_index) < FTQ_DEPTH));

  // --------------------------------------------------------------------------
  // Shadow records
  // --------------------------------------------------------------------------
  // Every thread and index has a slot here, so a record is known once it
  // has been written since reset.
  logic [  REC_W-1:0] record_q [THREADS] [INDICES];
  logic [INDICES-1:0] written_q[THREADS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int thread = 0; thread < THREADS; thread++) begin
        written_q[thread] <= '0;
      end
    end else if (wr_en) begin
      record_q[wr_thread][wr_index]  <= wr_data;
      written_q[wr_thread][wr_index] <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Reads against the shadow
  // --------------------------------------------------------------------------
  logic             expect_valid_q;
  logic [REC_W-1:0] expect_data_q;

  wire              read_collide = wr_en && (wr_thread == rd_thread) && (wr_index == rd_index);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_valid_q <= 1'b0;
      expect_data_q  <= '0;
    end else begin
      expect_valid_q <= rd_en && (int'(rd_index) < FTQ_DEPTH) && written_q[rd_thread][rd_index] &&
          !read_collide;
      if (rd_en) begin
        expect_data_q <= record_q[rd_thread][rd_index];
      end
    end
  end

  a_read_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid == expect_valid_q);

  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_valid || (rd_data == expect_data_q));

endmodule

bind kx_tg_meta kx_tg_meta_chk #(
    .FTQ_DEPTH(FTQ_DEPTH),
    .REC_W    (REC_W)
) u_meta_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .wr_en    (wr_en),
    .wr_thread(wr_thread),
    .wr_index (wr_index),
    .wr_data  (wr_data),
    .rd_en    (rd_en),
    .rd_thread(rd_thread),
    .rd_index (rd_index),
    .rd_valid (rd_valid),
    .rd_data  (rd_data)
);
