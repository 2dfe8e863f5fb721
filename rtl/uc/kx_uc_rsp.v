// ============================================================================
// kx_uc_rsp.v : Response queue with squash by thread
// ============================================================================

`include "kx_uc_params.vh"

module kx_uc_rsp #(
    parameter SETS      = `KX_UC_SETS,
    parameter RSP_DEPTH = `KX_UC_RSP_DEPTH
) (
    input wire clk,
    input wire rst_n,

    // Push from L3
    input wire                                push_valid,
    input wire                                push_thread,
    input wire [            `KX_UC_FTQ_W-1:0] push_ftq,
    input wire                                push_hit,
    input wire                                push_last,
    input wire [            `KX_UC_CNT_W-1:0] push_count,
    input wire [`KX_UC_UOPS*`KX_UC_UOP_W-1:0] push_uop,
    input wire [`KX_UC_UOPS*`KX_UC_OFF_W-1:0] push_uop_off,
    input wire [            `KX_UC_END_W-1:0] push_end,
    input wire [            $clog2(SETS)-1:0] push_set,
    input wire [            `KX_UC_WAY_W-1:0] push_way,

    // Response port
    output wire                                m_rsp_valid,
    input  wire                                m_rsp_ready,
    output wire                                m_rsp_thread,
    output wire [            `KX_UC_FTQ_W-1:0] m_rsp_ftq,
    output wire                                m_rsp_hit,
    output wire                                m_rsp_last,
    output wire [            `KX_UC_CNT_W-1:0] m_rsp_count,
    output wire [`KX_UC_UOPS*`KX_UC_UOP_W-1:0] m_rsp_uop,
    output wire [`KX_UC_UOPS*`KX_UC_OFF_W-1:0] m_rsp_uop_off,
    output wire [            `KX_UC_END_W-1:0] m_rsp_end,

    // Redirect
    input wire s_rdr_valid,
    input wire s_rdr_thread,

    // Room
    output wire [$clog2(RSP_DEPTH)+1-1:0] rsp_free,

    // Held ways
    input  wire [$clog2(SETS)-1:0] held_set,
    output wire [ `KX_UC_WAYS-1:0] rsp_held,

    // Counter events
    output wire                    ev_uops_valid,
    output wire                    ev_uops_thread,
    output wire [`KX_UC_CNT_W-1:0] ev_uops_count
);

  localparam SET_W = $clog2(SETS);
  localparam FREE_W = $clog2(RSP_DEPTH) + 1;
  localparam FTQ_W = `KX_UC_FTQ_W;
  localparam CNT_W = `KX_UC_CNT_W;
  localparam END_W = `KX_UC_END_W;
  localparam WAY_W = `KX_UC_WAY_W;
  localparam WAYS = `KX_UC_WAYS;
  localparam UOP_ROW_W = `KX_UC_UOPS * `KX_UC_UOP_W;
  localparam OFF_ROW_W = `KX_UC_UOPS * `KX_UC_OFF_W;
  localparam CANDIDATES = RSP_DEPTH + 1;

  // Entry fields
  localparam ENTRY_THREAD_LSB = 0;
  localparam ENTRY_FTQ_LSB = ENTRY_THREAD_LSB + 1;
  localparam ENTRY_HIT_LSB = ENTRY_FTQ_LSB + FTQ_W;
  localparam ENTRY_LAST_LSB = ENTRY_HIT_LSB + 1;
  localparam ENTRY_COUNT_LSB = ENTRY_LAST_LSB + 1;
  localparam ENTRY_END_LSB = ENTRY_COUNT_LSB + CNT_W;
  localparam ENTRY_SET_LSB = ENTRY_END_LSB + END_W;
  localparam ENTRY_WAY_LSB = ENTRY_SET_LSB + SET_W;
  localparam ENTRY_OFF_LSB = ENTRY_WAY_LSB + WAY_W;
  localparam ENTRY_UOP_LSB = ENTRY_OFF_LSB + OFF_ROW_W;
  localparam ENTRY_W = ENTRY_UOP_LSB + UOP_ROW_W;

  // --------------------------------------------------------------------------
  // Entries
  // --------------------------------------------------------------------------
  // Entry 0 is the head and drives the port directly, so the response fields
  // come from flops.
  reg  [        RSP_DEPTH-1:0] entry_valid_reg;
  reg  [RSP_DEPTH*ENTRY_W-1:0] entry_data_reg;
  reg  [           FREE_W-1:0] free_reg;

  wire [          ENTRY_W-1:0] head = entry_data_reg[0+:ENTRY_W];

  assign m_rsp_valid    = entry_valid_reg[0];
  assign m_rsp_thread   = head[ENTRY_THREAD_LSB];
  assign m_rsp_ftq      = head[ENTRY_FTQ_LSB+:FTQ_W];
  assign m_rsp_hit      = head[ENTRY_HIT_LSB];
  assign m_rsp_last     = head[ENTRY_LAST_LSB];
  assign m_rsp_count    = head[ENTRY_COUNT_LSB+:CNT_W];
  assign m_rsp_end      = head[ENTRY_END_LSB+:END_W];
  assign m_rsp_uop_off  = head[ENTRY_OFF_LSB+:OFF_ROW_W];
  assign m_rsp_uop      = head[ENTRY_UOP_LSB+:UOP_ROW_W];

  assign rsp_free       = free_reg;

  assign ev_uops_valid  = m_rsp_valid && m_rsp_ready;
  assign ev_uops_thread = m_rsp_thread;
  assign ev_uops_count  = m_rsp_count;

  // --------------------------------------------------------------------------
  // Candidates
  // --------------------------------------------------------------------------
  // The head leaves on its handshake, and a redirect removes every entry of
  // its thread after that handshake. The push joins behind the survivors.
  wire [ENTRY_W-1:0] push_data = {
    push_uop,
    push_uop_off,
    push_way,
    push_set,
    push_end,
    push_count,
    push_last,
    push_hit,
    push_ftq,
    push_thread
  };

  reg [CANDIDATES-1:0] candidate_keep;
  reg [CANDIDATES*ENTRY_W-1:0] candidate_data;

  always @* begin : gather
    integer entry;
    for (entry = 0; entry < RSP_DEPTH; entry = entry + 1) begin
      candidate_keep[entry] = entry_valid_reg[entry] &&
          !(s_rdr_valid && (s_rdr_thread == entry_data_reg[entry*ENTRY_W+ENTRY_THREAD_LSB]));
      candidate_data[entry*ENTRY_W+:ENTRY_W] = entry_data_reg[entry*ENTRY_W+:ENTRY_W];
    end
    candidate_keep[0] = candidate_keep[0] && !m_rsp_ready;

    candidate_keep[RSP_DEPTH] = push_valid;
    candidate_data[RSP_DEPTH*ENTRY_W+:ENTRY_W] = push_data;
  end

  // --------------------------------------------------------------------------
  // Packing
  // --------------------------------------------------------------------------
  reg [        RSP_DEPTH-1:0] entry_valid_next;
  reg [RSP_DEPTH*ENTRY_W-1:0] entry_data_next;
  reg [           FREE_W-1:0] used_next;

  always @* begin : pack
    integer candidate;
    integer target;
    integer position;
    entry_valid_next = {RSP_DEPTH{1'b0}};
    entry_data_next  = {(RSP_DEPTH * ENTRY_W) {1'b0}};
    position         = 0;
    for (candidate = 0; candidate < CANDIDATES; candidate = candidate + 1) begin
      for (target = 0; target < RSP_DEPTH; target = target + 1) begin
        if (candidate_keep[candidate] && (position == target)) begin
          entry_valid_next[target] = 1'b1;
          entry_data_next[target*ENTRY_W+:ENTRY_W] = candidate_data[candidate*ENTRY_W+:ENTRY_W];
        end
      end
      if (candidate_keep[candidate]) begin
        position = position + 1;
      end
    end
  end

  always @* begin : occupancy
    integer target;
    used_next = {FREE_W{1'b0}};
    for (target = 0; target < RSP_DEPTH; target = target + 1) begin
      used_next = used_next + {{(FREE_W - 1) {1'b0}}, entry_valid_next[target]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_reg <= {RSP_DEPTH{1'b0}};
      free_reg        <= RSP_DEPTH[FREE_W-1:0];
    end else begin
      entry_valid_reg <= entry_valid_next;
      free_reg        <= RSP_DEPTH[FREE_W-1:0] - used_next;
    end
  end

  always @(posedge clk) begin
    entry_data_reg <= entry_data_next;
  end

  // --------------------------------------------------------------------------
  // Held ways
  // --------------------------------------------------------------------------
  reg [WAYS-1:0] held;

  always @* begin : hold
    integer held_entry;
    held = {WAYS{1'b0}};
    for (held_entry = 0; held_entry < RSP_DEPTH; held_entry = held_entry + 1) begin
      if (entry_valid_reg[held_entry] && entry_data_reg[held_entry*ENTRY_W+ENTRY_HIT_LSB] &&
          (entry_data_reg[held_entry*ENTRY_W+ENTRY_SET_LSB+:SET_W] == held_set)) begin
        held[entry_data_reg[held_entry*ENTRY_W+ENTRY_WAY_LSB+:WAY_W]] = 1'b1;
      end
    end
  end

  assign rsp_held = held;

endmodule
