// ============================================================================
// kx_spec_log.v : Banked undo log of one thread
// ============================================================================

`include "kx_params.vh"

module kx_spec_log #(
    parameter THREAD    = 0,
    parameter SETS      = `KX_SETS,
    parameter FTQ_DEPTH = `KX_FTQ_DEPTH,
    parameter LOG_DEPTH = `KX_LOG_DEPTH,
    parameter LOG_BANKS = `KX_LOG_BANKS,
    parameter REC_W     = $clog2(FTQ_DEPTH) + $clog2(SETS) + `KX_CNT_W + `KX_DOM_W + 10
) (
    input wire clk,
    input wire rst_n,

    // Append at the tail, slot 0 first
    input wire [                 `KX_SLOTS-1:0] app_valid,
    input wire [       $clog2(FTQ_DEPTH)+1-1:0] app_ftq,
    input wire [`KX_SLOTS*($clog2(SETS)+2)-1:0] app_entry,
    input wire [                 `KX_SLOTS-1:0] app_gen,
    input wire [       `KX_SLOTS*`KX_CNT_W-1:0] app_old,
    input wire [                 `KX_SLOTS-1:0] app_loop_dir,
    input wire [                 `KX_SLOTS-1:0] app_main_dir,
    input wire [                 `KX_SLOTS-1:0] app_override,
    input wire [                 `KX_SLOTS-1:0] app_confident,
    input wire [                 `KX_DOM_W-1:0] app_domain,
    input wire [                 `KX_SLOTS-1:0] app_dead,

    // Registered T2 kills of the previous cycle and flush
    input wire [                 `KX_LANES-1:0] kill_valid,
    input wire [`KX_LANES*($clog2(SETS)+2)-1:0] kill_entry,
    input wire [               `KX_THREADS-1:0] fl_threads,
    input wire                                  fl_dom_valid,
    input wire [                 `KX_DOM_W-1:0] fl_domain,

    // Head retire and tail removal
    input wire [          1:0] ret_num,
    input wire [LOG_BANKS-1:0] pop_mask,

    // Corrected direction
    input wire                         fdir_we,
    input wire [$clog2(LOG_DEPTH)-1:0] fdir_pos,
    input wire                         fdir_value,

    // Held point and new point of this cycle
    input wire                           hold_valid,
    input wire [$clog2(FTQ_DEPTH)+1-1:0] hold_ftq,
    input wire                           hold_slot,
    input wire                           new_valid,
    input wire [$clog2(FTQ_DEPTH)+1-1:0] new_ftq,
    input wire                           new_slot,

    // Pointers and occupancy
    output wire [  $clog2(LOG_DEPTH)-1:0] top_pos,
    output wire [$clog2(LOG_DEPTH+1)-1:0] occ,
    output wire [$clog2(LOG_DEPTH+1)-1:0] free,

    // Head and head+1 records, with this cycle's kills in the dead bit, and
    // whether the rewind removes them
    output wire [2*REC_W-1:0] hd_rec,
    output wire [        1:0] hd_dead,
    output wire [        1:0] hd_removed,

    // The held point removes every record of the log
    output wire hold_clear,

    // Youngest LOG_BANKS records, youngest first
    output wire [LOG_BANKS*REC_W-1:0] grp_rec,
    output wire [      LOG_BANKS-1:0] grp_dead,

    // FTQ pointer and slot of the same records in bank order, and the bank
    // of record 0 as a one-hot
    output wire [LOG_BANKS*($clog2(FTQ_DEPTH)+2)-1:0] bank_key,
    output wire [                      LOG_BANKS-1:0] top_bank_hot
);

  localparam SET_W = $clog2(SETS);
  localparam ENTRY_W = SET_W + `KX_WAY_W;
  localparam FTQ_PTR_W = $clog2(FTQ_DEPTH) + 1;
  localparam CNT_W = `KX_CNT_W;
  localparam DOM_W = `KX_DOM_W;
  localparam POS_W = $clog2(LOG_DEPTH);
  localparam LOG_CNT_W = $clog2(LOG_DEPTH + 1);
  localparam ROWS = LOG_DEPTH / LOG_BANKS;

  // --------------------------------------------------------------------------
  // Record layout
  // --------------------------------------------------------------------------
  `include "kx_record.vh"

  `include "kx_func.vh"

  // --------------------------------------------------------------------------
  // Position arithmetic modulo LOG_DEPTH
  // --------------------------------------------------------------------------
  // Offsets are constants, so every call is a small fixed adder.
  function automatic [POS_W-1:0] pos_step;
    input [POS_W-1:0] pos;
    input integer offset;
    integer sum;
    begin
      sum = offset + $signed({{(32 - POS_W) {1'b0}}, pos});
      if (sum < 0) begin
        sum = sum + LOG_DEPTH;
      end else if (sum >= LOG_DEPTH) begin
        sum = sum - LOG_DEPTH;
      end
      pos_step = sum[POS_W-1:0];
    end
  endfunction

  // Index wrap of the generate loops, on constants only
  function automatic integer wrap;
    input integer value;
    input integer size;
    begin
      wrap = value;
      while (wrap < 0) begin
        wrap = wrap + size;
      end
      while (wrap >= size) begin
        wrap = wrap - size;
      end
    end
  endfunction

  function automatic kill_hit;
    input [ENTRY_W-1:0] entry;
    input [DOM_W-1:0] domain;
    begin
      kill_hit = (kill_valid[0] && (kill_entry[0+:ENTRY_W] == entry)) ||
                 (kill_valid[1] && (kill_entry[ENTRY_W+:ENTRY_W] == entry)) ||
                 kx_flush_hit(fl_threads, fl_dom_valid, fl_domain, THREAD[0], domain);
    end
  endfunction

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  reg     [LOG_DEPTH*REC_W-1:0] rec_reg;
  reg     [      LOG_DEPTH-1:0] dead_reg;
  reg     [      LOG_DEPTH-1:0] head_hot_reg;
  reg     [          POS_W-1:0] tail_reg;
  reg     [          POS_W-1:0] top_reg;
  reg     [      LOG_CNT_W-1:0] occ_reg;

  // Positions that hold a record
  reg     [      LOG_DEPTH-1:0] fill_reg;

  // The LOG_BANKS positions up to top_reg, and the bank of top_reg, as
  // one-hot copies for the group read
  reg     [      LOG_DEPTH-1:0] window_reg;
  reg     [      LOG_BANKS-1:0] top_bank_reg;

  // --------------------------------------------------------------------------
  // Incoming records
  // --------------------------------------------------------------------------
  reg     [`KX_SLOTS*REC_W-1:0] app_rec;
  reg     [      `KX_SLOTS-1:0] app_dead_now;
  integer                       slot;

  always @* begin
    for (slot = 0; slot < `KX_SLOTS; slot = slot + 1) begin
      app_rec[slot*REC_W+R_FTQ+:FTQ_PTR_W] = app_ftq;
      app_rec[slot*REC_W+R_SLOT] = slot[0];
      app_rec[slot*REC_W+R_ENTRY+:ENTRY_W] = app_entry[slot*ENTRY_W+:ENTRY_W];
      app_rec[slot*REC_W+R_GEN] = app_gen[slot];
      app_rec[slot*REC_W+R_OLD+:CNT_W] = app_old[slot*CNT_W+:CNT_W];
      app_rec[slot*REC_W+R_LOOP] = app_loop_dir[slot];
      app_rec[slot*REC_W+R_MAIN] = app_main_dir[slot];
      app_rec[slot*REC_W+R_OVR] = app_override[slot];
      app_rec[slot*REC_W+R_CONF] = app_confident[slot];
      app_rec[slot*REC_W+R_FDIR] = app_override[slot] ? app_loop_dir[slot] : app_main_dir[slot];
      app_rec[slot*REC_W+R_DOM+:DOM_W] = app_domain;
      // The registered kills are older than this prediction, which has seen
      // their writes already, so only the flush applies.
      app_dead_now[slot] = app_dead[slot] ||
          kx_flush_hit(fl_threads, fl_dom_valid, fl_domain, THREAD[0], app_domain);
    end
  end

  // --------------------------------------------------------------------------
  // Pointer update
  // --------------------------------------------------------------------------
  wire [  POS_W-1:0] slot1_pos = app_valid[0] ? pos_step(tail_reg, 1) : tail_reg;

  // The walk, the appends and the retires all arrive late, so every pointer
  // and the occupancy are built for each outcome from the registers and the
  // late signals only select.
  wire [LOG_BANKS:0] pop_hot;

  assign pop_hot[0] = !pop_mask[0];
  assign pop_hot[LOG_BANKS] = pop_mask[LOG_BANKS-1];

  genvar pop_index;
  generate
    for (pop_index = 1; pop_index < LOG_BANKS; pop_index = pop_index + 1) begin : gen_pop_hot
      assign pop_hot[pop_index] = pop_mask[pop_index-1] && !pop_mask[pop_index];
    end
  endgenerate

  wire [2:0] app_hot = {
    app_valid[0] && app_valid[1], app_valid[0] ^ app_valid[1], !app_valid[0] && !app_valid[1]
  };
  wire ret_one = (ret_num == 2'd1);
  wire ret_two = (ret_num == 2'd2);

  // The head is kept one-hot, so the head reads need no position decode
  wire [LOG_DEPTH-1:0] head1_hot = {head_hot_reg[LOG_DEPTH-2:0], head_hot_reg[LOG_DEPTH-1]};
  wire [LOG_DEPTH-1:0] head2_hot = {
    head_hot_reg[LOG_DEPTH-3:0], head_hot_reg[LOG_DEPTH-1:LOG_DEPTH-2]
  };

  // Appends less pops move the tail by shift - LOG_BANKS
  localparam SHIFTS = LOG_BANKS + 3;

  reg [SHIFTS-1:0] shift_hot;

  always @* begin : shift_decode
    integer pops;
    integer apps;

    shift_hot = {SHIFTS{1'b0}};
    for (pops = 0; pops <= LOG_BANKS; pops = pops + 1) begin
      for (apps = 0; apps < 3; apps = apps + 1) begin
        shift_hot[apps-pops+LOG_BANKS] = shift_hot[apps-pops+LOG_BANKS] ||
                                         (pop_hot[pops] && app_hot[apps]);
      end
    end
  end

  reg  [           POS_W-1:0] tail_next;
  reg  [           POS_W-1:0] top_next;
  reg  [     3*LOG_CNT_W-1:0] occ_by_ret;
  reg  [       LOG_CNT_W-1:0] occ_delta;
  reg  [       LOG_DEPTH-1:0] window_next;
  reg  [       LOG_BANKS-1:0] top_bank_next;

  // Window and top bank of each shift, rotated by shift - LOG_BANKS
  wire [LOG_DEPTH*SHIFTS-1:0] window_moved;
  wire [LOG_BANKS*SHIFTS-1:0] top_bank_moved;

  genvar move_pos;
  genvar move_shift;
  generate
    for (move_shift = 0; move_shift < SHIFTS; move_shift = move_shift + 1) begin : gen_move
      for (move_pos = 0; move_pos < LOG_DEPTH; move_pos = move_pos + 1) begin : gen_window
        assign window_moved[move_pos*SHIFTS+move_shift] = window_reg[wrap(
            move_pos-move_shift+LOG_BANKS, LOG_DEPTH
        )];
      end
      for (move_pos = 0; move_pos < LOG_BANKS; move_pos = move_pos + 1) begin : gen_top_bank
        assign top_bank_moved[move_pos*SHIFTS+move_shift] = top_bank_reg[wrap(
            move_pos-move_shift, LOG_BANKS
        )];
      end
    end
  endgenerate

  always @* begin : pointer_select
    integer shift;
    integer rets;
    integer pos_index;
    integer bank_index;

    tail_next = {POS_W{1'b0}};
    top_next = {POS_W{1'b0}};
    occ_by_ret = {(3 * LOG_CNT_W) {1'b0}};
    occ_delta = {LOG_CNT_W{1'b0}};
    window_next = {LOG_DEPTH{1'b0}};
    top_bank_next = {LOG_BANKS{1'b0}};
    for (shift = 0; shift < SHIFTS; shift = shift + 1) begin
      tail_next = tail_next | ({POS_W{shift_hot[shift]}} & pos_step(tail_reg, shift - LOG_BANKS));
      top_next  = top_next | ({POS_W{shift_hot[shift]}} & pos_step(top_reg, shift - LOG_BANKS));
      for (rets = 0; rets < 3; rets = rets + 1) begin
        occ_delta = shift[LOG_CNT_W-1:0] - LOG_BANKS[LOG_CNT_W-1:0] - rets[LOG_CNT_W-1:0];
        occ_by_ret[rets*LOG_CNT_W+:LOG_CNT_W] = occ_by_ret[rets*LOG_CNT_W+:LOG_CNT_W] |
                                                 ({LOG_CNT_W{shift_hot[shift]}} &
                                                  (occ_reg + occ_delta));
      end
      for (pos_index = 0; pos_index < LOG_DEPTH; pos_index = pos_index + 1) begin
        window_next[pos_index] = window_next[pos_index] || (shift_hot[shift] &&
            window_moved[pos_index*SHIFTS+shift]);
      end
      for (bank_index = 0; bank_index < LOG_BANKS; bank_index = bank_index + 1) begin
        top_bank_next[bank_index] = top_bank_next[bank_index] || (shift_hot[shift] &&
            top_bank_moved[bank_index*SHIFTS+shift]);
      end
    end
  end

  // The retire is the latest of the three and selects last
  wire [LOG_CNT_W-1:0] occ_next = ret_two ? occ_by_ret[2*LOG_CNT_W+:LOG_CNT_W] :
                                  ret_one ? occ_by_ret[LOG_CNT_W+:LOG_CNT_W] :
                                  occ_by_ret[0+:LOG_CNT_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      head_hot_reg <= {{(LOG_DEPTH - 1) {1'b0}}, 1'b1};
      tail_reg <= {POS_W{1'b0}};
      top_reg <= pos_step({POS_W{1'b0}}, -1);
      occ_reg <= {LOG_CNT_W{1'b0}};
      window_reg <= {{LOG_BANKS{1'b1}}, {(LOG_DEPTH - LOG_BANKS) {1'b0}}};
      top_bank_reg <= {1'b1, {(LOG_BANKS - 1) {1'b0}}};
    end else begin
      window_reg <= window_next;
      top_bank_reg <= top_bank_next;
      head_hot_reg <= ret_two ? head2_hot : ret_one ? head1_hot : head_hot_reg;
      tail_reg <= tail_next;
      top_reg <= top_next;
      occ_reg <= occ_next;
    end
  end

  // --------------------------------------------------------------------------
  // Positions in use
  // --------------------------------------------------------------------------
  // pop_mask counts records down from the top, so it is turned into banks by
  // the bank of the top record.
  reg [LOG_BANKS-1:0] pop_bank;
  wire [LOG_DEPTH-1:0] app_pos_hot;
  wire [LOG_DEPTH-1:0] pop_pos_hot;
  wire [LOG_DEPTH-1:0] ret_pos_hot = ret_two ? (head_hot_reg | head1_hot) :
                                     ret_one ? head_hot_reg : {LOG_DEPTH{1'b0}};

  always @* begin : pop_rotate
    integer bank_index;
    integer top_index;

    pop_bank = {LOG_BANKS{1'b0}};
    for (bank_index = 0; bank_index < LOG_BANKS; bank_index = bank_index + 1) begin
      for (top_index = 0; top_index < LOG_BANKS; top_index = top_index + 1) begin
        pop_bank[bank_index] = pop_bank[bank_index] ||
            (top_bank_reg[top_index] && pop_mask[wrap(top_index-bank_index, LOG_BANKS)]);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_reg <= {LOG_DEPTH{1'b0}};
    end else begin
      fill_reg <= (fill_reg & ~ret_pos_hot & ~pop_pos_hot) | app_pos_hot;
    end
  end

  // --------------------------------------------------------------------------
  // Record storage
  // --------------------------------------------------------------------------
  // Records and dead bits are data. Occupancy bounds every read, so they
  // take no reset.
  genvar pos;
  generate
    for (pos = 0; pos < LOG_DEPTH; pos = pos + 1) begin : gen_pos
      wire [POS_W-1:0] pos_id = pos;
      wire             app0_here = app_valid[0] && (tail_reg == pos_id);
      wire             app1_here = app_valid[1] && (slot1_pos == pos_id);

      assign app_pos_hot[pos] = app0_here || app1_here;
      assign pop_pos_hot[pos] = window_reg[pos] && pop_bank[pos%LOG_BANKS];

      always @(posedge clk) begin
        if (app0_here) begin
          rec_reg[pos*REC_W+:REC_W] <= app_rec[0+:REC_W];
          dead_reg[pos] <= app_dead_now[0];
        end else if (app1_here) begin
          rec_reg[pos*REC_W+:REC_W] <= app_rec[REC_W+:REC_W];
          dead_reg[pos] <= app_dead_now[1];
        end else begin
          if (fdir_we && (fdir_pos == pos_id)) begin
            rec_reg[pos*REC_W+R_FDIR] <= fdir_value;
          end
          if (kill_hit(rec_reg[pos*REC_W+R_ENTRY+:ENTRY_W], rec_reg[pos*REC_W+R_DOM+:DOM_W])) begin
            dead_reg[pos] <= 1'b1;
          end
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Head reads
  // --------------------------------------------------------------------------
  reg [REC_W-1:0] head0_rec;
  reg [REC_W-1:0] head1_rec;
  reg             head0_dead;
  reg             head1_dead;

  always @* begin : head_read
    integer pos_index;

    head0_rec  = {REC_W{1'b0}};
    head1_rec  = {REC_W{1'b0}};
    head0_dead = 1'b0;
    head1_dead = 1'b0;
    for (pos_index = 0; pos_index < LOG_DEPTH; pos_index = pos_index + 1) begin
      head0_rec  = head0_rec | ({REC_W{head_hot_reg[pos_index]}} & rec_reg[pos_index*REC_W+:REC_W]);
      head1_rec  = head1_rec | ({REC_W{head1_hot[pos_index]}} & rec_reg[pos_index*REC_W+:REC_W]);
      head0_dead = head0_dead || (head_hot_reg[pos_index] && dead_reg[pos_index]);
      head1_dead = head1_dead || (head1_hot[pos_index] && dead_reg[pos_index]);
    end
  end

  assign hd_rec = {head1_rec, head0_rec};
  assign hd_dead[0] = head0_dead || kill_hit(head0_rec[R_ENTRY+:ENTRY_W], head0_rec[R_DOM+:DOM_W]);
  assign hd_dead[1] = head1_dead || kill_hit(head1_rec[R_ENTRY+:ENTRY_W], head1_rec[R_DOM+:DOM_W]);

  // --------------------------------------------------------------------------
  // Head records removed by the rewind
  // --------------------------------------------------------------------------
  // The rewind removes records from the top while the pointer order finds
  // them younger than the point, so a record goes only when every record at
  // or above it is younger, and a far head below an older record stays
  // although the order finds it younger. The appends of this cycle lie above
  // every record. A new point applies to what the held one leaves, and the
  // rewind takes it only when it is older. When the held point removes every
  // record (hold_clear), the rewind drops the new one. Otherwise the held
  // point stops at a record, every record above that one lies nearer to the
  // latest request than the held point and is younger than the new point
  // too, so a record goes when either point removes it. Only a record 96 or
  // more positions before the latest request, which a left-out commit can
  // leave at the head, breaks that order.
  reg [LOG_DEPTH-1:0] held_stays;
  reg [LOG_DEPTH-1:0] new_stays;
  reg                 app_held_stays;
  reg                 app_new_stays;

  always @* begin : removal_test
    integer pos_index;
    integer slot_index;
    reg [FTQ_PTR_W-1:0] key_ftq;
    reg key_slot;

    for (pos_index = 0; pos_index < LOG_DEPTH; pos_index = pos_index + 1) begin
      key_ftq = rec_reg[pos_index*REC_W+R_FTQ+:FTQ_PTR_W];
      key_slot = rec_reg[pos_index*REC_W+R_SLOT];
      held_stays[pos_index] = fill_reg[pos_index] &&
          !kx_point_younger(key_ftq, key_slot, hold_ftq, hold_slot);
      new_stays[pos_index] = fill_reg[pos_index] &&
          !kx_point_younger(key_ftq, key_slot, new_ftq, new_slot);
    end

    app_held_stays = 1'b0;
    app_new_stays  = 1'b0;
    for (slot_index = 0; slot_index < `KX_SLOTS; slot_index = slot_index + 1) begin
      app_held_stays = app_held_stays ||
          (app_valid[slot_index] && !kx_point_younger(app_ftq, slot_index[0], hold_ftq, hold_slot));
      app_new_stays = app_new_stays ||
          (app_valid[slot_index] && !kx_point_younger(app_ftq, slot_index[0], new_ftq, new_slot));
    end
  end

  // While a point is held, ready is low and the requests of its thread in P0
  // and P1 are squashed, so no record of this log is appended (kx_spec_chk
  // checks it), and the test of the whole log needs no append term.
  assign hold_clear = !(|held_stays);

  wire held_kept0 = (|held_stays) || app_held_stays;
  wire held_kept1 = (|(held_stays & ~head_hot_reg)) || app_held_stays;
  wire new_kept0 = (|new_stays) || app_new_stays;
  wire new_kept1 = (|(new_stays & ~head_hot_reg)) || app_new_stays;

  assign hd_removed[0] = (hold_valid && !held_kept0) || (new_valid && !new_kept0);
  assign hd_removed[1] = (hold_valid && !held_kept1) || (new_valid && !new_kept1);

  // --------------------------------------------------------------------------
  // Banked group read
  // --------------------------------------------------------------------------
  // Position p sits in bank p % LOG_BANKS, row p / LOG_BANKS. Each bank reads
  // the one row that the window marks, and the banks are rotated so that
  // record 0 is at tail - 1.
  reg  [LOG_BANKS*REC_W-1:0] bank_rec;
  reg  [      LOG_BANKS-1:0] bank_dead_stored;
  reg  [LOG_BANKS*REC_W-1:0] grp_rec_rotated;
  reg  [      LOG_BANKS-1:0] grp_dead_rotated;
  wire [      LOG_BANKS-1:0] bank_dead;

  always @* begin : bank_read
    integer bank_index;
    integer row_index;
    integer pos_index;

    bank_rec = {(LOG_BANKS * REC_W) {1'b0}};
    bank_dead_stored = {LOG_BANKS{1'b0}};
    for (bank_index = 0; bank_index < LOG_BANKS; bank_index = bank_index + 1) begin
      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin
        pos_index = row_index * LOG_BANKS + bank_index;
        bank_rec[bank_index*REC_W+:REC_W] = bank_rec[bank_index*REC_W+:REC_W] |
            ({REC_W{window_reg[pos_index]}} & rec_reg[pos_index*REC_W+:REC_W]);
        bank_dead_stored[bank_index] = bank_dead_stored[bank_index] ||
                                       (window_reg[pos_index] && dead_reg[pos_index]);
      end
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < LOG_BANKS; bank = bank + 1) begin : gen_bank
      assign bank_key[bank*(FTQ_PTR_W+1)+:FTQ_PTR_W+1] = bank_rec[bank*REC_W+R_SLOT+:FTQ_PTR_W+1];
      assign bank_dead[bank] = bank_dead_stored[bank] || kill_hit(
          bank_rec[bank*REC_W+R_ENTRY+:ENTRY_W], bank_rec[bank*REC_W+R_DOM+:DOM_W]
      );
    end
  endgenerate

  // Bank that holds record r when top_reg sits in bank b
  wire [LOG_BANKS*LOG_BANKS*REC_W-1:0] bank_rec_moved;
  wire [      LOG_BANKS*LOG_BANKS-1:0] bank_dead_moved;

  genvar move_rec;
  generate
    for (move_rec = 0; move_rec < LOG_BANKS; move_rec = move_rec + 1) begin : gen_rotate
      for (move_pos = 0; move_pos < LOG_BANKS; move_pos = move_pos + 1) begin : gen_bank_source
        localparam MOVED = move_rec * LOG_BANKS + move_pos;
        localparam SOURCE = wrap(move_pos - move_rec, LOG_BANKS);

        assign bank_rec_moved[MOVED*REC_W+:REC_W] = bank_rec[SOURCE*REC_W+:REC_W];
        assign bank_dead_moved[MOVED] = bank_dead[SOURCE];
      end
    end
  endgenerate

  always @* begin : bank_rotate
    integer rec_index;
    integer bank_index;
    integer moved;

    grp_rec_rotated  = {(LOG_BANKS * REC_W) {1'b0}};
    grp_dead_rotated = {LOG_BANKS{1'b0}};
    for (rec_index = 0; rec_index < LOG_BANKS; rec_index = rec_index + 1) begin
      for (bank_index = 0; bank_index < LOG_BANKS; bank_index = bank_index + 1) begin
        moved = rec_index * LOG_BANKS + bank_index;
        grp_rec_rotated[rec_index*REC_W+:REC_W] = grp_rec_rotated[rec_index*REC_W+:REC_W] |
            ({REC_W{top_bank_reg[bank_index]}} & bank_rec_moved[moved*REC_W+:REC_W]);
        grp_dead_rotated[rec_index] = grp_dead_rotated[rec_index] ||
                                      (top_bank_reg[bank_index] && bank_dead_moved[moved]);
      end
    end
  end

  assign grp_rec = grp_rec_rotated;
  assign grp_dead = grp_dead_rotated;
  assign top_bank_hot = top_bank_reg;

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign top_pos = top_reg;
  assign occ = occ_reg;
  assign free = LOG_DEPTH[LOG_CNT_W-1:0] - occ_reg;

endmodule
