// ============================================================================
// kx_uc_lookup.v : Lookup pipeline from request to response push
// ============================================================================

`include "kx_uc_params.vh"

module kx_uc_lookup #(
    parameter SETS      = `KX_UC_SETS,
    parameter RSP_DEPTH = `KX_UC_RSP_DEPTH
) (
    input wire clk,
    input wire rst_n,

    // Request port
    input  wire                    s_req_valid,
    output wire                    s_req_ready,
    input  wire                    s_req_thread,
    input  wire [`KX_UC_FTQ_W-1:0] s_req_ftq,
    input  wire [`KX_UC_WIN_W-1:0] s_req_addr,
    input  wire [`KX_UC_OFF_W-1:0] s_req_entry,
    input  wire [`KX_UC_OFF_W-1:0] s_req_exit,

    // Redirect
    input wire s_rdr_valid,
    input wire s_rdr_thread,

    // Control
    input wire cfg_en,

    // Tag compare of L1
    output wire                                 cmp_valid,
    output wire                                 cmp_enable,
    output wire                                 cmp_thread,
    output wire [             $clog2(SETS)-1:0] cmp_set,
    output wire [`KX_UC_WIN_W-$clog2(SETS)-1:0] cmp_tag,
    output wire [             `KX_UC_OFF_W-1:0] cmp_entry,
    output wire [             `KX_UC_OFF_W-1:0] cmp_exit,
    input  wire                                 cmp_hit,
    input  wire [             `KX_UC_PARTS-1:0] cmp_need,
    input  wire [`KX_UC_PARTS*`KX_UC_WAY_W-1:0] cmp_way,
    input  wire [             `KX_UC_END_W-1:0] cmp_end,

    // RAM read
    output wire                                 rd_request,
    output wire [$clog2(SETS)+`KX_UC_WAY_W-1:0] rd_addr,
    input  wire                                 rd_grant,
    input  wire [            `KX_UC_WORD_W-1:0] ram_rdata,

    // Response push
    output wire                                push_valid,
    output wire                                push_thread,
    output wire [            `KX_UC_FTQ_W-1:0] push_ftq,
    output wire                                push_hit,
    output wire                                push_last,
    output wire [            `KX_UC_CNT_W-1:0] push_count,
    output wire [`KX_UC_UOPS*`KX_UC_UOP_W-1:0] push_uop,
    output wire [`KX_UC_UOPS*`KX_UC_OFF_W-1:0] push_uop_off,
    output wire [            `KX_UC_END_W-1:0] push_end,
    output wire [            $clog2(SETS)-1:0] push_set,
    output wire [            `KX_UC_WAY_W-1:0] push_way,
    input  wire [     $clog2(RSP_DEPTH)+1-1:0] rsp_free,

    // Held ways
    input  wire [$clog2(SETS)-1:0] held_set,
    output wire [ `KX_UC_WAYS-1:0] lookup_held,

    // Counter events
    output wire ev_req_valid,
    output wire ev_req_thread,
    output wire ev_hit_valid,
    output wire ev_hit_thread
);

  localparam SET_W = $clog2(SETS);
  localparam TAG_W = `KX_UC_WIN_W - SET_W;
  localparam FREE_W = $clog2(RSP_DEPTH) + 1;
  localparam FTQ_W = `KX_UC_FTQ_W;
  localparam OFF_W = `KX_UC_OFF_W;
  localparam END_W = `KX_UC_END_W;
  localparam WAY_W = `KX_UC_WAY_W;
  localparam WAYS = `KX_UC_WAYS;
  localparam PARTS = `KX_UC_PARTS;

  // The issue queue sits behind the L2 slot, so slot 0 is L2 and slots 1 and
  // 2 are the queue entries.
  localparam SLOTS = `KX_UC_IQ_DEPTH + 1;
  localparam CANDIDATES = SLOTS + 1;

  // Slot fields
  localparam SLOT_THREAD_LSB = 0;
  localparam SLOT_FTQ_LSB = SLOT_THREAD_LSB + 1;
  localparam SLOT_SET_LSB = SLOT_FTQ_LSB + FTQ_W;
  localparam SLOT_HIT_LSB = SLOT_SET_LSB + SET_W;
  localparam SLOT_NEED_LSB = SLOT_HIT_LSB + 1;
  localparam SLOT_WAY_LSB = SLOT_NEED_LSB + PARTS;
  localparam SLOT_END_LSB = SLOT_WAY_LSB + PARTS * WAY_W;
  localparam SLOT_EXIT_LSB = SLOT_END_LSB + END_W;
  localparam SLOT_W = SLOT_EXIT_LSB + OFF_W;

  // --------------------------------------------------------------------------
  // L0 acceptance
  // --------------------------------------------------------------------------
  reg ready_reg;

  // Reset also gates the output, so that ready is low from the first reset
  // cycle on, before the register has been cleared.
  assign s_req_ready = ready_reg && rst_n;

  wire accept = s_req_valid && s_req_ready;
  wire accept_squashed = s_rdr_valid && (s_rdr_thread == s_req_thread);

  assign ev_req_valid  = accept;
  assign ev_req_thread = s_req_thread;

  // --------------------------------------------------------------------------
  // L1 registers
  // --------------------------------------------------------------------------
  reg             l1_valid_reg;
  reg             l1_live_reg;
  reg             l1_enable_reg;
  reg             l1_thread_reg;
  reg [FTQ_W-1:0] l1_ftq_reg;
  reg [SET_W-1:0] l1_set_reg;
  reg [TAG_W-1:0] l1_tag_reg;
  reg [OFF_W-1:0] l1_entry_reg;
  reg [OFF_W-1:0] l1_exit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      l1_valid_reg <= 1'b0;
      l1_live_reg  <= 1'b0;
    end else begin
      l1_valid_reg <= accept;
      l1_live_reg  <= accept && !accept_squashed;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      l1_enable_reg <= cfg_en;
      l1_thread_reg <= s_req_thread;
      l1_ftq_reg    <= s_req_ftq;
      l1_set_reg    <= s_req_addr[SET_W-1:0];
      l1_tag_reg    <= s_req_addr[`KX_UC_WIN_W-1:SET_W];
      l1_entry_reg  <= s_req_entry;
      l1_exit_reg   <= s_req_exit;
    end
  end

  // A request squashed at acceptance is still compared, so that its hit is
  // counted and its tree touched.
  assign cmp_valid     = l1_valid_reg;
  assign cmp_enable    = l1_enable_reg;
  assign cmp_thread    = l1_thread_reg;
  assign cmp_set       = l1_set_reg;
  assign cmp_tag       = l1_tag_reg;
  assign cmp_entry     = l1_entry_reg;
  assign cmp_exit      = l1_exit_reg;

  assign ev_hit_valid  = l1_valid_reg && cmp_hit;
  assign ev_hit_thread = l1_thread_reg;

  // --------------------------------------------------------------------------
  // Slot state
  // --------------------------------------------------------------------------
  reg  [       SLOTS-1:0] slot_valid_reg;
  reg  [SLOTS*SLOT_W-1:0] slot_data_reg;

  wire [      SLOT_W-1:0] l2_data = slot_data_reg[0+:SLOT_W];
  wire                    l2_valid = slot_valid_reg[0];
  wire                    l2_thread = l2_data[SLOT_THREAD_LSB];
  wire                    l2_hit = l2_data[SLOT_HIT_LSB];
  wire [       PARTS-1:0] l2_need = l2_data[SLOT_NEED_LSB+:PARTS];
  wire [ PARTS*WAY_W-1:0] l2_way = l2_data[SLOT_WAY_LSB+:PARTS*WAY_W];

  // --------------------------------------------------------------------------
  // L2 step
  // --------------------------------------------------------------------------
  // The current part always sits in part position 0 of the L2 slot, because
  // every step shifts the ways and needed parts down by one. The RAM address
  // is therefore taken from flops.
  reg                     l3_valid_reg;
  reg                     l3_thread_reg;
  reg  [       FTQ_W-1:0] l3_ftq_reg;
  reg                     l3_hit_reg;
  reg                     l3_last_reg;
  reg  [       SET_W-1:0] l3_set_reg;
  reg  [       WAY_W-1:0] l3_way_reg;
  reg  [       OFF_W-1:0] l3_exit_reg;
  reg  [       END_W-1:0] l3_end_reg;

  // A step needs a free response entry beyond the push of L3, because the
  // free count is registered and does not see this cycle's handshake.
  wire [      FREE_W-1:0] l3_pending = {{(FREE_W - 1) {1'b0}}, l3_valid_reg};
  wire                    room = rsp_free > l3_pending;

  assign rd_request = l2_valid && l2_hit && room;
  assign rd_addr    = {l2_data[SLOT_SET_LSB+:SET_W], l2_way[0+:WAY_W]};

  wire l2_step = l2_valid && room && (!l2_hit || rd_grant);
  wire l2_last = !l2_need[1];
  wire l2_squashed = s_rdr_valid && (s_rdr_thread == l2_thread);

  always @(posedge clk) begin
    if (!rst_n) begin
      l3_valid_reg <= 1'b0;
    end else begin
      l3_valid_reg <= l2_step && !l2_squashed;
    end
  end

  always @(posedge clk) begin
    if (l2_step) begin
      l3_thread_reg <= l2_thread;
      l3_ftq_reg    <= l2_data[SLOT_FTQ_LSB+:FTQ_W];
      l3_hit_reg    <= l2_hit;
      l3_last_reg   <= l2_last;
      l3_set_reg    <= l2_data[SLOT_SET_LSB+:SET_W];
      l3_way_reg    <= l2_way[0+:WAY_W];
      l3_exit_reg   <= l2_data[SLOT_EXIT_LSB+:OFF_W];
      l3_end_reg    <= l2_data[SLOT_END_LSB+:END_W];
    end
  end

  // --------------------------------------------------------------------------
  // Slot candidates
  // --------------------------------------------------------------------------
  // Candidates in age order: the L2 slot after its step, the queue entries,
  // and the L1 result. Survivors are packed from slot 0 on.
  reg  [       CANDIDATES-1:0] candidate_keep;
  reg  [CANDIDATES*SLOT_W-1:0] candidate_data;

  wire [           SLOT_W-1:0] l2_stepped_data;
  wire [           SLOT_W-1:0] l1_result_data;
  wire [            PARTS-1:0] l1_need = cmp_need & {PARTS{cmp_hit}};

  assign l2_stepped_data[SLOT_WAY_LSB-1:0] = {l2_need >> 1, l2_data[SLOT_HIT_LSB:0]};
  assign l2_stepped_data[SLOT_W-1:SLOT_WAY_LSB] = {l2_data[SLOT_W-1:SLOT_END_LSB], l2_way >> WAY_W};

  assign l1_result_data = {
    l1_exit_reg, cmp_end, cmp_way, l1_need, cmp_hit, l1_set_reg, l1_ftq_reg, l1_thread_reg
  };

  wire l1_enters = l1_valid_reg && l1_live_reg && !(s_rdr_valid && (s_rdr_thread == l1_thread_reg));

  always @* begin : gather
    integer slot;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      candidate_keep[slot] = slot_valid_reg[slot] &&
          !(s_rdr_valid && (s_rdr_thread == slot_data_reg[slot*SLOT_W+SLOT_THREAD_LSB]));
      candidate_data[slot*SLOT_W+:SLOT_W] = slot_data_reg[slot*SLOT_W+:SLOT_W];
    end

    candidate_keep[0] = candidate_keep[0] && !(l2_step && l2_last);
    if (l2_step) begin
      candidate_data[0+:SLOT_W] = l2_stepped_data;
    end

    candidate_keep[SLOTS] = l1_enters;
    candidate_data[SLOTS*SLOT_W+:SLOT_W] = l1_result_data;
  end

  // --------------------------------------------------------------------------
  // Slot packing
  // --------------------------------------------------------------------------
  reg [       SLOTS-1:0] slot_valid_next;
  reg [SLOTS*SLOT_W-1:0] slot_data_next;

  always @* begin : pack
    integer candidate;
    integer target;
    integer position;
    slot_valid_next = {SLOTS{1'b0}};
    slot_data_next  = {(SLOTS * SLOT_W) {1'b0}};
    position        = 0;
    for (candidate = 0; candidate < CANDIDATES; candidate = candidate + 1) begin
      for (target = 0; target < SLOTS; target = target + 1) begin
        if (candidate_keep[candidate] && (position == target)) begin
          slot_valid_next[target] = 1'b1;
          slot_data_next[target*SLOT_W+:SLOT_W] = candidate_data[candidate*SLOT_W+:SLOT_W];
        end
      end
      if (candidate_keep[candidate]) begin
        position = position + 1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_reg <= {SLOTS{1'b0}};
    end else begin
      slot_valid_reg <= slot_valid_next;
    end
  end

  always @(posedge clk) begin
    slot_data_reg <= slot_data_next;
  end

  // --------------------------------------------------------------------------
  // Ready
  // --------------------------------------------------------------------------
  // Ready is raised only while the queue behind L2 is empty after this cycle.
  // A request accepted next cycle then finds a slot even when the request now
  // entering L1 is also waiting and L2 does not move for two cycles.
  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg <= 1'b0;
    end else begin
      ready_reg <= !slot_valid_next[1];
    end
  end

  // --------------------------------------------------------------------------
  // L3 trim and push
  // --------------------------------------------------------------------------
  wire l3_squashed = s_rdr_valid && (s_rdr_thread == l3_thread_reg);

  assign push_valid  = l3_valid_reg && !l3_squashed;
  assign push_thread = l3_thread_reg;
  assign push_ftq    = l3_ftq_reg;
  assign push_hit    = l3_hit_reg;
  assign push_last   = l3_last_reg;
  assign push_set    = l3_set_reg;
  assign push_way    = l3_way_reg;

  kx_uc_lookup_trim u_trim (
      .word       (ram_rdata),
      .hit        (l3_hit_reg),
      .last       (l3_last_reg),
      .exit_offset(l3_exit_reg),
      .run_end    (l3_end_reg),
      .count      (push_count),
      .uop        (push_uop),
      .uop_off    (push_uop_off),
      .end_offset (push_end)
  );

  // --------------------------------------------------------------------------
  // Held ways
  // --------------------------------------------------------------------------
  // Every slot holds the ways of its parts still to be read, and L3 the way
  // of the line it pushes.
  reg [WAYS-1:0] held;

  always @* begin : hold
    integer held_slot;
    integer held_part;
    held = {WAYS{1'b0}};
    for (held_slot = 0; held_slot < SLOTS; held_slot = held_slot + 1) begin
      for (held_part = 0; held_part < PARTS; held_part = held_part + 1) begin
        if (slot_valid_reg[held_slot] &&
            (slot_data_reg[held_slot*SLOT_W+SLOT_SET_LSB+:SET_W] == held_set) &&
            slot_data_reg[held_slot*SLOT_W+SLOT_NEED_LSB+held_part]) begin
          held[slot_data_reg[held_slot*SLOT_W+SLOT_WAY_LSB+held_part*WAY_W+:WAY_W]] = 1'b1;
        end
      end
    end
    if (l3_valid_reg && l3_hit_reg && (l3_set_reg == held_set)) begin
      held[l3_way_reg] = 1'b1;
    end
  end

  assign lookup_held = held;

endmodule
