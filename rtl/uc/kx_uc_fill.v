// ============================================================================
// kx_uc_fill.v : Fill run assembly, fill buffer and install queue
// ============================================================================

`include "kx_uc_params.vh"

module kx_uc_fill #(
    parameter SETS       = `KX_UC_SETS,
    parameter FILL_LINES = `KX_UC_FILL_LINES,
    parameter FILL_RUNS  = `KX_UC_FILL_RUNS
) (
    input wire clk,
    input wire rst_n,

    // Fill port
    input wire                                s_fill_valid,
    input wire                                s_fill_thread,
    input wire                                s_fill_first,
    input wire                                s_fill_last,
    input wire [            `KX_UC_WIN_W-1:0] s_fill_addr,
    input wire [            `KX_UC_OFF_W-1:0] s_fill_entry,
    input wire [          `KX_UC_EPOCH_W-1:0] s_fill_ticket,
    input wire [            `KX_UC_CNT_W-1:0] s_fill_count,
    input wire [`KX_UC_UOPS*`KX_UC_UOP_W-1:0] s_fill_uop,
    input wire [`KX_UC_UOPS*`KX_UC_OFF_W-1:0] s_fill_uop_off,
    input wire [            `KX_UC_END_W-1:0] s_fill_end,

    // Control and epochs
    input wire                                     cfg_en,
    input wire                                     mode_both,
    input wire                                     mode_owner,
    input wire [`KX_UC_THREADS*`KX_UC_EPOCH_W-1:0] epoch_next,

    // Install queue head
    output wire                                 queue_valid,
    output wire                                 queue_thread,
    output wire [             $clog2(SETS)-1:0] queue_set,
    output wire [`KX_UC_WIN_W-$clog2(SETS)-1:0] queue_tag,
    output wire [             `KX_UC_OFF_W-1:0] queue_entry,
    output wire [           `KX_UC_EPOCH_W-1:0] queue_ticket,
    output wire                                 queue_stale,
    output wire [            `KX_UC_PART_W-1:0] queue_lines,
    output wire [             `KX_UC_END_W-1:0] queue_end,
    output wire [`KX_UC_PARTS*`KX_UC_OFF_W-1:0] queue_first,
    output wire [`KX_UC_PARTS*`KX_UC_OFF_W-1:0] queue_final,
    input  wire [            `KX_UC_PART_W-1:0] queue_part,
    output wire [            `KX_UC_WORD_W-1:0] queue_word,
    input  wire                                 queue_release,

    // Counter events and status
    output wire [`KX_UC_THREADS*`KX_UC_CAUSES-1:0] ev_drop,
    output wire [              `KX_UC_THREADS-1:0] open
);

  localparam SET_W = $clog2(SETS);
  localparam LINE_IDX_W = (FILL_LINES > 1) ? $clog2(FILL_LINES) : 1;
  localparam HDR_IDX_W = (FILL_RUNS > 1) ? $clog2(FILL_RUNS) : 1;
  localparam LINE_CNT_W = $clog2(FILL_LINES + 1);
  localparam HDR_CNT_W = $clog2(FILL_RUNS + 1);
  localparam OFF_W = `KX_UC_OFF_W;
  localparam END_W = `KX_UC_END_W;
  localparam EPOCH_W = `KX_UC_EPOCH_W;
  localparam PART_W = `KX_UC_PART_W;
  localparam PARTS = `KX_UC_PARTS;
  localparam UOPS = `KX_UC_UOPS;
  localparam UOP_W = `KX_UC_UOP_W;
  localparam SLOT_W = `KX_UC_SLOT_W;
  localparam CNT_W = `KX_UC_CNT_W;
  localparam WORD_W = `KX_UC_WORD_W;
  localparam CAUSES = `KX_UC_CAUSES;
  localparam integer LINE_HALF = FILL_LINES / 2;
  localparam integer HDR_HALF = FILL_RUNS / 2;
  localparam [LINE_CNT_W-1:0] LINE_SHARE = LINE_HALF[LINE_CNT_W-1:0];
  localparam [HDR_CNT_W-1:0] HDR_SHARE = HDR_HALF[HDR_CNT_W-1:0];
  localparam [PART_W-1:0] MAX_LINES = PARTS;
  localparam integer LAST_RUN = FILL_RUNS - 1;
  localparam [HDR_IDX_W-1:0] LAST_HEADER = LAST_RUN[HDR_IDX_W-1:0];
  localparam [CNT_W-1:0] MAX_COUNT = UOPS;
  localparam [END_W-1:0] WINDOW_END = 6'd32;

  // Assembly states
  localparam [1:0] ASM_IDLE = 2'd0;
  localparam [1:0] ASM_OPEN = 2'd1;
  localparam [1:0] ASM_DROP = 2'd2;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  // Per-thread assembly
  reg [1:0] asm_state_reg[0:1];
  reg [HDR_IDX_W-1:0] asm_header_reg[0:1];
  reg [PART_W-1:0] asm_lines_reg[0:1];
  reg [OFF_W-1:0] asm_prev_reg[0:1];

  // Run headers
  reg [FILL_RUNS-1:0] hdr_valid_reg;
  reg [FILL_RUNS-1:0] hdr_thread_reg;
  reg [`KX_UC_WIN_W-1:0] hdr_addr_reg[0:FILL_RUNS-1];
  reg [OFF_W-1:0] hdr_entry_reg[0:FILL_RUNS-1];
  reg [EPOCH_W-1:0] hdr_ticket_reg[0:FILL_RUNS-1];
  reg [FILL_RUNS-1:0] hdr_stale_reg;
  reg [PART_W-1:0] hdr_lines_reg[0:FILL_RUNS-1];
  reg [END_W-1:0] hdr_end_reg[0:FILL_RUNS-1];
  reg [PARTS*OFF_W-1:0] hdr_first_reg[0:FILL_RUNS-1];
  reg [PARTS*OFF_W-1:0] hdr_final_reg[0:FILL_RUNS-1];
  reg [PARTS*LINE_IDX_W-1:0] hdr_line_reg[0:FILL_RUNS-1];

  // Buffer lines
  reg [FILL_LINES-1:0] line_valid_reg;
  reg [WORD_W-1:0] line_word_reg[0:FILL_LINES-1];

  // Share accounting per thread
  reg [LINE_CNT_W-1:0] line_count_reg[0:1];
  reg [HDR_CNT_W-1:0] hdr_count_reg[0:1];

  // Install queue of header indices
  reg [HDR_IDX_W-1:0] queue_index_reg[0:FILL_RUNS-1];
  reg [HDR_IDX_W-1:0] queue_head_reg;
  reg [HDR_IDX_W-1:0] queue_tail_reg;
  reg [HDR_CNT_W-1:0] queue_count_reg;
  reg [SET_W-1:0] queue_set_reg;

  // --------------------------------------------------------------------------
  // Beat fields
  // --------------------------------------------------------------------------
  wire beat_thread = s_fill_thread;
  wire [1:0] beat_state = asm_state_reg[beat_thread];
  wire [HDR_IDX_W-1:0] open_header = asm_header_reg[beat_thread];
  wire [PART_W-1:0] open_lines = asm_lines_reg[beat_thread];
  wire [OFF_W-1:0] open_prev = asm_prev_reg[beat_thread];
  wire [EPOCH_W-1:0] beat_epoch = epoch_next[beat_thread*EPOCH_W+:EPOCH_W];

  wire beat_idle = (beat_state == ASM_IDLE);
  wire beat_open = (beat_state == ASM_OPEN);
  wire beat_dropping = (beat_state == ASM_DROP);

  wire [OFF_W-1:0] beat_off[0:UOPS-1];
  wire [OFF_W-1:0] beat_final;
  wire [WORD_W-1:0] beat_word;

  genvar slot;
  generate
    for (slot = 0; slot < UOPS; slot = slot + 1) begin : g_slot
      localparam [CNT_W-1:0] SLOT_INDEX = slot;

      wire slot_used = (SLOT_INDEX < s_fill_count);

      assign beat_off[slot] = s_fill_uop_off[slot*OFF_W+:OFF_W];

      // Unused slots are stored as zero
      assign beat_word[slot*SLOT_W+:SLOT_W] = slot_used ?
          {beat_off[slot], s_fill_uop[slot*UOP_W+:UOP_W]} : {SLOT_W{1'b0}};
    end
  endgenerate

  assign beat_word[`KX_UC_WORD_CNT_LSB+:CNT_W] = s_fill_count;

  // Offset of the last micro-op of the beat
  reg [OFF_W-1:0] final_mux;

  always @* begin
    case (s_fill_count)
      3'd2:    final_mux = beat_off[1];
      3'd3:    final_mux = beat_off[2];
      3'd4:    final_mux = beat_off[3];
      3'd5:    final_mux = beat_off[4];
      3'd6:    final_mux = beat_off[5];
      default: final_mux = beat_off[0];
    endcase
  end

  assign beat_final = final_mux;

  // --------------------------------------------------------------------------
  // Beat rules
  // --------------------------------------------------------------------------
  // Restart, orphan and silent discard
  wire restart = s_fill_valid && s_fill_first && beat_open;
  wire orphan = s_fill_valid && !s_fill_first && beat_idle;
  wire discard = s_fill_valid && !s_fill_first && beat_dropping;
  wire handle = s_fill_valid && (s_fill_first || beat_open);

  // Off
  wire thread_off = !cfg_en || (!mode_both && (mode_owner != beat_thread));

  // Malformed
  reg order_bad;
  integer order_slot;

  always @* begin
    order_bad = 1'b0;
    for (order_slot = 1; order_slot < UOPS; order_slot = order_slot + 1) begin
      if ((order_slot < s_fill_count) && (beat_off[order_slot] < beat_off[order_slot-1])) begin
        order_bad = 1'b1;
      end
    end
  end

  wire count_bad = (s_fill_count == {CNT_W{1'b0}}) || (s_fill_count > MAX_COUNT);
  wire start_bad = s_fill_first ? (beat_off[0] != s_fill_entry) : (beat_off[0] < open_prev);
  wire end_bad = s_fill_last && ({1'b0, beat_final} >= s_fill_end);
  wire malformed = count_bad || order_bad || start_bad || end_bad;

  // Length
  wire too_long = !s_fill_first && (open_lines == MAX_LINES);

  // Space, as at the start of the cycle
  wire line_room = !(&line_valid_reg) && (!mode_both || (line_count_reg[beat_thread] < LINE_SHARE));
  wire hdr_room = !(&hdr_valid_reg) && (!mode_both || (hdr_count_reg[beat_thread] < HDR_SHARE));
  wire no_space = !line_room || (s_fill_first && !hdr_room);

  // Cross
  wire upper_window = s_fill_first ? s_fill_addr[0] : hdr_addr_reg[open_header][0];
  wire crosses = s_fill_last && upper_window && (s_fill_end > WINDOW_END);

  // Stale
  wire [EPOCH_W-1:0] beat_ticket = s_fill_first ? s_fill_ticket : hdr_ticket_reg[open_header];
  wire stale = s_fill_last && (beat_ticket != beat_epoch);

  // First failing rule
  reg [`KX_UC_CAUSE_W-1:0] drop_cause;
  reg drop_hit;

  always @* begin
    drop_hit   = 1'b1;
    drop_cause = `KX_UC_DROP_OFF;
    if (thread_off) begin
      drop_cause = `KX_UC_DROP_OFF;
    end else if (malformed) begin
      drop_cause = `KX_UC_DROP_MALFORM;
    end else if (too_long) begin
      drop_cause = `KX_UC_DROP_LENGTH;
    end else if (no_space) begin
      drop_cause = `KX_UC_DROP_SPACE;
    end else if (crosses) begin
      drop_cause = `KX_UC_DROP_CROSS;
    end else if (stale) begin
      drop_cause = `KX_UC_DROP_STALE;
    end else begin
      drop_hit = 1'b0;
    end
  end

  wire drop = handle && drop_hit;
  wire accept = handle && !drop_hit;
  wire complete = accept && s_fill_last;

  // The open run is released on a restart or on a drop of a later beat
  wire open_release = restart || (drop && !s_fill_first);

  // --------------------------------------------------------------------------
  // Drop events
  // --------------------------------------------------------------------------
  wire [CAUSES-1:0] cause_onehot = drop ? ({{(CAUSES - 1) {1'b0}}, 1'b1} << drop_cause) :
                                          {CAUSES{1'b0}};
  wire [CAUSES-1:0] thread_drops = cause_onehot |
                                   ({{(CAUSES - 1) {1'b0}}, restart} << `KX_UC_DROP_RESTART) |
                                   ({{(CAUSES - 1) {1'b0}}, orphan} << `KX_UC_DROP_ORPHAN);

  assign ev_drop = beat_thread ? {thread_drops, {CAUSES{1'b0}}} : {{CAUSES{1'b0}}, thread_drops};

  // --------------------------------------------------------------------------
  // Free line and header
  // --------------------------------------------------------------------------
  reg     [LINE_IDX_W-1:0] free_line;
  reg     [ HDR_IDX_W-1:0] free_header;
  integer                  line_scan;
  integer                  hdr_scan;

  // Lowest free entry wins
  always @* begin
    free_line = {LINE_IDX_W{1'b0}};
    for (line_scan = FILL_LINES - 1; line_scan >= 0; line_scan = line_scan - 1) begin
      if (!line_valid_reg[line_scan]) begin
        free_line = line_scan[LINE_IDX_W-1:0];
      end
    end
  end

  always @* begin
    free_header = {HDR_IDX_W{1'b0}};
    for (hdr_scan = FILL_RUNS - 1; hdr_scan >= 0; hdr_scan = hdr_scan - 1) begin
      if (!hdr_valid_reg[hdr_scan]) begin
        free_header = hdr_scan[HDR_IDX_W-1:0];
      end
    end
  end

  wire    [ HDR_IDX_W-1:0] accept_header = s_fill_first ? free_header : open_header;
  wire    [    PART_W-1:0] accept_part = s_fill_first ? {PART_W{1'b0}} : open_lines;

  // --------------------------------------------------------------------------
  // Released entries
  // --------------------------------------------------------------------------
  wire    [ HDR_IDX_W-1:0] head_header = queue_index_reg[queue_head_reg];
  wire                     head_thread = hdr_thread_reg[head_header];
  wire    [    PART_W-1:0] head_lines = hdr_lines_reg[head_header];

  reg     [FILL_LINES-1:0] release_lines;
  reg     [ FILL_RUNS-1:0] release_headers;
  integer                  release_part;

  always @* begin
    release_lines   = {FILL_LINES{1'b0}};
    release_headers = {FILL_RUNS{1'b0}};
    if (open_release) begin
      release_headers[open_header] = 1'b1;
    end
    if (queue_release) begin
      release_headers[head_header] = 1'b1;
    end
    for (release_part = 0; release_part < PARTS; release_part = release_part + 1) begin
      if (open_release && (release_part < open_lines)) begin
        release_lines[hdr_line_reg[open_header][release_part*LINE_IDX_W+:LINE_IDX_W]] = 1'b1;
      end
      if (queue_release && (release_part < head_lines)) begin
        release_lines[hdr_line_reg[head_header][release_part*LINE_IDX_W+:LINE_IDX_W]] = 1'b1;
      end
    end
  end


  wire [FILL_LINES-1:0] alloc_lines = accept ? ({{(FILL_LINES - 1) {1'b0}}, 1'b1} << free_line) :
                                               {FILL_LINES{1'b0}};
  wire [ FILL_RUNS-1:0] alloc_headers = (accept && s_fill_first) ?
      ({{(FILL_RUNS - 1) {1'b0}}, 1'b1} << free_header) : {FILL_RUNS{1'b0}};

  // --------------------------------------------------------------------------
  // Share counters
  // --------------------------------------------------------------------------
  reg [LINE_CNT_W-1:0] line_count_next[0:1];
  reg [HDR_CNT_W-1:0] hdr_count_next[0:1];
  integer count_thread;

  always @* begin
    for (count_thread = 0; count_thread < 2; count_thread = count_thread + 1) begin
      line_count_next[count_thread] = line_count_reg[count_thread];
      hdr_count_next[count_thread]  = hdr_count_reg[count_thread];
      if (s_fill_valid && (beat_thread == count_thread[0])) begin
        if (accept) begin
          line_count_next[count_thread] = line_count_next[count_thread] + 1'b1;
        end
        if (accept && s_fill_first) begin
          hdr_count_next[count_thread] = hdr_count_next[count_thread] + 1'b1;
        end
        if (open_release) begin
          line_count_next[count_thread] = line_count_next[count_thread] -
              {{(LINE_CNT_W - PART_W) {1'b0}}, open_lines};
          hdr_count_next[count_thread] = hdr_count_next[count_thread] - 1'b1;
        end
      end
      if (queue_release && (head_thread == count_thread[0])) begin
        line_count_next[count_thread] = line_count_next[count_thread] -
            {{(LINE_CNT_W - PART_W) {1'b0}}, head_lines};
        hdr_count_next[count_thread] = hdr_count_next[count_thread] - 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assembly state
  // --------------------------------------------------------------------------
  reg [1:0] beat_state_next;

  always @* begin
    beat_state_next = beat_state;
    if (discard) begin
      beat_state_next = s_fill_last ? ASM_IDLE : ASM_DROP;
    end else if (drop) begin
      beat_state_next = s_fill_last ? ASM_IDLE : ASM_DROP;
    end else if (accept) begin
      beat_state_next = s_fill_last ? ASM_IDLE : ASM_OPEN;
    end
  end

  integer asm_thread;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (asm_thread = 0; asm_thread < 2; asm_thread = asm_thread + 1) begin
        asm_state_reg[asm_thread]  <= ASM_IDLE;
        asm_header_reg[asm_thread] <= {HDR_IDX_W{1'b0}};
        asm_lines_reg[asm_thread]  <= {PART_W{1'b0}};
        asm_prev_reg[asm_thread]   <= {OFF_W{1'b0}};
        line_count_reg[asm_thread] <= {LINE_CNT_W{1'b0}};
        hdr_count_reg[asm_thread]  <= {HDR_CNT_W{1'b0}};
      end
    end else begin
      for (asm_thread = 0; asm_thread < 2; asm_thread = asm_thread + 1) begin
        line_count_reg[asm_thread] <= line_count_next[asm_thread];
        hdr_count_reg[asm_thread]  <= hdr_count_next[asm_thread];
      end
      if (s_fill_valid) begin
        asm_state_reg[beat_thread] <= beat_state_next;
      end
      if (accept) begin
        asm_header_reg[beat_thread] <= accept_header;
        asm_lines_reg[beat_thread]  <= accept_part + 1'b1;
        asm_prev_reg[beat_thread]   <= beat_final;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Headers and lines
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      hdr_valid_reg  <= {FILL_RUNS{1'b0}};
      line_valid_reg <= {FILL_LINES{1'b0}};
    end else begin
      hdr_valid_reg  <= (hdr_valid_reg & ~release_headers) | alloc_headers;
      line_valid_reg <= (line_valid_reg & ~release_lines) | alloc_lines;
    end
  end

  // Header thread is read by the share counters, so it is reset
  always @(posedge clk) begin
    if (!rst_n) begin
      hdr_thread_reg <= {FILL_RUNS{1'b0}};
    end else if (accept && s_fill_first) begin
      hdr_thread_reg[free_header] <= beat_thread;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      hdr_lines_reg[accept_header] <= accept_part + 1'b1;
      hdr_first_reg[accept_header][accept_part*OFF_W+:OFF_W] <= beat_off[0];
      hdr_final_reg[accept_header][accept_part*OFF_W+:OFF_W] <= beat_final;
      hdr_line_reg[accept_header][accept_part*LINE_IDX_W+:LINE_IDX_W] <= free_line;
      line_word_reg[free_line] <= beat_word;
    end
    if (accept && s_fill_first) begin
      hdr_addr_reg[free_header]   <= s_fill_addr;
      hdr_entry_reg[free_header]  <= s_fill_entry;
      hdr_ticket_reg[free_header] <= s_fill_ticket;
    end
    if (complete) begin
      hdr_end_reg[accept_header] <= s_fill_end;
    end
  end

  // --------------------------------------------------------------------------
  // Stale bits
  // --------------------------------------------------------------------------
  // A queued run turns stale in the first cycle in which its thread's epoch
  // moves off the ticket, and stays stale. The bit is sticky because an 8-bit
  // epoch can return to the ticket while the run waits behind another head.
  reg [FILL_RUNS-1:0] hdr_stale_next;
  integer stale_header;

  always @* begin
    for (stale_header = 0; stale_header < FILL_RUNS; stale_header = stale_header + 1) begin
      hdr_stale_next[stale_header] = hdr_stale_reg[stale_header] ||
          (hdr_ticket_reg[stale_header] !=
           epoch_next[hdr_thread_reg[stale_header]*EPOCH_W+:EPOCH_W]);
    end
    if (complete) begin
      hdr_stale_next[accept_header] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hdr_stale_reg <= {FILL_RUNS{1'b0}};
    end else begin
      hdr_stale_reg <= hdr_stale_next;
    end
  end

  // --------------------------------------------------------------------------
  // Install queue
  // --------------------------------------------------------------------------
  wire [HDR_IDX_W-1:0] head_step = (queue_head_reg == LAST_HEADER) ? {HDR_IDX_W{1'b0}} :
                                                                         queue_head_reg + 1'b1;
  wire [HDR_IDX_W-1:0] tail_step = (queue_tail_reg == LAST_HEADER) ? {HDR_IDX_W{1'b0}} :
                                                                         queue_tail_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_head_reg  <= {HDR_IDX_W{1'b0}};
      queue_tail_reg  <= {HDR_IDX_W{1'b0}};
      queue_count_reg <= {HDR_CNT_W{1'b0}};
    end else begin
      if (queue_release) begin
        queue_head_reg <= head_step;
      end
      if (complete) begin
        queue_tail_reg <= tail_step;
      end
      queue_count_reg <= queue_count_reg + {{(HDR_CNT_W - 1) {1'b0}}, complete} -
          {{(HDR_CNT_W - 1) {1'b0}}, queue_release};
    end
  end

  always @(posedge clk) begin
    if (complete) begin
      queue_index_reg[queue_tail_reg] <= accept_header;
    end
  end

  // Set of the next head
  wire [HDR_CNT_W-1:0] queue_kept = queue_count_reg - {{(HDR_CNT_W - 1) {1'b0}}, queue_release};
  wire [HDR_IDX_W-1:0] next_head = queue_release ? head_step : queue_head_reg;
  wire [SET_W-1:0] kept_set = hdr_addr_reg[queue_index_reg[next_head]][SET_W-1:0];
  wire [SET_W-1:0] complete_set = s_fill_first ? s_fill_addr[SET_W-1:0] :
                                                 hdr_addr_reg[open_header][SET_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_set_reg <= {SET_W{1'b0}};
    end else if (queue_kept != {HDR_CNT_W{1'b0}}) begin
      queue_set_reg <= kept_set;
    end else if (complete) begin
      queue_set_reg <= complete_set;
    end
  end

  // --------------------------------------------------------------------------
  // Queue head outputs
  // --------------------------------------------------------------------------
  wire [PARTS*LINE_IDX_W-1:0] head_line_index = hdr_line_reg[head_header];
  wire [       LINE_IDX_W-1:0] word_line = (queue_part == 2'd2) ?
      head_line_index[2*LINE_IDX_W+:LINE_IDX_W] : (queue_part == 2'd1) ?
      head_line_index[LINE_IDX_W+:LINE_IDX_W] : head_line_index[0+:LINE_IDX_W];

  assign queue_valid  = (queue_count_reg != {HDR_CNT_W{1'b0}});
  assign queue_thread = head_thread;
  assign queue_set    = queue_set_reg;
  assign queue_tag    = hdr_addr_reg[head_header][`KX_UC_WIN_W-1:SET_W];
  assign queue_entry  = hdr_entry_reg[head_header];
  assign queue_ticket = hdr_ticket_reg[head_header];
  assign queue_stale  = hdr_stale_reg[head_header];
  assign queue_lines  = head_lines;
  assign queue_end    = hdr_end_reg[head_header];
  assign queue_first  = hdr_first_reg[head_header];
  assign queue_final  = hdr_final_reg[head_header];
  assign queue_word   = line_word_reg[word_line];

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------
  assign open[0] = (asm_state_reg[0] != ASM_IDLE);
  assign open[1] = (asm_state_reg[1] != ASM_IDLE);

endmodule
