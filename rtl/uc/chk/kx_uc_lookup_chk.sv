// ============================================================================
// kx_uc_lookup_chk.sv : Lookup pipeline checker
// ============================================================================

`include "kx_uc_params.vh"

module kx_uc_lookup_chk #(
    parameter SETS       = `KX_UC_SETS,
    parameter RSP_DEPTH  = `KX_UC_RSP_DEPTH,
    parameter SLOT_BITS  = 1,
    parameter THREAD_BIT = 0
) (
    input logic clk,
    input logic rst_n,

    // Request port and redirect
    input logic s_req_valid,
    input logic s_req_ready,
    input logic s_req_thread,
    input logic [`KX_UC_FTQ_W-1:0] s_req_ftq,
    input logic [`KX_UC_WIN_W-1:0] s_req_addr,
    input logic [`KX_UC_OFF_W-1:0] s_req_entry,
    input logic [`KX_UC_OFF_W-1:0] s_req_exit,
    input logic s_rdr_valid,
    input logic s_rdr_thread,
    input logic cfg_en,

    // Compare of L1
    input logic                                 cmp_valid,
    input logic                                 cmp_enable,
    input logic                                 cmp_thread,
    input logic [             $clog2(SETS)-1:0] cmp_set,
    input logic [`KX_UC_WIN_W-$clog2(SETS)-1:0] cmp_tag,
    input logic [             `KX_UC_OFF_W-1:0] cmp_entry,
    input logic [             `KX_UC_OFF_W-1:0] cmp_exit,
    input logic                                 cmp_hit,
    input logic [             `KX_UC_PARTS-1:0] cmp_need,
    input logic [`KX_UC_PARTS*`KX_UC_WAY_W-1:0] cmp_way,
    input logic [             `KX_UC_END_W-1:0] cmp_end,

    // RAM read
    input logic                                 rd_request,
    input logic [$clog2(SETS)+`KX_UC_WAY_W-1:0] rd_addr,
    input logic                                 rd_grant,
    input logic [            `KX_UC_WORD_W-1:0] ram_rdata,

    // Push
    input logic                                push_valid,
    input logic                                push_thread,
    input logic [            `KX_UC_FTQ_W-1:0] push_ftq,
    input logic                                push_hit,
    input logic                                push_last,
    input logic [            `KX_UC_CNT_W-1:0] push_count,
    input logic [`KX_UC_UOPS*`KX_UC_UOP_W-1:0] push_uop,
    input logic [`KX_UC_UOPS*`KX_UC_OFF_W-1:0] push_uop_off,
    input logic [            `KX_UC_END_W-1:0] push_end,
    input logic [            $clog2(SETS)-1:0] push_set,
    input logic [            `KX_UC_WAY_W-1:0] push_way,
    input logic [     $clog2(RSP_DEPTH)+1-1:0] rsp_free,

    // Held ways
    input logic [$clog2(SETS)-1:0] held_set,
    input logic [ `KX_UC_WAYS-1:0] lookup_held,

    // Internal state
    input logic [            `KX_UC_IQ_DEPTH+1-1:0] slot_valid_reg,
    input logic [(`KX_UC_IQ_DEPTH+1)*SLOT_BITS-1:0] slot_data_reg,
    input logic [              `KX_UC_IQ_DEPTH+1:0] candidate_keep,
    input logic                                     l3_valid_reg,
    input logic                                     l3_thread_reg
);

  localparam SET_W = $clog2(SETS);
  localparam FREE_W = $clog2(RSP_DEPTH) + 1;
  localparam SLOTS = `KX_UC_IQ_DEPTH + 1;
  localparam PARTS = `KX_UC_PARTS;
  localparam WAY_W = `KX_UC_WAY_W;
  localparam WAYS = `KX_UC_WAYS;
  localparam UOPS = `KX_UC_UOPS;
  localparam UOP_W = `KX_UC_UOP_W;
  localparam OFF_W = `KX_UC_OFF_W;
  localparam END_W = `KX_UC_END_W;
  localparam CNT_W = `KX_UC_CNT_W;
  localparam WORD_SLOT_W = `KX_UC_SLOT_W;
  localparam SHADOW = 8;

  wire accept = s_req_valid && s_req_ready;

  logic [SLOTS-1:0] slot_thread;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_thread[slot] = slot_data_reg[slot*SLOT_BITS+THREAD_BIT];
    end
  end

  // --------------------------------------------------------------------------
  // Request port
  // --------------------------------------------------------------------------
  logic reset_seen;

  always_ff @(posedge clk) begin
    reset_seen <= !rst_n;
  end

  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_req_ready);

  a_ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) reset_seen |-> !s_req_ready);

  a_compare_next :
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> cmp_valid);

  a_compare_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_valid |-> $past(accept));

  a_compare_fields :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_valid |-> (cmp_thread == $past(
      s_req_thread
  )) && (cmp_enable == $past(
      cfg_en
  )) && ({cmp_tag, cmp_set} == $past(
      s_req_addr
  )) && (cmp_entry == $past(
      s_req_entry
  )) && (cmp_exit == $past(
      s_req_exit
  )));

  // Survivors and the L1 result always fit the slots
  a_queue_fit :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(candidate_keep) <= SLOTS);

  a_slots_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((slot_valid_reg + 1'b1) & slot_valid_reg) == '0);

  // --------------------------------------------------------------------------
  // RAM read and push room
  // --------------------------------------------------------------------------
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rd_grant |-> rd_request);

  a_read_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_request |-> (rsp_free > {{(FREE_W - 1) {1'b0}}, l3_valid_reg}));

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> (rsp_free != '0));

  a_push_not_squashed :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid |-> !(s_rdr_valid && (s_rdr_thread == push_thread)));

  // --------------------------------------------------------------------------
  // Push format
  // --------------------------------------------------------------------------
  logic [UOPS-1:0] slot_used;

  always_comb begin
    for (int slot = 0; slot < UOPS; slot++) begin
      slot_used[slot] = slot < push_count;
    end
  end

  a_miss_format :
  assert property (@(posedge clk) disable iff (!rst_n)
      (push_valid && !push_hit) |->
      (push_last && (push_count == '0) && (push_uop == '0) && (push_uop_off == '0) &&
       (push_end == '0)));

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> (push_count <= UOPS));

  a_end_last_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (push_valid && !(push_hit && push_last)) |-> (push_end == '0));

  for (genvar slot = 0; slot < UOPS; slot++) begin : g_zero
    a_slot_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        (push_valid && !slot_used[slot]) |->
        ((push_uop[slot*UOP_W+:UOP_W] == '0) && (push_uop_off[slot*OFF_W+:OFF_W] == '0)));
  end

  // --------------------------------------------------------------------------
  // In-flight requests
  // --------------------------------------------------------------------------
  // Requests enter in L1 order, leave at their last push and die with a
  // redirect of their thread. The oldest one must match every push.
  typedef struct packed {
    logic                    thread;
    logic [`KX_UC_FTQ_W-1:0] ftq;
    logic [SET_W-1:0]        set;
    logic                    hit;
    logic [PARTS-1:0]        need;
    logic [PARTS*WAY_W-1:0]  way;
    logic [END_W-1:0]        run_end;
    logic [OFF_W-1:0]        exit_offset;
    logic [1:0]              part;
  } flight_t;

  logic                       live_l1;
  logic    [`KX_UC_FTQ_W-1:0] ftq_l1;
  logic    [       OFF_W-1:0] exit_l1;
  flight_t                    flight_q       [SHADOW];
  logic    [      SHADOW-1:0] flight_valid;
  flight_t                    flight_n       [SHADOW];
  logic    [      SHADOW-1:0] flight_valid_n;
  flight_t                    head;

  always_ff @(posedge clk) begin
    live_l1 <= accept && !(s_rdr_valid && (s_rdr_thread == s_req_thread));
    ftq_l1  <= s_req_ftq;
    exit_l1 <= s_req_exit;
  end

  assign head = flight_q[0];

  wire head_last = !head.hit || (head.part == 2'd2) || !head.need[head.part+1];
  wire [WAY_W-1:0] head_way = head.way[head.part*WAY_W+:WAY_W];

  always_comb begin
    flight_t entering;
    flight_t kept      [SHADOW+1];
    logic    kept_valid[SHADOW+1];
    int      position;

    for (int index = 0; index < SHADOW; index++) begin
      kept[index] = flight_q[index];
      kept_valid[index] = flight_valid[index] &&
                          !(s_rdr_valid && (s_rdr_thread == flight_q[index].thread));
    end
    if (push_valid && flight_valid[0]) begin
      if (head_last) begin
        kept_valid[0] = 1'b0;
      end else begin
        kept[0].part = head.part + 2'd1;
      end
    end

    entering.thread = cmp_thread;
    entering.ftq = ftq_l1;
    entering.set = cmp_set;
    entering.hit = cmp_hit;
    entering.need = cmp_hit ? cmp_need : '0;
    entering.way = cmp_way;
    entering.run_end = cmp_end;
    entering.exit_offset = exit_l1;
    entering.part = 2'd0;
    kept[SHADOW] = entering;
    kept_valid[SHADOW] = cmp_valid && live_l1 && !(s_rdr_valid && (s_rdr_thread == cmp_thread));

    position = 0;
    flight_valid_n = '0;
    for (int index = 0; index < SHADOW; index++) begin
      flight_n[index] = '0;
    end
    for (int index = 0; index <= SHADOW; index++) begin
      if (kept_valid[index] && (position < SHADOW)) begin
        flight_n[position] = kept[index];
        flight_valid_n[position] = 1'b1;
        position++;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_valid <= '0;
    end else begin
      flight_valid <= flight_valid_n;
    end
    for (int index = 0; index < SHADOW; index++) begin
      flight_q[index] <= flight_n[index];
    end
  end

  a_flight_room :
  assert property (@(posedge clk) disable iff (!rst_n) !flight_valid[SHADOW-1]);

  a_push_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid |-> (flight_valid[0] && (push_thread == head.thread) && (push_ftq == head.ftq) &&
                      (push_set == head.set) && (push_hit == head.hit) &&
                      (push_last == head_last)));

  a_push_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      (push_valid && push_hit) |-> (push_way == head_way));

  // --------------------------------------------------------------------------
  // Trim against the word read
  // --------------------------------------------------------------------------
  logic [CNT_W-1:0] trim_count;
  logic [END_W-1:0] trim_end;
  logic             trim_dropped;

  always_comb begin
    logic [CNT_W-1:0] line_count;
    line_count = ram_rdata[`KX_UC_WORD_CNT_LSB+:CNT_W];
    trim_count = '0;
    trim_dropped = 1'b0;
    trim_end = head.run_end;
    for (int slot = 0; slot < UOPS; slot++) begin
      logic [OFF_W-1:0] offset;
      offset = ram_rdata[slot*WORD_SLOT_W+`KX_UC_SLOT_OFF_LSB+:OFF_W];
      if ((slot < line_count) && !trim_dropped) begin
        if (offset <= head.exit_offset) begin
          trim_count = trim_count + 1'b1;
        end else begin
          trim_dropped = 1'b1;
          trim_end = {1'b0, offset};
        end
      end
    end
  end

  a_trim_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (push_valid && push_hit) |-> (push_count == trim_count));

  a_trim_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      (push_valid && push_hit && push_last) |-> (push_end == trim_end));

  for (genvar slot = 0; slot < UOPS; slot++) begin : g_trim
    a_trim_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        (push_valid && push_hit && slot_used[slot]) |->
        ((push_uop[slot*UOP_W+:UOP_W] ==
          ram_rdata[slot*WORD_SLOT_W+`KX_UC_SLOT_PAY_LSB+:UOP_W]) &&
         (push_uop_off[slot*OFF_W+:OFF_W] ==
          ram_rdata[slot*WORD_SLOT_W+`KX_UC_SLOT_OFF_LSB+:OFF_W])));
  end

  // Only a trimmed last line drops micro-ops
  a_trim_inner :
  assert property (@(posedge clk) disable iff (!rst_n)
      (push_valid && push_hit && !push_last) |-> !trim_dropped);

  // --------------------------------------------------------------------------
  // Held ways
  // --------------------------------------------------------------------------
  // Every part not yet pushed is held from the cycle after its compare, and
  // nothing else is.
  logic [WAYS-1:0] flight_held;

  always_comb begin
    flight_held = '0;
    for (int index = 0; index < SHADOW; index++) begin
      for (int part = 0; part < PARTS; part++) begin
        if (flight_valid[index] && flight_q[index].hit && (flight_q[index].set == held_set) &&
            flight_q[index].need[part] && (part >= flight_q[index].part)) begin
          flight_held[flight_q[index].way[part*WAY_W+:WAY_W]] = 1'b1;
        end
      end
    end
  end

  a_held_exact :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_held == flight_held);

  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_request && (rd_addr[WAY_W+:SET_W] == held_set)) |-> lookup_held[rd_addr[WAY_W-1:0]]);

  // --------------------------------------------------------------------------
  // Squash
  // --------------------------------------------------------------------------
  logic rdr_seen;
  logic rdr_thread_seen;

  always_ff @(posedge clk) begin
    rdr_seen        <= s_rdr_valid && rst_n;
    rdr_thread_seen <= s_rdr_thread;
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_squash
    a_squash_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        rdr_seen |-> !(slot_valid_reg[slot] && (slot_thread[slot] == rdr_thread_seen)));
  end

  a_squash_l3 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdr_seen |-> !(l3_valid_reg && (l3_thread_reg == rdr_thread_seen)));

  // --------------------------------------------------------------------------
  // Covers
  // --------------------------------------------------------------------------
  logic three_line_run;

  always_comb begin
    three_line_run = 1'b0;
    for (int index = 0; index < SHADOW; index++) begin
      if (flight_valid[index] && flight_q[index].hit && (flight_q[index].need == 3'b111)) begin
        three_line_run = 1'b1;
      end
    end
  end

  c_full_three_line :
  cover property (@(posedge clk) disable iff (!rst_n) (rsp_free == '0) && three_line_run);

  c_redirect_accept :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_rdr_valid && accept && (s_req_thread == s_rdr_thread));

  c_redirect_l1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_rdr_valid && cmp_valid && live_l1 && (cmp_thread == s_rdr_thread));

  c_redirect_queue :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_rdr_valid && slot_valid_reg[1] && (slot_thread[1] == s_rdr_thread));

  c_redirect_l2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_rdr_valid && slot_valid_reg[0] && (slot_thread[0] == s_rdr_thread));

  c_redirect_mid_run :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_rdr_valid && flight_valid[0] && (head.part != 2'd0) && (head.thread == s_rdr_thread));

  c_redirect_l3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_rdr_valid && l3_valid_reg && (l3_thread_reg == s_rdr_thread));

  c_port_taken :
  cover property (@(posedge clk) disable iff (!rst_n) rd_request && !rd_grant);

  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) slot_valid_reg[SLOTS-1]);

