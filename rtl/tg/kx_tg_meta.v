// ============================================================================
// kx_tg_meta.v : Metadata record file wrapper
// ============================================================================

`include "kx_tg_params.vh"

module kx_tg_meta #(
    parameter FTQ_DEPTH = `KX_TG_FTQ_DEPTH,
    parameter REC_W     = 98
) (
    input wire clk,
    input wire rst_n,

    // Response write
    input wire                        wr_en,
    input wire                        wr_thread,
    input wire [`KX_TG_FTQ_IDX_W-1:0] wr_index,
    input wire [           REC_W-1:0] wr_data,

    // Commit read, record in the next cycle
    input  wire                        rd_en,
    input  wire                        rd_thread,
    input  wire [`KX_TG_FTQ_IDX_W-1:0] rd_index,
    output wire                        rd_valid,
    output wire [           REC_W-1:0] rd_data
);

  localparam THREADS = `KX_TG_THREADS;
  localparam INDEX_W = `KX_TG_FTQ_IDX_W;
  localparam RECORD_ADDR_W = $clog2(FTQ_DEPTH);

  // Record count one bit wider than an index, so 64 records fit
  localparam [INDEX_W:0] RECORDS = FTQ_DEPTH[INDEX_W:0];

  // --------------------------------------------------------------------------
  // Record valid bits
  // --------------------------------------------------------------------------
  reg  [THREADS*FTQ_DEPTH-1:0] valid_reg;

  wire                         wr_in_range = ({1'b0, wr_index} < RECORDS);
  wire                         rd_in_range = ({1'b0, rd_index} < RECORDS);

  wire [          THREADS-1:0] rd_thread_valid;

  genvar thread;
  genvar record;
  generate
    for (thread = 0; thread < THREADS; thread = thread + 1) begin : g_valid
      for (record = 0; record < FTQ_DEPTH; record = record + 1) begin : g_record
        always @(posedge clk) begin
          if (!rst_n) begin
            valid_reg[thread*FTQ_DEPTH+record] <= 1'b0;
          end else if (wr_en && (wr_thread == thread) && (wr_index == record)) begin
            valid_reg[thread*FTQ_DEPTH+record] <= 1'b1;
          end
        end
      end

      // An index past the records reads as invalid through rd_in_range.
      wire [FTQ_DEPTH-1:0] thread_valid = valid_reg[thread*FTQ_DEPTH+:FTQ_DEPTH];
      assign rd_thread_valid[thread] = thread_valid[rd_index[RECORD_ADDR_W-1:0]];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Read valid
  // --------------------------------------------------------------------------
  // A response of the same record in the read cycle lands after the read,
  // so the commit sees neither the old nor the new record.
  wire rd_collide = wr_en && (wr_thread == rd_thread) && (wr_index == rd_index);

  reg  rd_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= 1'b0;
    end else begin
      rd_valid_reg <= rd_en && rd_in_range && rd_thread_valid[rd_thread] && !rd_collide;
    end
  end

  assign rd_valid = rd_valid_reg;

`ifdef KX_TG_MACRO

  // --------------------------------------------------------------------------
  // ASAP7 register files
  // --------------------------------------------------------------------------
  // Two 64-bit register files side by side hold one record at address
  // {thread, index}. Every write stores the whole record, and the spare
  // bits of the upper word are written as zero. A write past the records is
  // dropped, as in the behavioural build.
  localparam MACRO_W = 64;
  localparam MACRO_ADDR_W = 7;
  localparam PAD_W = 2 * MACRO_W - REC_W;

  wire [MACRO_ADDR_W-1:0] macro_waddr = {wr_thread, wr_index};
  wire [MACRO_ADDR_W-1:0] macro_raddr = {rd_thread, rd_index};
  wire [2*MACRO_W-1:0] macro_wdata;
  wire [2*MACRO_W-1:0] macro_rdata;

  genvar half;
  generate
    if (REC_W <= 2 * MACRO_W) begin : g_macro
      if (PAD_W > 0) begin : g_pad
        assign macro_wdata = {{PAD_W{1'b0}}, wr_data};
      end else begin : g_full
        assign macro_wdata = wr_data;
      end

      for (half = 0; half < 2; half = half + 1) begin : g_half
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (macro_raddr),
            .rdata_out(macro_rdata[half*MACRO_W+:MACRO_W]),
            .wclk     (clk),
            .wen_in   (wr_en && wr_in_range),
            .waddr_in (macro_waddr),
            .wdata_in (macro_wdata[half*MACRO_W+:MACRO_W]),
            .wmask_in ({MACRO_W{1'b1}})
        );
      end
    end else begin : g_macro_none
      // No macro of this shape, so the build stops at this missing module.
      kx_tg_meta_no_macro_for_this_shape u_none ();
    end
  endgenerate

  assign rd_data = macro_rdata[REC_W-1:0];

`else

  // --------------------------------------------------------------------------
  // Behavioural records
  // --------------------------------------------------------------------------
  // The records are not reset, because a commit uses one only when its valid
  // bit is set.
  reg  [        REC_W-1:0] rd_data_reg;

  wire [THREADS*REC_W-1:0] rd_thread_data;

  generate
    for (thread = 0; thread < THREADS; thread = thread + 1) begin : g_store
      reg [REC_W-1:0] mem[0:FTQ_DEPTH-1];

      always @(posedge clk) begin
        if (wr_en && wr_in_range && (wr_thread == thread)) begin
          mem[wr_index[RECORD_ADDR_W-1:0]] <= wr_data;
        end
      end

      assign rd_thread_data[thread*REC_W+:REC_W] = mem[rd_index[RECORD_ADDR_W-1:0]];
    end
  endgenerate

  always @(posedge clk) begin
    if (rd_en) begin
      rd_data_reg <= rd_thread ? rd_thread_data[REC_W+:REC_W] : rd_thread_data[0+:REC_W];
    end
  end

  assign rd_data = rd_data_reg;

`endif

endmodule
