// ============================================================================
// kx_uc_fill_chk.sv : Fill buffer and drop accounting checker
// ============================================================================

`include "kx_uc_params.vh"

module kx_uc_fill_chk #(
    parameter SETS       = `KX_UC_SETS,
    parameter FILL_LINES = `KX_UC_FILL_LINES,
    parameter FILL_RUNS  = `KX_UC_FILL_RUNS
) (
    input logic clk,
    input logic rst_n,

    // Beat
    input logic s_fill_valid,
    input logic s_fill_thread,
    input logic s_fill_first,
    input logic mode_both,

    // Rule outcome
    input logic restart,
    input logic handle,
    input logic accept,
    input logic drop,
    input logic open_release,

    // Buffer state
    input logic [            FILL_LINES-1:0] line_valid_reg,
    input logic [             FILL_RUNS-1:0] hdr_valid_reg,
    input logic [$clog2(FILL_LINES + 1)-1:0] line_count_0,
    input logic [$clog2(FILL_LINES + 1)-1:0] line_count_1,
    input logic [ $clog2(FILL_RUNS + 1)-1:0] hdr_count_0,
    input logic [ $clog2(FILL_RUNS + 1)-1:0] hdr_count_1,
    input logic [            FILL_LINES-1:0] alloc_lines,
    input logic [             FILL_RUNS-1:0] alloc_headers,
    input logic [            FILL_LINES-1:0] release_lines,
    input logic [             FILL_RUNS-1:0] release_headers,
    input logic [                       1:0] asm_state_0,
    input logic [                       1:0] asm_state_1,

    // Install queue
    input logic [                  $clog2(FILL_RUNS + 1)-1:0] queue_count_reg,
    input logic [(FILL_RUNS > 1 ? $clog2(FILL_RUNS) : 1)-1:0] head_header,
    input logic                                               queue_valid,
    input logic                                               queue_release,
    input logic                                               queue_stale,
    input logic [                           $clog2(SETS)-1:0] queue_set,
    input logic [                           $clog2(SETS)-1:0] head_set,
    input logic                                               complete,
    input logic [(FILL_RUNS > 1 ? $clog2(FILL_RUNS) : 1)-1:0] accept_header,
    input logic [                              FILL_RUNS-1:0] hdr_thread_reg,
    input logic [          `KX_UC_THREADS*`KX_UC_EPOCH_W-1:0] epoch_next,

    // Drop events
    input logic [`KX_UC_THREADS*`KX_UC_CAUSES-1:0] ev_drop
);

  localparam CAUSES = `KX_UC_CAUSES;
  localparam LINE_SHARE = FILL_LINES / 2;
  localparam HDR_SHARE = FILL_RUNS / 2;

  wire [$clog2(FILL_LINES + 1)-1:0] beat_lines = s_fill_thread ? line_count_1 : line_count_0;
  wire [$clog2(FILL_RUNS + 1)-1:0] beat_headers = s_fill_thread ? hdr_count_1 : hdr_count_0;
  wire [CAUSES-1:0] beat_drops = s_fill_thread ? ev_drop[CAUSES+:CAUSES] : ev_drop[0+:CAUSES];
  wire [CAUSES-1:0] other_drops = s_fill_thread ? ev_drop[0+:CAUSES] : ev_drop[CAUSES+:CAUSES];
  wire [CAUSES-1:0] run_drops = beat_drops & ~(8'b1 << `KX_UC_DROP_RESTART);

  // --------------------------------------------------------------------------
  // Buffer accounting
  // --------------------------------------------------------------------------
  a_line_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(line_count_0) + 32'(line_count_1)) == $countones(
      line_valid_reg
  ));

  a_header_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(hdr_count_0) + 32'(hdr_count_1)) == $countones(
      hdr_valid_reg
  ));

  a_alloc_free_line :
  assert property (@(posedge clk) disable iff (!rst_n) (alloc_lines & line_valid_reg) == '0);

  a_alloc_free_header :
  assert property (@(posedge clk) disable iff (!rst_n) (alloc_headers & hdr_valid_reg) == '0);

  a_release_used_line :
  assert property (@(posedge clk) disable iff (!rst_n) (release_lines & ~line_valid_reg) == '0);

  a_release_used_header :
  assert property (@(posedge clk) disable iff (!rst_n) (release_headers & ~hdr_valid_reg) == '0);

  a_alloc_single :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      alloc_lines
  ) <= 1 && $countones(
      alloc_headers
  ) <= 1);

  // A first beat takes a header and a line, every other accepted beat a line
  a_alloc_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      (alloc_lines != '0) == accept && (alloc_headers != '0) == (accept && s_fill_first));

  // --------------------------------------------------------------------------
  // Shares
  // --------------------------------------------------------------------------
  a_share_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && mode_both |-> 32'(beat_lines) < LINE_SHARE);

  a_share_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && s_fill_first && mode_both |-> 32'(beat_headers) < HDR_SHARE);

  a_share_kept_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && mode_both && !s_fill_thread |=> 32'(line_count_0) <= LINE_SHARE);

  a_share_kept_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && mode_both && s_fill_thread |=> 32'(line_count_1) <= LINE_SHARE);

  // --------------------------------------------------------------------------
  // Drops
  // --------------------------------------------------------------------------
  // One beat per cycle, so every count lies in the beat's thread, and a beat
  // drops at most the open run by restart and one run of its own.
  a_drop_thread :
  assert property (@(posedge clk) disable iff (!rst_n) other_drops == '0);

  a_drop_beat :
  assert property (@(posedge clk) disable iff (!rst_n) !s_fill_valid |-> ev_drop == '0);

  a_drop_once :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(run_drops) <= 1);

  a_drop_restart :
  assert property (@(posedge clk) disable iff (!rst_n) beat_drops[`KX_UC_DROP_RESTART] == restart);

  a_drop_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      (run_drops & ~(8'b1 << `KX_UC_DROP_ORPHAN)) != '0 |-> drop && handle);

  a_drop_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_release |-> restart || (drop && !s_fill_first));

  a_assembly_state :
  assert property (@(posedge clk) disable iff (!rst_n) asm_state_0 != 2'd3 && asm_state_1 != 2'd3);

  // --------------------------------------------------------------------------
  // Install queue
  // --------------------------------------------------------------------------
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count_reg) <= FILL_RUNS);

  a_queue_release :
  assert property (@(posedge clk) disable iff (!rst_n) queue_release |-> queue_valid);

  a_queue_header :
  assert property (@(posedge clk) disable iff (!rst_n) queue_valid |-> hdr_valid_reg[head_header]);

  // The set register holds the head's set from the cycle the run reaches the
  // head
  a_queue_set :
  assert property (@(posedge clk) disable iff (!rst_n) queue_valid |-> queue_set == head_set);

  // --------------------------------------------------------------------------
  // Stale bits
  // --------------------------------------------------------------------------
  // Shadow of the advances of each header's thread after its last beat. The
  // epochs are 0 after reset, so the first cycle compares against 0.
  localparam EPOCH_W = `KX_UC_EPOCH_W;

  logic [`KX_UC_THREADS*EPOCH_W-1:0] epoch_q;
  logic [             FILL_RUNS-1:0] shadow_stale;
  logic [        `KX_UC_THREADS-1:0] advance;

  for (genvar thread = 0; thread < `KX_UC_THREADS; thread++) begin : g_advance
    assign advance[thread] = epoch_next[thread*EPOCH_W+:EPOCH_W] != epoch_q[thread*EPOCH_W+:EPOCH_W];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_q      <= '0;
      shadow_stale <= '0;
    end else begin
      epoch_q <= epoch_next;
      for (int header = 0; header < FILL_RUNS; header++) begin
        if (complete && (int'(accept_header) == header)) begin
          shadow_stale[header] <= 1'b0;
        end else if (advance[hdr_thread_reg[header]]) begin
          shadow_stale[header] <= 1'b1;
        end
      end
    end
  end

  a_queue_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_valid |-> queue_stale == shadow_stale[head_header]);

  c_queue_stale :
  cover property (@(posedge clk) disable iff (!rst_n) queue_valid && queue_stale);

  // --------------------------------------------------------------------------
  // Covers
  // --------------------------------------------------------------------------
  for (genvar cause = 0; cause < CAUSES; cause++) begin : g_cause
    c_drop :
    cover property (@(posedge clk) disable iff (!rst_n) ev_drop[cause] || ev_drop[CAUSES+cause]);
  end

  c_restart_and_drop :
  cover property (@(posedge clk) disable iff (!rst_n) restart && drop);

  c_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) &line_valid_reg);

  c_share_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      mode_both && (32'(line_count_0) == LINE_SHARE) && (32'(line_count_1) == LINE_SHARE));

