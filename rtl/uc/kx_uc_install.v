// ============================================================================
// kx_uc_install.v : Run install steps, RAM writes and commit
// ============================================================================

`include "kx_uc_params.vh"

module kx_uc_install #(
    parameter SETS = `KX_UC_SETS
) (
    input wire clk,
    input wire rst_n,

    // Install queue head
    input  wire                                 queue_valid,
    input  wire                                 queue_thread,
    input  wire [             $clog2(SETS)-1:0] queue_set,
    input  wire [`KX_UC_WIN_W-$clog2(SETS)-1:0] queue_tag,
    input  wire [             `KX_UC_OFF_W-1:0] queue_entry,
    input  wire [           `KX_UC_EPOCH_W-1:0] queue_ticket,
    input  wire                                 queue_stale,
    input  wire [            `KX_UC_PART_W-1:0] queue_lines,
    input  wire [             `KX_UC_END_W-1:0] queue_end,
    input  wire [`KX_UC_PARTS*`KX_UC_OFF_W-1:0] queue_first,
    input  wire [`KX_UC_PARTS*`KX_UC_OFF_W-1:0] queue_final,
    output wire [            `KX_UC_PART_W-1:0] queue_part,
    input  wire [            `KX_UC_WORD_W-1:0] queue_word,
    output wire                                 queue_release,

    // Set view
    output wire [                           $clog2(SETS)-1:0] view_set,
    input  wire [                            `KX_UC_WAYS-1:0] view_valid,
    input  wire [                            `KX_UC_WAYS-1:0] view_thread,
    input  wire [`KX_UC_WAYS*(`KX_UC_WIN_W-$clog2(SETS))-1:0] view_tag,
    input  wire [               `KX_UC_WAYS*`KX_UC_OFF_W-1:0] view_entry,
    input  wire [                           `KX_UC_LRU_W-1:0] view_lru,

    // Frees and commit
    output wire                                 free_valid,
    output wire [              `KX_UC_WAYS-1:0] free_ways,
    output wire                                 commit_valid,
    output wire [            `KX_UC_PART_W-1:0] commit_lines,
    output wire [`KX_UC_PARTS*`KX_UC_WAY_W-1:0] commit_way,
    output wire                                 commit_thread,
    output wire [`KX_UC_WIN_W-$clog2(SETS)-1:0] commit_tag,
    output wire [             `KX_UC_OFF_W-1:0] commit_entry,
    output wire [             `KX_UC_END_W-1:0] commit_end,
    output wire [`KX_UC_PARTS*`KX_UC_OFF_W-1:0] commit_first,
    output wire [`KX_UC_PARTS*`KX_UC_OFF_W-1:0] commit_final,

    // Held ways
    output wire [$clog2(SETS)-1:0] held_set,
    input  wire [ `KX_UC_WAYS-1:0] lookup_held,
    input  wire [ `KX_UC_WAYS-1:0] rsp_held,

    // Mode and epochs
    input wire                                     mode_both,
    input wire                                     mode_owner,
    input wire [`KX_UC_THREADS*`KX_UC_EPOCH_W-1:0] epoch_next,

    // RAM port
    input  wire [       `KX_UC_FILL_WAIT_W-1:0] cfg_fill_wait,
    input  wire                                 rd_request,
    input  wire [$clog2(SETS)+`KX_UC_WAY_W-1:0] rd_addr,
    output wire                                 rd_grant,
    output wire                                 ram_ce,
    output wire                                 ram_we,
    output wire [$clog2(SETS)+`KX_UC_WAY_W-1:0] ram_addr,
    output wire [            `KX_UC_WORD_W-1:0] ram_wdata,

    // Counter events and status
    output wire ev_install_valid,
    output wire ev_stale_valid,
    output wire ev_end_thread,
    output wire busy,

    // Observation
    output wire                   obs_evict_valid,
    output wire [            4:0] obs_evict_set,
    output wire [`KX_UC_WAYS-1:0] obs_evict_ways,
    output wire                   obs_place_valid,
    output wire [`KX_UC_WAYS-1:0] obs_place_ways,
    output wire                   obs_end_valid,
    output wire                   obs_end_commit
);

  localparam SET_W = $clog2(SETS);
  localparam WAYS = `KX_UC_WAYS;
  localparam WAY_W = `KX_UC_WAY_W;
  localparam PARTS = `KX_UC_PARTS;
  localparam PART_W = `KX_UC_PART_W;
  localparam EPOCH_W = `KX_UC_EPOCH_W;
  localparam WAIT_W = `KX_UC_FILL_WAIT_W;
  localparam OBS_SET_W = 5;

  // Install states
  localparam [1:0] INS_STEP = 2'd0;
  localparam [1:0] INS_WRITE = 2'd1;
  localparam [1:0] INS_END = 2'd2;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  reg [1:0] state_reg;
  reg [PART_W-1:0] part_reg;
  reg [PARTS*WAY_W-1:0] target_way_reg;
  reg [WAIT_W-1:0] wait_reg;
  reg armed_reg;

  // STEP is also the state of an empty queue, so a run steps in the cycle in
  // which it reaches the head.
  wire in_step = queue_valid && (state_reg == INS_STEP);
  wire in_write = (state_reg == INS_WRITE);
  wire in_end = (state_reg == INS_END);

  // --------------------------------------------------------------------------
  // Ticket
  // --------------------------------------------------------------------------
  // The stale bit covers the advances up to the previous cycle and the
  // ticket compare on epoch_next adds those of this cycle.
  wire [EPOCH_W-1:0] run_epoch_next = epoch_next[queue_thread*EPOCH_W+:EPOCH_W];
  wire ticket_next = !queue_stale && (run_epoch_next == queue_ticket);

  // An install that is already stale ends before its next step or write. A
  // run of a thread that owns no ways also ends as stale rather than wait
  // for a half that it can never own.
  wire owns_none = !mode_both && (mode_owner != queue_thread);
  wire early_stale = (in_step && owns_none) || ((in_step || in_write) && queue_stale);

  // --------------------------------------------------------------------------
  // Steps
  // --------------------------------------------------------------------------
  wire [WAYS-1:0] held = lookup_held | rsp_held;
  wire step_ok = in_step && !early_stale;

  wire replace_valid;
  wire [WAYS-1:0] replace_ways;
  wire place_valid;
  wire [WAYS-1:0] place_ways;
  wire [PARTS*WAY_W-1:0] place_way;
  wire evict_valid;
  wire [WAYS-1:0] evict_ways;

  kx_uc_install_victim #(
      .SETS(SETS)
  ) u_victim (
      .view_valid   (view_valid),
      .view_thread  (view_thread),
      .view_tag     (view_tag),
      .view_entry   (view_entry),
      .view_lru     (view_lru),
      .held         (held),
      .run_thread   (queue_thread),
      .run_tag      (queue_tag),
      .run_entry    (queue_entry),
      .run_lines    (queue_lines),
      .mode_both    (mode_both),
      .mode_owner   (mode_owner),
      .replace_valid(replace_valid),
      .replace_ways (replace_ways),
      .place_valid  (place_valid),
      .place_ways   (place_ways),
      .place_way    (place_way),
      .evict_valid  (evict_valid),
      .evict_ways   (evict_ways)
  );

  wire do_replace = step_ok && replace_valid;
  wire do_place = step_ok && !replace_valid && place_valid;
  wire do_evict = step_ok && !replace_valid && !place_valid && evict_valid;

  assign free_valid = do_replace || do_evict;
  assign free_ways  = do_replace ? replace_ways : do_evict ? evict_ways : {WAYS{1'b0}};

  // --------------------------------------------------------------------------
  // RAM writes
  // --------------------------------------------------------------------------
  // A line is armed a cycle ahead when it will still want the port with a
  // current ticket, and it takes the port once its wait reaches FILL_WAIT.
  // The take depends on registers only, so no path runs from rd_request back
  // to the lookup's own request.
  wire want = in_write && !early_stale;
  wire take = armed_reg && (wait_reg >= cfg_fill_wait);
  wire write = want && (take || !rd_request);
  wire [PART_W-1:0] last_part = queue_lines - 1'b1;
  wire last_write = write && (part_reg == last_part);

  wire [WAY_W-1:0] write_way = target_way_reg[part_reg*WAY_W+:WAY_W];

  assign rd_grant   = rd_request && !take;
  assign ram_ce     = write || rd_grant;
  assign ram_we     = write;
  assign ram_addr   = write ? {queue_set, write_way} : rd_addr;
  assign ram_wdata  = queue_word;
  assign queue_part = part_reg;

  // --------------------------------------------------------------------------
  // End
  // --------------------------------------------------------------------------
  wire end_valid = early_stale || in_end;
  wire end_commit = in_end && ticket_next;

  assign queue_release    = end_valid;
  assign commit_valid     = end_commit;
  assign commit_lines     = queue_lines;
  assign commit_way       = target_way_reg;
  assign commit_thread    = queue_thread;
  assign commit_tag       = queue_tag;
  assign commit_entry     = queue_entry;
  assign commit_end       = queue_end;
  assign commit_first     = queue_first;
  assign commit_final     = queue_final;

  assign ev_install_valid = end_commit;
  assign ev_stale_valid   = end_valid && !end_commit;
  assign ev_end_thread    = queue_thread;
  assign busy             = queue_valid;

  // --------------------------------------------------------------------------
  // Next state
  // --------------------------------------------------------------------------
  reg [1:0] state_next;
  reg [WAIT_W-1:0] wait_next;

  always @* begin
    state_next = state_reg;
    case (state_reg)
      INS_STEP: begin
        if (do_place) begin
          state_next = INS_WRITE;
        end
      end
      INS_WRITE: begin
        if (early_stale) begin
          state_next = INS_STEP;
        end else if (last_write) begin
          state_next = INS_END;
        end
      end
      default: begin
        state_next = INS_STEP;
      end
    endcase
  end

  // Cycles the current line found the port in use
  always @* begin
    wait_next = wait_reg;
    if (do_place || write) begin
      wait_next = {WAIT_W{1'b0}};
    end else if (want && (wait_reg != {WAIT_W{1'b1}})) begin
      wait_next = wait_reg + 1'b1;
    end
  end

  wire armed_next = (state_next == INS_WRITE) && ticket_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= INS_STEP;
      part_reg  <= {PART_W{1'b0}};
      wait_reg  <= {WAIT_W{1'b0}};
      armed_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      wait_reg  <= wait_next;
      armed_reg <= armed_next;
      if (do_place) begin
        part_reg <= {PART_W{1'b0}};
      end else if (write) begin
        part_reg <= part_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (do_place) begin
      target_way_reg <= place_way;
    end
  end

  // The set of the head comes from a register of kx_uc_fill, loaded from the
  // next head, so the view multiplexer starts at a flop.
  assign view_set = queue_set;
  assign held_set = queue_set;

  // --------------------------------------------------------------------------
  // Observation
  // --------------------------------------------------------------------------
  wire [OBS_SET_W-1:0] obs_set;

  generate
    if (SET_W < OBS_SET_W) begin : g_obs_narrow
      assign obs_set = {{(OBS_SET_W - SET_W) {1'b0}}, queue_set};
    end else begin : g_obs_full
      assign obs_set = queue_set;
    end
  endgenerate

  assign obs_evict_valid = free_valid;
  assign obs_evict_set   = obs_set;
  assign obs_evict_ways  = free_ways;
  assign obs_place_valid = do_place;
  assign obs_place_ways  = do_place ? place_ways : {WAYS{1'b0}};
  assign obs_end_valid   = end_valid;
  assign obs_end_commit  = end_commit;

endmodule