endmodule

bind kx_uc_lookup kx_uc_lookup_chk #(
    .SETS      (SETS),
    .RSP_DEPTH (RSP_DEPTH),
    .SLOT_BITS (SLOT_W),
    .THREAD_BIT(SLOT_THREAD_LSB)
) u_kx_uc_lookup_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_req_valid   (s_req_valid),
    .s_req_ready   (s_req_ready),
    .s_req_thread  (s_req_thread),
    .s_req_ftq     (s_req_ftq),
    .s_req_addr    (s_req_addr),
    .s_req_entry   (s_req_entry),
    .s_req_exit    (s_req_exit),
    .s_rdr_valid   (s_rdr_valid),
    .s_rdr_thread  (s_rdr_thread),
    .cfg_en        (cfg_en),
    .cmp_valid     (cmp_valid),
    .cmp_enable    (cmp_enable),
    .cmp_thread    (cmp_thread),
    .cmp_set       (cmp_set),
    .cmp_tag       (cmp_tag),
    .cmp_entry     (cmp_entry),
    .cmp_exit      (cmp_exit),
    .cmp_hit       (cmp_hit),
    .cmp_need      (cmp_need),
    .cmp_way       (cmp_way),
    .cmp_end       (cmp_end),
    .rd_request    (rd_request),
    .rd_addr       (rd_addr),
    .rd_grant      (rd_grant),
    .ram_rdata     (ram_rdata),
    .push_valid    (push_valid),
    .push_thread   (push_thread),
    .push_ftq      (push_ftq),
    .push_hit      (push_hit),
    .push_last     (push_last),
    .push_count    (push_count),
    .push_uop      (push_uop),
    .push_uop_off  (push_uop_off),
    .push_end      (push_end),
    .push_set      (push_set),
    .push_way      (push_way),
    .rsp_free      (rsp_free),
    .held_set      (held_set),
    .lookup_held   (lookup_held),
    .slot_valid_reg(slot_valid_reg),
    .slot_data_reg (slot_data_reg),
    .candidate_keep(candidate_keep),
    .l3_valid_reg  (l3_valid_reg),
    .l3_thread_reg (l3_thread_reg)
);
