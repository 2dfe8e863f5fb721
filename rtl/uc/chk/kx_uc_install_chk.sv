// ============================================================================
// kx_uc_install_chk.sv : Install step, write and commit checker
// ============================================================================

`include "kx_uc_params.vh"

module kx_uc_install_chk #(
    parameter SETS = `KX_UC_SETS
) (
    input logic clk,
    input logic rst_n,

    // Run at the head
    input logic                                 queue_valid,
    input logic                                 queue_thread,
    input logic [`KX_UC_WIN_W-$clog2(SETS)-1:0] queue_tag,
    input logic [             `KX_UC_OFF_W-1:0] queue_entry,
    input logic [           `KX_UC_EPOCH_W-1:0] queue_ticket,
    input logic                                 queue_stale,
    input logic [            `KX_UC_PART_W-1:0] queue_lines,
    input logic                                 queue_release,

    // Set view and held ways
    input logic [                           $clog2(SETS)-1:0] view_set,
    input logic [                            `KX_UC_WAYS-1:0] view_valid,
    input logic [                            `KX_UC_WAYS-1:0] view_thread,
    input logic [`KX_UC_WAYS*(`KX_UC_WIN_W-$clog2(SETS))-1:0] view_tag,
    input logic [               `KX_UC_WAYS*`KX_UC_OFF_W-1:0] view_entry,
    input logic [                           `KX_UC_LRU_W-1:0] view_lru,
    input logic [                            `KX_UC_WAYS-1:0] held,

    // Mode and epochs
    input logic                                     mode_both,
    input logic                                     mode_owner,
    input logic [`KX_UC_THREADS*`KX_UC_EPOCH_W-1:0] epoch_next,

    // Steps and commit
    input logic                                 free_valid,
    input logic [              `KX_UC_WAYS-1:0] free_ways,
    input logic                                 obs_place_valid,
    input logic [              `KX_UC_WAYS-1:0] obs_place_ways,
    input logic                                 commit_valid,
    input logic [`KX_UC_PARTS*`KX_UC_WAY_W-1:0] commit_way,
    input logic                                 step_ok,
    input logic                                 replace_valid,
    input logic                                 place_valid,
    input logic                                 evict_valid,

    // RAM port
    input logic                                 want,
    input logic                                 take,
    input logic [       `KX_UC_FILL_WAIT_W-1:0] cfg_fill_wait,
    input logic                                 rd_request,
    input logic                                 rd_grant,
    input logic                                 ram_we,
    input logic [$clog2(SETS)+`KX_UC_WAY_W-1:0] ram_addr,

    // End
    input logic obs_end_valid,
    input logic obs_end_commit
);

  localparam SET_W = $clog2(SETS);
  localparam TAG_W = `KX_UC_WIN_W - SET_W;
  localparam OFF_W = `KX_UC_OFF_W;
  localparam WAYS = `KX_UC_WAYS;
  localparam WAY_W = `KX_UC_WAY_W;
  localparam HALF_WAYS = `KX_UC_HALF_WAYS;
  localparam EPOCH_W = `KX_UC_EPOCH_W;

  wire  [EPOCH_W-1:0] run_epoch_next = epoch_next[queue_thread*EPOCH_W+:EPOCH_W];
  wire  [   WAYS-1:0] thread_half = queue_thread ? 8'hF0 : 8'h0F;

  // --------------------------------------------------------------------------
  // Shadow of the run's targets and writes
  // --------------------------------------------------------------------------
  logic [   WAYS-1:0] target_ways;
  logic [        1:0] write_count;
  logic [        3:0] wait_count;
  logic               placed;
  logic               wrote_last;
  logic               ended;

  wire                ram_write_way_hit = ram_we && (ram_addr[WAY_W+:SET_W] == view_set);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      target_ways <= '0;
      write_count <= '0;
      wait_count  <= '0;
      placed      <= 1'b0;
      wrote_last  <= 1'b0;
      ended       <= 1'b0;
    end else begin
      wrote_last <= ram_we && (32'(write_count) + 1 == 32'(queue_lines));
      ended      <= obs_end_valid;
      if (obs_end_valid) begin
        target_ways <= '0;
        write_count <= '0;
        placed      <= 1'b0;
      end else if (obs_place_valid) begin
        target_ways <= obs_place_ways;
        write_count <= '0;
        placed      <= 1'b1;
      end else if (ram_we) begin
        write_count <= write_count + 1'b1;
      end
      if (want && !ram_we) begin
        wait_count <= wait_count + 1'b1;
      end else begin
        wait_count <= '0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Targets
  // --------------------------------------------------------------------------
  a_target_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      obs_place_valid |-> (obs_place_ways & (view_valid | held)) == '0);

  // Targets stay invalid and unheld up to the end of the run
  a_target_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      placed |-> (target_ways & (view_valid | held)) == '0);

  a_target_count :
  assert property (@(posedge clk) disable iff (!rst_n) obs_place_valid |-> $countones(
      obs_place_ways
  ) == 32'(queue_lines));

  a_target_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      obs_place_valid |-> obs_place_ways[0+:HALF_WAYS] == '0 || obs_place_ways[HALF_WAYS+:HALF_WAYS] == '0);

  a_target_partition :
  assert property (@(posedge clk) disable iff (!rst_n)
      obs_place_valid |-> mode_both ? (obs_place_ways & ~thread_half) == '0 : mode_owner == queue_thread);

  wire [WAYS-1:0] commit_ways = (8'b1 << commit_way[0+:WAY_W]) |
      ((queue_lines >= 2'd2) ? (8'b1 << commit_way[WAY_W+:WAY_W]) : 8'b0) |
      ((queue_lines == 2'd3) ? (8'b1 << commit_way[2*WAY_W+:WAY_W]) : 8'b0);

  a_commit_ways :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> commit_ways == target_ways);

  // --------------------------------------------------------------------------
  // Steps
  // --------------------------------------------------------------------------
  a_one_step :
  assert property (@(posedge clk) disable iff (!rst_n) !(free_valid && obs_place_valid));

  // A stale run takes no step and no write, and ends in the cycle after its
  // thread's epoch advances or in its first cycle at the head
  a_step_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid || obs_place_valid || ram_we |-> queue_valid && !queue_stale);

  a_stale_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_valid && queue_stale |-> obs_end_valid && !obs_end_commit);

  a_free_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> free_ways != '0 && (free_ways & ~view_valid) == '0);

  a_step_after_place :
  assert property (@(posedge clk) disable iff (!rst_n) placed |-> !free_valid && !obs_place_valid);

  // An evict frees no held line, and a replace or evict frees whole runs
  genvar way_a;
  genvar way_b;
  generate
    for (way_a = 0; way_a < WAYS; way_a++) begin : g_way_a
      wire [1+TAG_W+OFF_W-1:0] key_a = {
        view_thread[way_a], view_tag[way_a*TAG_W+:TAG_W], view_entry[way_a*OFF_W+:OFF_W]
      };
      wire run_a = view_valid[way_a] && (key_a == {queue_thread, queue_tag, queue_entry});

      a_replace_run :
      assert property (@(posedge clk) disable iff (!rst_n)
          step_ok && run_a |-> free_valid && free_ways[way_a]);

      for (way_b = 0; way_b < WAYS; way_b++) begin : g_way_b
        wire [1+TAG_W+OFF_W-1:0] key_b = {
          view_thread[way_b], view_tag[way_b*TAG_W+:TAG_W], view_entry[way_b*OFF_W+:OFF_W]
        };

        a_free_whole :
        assert property (@(posedge clk) disable iff (!rst_n)
            free_valid && free_ways[way_a] && view_valid[way_b] && (key_a == key_b) |-> free_ways[way_b]);
      end
    end
  endgenerate

  a_evict_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid && !replace_valid |-> (free_ways & held) == '0);

  // Reference evict candidate: the run of the pseudo-LRU way of the half
  // when it is valid and unheld, else the run of the lowest valid way of the
  // half whose run is unheld
  logic [ WAYS-1:0] ref_evict_ways;
  logic             ref_evict_valid;
  logic [WAY_W-1:0] ref_lru_way;

  always_comb begin
    automatic int half = mode_both ? int'(queue_thread) : int'(view_lru[0]);
    automatic int node = int'(view_lru[1+half]);
    automatic int leaf = int'(view_lru[3+2*half+node]);
    automatic int lru_way = HALF_WAYS * half + 2 * node + leaf;
    automatic int chosen = -1;
    automatic logic [WAYS-1:0] run_of[WAYS];
    automatic logic [WAYS-1:0] eligible = '0;
    for (int way_x = 0; way_x < WAYS; way_x++) begin
      run_of[way_x] = '0;
      for (int way_y = 0; way_y < WAYS; way_y++) begin
        run_of[way_x][way_y] = view_valid[way_x] && view_valid[way_y] &&
            (view_thread[way_x] == view_thread[way_y]) &&
            (view_tag[way_x*TAG_W+:TAG_W] == view_tag[way_y*TAG_W+:TAG_W]) &&
            (view_entry[way_x*OFF_W+:OFF_W] == view_entry[way_y*OFF_W+:OFF_W]);
      end
      eligible[way_x] = view_valid[way_x] && ((run_of[way_x] & held) == '0) &&
          (way_x / HALF_WAYS == half);
    end
    if (eligible[lru_way]) begin
      chosen = lru_way;
    end else begin
      for (int way_x = WAYS - 1; way_x >= 0; way_x--) begin
        if (eligible[way_x]) chosen = way_x;
      end
    end
    ref_lru_way     = WAY_W'(lru_way);
    ref_evict_valid = (chosen >= 0);
    ref_evict_ways  = ref_evict_valid ? run_of[chosen] : '0;
  end

  a_evict_choice :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_ok && !replace_valid && !place_valid |->
          (evict_valid == ref_evict_valid) && (!free_valid || (free_ways == ref_evict_ways)));

  // Every cycle with a run at the head takes a step, a write or the end,
  // unless no evict candidate exists or a lookup read holds the port
  a_head_acts :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_valid |-> free_valid || obs_place_valid || ram_we || obs_end_valid ||
                      (placed && rd_request) ||
                      (!placed && !replace_valid && !place_valid && !ref_evict_valid));

  // --------------------------------------------------------------------------
  // Writes and commit
  // --------------------------------------------------------------------------
  a_write_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_we |-> placed && ram_write_way_hit && target_ways[ram_addr[0+:WAY_W]]);

  a_write_count :
  assert property (@(posedge clk) disable iff (!rst_n) ram_we |-> 32'(write_count) < 32'(queue_lines));

  a_commit_ticket :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid |-> queue_valid && !queue_stale && (run_epoch_next == queue_ticket));

  // The end after the last write commits exactly when no advance came since
  // the last beat, this cycle included
  a_end_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      wrote_last |-> obs_end_valid &&
                     (obs_end_commit == (!queue_stale && (run_epoch_next == queue_ticket))));

  a_commit_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid |-> placed && (32'(write_count) == 32'(queue_lines)) && wrote_last);

  a_commit_end :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> obs_end_valid && obs_end_commit);

  a_end_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      obs_end_valid == queue_release && (!obs_end_valid || queue_valid));

  // --------------------------------------------------------------------------
  // RAM port
  // --------------------------------------------------------------------------
  a_grant_request :
  assert property (@(posedge clk) disable iff (!rst_n) rd_grant |-> rd_request);

  a_port_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_grant && ram_we));

  a_grant_free :
  assert property (@(posedge clk) disable iff (!rst_n) rd_request && !ram_we |-> rd_grant);

  // A waiting line writes by the cycle after FILL_WAIT cycles of finding the
  // port in use.
  a_fill_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      want && !ram_we |-> wait_count < cfg_fill_wait);

  // --------------------------------------------------------------------------
  // Covers
  // --------------------------------------------------------------------------
  wire evict_half = mode_both ? queue_thread : view_lru[0];
  wire candidate_present = evict_half ? (view_valid[HALF_WAYS+:HALF_WAYS] != '0) :
                                        (view_valid[0+:HALF_WAYS] != '0);

  c_replace_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      free_valid && replace_valid && ((free_ways & held) != '0));

  c_evict_held_candidate :
  cover property (@(posedge clk) disable iff (!rst_n)
      step_ok && !replace_valid && !place_valid && !evict_valid && candidate_present);

  c_evict :
  cover property (@(posedge clk) disable iff (!rst_n) free_valid && !replace_valid);

  // The pseudo-LRU run is held and another run of the half is taken
  c_evict_past_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      free_valid && !replace_valid && view_valid[ref_lru_way] && !free_ways[ref_lru_way]);

  c_forced_take :
  cover property (@(posedge clk) disable iff (!rst_n) take && rd_request);

  c_three_lines :
  cover property (@(posedge clk) disable iff (!rst_n) commit_valid && queue_lines == 2'd3);

  c_early_stale :
  cover property (@(posedge clk) disable iff (!rst_n) obs_end_valid && !obs_end_commit && !wrote_last);

  c_end_stale :
  cover property (@(posedge clk) disable iff (!rst_n) obs_end_valid && !obs_end_commit && wrote_last);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) ended && (free_valid || obs_place_valid));

endmodule

bind kx_uc_install kx_uc_install_chk #(
    .SETS(SETS)
) u_kx_uc_install_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .queue_valid    (queue_valid),
    .queue_thread   (queue_thread),
    .queue_tag      (queue_tag),
    .queue_entry    (queue_entry),
    .queue_ticket   (queue_ticket),
    .queue_stale    (queue_stale),
    .queue_lines    (queue_lines),
    .queue_release  (queue_release),
    .view_set       (view_set),
    .view_valid     (view_valid),
    .view_thread    (view_thread),
    .view_tag       (view_tag),
    .view_entry     (view_entry),
    .view_lru       (view_lru),
    .held           (held),
    .mode_both      (mode_both),
    .mode_owner     (mode_owner),
    .epoch_next     (epoch_next),
    .free_valid     (free_valid),
    .free_ways      (free_ways),
    .obs_place_valid(obs_place_valid),
    .obs_place_ways (obs_place_ways),
    .commit_valid   (commit_valid),
    .commit_way     (commit_way),
    .step_ok        (step_ok),
    .replace_valid  (replace_valid),
    .place_valid    (place_valid),
    .evict_valid    (evict_valid),
    .want           (want),
    .take           (take),
    .cfg_fill_wait  (cfg_fill_wait),
    .rd_request     (rd_request),
    .rd_grant       (rd_grant),
    .ram_we         (ram_we),
    .ram_addr       (ram_addr),
    .obs_end_valid  (obs_end_valid),
    .obs_end_commit (obs_end_commit)
);
