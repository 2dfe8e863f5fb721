// ============================================================================
// kx_spec_rewind.v : Rewind walk, correction and pending redirects
// ============================================================================

`include "kx_params.vh"

module kx_spec_rewind #(
    parameter SETS      = `KX_SETS,
    parameter FTQ_DEPTH = `KX_FTQ_DEPTH,
    parameter LOG_DEPTH = `KX_LOG_DEPTH,
    parameter LOG_BANKS = `KX_LOG_BANKS,
    parameter REC_W     = $clog2(FTQ_DEPTH) + $clog2(SETS) + `KX_CNT_W + `KX_DOM_W + 10
) (
    input wire clk,
    input wire rst_n,

    // Redirect
    input wire                           rdr_valid,
    input wire                           rdr_thread,
    input wire [$clog2(FTQ_DEPTH)+1-1:0] rdr_ftq,
    input wire                           rdr_slot,
    input wire                           rdr_mispredict,
    input wire                           rdr_taken,

    // Youngest accepted pointer
    input wire                           p0_fire,
    input wire                           p0_thread,
    input wire [$clog2(FTQ_DEPTH)+1-1:0] p0_ftq,

    // Log state of both threads
    input wire [                `KX_THREADS*LOG_BANKS*REC_W-1:0] grp_rec,
    input wire [                      `KX_THREADS*LOG_BANKS-1:0] grp_dead,
    input wire [`KX_THREADS*LOG_BANKS*($clog2(FTQ_DEPTH)+2)-1:0] bank_key,
    input wire [                      `KX_THREADS*LOG_BANKS-1:0] top_bank_hot,
    input wire [              `KX_THREADS*$clog2(LOG_DEPTH)-1:0] log_top,
    input wire [            `KX_THREADS*$clog2(LOG_DEPTH+1)-1:0] log_occ,
    input wire [                              `KX_THREADS*2-1:0] log_ret,

    // Records retired this cycle
    input wire [                      `KX_LANES-1:0] ho_valid,
    input wire [                      `KX_LANES-1:0] ho_thread,
    input wire [`KX_LANES*($clog2(FTQ_DEPTH)+1)-1:0] ho_ftq,
    input wire [                      `KX_LANES-1:0] ho_slot,
    input wire [     `KX_LANES*($clog2(SETS)+2)-1:0] ho_entry,
    input wire [                      `KX_LANES-1:0] ho_gen,
    input wire [            `KX_LANES*`KX_CNT_W-1:0] ho_old,
    input wire [            `KX_LANES*`KX_DOM_W-1:0] ho_domain,
    input wire [                      `KX_LANES-1:0] ho_dead,

    // Registered T2 kills of the previous cycle, flush and generations
    input wire [                 `KX_LANES-1:0] kill_valid,
    input wire [`KX_LANES*($clog2(SETS)+2)-1:0] kill_entry,
    input wire [               `KX_THREADS-1:0] fl_threads,
    input wire                                  fl_dom_valid,
    input wire [                 `KX_DOM_W-1:0] fl_domain,
    input wire [             SETS*`KX_WAYS-1:0] ent_gen,
    input wire [             SETS*`KX_WAYS-1:0] ent_dir,

    // The held point of each thread removes every record of its log
    input wire [`KX_THREADS-1:0] hold_clear,

    // Tail removal and corrected direction
    output wire [`KX_THREADS*LOG_BANKS-1:0] pop_mask,
    output wire [          `KX_THREADS-1:0] fdir_we,
    output wire [    $clog2(LOG_DEPTH)-1:0] fdir_pos,
    output wire                             fdir_value,

    // Count writes
    output wire [                 LOG_BANKS-1:0] undo_we,
    output wire [LOG_BANKS*($clog2(SETS)+2)-1:0] undo_entry,
    output wire [       LOG_BANKS*`KX_CNT_W-1:0] undo_value,
    output wire                                  corr_we,
    output wire [          ($clog2(SETS)+2)-1:0] corr_entry,
    output wire [                 `KX_CNT_W-1:0] corr_value,

    // Held redirect points and a new point of this cycle
    output wire [                      `KX_THREADS-1:0] hold_valid,
    output wire [`KX_THREADS*($clog2(FTQ_DEPTH)+1)-1:0] hold_ftq,
    output wire [                      `KX_THREADS-1:0] hold_slot,
    output wire [                      `KX_THREADS-1:0] point_new,

    // Status
    output wire                   rewind_busy,
    output wire [`KX_THREADS-1:0] pending
);

  localparam SET_W = $clog2(SETS);
  localparam ENTRY_W = SET_W + `KX_WAY_W;
  localparam FTQ_PTR_W = $clog2(FTQ_DEPTH) + 1;
  localparam CNT_W = `KX_CNT_W;
  localparam DOM_W = `KX_DOM_W;
  localparam POS_W = $clog2(LOG_DEPTH);
  localparam LOG_CNT_W = $clog2(LOG_DEPTH + 1);
  localparam KEY_W = FTQ_PTR_W + 1;

  // --------------------------------------------------------------------------
  // Record layout
  // --------------------------------------------------------------------------
  `include "kx_record.vh"

  `include "kx_func.vh"

  function automatic kill_hit;
    input [ENTRY_W-1:0] entry;
    input thread;
    input [DOM_W-1:0] domain;
    begin
      kill_hit = (kill_valid[0] && (kill_entry[0+:ENTRY_W] == entry)) ||
                 (kill_valid[1] && (kill_entry[ENTRY_W+:ENTRY_W] == entry)) ||
                 kx_flush_hit(fl_threads, fl_dom_valid, fl_domain, thread, domain);
    end
  endfunction

  // Distance back from the youngest accepted pointer, 0 to 2 * FTQ_DEPTH - 1
  function automatic [FTQ_PTR_W-1:0] ptr_back;
    input [FTQ_PTR_W-1:0] young;
    input [FTQ_PTR_W-1:0] ptr;
    reg [FTQ_PTR_W:0] distance;
    begin
      distance = {1'b0, kx_ptr_lin(young)} + (2 * FTQ_DEPTH) - {1'b0, kx_ptr_lin(ptr)};
      if (distance >= (2 * FTQ_DEPTH)) begin
        distance = distance - (2 * FTQ_DEPTH);
      end
      ptr_back = distance[FTQ_PTR_W-1:0];
    end
  endfunction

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

  // --------------------------------------------------------------------------
  // Redirect and point record registers, one per thread
  // --------------------------------------------------------------------------
  reg  [          `KX_THREADS-1:0] rdr_valid_reg;
  reg  [`KX_THREADS*FTQ_PTR_W-1:0] rdr_ftq_reg;
  reg  [          `KX_THREADS-1:0] rdr_slot_reg;
  reg  [          `KX_THREADS-1:0] rdr_misp_reg;
  reg  [          `KX_THREADS-1:0] rdr_taken_reg;
  reg  [          `KX_THREADS-1:0] point_has_reg;
  reg  [          `KX_THREADS-1:0] point_inlog_reg;
  reg  [  `KX_THREADS*ENTRY_W-1:0] point_entry_reg;
  reg  [          `KX_THREADS-1:0] point_gen_reg;
  reg  [    `KX_THREADS*CNT_W-1:0] point_old_reg;
  reg  [    `KX_THREADS*DOM_W-1:0] point_domain_reg;
  reg  [          `KX_THREADS-1:0] point_dead_reg;
  reg  [    `KX_THREADS*POS_W-1:0] point_pos_reg;

  // --------------------------------------------------------------------------
  // Walk state
  // --------------------------------------------------------------------------
  reg                              run_reg;
  reg                              run_thread_reg;
  reg                              read_reg;
  reg                              busy_reg;
  reg  [            LOG_BANKS-1:0] grp_valid_reg;
  reg  [    LOG_BANKS*ENTRY_W-1:0] grp_entry_reg;
  reg  [            LOG_BANKS-1:0] grp_gen_reg;
  reg  [      LOG_BANKS*CNT_W-1:0] grp_old_reg;
  reg  [      LOG_BANKS*DOM_W-1:0] grp_domain_reg;
  reg  [            LOG_BANKS-1:0] grp_dead_reg;

  // Point found by the last walk read, as a record of the group registers
  reg                              found_reg;
  reg  [            LOG_BANKS-1:0] found_hot_reg;
  reg  [                POS_W-1:0] found_pos_reg;

  reg  [`KX_THREADS*FTQ_PTR_W-1:0] young_reg;

  wire                             run_thread = run_thread_reg;

  // --------------------------------------------------------------------------
  // Youngest accepted pointer per thread
  // --------------------------------------------------------------------------
  always @(posedge clk) begin : young_update
    integer thread;

    if (!rst_n) begin
      young_reg <= {(`KX_THREADS * FTQ_PTR_W) {1'b0}};
    end else begin
      for (thread = 0; thread < `KX_THREADS; thread = thread + 1) begin
        if (p0_fire && (p0_thread == thread[0])) begin
          young_reg[thread*FTQ_PTR_W+:FTQ_PTR_W] <= p0_ftq;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Redirect order
  // --------------------------------------------------------------------------
  // Two redirect points can lie up to FTQ_DEPTH apart in either direction,
  // where the modulo pointer order breaks down, so a new point is older than
  // the held one when its distance back from the youngest pointer is
  // larger. That distance would put an add and a subtract between the port
  // and the walk controls. The youngest pointer and the held point are
  // registers, so for each value of the new wrap bit they give index bounds
  // ahead of the port, and the port only meets index compares and the wrap
  // select. The bounds hold for indexes below FTQ_DEPTH, the only ones that
  // reach the ports.
  localparam IDX_W = FTQ_PTR_W - 1;
  localparam BOUND_W = FTQ_PTR_W + 1;
  localparam [BOUND_W-1:0] FTQ_SPAN = 2 * FTQ_DEPTH;

  reg [`KX_THREADS-1:0] new_older;

  always @* begin : redirect_order
    integer thread;
    integer wrap;
    reg [FTQ_PTR_W-1:0] young_lin;
    reg [FTQ_PTR_W-1:0] held_back;
    reg [FTQ_PTR_W-1:0] young_wrap;
    reg [BOUND_W-1:0] far_bound;
    reg [BOUND_W-1:0] near_bound;
    reg [BOUND_W-1:0] index;
    reg [1:0] older_by_wrap;

    index = {2'b00, rdr_ftq[IDX_W-1:0]};
    for (thread = 0; thread < `KX_THREADS; thread = thread + 1) begin
      young_lin = kx_ptr_lin(young_reg[thread*FTQ_PTR_W+:FTQ_PTR_W]);
      held_back = ptr_back(young_reg[thread*FTQ_PTR_W+:FTQ_PTR_W],
                           rdr_ftq_reg[thread*FTQ_PTR_W+:FTQ_PTR_W]);

      // Index i with wrap w lies (young_wrap - i) mod 2 * FTQ_DEPTH back. At or
      // below young_wrap it is older when i < near_bound, above it when
      // i < far_bound.
      for (wrap = 0; wrap < 2; wrap = wrap + 1) begin
        if (wrap == 0) begin
          young_wrap = young_lin;
        end else if (young_lin >= FTQ_DEPTH) begin
          young_wrap = young_lin - FTQ_DEPTH;
        end else begin
          young_wrap = young_lin + FTQ_DEPTH;
        end
        far_bound  = {1'b0, young_wrap} + FTQ_SPAN - {1'b0, held_back};
        near_bound = far_bound - FTQ_SPAN;
        if (index <= {1'b0, young_wrap}) begin
          older_by_wrap[wrap] = (far_bound > FTQ_SPAN) && (index < near_bound);
        end else begin
          older_by_wrap[wrap] = (index < far_bound);
        end
      end

      new_older[thread] = (rdr_ftq[FTQ_PTR_W-1] ? older_by_wrap[1] : older_by_wrap[0]) ||
          ((rdr_ftq == rdr_ftq_reg[thread*FTQ_PTR_W+:FTQ_PTR_W]) && !rdr_slot &&
           rdr_slot_reg[thread]);
    end
  end

  // --------------------------------------------------------------------------
  // Incoming redirect
  // --------------------------------------------------------------------------
  // A redirect replaces the point of its thread when none is held or its
  // point is older, merges flags on an equal point and is dropped when
  // younger. An older point applies to the records that the held one leaves,
  // so it is also dropped when the held point removes every record of the
  // log. The walk of the held point then removes them all, and none is left
  // to correct. Otherwise the held point stops at a record, and the older
  // point removes every record that the held one does, unless a record lies
  // 96 or more positions before the latest request of its thread.
  reg [          `KX_THREADS-1:0] older_new;
  reg [          `KX_THREADS-1:0] take_new;
  reg [          `KX_THREADS-1:0] take_equal;
  reg [          `KX_THREADS-1:0] eff_valid;
  reg [`KX_THREADS*FTQ_PTR_W-1:0] eff_ftq;
  reg [          `KX_THREADS-1:0] eff_slot;

  always @* begin : redirect_decode
    integer thread;

    for (thread = 0; thread < `KX_THREADS; thread = thread + 1) begin
      older_new[thread]  = 1'b0;
      take_equal[thread] = 1'b0;
      if (rdr_valid && (rdr_thread == thread[0])) begin
        if (!rdr_valid_reg[thread]) begin
          older_new[thread] = 1'b1;
        end else if ((rdr_ftq == rdr_ftq_reg[thread*FTQ_PTR_W+:FTQ_PTR_W]) &&
                     (rdr_slot == rdr_slot_reg[thread])) begin
          take_equal[thread] = 1'b1;
        end else if (new_older[thread]) begin
          older_new[thread] = 1'b1;
        end
      end
      take_new[thread] = older_new[thread] && !(rdr_valid_reg[thread] && hold_clear[thread]);
      eff_valid[thread] = rdr_valid_reg[thread] || take_new[thread];
      eff_ftq[thread*FTQ_PTR_W+:FTQ_PTR_W] = take_new[thread] ? rdr_ftq :
                                             rdr_ftq_reg[thread*FTQ_PTR_W+:FTQ_PTR_W];
      eff_slot[thread] = take_new[thread] ? rdr_slot : rdr_slot_reg[thread];
    end
  end

  // Every redirect of the running thread counts, also one that is dropped,
  // so that a redirect in the finishing cycle keeps ready low in the cycle
  // after it.
  wire merge_now = run_reg && rdr_valid && (rdr_thread == run_thread);

  // --------------------------------------------------------------------------
  // Walk read and compare
  // --------------------------------------------------------------------------
  wire walk_active = run_reg && read_reg;
  wire [LOG_BANKS*REC_W-1:0] walk_rec = grp_rec[run_thread*LOG_BANKS*REC_W+:LOG_BANKS*REC_W];
  wire [LOG_BANKS-1:0] walk_dead = grp_dead[run_thread*LOG_BANKS+:LOG_BANKS];
  wire [POS_W-1:0] walk_top = log_top[run_thread*POS_W+:POS_W];
  wire [LOG_CNT_W-1:0] walk_occ = log_occ[run_thread*LOG_CNT_W+:LOG_CNT_W];
  wire [1:0] walk_ret = log_ret[run_thread*2+:2];

  // The walk is bounded by the registered occupancy. A commit sees a head
  // record only while a record at or above it stays, so the pops never reach
  // a record that the head retires in this cycle, and the retire only selects
  // whether the stop record still exists.
  // Order compares run on the records of both threads in bank order, ahead
  // of the thread select and the bank rotation, which then move only the
  // compare results.
  reg [`KX_THREADS*LOG_BANKS-1:0] key_younger;
  reg [`KX_THREADS*LOG_BANKS-1:0] key_point;

  always @* begin : key_compare
    integer thread;
    integer bank;
    reg [KEY_W-1:0] key;

    for (thread = 0; thread < `KX_THREADS; thread = thread + 1) begin
      for (bank = 0; bank < LOG_BANKS; bank = bank + 1) begin
        key = bank_key[(thread*LOG_BANKS+bank)*KEY_W+:KEY_W];
        key_younger[thread*LOG_BANKS+bank] = kx_point_younger(
            key[KEY_W-1:1], key[0], rdr_ftq_reg[thread*FTQ_PTR_W+:FTQ_PTR_W], rdr_slot_reg[thread]);
        key_point[thread*LOG_BANKS+bank] = (key == {
          rdr_ftq_reg[thread*FTQ_PTR_W+:FTQ_PTR_W], rdr_slot_reg[thread]
        });
      end
    end
  end

  wire [LOG_BANKS-1:0] walk_bank_hot = top_bank_hot[run_thread*LOG_BANKS+:LOG_BANKS];
  wire [LOG_BANKS-1:0] bank_younger = key_younger[run_thread*LOG_BANKS+:LOG_BANKS];
  wire [LOG_BANKS-1:0] bank_point = key_point[run_thread*LOG_BANKS+:LOG_BANKS];
  reg  [LOG_BANKS-1:0] rec_younger;
  reg  [LOG_BANKS-1:0] stop_point;

  always @* begin : key_rotate
    integer rec_index;
    integer bank_index;

    rec_younger = {LOG_BANKS{1'b0}};
    stop_point  = {LOG_BANKS{1'b0}};
    for (rec_index = 0; rec_index < LOG_BANKS; rec_index = rec_index + 1) begin
      for (bank_index = 0; bank_index < LOG_BANKS; bank_index = bank_index + 1) begin
        rec_younger[rec_index] = rec_younger[rec_index] || (walk_bank_hot[bank_index] &&
            bank_younger[(bank_index-rec_index+LOG_BANKS)%LOG_BANKS]);
        stop_point[rec_index] = stop_point[rec_index] || (walk_bank_hot[bank_index] &&
            bank_point[(bank_index-rec_index+LOG_BANKS)%LOG_BANKS]);
      end
    end
  end

  reg [LOG_BANKS-1:0] walk_pop;
  reg [LOG_BANKS-1:0] stop_at;
  reg [3*LOG_BANKS-1:0] stop_kept;
  reg [LOG_BANKS-1:0] pop_ok;
  reg [POS_W-1:0] stop_pos;

  // Each pop is the AND of every compare up to it, written flat so that no
  // ripple chain sits between the group read and the tail pointers.
  always @* begin : walk_compare
    integer rec_index;
    integer older;
    integer retired;

    for (rec_index = 0; rec_index < LOG_BANKS; rec_index = rec_index + 1) begin
      pop_ok[rec_index] = (rec_index < walk_occ) && rec_younger[rec_index];
    end
    stop_pos = {POS_W{1'b0}};
    for (rec_index = 0; rec_index < LOG_BANKS; rec_index = rec_index + 1) begin
      walk_pop[rec_index] = pop_ok[rec_index];
      stop_at[rec_index]  = !pop_ok[rec_index];
      for (older = 0; older < rec_index; older = older + 1) begin
        walk_pop[rec_index] = walk_pop[rec_index] && pop_ok[older];
        stop_at[rec_index]  = stop_at[rec_index] && pop_ok[older];
      end
      for (retired = 0; retired < 3; retired = retired + 1) begin
        stop_kept[retired*LOG_BANKS+rec_index] = (rec_index + retired < walk_occ);
      end
      if (stop_at[rec_index]) begin
        stop_pos = pos_step(walk_top, -rec_index);
      end
    end
  end

  // Point found and not retired in this cycle, per retire count

  wire [2:0] point_by_ret;
  wire [2:0] last_by_ret;

  genvar retired_count;
  generate
    for (retired_count = 0; retired_count < 3; retired_count = retired_count + 1) begin : gen_ret
      wire [LOG_BANKS-1:0] kept = stop_kept[retired_count*LOG_BANKS+:LOG_BANKS];

      assign point_by_ret[retired_count] = |(stop_at & kept & stop_point);
      assign last_by_ret[retired_count]  = (walk_occ == LOG_BANKS + retired_count);
    end
  endgenerate

  wire walk_full = walk_pop[LOG_BANKS-1];
  wire walk_done = !walk_full || last_by_ret[walk_ret];
  wire walk_point = walk_active && !take_new[run_thread] && point_by_ret[walk_ret];

  assign pop_mask = walk_active ?
      (run_thread ? {walk_pop, {LOG_BANKS{1'b0}}} : {{LOG_BANKS{1'b0}}, walk_pop}) :
      {(`KX_THREADS * LOG_BANKS) {1'b0}};

  // --------------------------------------------------------------------------
  // Point record of the running thread
  // --------------------------------------------------------------------------
  // The walk registers only where it found the point, and the record is
  // taken from the group registers one cycle later. Loading the point
  // registers straight from the compare did not meet the clock.
  reg [ENTRY_W-1:0] found_entry;
  reg               found_gen;
  reg [  CNT_W-1:0] found_old;
  reg [  DOM_W-1:0] found_domain;
  reg               found_dead;

  always @* begin : found_select
    integer rec_index;

    found_entry  = {ENTRY_W{1'b0}};
    found_gen    = 1'b0;
    found_old    = {CNT_W{1'b0}};
    found_domain = {DOM_W{1'b0}};
    found_dead   = 1'b0;
    for (rec_index = 0; rec_index < LOG_BANKS; rec_index = rec_index + 1) begin
      if (found_hot_reg[rec_index]) begin
        found_entry  = found_entry | grp_entry_reg[rec_index*ENTRY_W+:ENTRY_W];
        found_gen    = found_gen | grp_gen_reg[rec_index];
        found_old    = found_old | grp_old_reg[rec_index*CNT_W+:CNT_W];
        found_domain = found_domain | grp_domain_reg[rec_index*DOM_W+:DOM_W];
        found_dead   = found_dead | grp_dead_reg[rec_index];
      end
    end
  end

  wire cur_has = found_reg || point_has_reg[run_thread];
  wire cur_inlog = found_reg || point_inlog_reg[run_thread];
  wire [ENTRY_W-1:0] cur_entry = found_reg ? found_entry :
                                 point_entry_reg[run_thread*ENTRY_W+:ENTRY_W];
  wire cur_gen = found_reg ? found_gen : point_gen_reg[run_thread];
  wire [CNT_W-1:0] cur_old = found_reg ? found_old : point_old_reg[run_thread*CNT_W+:CNT_W];
  wire [DOM_W-1:0] cur_domain = found_reg ? found_domain :
                                point_domain_reg[run_thread*DOM_W+:DOM_W];
  wire cur_dead = found_reg ? found_dead : point_dead_reg[run_thread];
  wire [POS_W-1:0] cur_pos = found_reg ? found_pos_reg : point_pos_reg[run_thread*POS_W+:POS_W];

  // --------------------------------------------------------------------------
  // Finish
  // --------------------------------------------------------------------------
  // A redirect in the finishing cycle sends the walk back to reading, and
  // the correction waits for its flags.
  wire finish_now = run_reg && !read_reg && !merge_now;
  wire fin_live = cur_has && !cur_dead && !kill_hit(
      cur_entry, run_thread, cur_domain
  ) && (cur_gen == ent_gen[cur_entry]);
  wire fin_correct = finish_now && rdr_misp_reg[run_thread];

  // Gate the direction write with the has bit, because the in-log flag and
  // position are kept from an earlier point.
  wire fin_inlog = cur_has && cur_inlog;

  assign corr_we = fin_correct && fin_live;
  assign corr_entry = cur_entry;
  // A live point record was made under the entry's current direction,
  // because an inversion kills every record of its entry.
  assign corr_value = kx_adv(cur_old, rdr_taken_reg[run_thread] == ent_dir[cur_entry]);
  assign fdir_we[0] = fin_correct && fin_inlog && !run_thread;
  assign fdir_we[1] = fin_correct && fin_inlog && run_thread;
  assign fdir_pos = cur_pos;
  assign fdir_value = rdr_taken_reg[run_thread];

  // --------------------------------------------------------------------------
  // Redirect and point record next state
  // --------------------------------------------------------------------------
  reg [`KX_THREADS-1:0] valid_next;

  always @(posedge clk) begin : point_control
    integer thread;
    integer lane;

    if (!rst_n) begin
      rdr_valid_reg <= {`KX_THREADS{1'b0}};
      point_has_reg <= {`KX_THREADS{1'b0}};
    end else begin
      rdr_valid_reg <= valid_next;
      for (thread = 0; thread < `KX_THREADS; thread = thread + 1) begin
        if (found_reg && (run_thread == thread[0])) begin
          point_has_reg[thread] <= 1'b1;
        end
        if (take_new[thread]) begin
          point_has_reg[thread] <= 1'b0;
        end
        for (lane = 0; lane < `KX_LANES; lane = lane + 1) begin
          if (ho_valid[lane] && (ho_thread[lane] == thread[0]) && eff_valid[thread] &&
              (ho_ftq[lane*FTQ_PTR_W+:FTQ_PTR_W] == eff_ftq[thread*FTQ_PTR_W+:FTQ_PTR_W]) &&
              (ho_slot[lane] == eff_slot[thread])) begin
            point_has_reg[thread] <= 1'b1;
          end
        end
      end
    end
  end

  always @* begin : valid_update
    integer thread;

    for (thread = 0; thread < `KX_THREADS; thread = thread + 1) begin
      valid_next[thread] = eff_valid[thread] && !(finish_now && (run_thread == thread[0]));
    end
  end

  // Point fields are data, qualified by the valid and has bits
  always @(posedge clk) begin : point_fields
    integer thread;
    integer lane;

    for (thread = 0; thread < `KX_THREADS; thread = thread + 1) begin
      if (take_new[thread]) begin
        rdr_ftq_reg[thread*FTQ_PTR_W+:FTQ_PTR_W] <= rdr_ftq;
        rdr_slot_reg[thread] <= rdr_slot;
        rdr_misp_reg[thread] <= rdr_mispredict;
        rdr_taken_reg[thread] <= rdr_taken;
      end else if (take_equal[thread]) begin
        rdr_misp_reg[thread] <= rdr_misp_reg[thread] || rdr_mispredict;
        if (rdr_mispredict) begin
          rdr_taken_reg[thread] <= rdr_taken;
        end
      end

      if (found_reg && (run_thread == thread[0])) begin
        point_inlog_reg[thread] <= 1'b1;
        point_entry_reg[thread*ENTRY_W+:ENTRY_W] <= found_entry;
        point_gen_reg[thread] <= found_gen;
        point_old_reg[thread*CNT_W+:CNT_W] <= found_old;
        point_domain_reg[thread*DOM_W+:DOM_W] <= found_domain;
        point_dead_reg[thread] <= found_dead || kill_hit(found_entry, thread[0], found_domain);
        point_pos_reg[thread*POS_W+:POS_W] <= found_pos_reg;
      end else if (kill_hit(
              point_entry_reg[thread*ENTRY_W+:ENTRY_W],
              thread[0],
              point_domain_reg[thread*DOM_W+:DOM_W]
          )) begin
        point_dead_reg[thread] <= 1'b1;
      end

      for (lane = 0; lane < `KX_LANES; lane = lane + 1) begin
        if (ho_valid[lane] && (ho_thread[lane] == thread[0]) && eff_valid[thread] &&
            (ho_ftq[lane*FTQ_PTR_W+:FTQ_PTR_W] == eff_ftq[thread*FTQ_PTR_W+:FTQ_PTR_W]) &&
            (ho_slot[lane] == eff_slot[thread])) begin
          point_inlog_reg[thread] <= 1'b0;
          point_entry_reg[thread*ENTRY_W+:ENTRY_W] <= ho_entry[lane*ENTRY_W+:ENTRY_W];
          point_gen_reg[thread] <= ho_gen[lane];
          point_old_reg[thread*CNT_W+:CNT_W] <= ho_old[lane*CNT_W+:CNT_W];
          point_domain_reg[thread*DOM_W+:DOM_W] <= ho_domain[lane*DOM_W+:DOM_W];
          point_dead_reg[thread] <= ho_dead[lane];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Walk control
  // --------------------------------------------------------------------------
  wire run_keep = run_reg && !finish_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg        <= 1'b0;
      run_thread_reg <= 1'b0;
      read_reg       <= 1'b0;
      busy_reg       <= 1'b0;
      grp_valid_reg  <= {LOG_BANKS{1'b0}};
      found_reg      <= 1'b0;
    end else begin
      if (run_keep) begin
        read_reg <= (read_reg && !walk_done) || merge_now;
      end else if (|valid_next) begin
        run_reg        <= 1'b1;
        run_thread_reg <= valid_next[1];
        read_reg       <= 1'b1;
      end else begin
        run_reg  <= 1'b0;
        read_reg <= 1'b0;
      end
      busy_reg      <= |valid_next;
      grp_valid_reg <= walk_active ? walk_pop : {LOG_BANKS{1'b0}};
      found_reg     <= walk_point;
    end
  end

  // Group data is qualified by grp_valid_reg and found_reg
  always @(posedge clk) begin : group_capture
    integer rec_index;

    found_hot_reg <= stop_at;
    found_pos_reg <= stop_pos;

    for (rec_index = 0; rec_index < LOG_BANKS; rec_index = rec_index + 1) begin
      grp_entry_reg[rec_index*ENTRY_W+:ENTRY_W] <= walk_rec[rec_index*REC_W+R_ENTRY+:ENTRY_W];
      grp_gen_reg[rec_index] <= walk_rec[rec_index*REC_W+R_GEN];
      grp_old_reg[rec_index*CNT_W+:CNT_W] <= walk_rec[rec_index*REC_W+R_OLD+:CNT_W];
      grp_domain_reg[rec_index*DOM_W+:DOM_W] <= walk_rec[rec_index*REC_W+R_DOM+:DOM_W];
      grp_dead_reg[rec_index] <= walk_dead[rec_index];
    end
  end

  // --------------------------------------------------------------------------
  // Undo writes
  // --------------------------------------------------------------------------
  // Among the live records of one entry in a group, the oldest (highest
  // index) writes.
  reg [LOG_BANKS-1:0] grp_live;
  reg [LOG_BANKS-1:0] grp_win;

  always @* begin : undo_select
    integer rec_index;
    integer older;

    for (rec_index = 0; rec_index < LOG_BANKS; rec_index = rec_index + 1) begin
      grp_live[rec_index] = grp_valid_reg[rec_index] && !grp_dead_reg[rec_index] && !kill_hit(
        grp_entry_reg[rec_index*ENTRY_W+:ENTRY_W],
        run_thread,
        grp_domain_reg[rec_index*DOM_W+:DOM_W]
      ) && (grp_gen_reg[rec_index] == ent_gen[grp_entry_reg[rec_index*ENTRY_W+:ENTRY_W]]);
    end
    for (rec_index = 0; rec_index < LOG_BANKS; rec_index = rec_index + 1) begin
      grp_win[rec_index] = grp_live[rec_index];
      for (older = rec_index + 1; older < LOG_BANKS; older = older + 1) begin
        if (grp_live[older] && (grp_entry_reg[older*ENTRY_W+:ENTRY_W] ==
                                grp_entry_reg[rec_index*ENTRY_W+:ENTRY_W])) begin
          grp_win[rec_index] = 1'b0;
        end
      end
    end
  end

  assign undo_we = grp_win;
  assign undo_entry = grp_entry_reg;
  assign undo_value = grp_old_reg;

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------
  assign hold_valid = rdr_valid_reg;
  assign hold_ftq = rdr_ftq_reg;
  assign hold_slot = rdr_slot_reg;
  // The removal test of the commit lanes takes an older point also where the
  // held one removes every record, which keeps hold_clear off its path.
  assign point_new = older_new;

  assign rewind_busy = busy_reg;
  assign pending[0] = rdr_valid_reg[0] && !(run_reg && !run_thread);
  assign pending[1] = rdr_valid_reg[1] && !(run_reg && run_thread);

endmodule