endmodule

bind kx_uc_fill kx_uc_fill_chk #(
    .SETS      (SETS),
    .FILL_LINES(FILL_LINES),
    .FILL_RUNS (FILL_RUNS)
) u_kx_uc_fill_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_fill_valid   (s_fill_valid),
    .s_fill_thread  (s_fill_thread),
    .s_fill_first   (s_fill_first),
    .mode_both      (mode_both),
    .restart        (restart),
    .handle         (handle),
    .accept         (accept),
    .drop           (drop),
    .open_release   (open_release),
    .line_valid_reg (line_valid_reg),
    .hdr_valid_reg  (hdr_valid_reg),
    .line_count_0   (line_count_reg[0]),
    .line_count_1   (line_count_reg[1]),
    .hdr_count_0    (hdr_count_reg[0]),
    .hdr_count_1    (hdr_count_reg[1]),
    .alloc_lines    (alloc_lines),
    .alloc_headers  (alloc_headers),
    .release_lines  (release_lines),
    .release_headers(release_headers),
    .asm_state_0    (asm_state_reg[0]),
    .asm_state_1    (asm_state_reg[1]),
    .queue_count_reg(queue_count_reg),
    .head_header    (head_header),
    .queue_valid    (queue_valid),
    .queue_release  (queue_release),
    .queue_stale    (queue_stale),
    .queue_set      (queue_set),
    .head_set       (hdr_addr_reg[head_header][$clog2(SETS)-1:0]),
    .complete       (complete),
    .accept_header  (accept_header),
    .hdr_thread_reg (hdr_thread_reg),
    .epoch_next     (epoch_next),
    .ev_drop        (ev_drop)
);
