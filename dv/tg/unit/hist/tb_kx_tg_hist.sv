// ============================================================================
// tb_kx_tg_hist.sv : kx_tg_hist unit testbench and history model
// ============================================================================

`timescale 1ns / 1ps

`include "kx_tg_params.vh"

// ============================================================================
// Reference history
// ============================================================================
// A plain buffer and head per thread. Every fold is formed from its
// definition over the buffer, never incrementally.
class hist_model;
  int size;
  int ftq_depth;
  int idx_w;
  int lens[4];

  bit bits[2][];
  int head[2];
  int ckpt[2][];
  bit rdr_one[2];
  bit rdr_two[2];

  function new(int hist_w, int ftq_depth, int idx_w, int len1, int len2, int len3, int len4);
    this.size      = 1 << hist_w;
    this.ftq_depth = ftq_depth;
    this.idx_w     = idx_w;
    lens           = '{len1, len2, len3, len4};
    for (int t = 0; t < 2; t++) begin
      bits[t] = new[size];
      ckpt[t] = new[ftq_depth];
    end
    reset();
  endfunction

  function void reset();
    for (int t = 0; t < 2; t++) begin
      foreach (bits[t][i]) bits[t][i] = 0;
      foreach (ckpt[t][e]) ckpt[t][e] = 0;
      head[t]    = 0;
      rdr_one[t] = 0;
      rdr_two[t] = 0;
    end
  endfunction

  // h[age] of the thread, 0 the most recent
  function bit at(int t, int age);
    return bits[t][((head[t]-1-age)%size+size)%size];
  endfunction

  function bit [63:0] fold(int t, int len, int width);
    bit [63:0] value = 0;
    for (int age = 0; age < len; age++) value[age%width] ^= at(t, age);
    return value;
  endfunction

  function bit [63:0] index_folds(int t);
    bit [63:0] value = 0;
    for (int k = 0; k < 4; k++) begin
      bit [63:0] one = fold(t, lens[k], idx_w);
      for (int b = 0; b < idx_w; b++) value[k*idx_w+b] = one[b];
    end
    return value;
  endfunction

  function bit [63:0] tag_folds(int t);
    bit [63:0] value = 0;
    for (int k = 0; k < 4; k++) begin
      bit [63:0] combined = fold(t, lens[k], 12) ^ (fold(t, lens[k], 11) << 1);
      value[k*12+:12] = combined[11:0];
    end
    return value;
  endfunction

  function bit [1:0] repair();
    return {rdr_one[1] | rdr_two[1], rdr_one[0] | rdr_two[0]};
  endfunction

  function bit ready(int t);
    return !(rdr_one[t] || rdr_two[t]);
  endfunction

  function void push(int t, bit value);
    bits[t][head[t]] = value;
    head[t] = (head[t] + 1) % size;
  endfunction

  // One cycle in the order of the specification: redirects read their
  // checkpoints, the request inserts and writes its own, redirects set heads
  function void cycle(bit accept, int thread, int index, int count, bit dir, bit [1:0] rdr,
                      int rdr_index[2], output bit [63:0] want_index, output bit [63:0] want_tag);
    int restored[2];
    for (int t = 0; t < 2; t++) begin
      restored[t] = (rdr[t] && (rdr_index[t] < ftq_depth)) ? ckpt[t][rdr_index[t]] : -1;
    end
    want_index = 0;
    want_tag   = 0;
    if (accept) begin
      if (count >= 2) push(thread, 0);
      if (count >= 1) push(thread, dir);
      if (index < ftq_depth) ckpt[thread][index] = head[thread];
      want_index = index_folds(thread);
      want_tag   = tag_folds(thread);
    end
    for (int t = 0; t < 2; t++) begin
      if (restored[t] >= 0) head[t] = restored[t];
      rdr_two[t] = rdr_one[t];
      rdr_one[t] = rdr[t];
    end
  endfunction
endclass

// ============================================================================
// FTQ of the front end, for legal redirect points
// ============================================================================
class ftq_model;
  int depth;
  int tail  [2];
  int blocks[2] [$];

  function new(int depth);
    this.depth = depth;
    clear();
  endfunction

  function void clear();
    for (int t = 0; t < 2; t++) begin
      tail[t] = 0;
      blocks[t].delete();
    end
  endfunction

  function bit full(int t);
    return blocks[t].size() >= depth;
  endfunction

  function int take(int t);
    int index = tail[t];
    blocks[t].push_back(index);
    tail[t] = (tail[t] + 1) % depth;
    return index;
  endfunction

  function void commit(int t);
    if (blocks[t].size() > 0) void'(blocks[t].pop_front());
  endfunction

  // Drops every block younger than the one at position
  function int cut(int t, int position);
    int index = blocks[t][position];
    while (blocks[t].size() > position + 1) void'(blocks[t].pop_back());
    tail[t] = (index + 1) % depth;
    return index;
  endfunction
endclass

// ============================================================================
// Bench
// ============================================================================
module tb_kx_tg_hist #(
    parameter FTQ_DEPTH = `KX_TG_FTQ_DEPTH,
    parameter IDX_W     = `KX_TG_IDX_W,
    parameter HIST_W    = `KX_TG_HIST_W,
    parameter LEN1      = `KX_TG_LEN1,
    parameter LEN2      = `KX_TG_LEN2,
    parameter LEN3      = `KX_TG_LEN3,
    parameter LEN4      = `KX_TG_LEN4
);

  localparam int TABLES = `KX_TG_TABLES;
  localparam int TAG_W = `KX_TG_TAG_W;
  localparam int IDXF_W = `KX_TG_FTQ_IDX_W;
  localparam int INDICES = 1 << IDXF_W;

  logic                    clk;
  logic                    rst_n;
  logic                    req_accept;
  logic                    req_thread;
  logic [      IDXF_W-1:0] req_index;
  logic [             1:0] req_count;
  logic                    req_dir;
  logic [TABLES*IDX_W-1:0] fold_index;
  logic [TABLES*TAG_W-1:0] fold_tag;
  logic [             1:0] rdr_take;
  logic [    2*IDXF_W-1:0] rdr_index;
  logic [             1:0] repair;

  kx_tg_hist #(
      .FTQ_DEPTH(FTQ_DEPTH),
      .IDX_W    (IDX_W),
      .HIST_W   (HIST_W),
      .LEN1     (LEN1),
      .LEN2     (LEN2),
      .LEN3     (LEN3),
      .LEN4     (LEN4)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_accept(req_accept),
      .req_thread(req_thread),
      .req_index (req_index),
      .req_count (req_count),
      .req_dir   (req_dir),
      .fold_index(fold_index),
      .fold_tag  (fold_tag),
      .rdr_take  (rdr_take),
      .rdr_index (rdr_index),
      .repair    (repair)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  hist_model model = new(HIST_W, FTQ_DEPTH, IDX_W, LEN1, LEN2, LEN3, LEN4);
  ftq_model  ftq = new(FTQ_DEPTH);

  string     test_name;
  int        seed;
  int        errors;
  string     first_error;
  int        lookups;
  int        redirects;
  int        restarts;
  int        pairs;

  function void fail(string text);
    if (errors == 0) first_error = text;
    errors++;
    if (errors <= 10) $display("ERROR %0t %s", $time, text);
  endfunction

  // ==========================================================================
  // Monitor
  // ==========================================================================
  // Compares the unit with the model before the edge and then steps the model.
  always @(posedge clk) begin
    bit [63:0] want_index;
    bit [63:0] want_tag;
    int        points     [2];
    if (!rst_n) begin
      model.reset();
    end else begin
      if (repair !== model.repair()) begin
        fail($sformatf("repair %b, expected %b", repair, model.repair()));
      end
      if (req_accept && !model.ready(int'(req_thread))) begin
        fail("bench accepted a request during a repair");
      end
      points = '{int'(rdr_index[0+:IDXF_W]), int'(rdr_index[IDXF_W+:IDXF_W])};
      if (rdr_take[0] && rdr_take[1]) pairs++;
      for (int t = 0; t < 2; t++) begin
        if (rdr_take[t]) redirects++;
        if (rdr_take[t] && !model.ready(t)) restarts++;
      end
      model.cycle(req_accept, int'(req_thread), int'(req_index), int'(req_count), req_dir, rdr_take,
                  points, want_index, want_tag);
      if (req_accept) begin
        lookups++;
        if ((fold_index !== want_index[TABLES*IDX_W-1:0]) ||
            (fold_tag !== want_tag[TABLES*TAG_W-1:0])) begin
          fail($sformatf(
               "thread %0d folds %h %h, expected %h %h",
               req_thread,
               fold_index,
               fold_tag,
               want_index[TABLES*IDX_W-1:0],
               want_tag[TABLES*TAG_W-1:0]
               ));
        end
      end
    end
  end

  // ==========================================================================
  // Driver
  // ==========================================================================
  task automatic idle_inputs();
    req_accept = 1'b0;
    req_thread = 1'b0;
    req_index  = '0;
    req_count  = '0;
    req_dir    = 1'b0;
    rdr_take   = '0;
    rdr_index  = '0;
  endtask

  task automatic tick();
    @(posedge clk);
    #1;
    idle_inputs();
  endtask

  // Inputs are random while reset is held, because the unit must ignore them
  task automatic do_reset(int cycles);
    rst_n = 1'b0;
    for (int c = 0; c < cycles; c++) begin
      req_accept = 1'($urandom);
      req_thread = 1'($urandom);
      req_index  = IDXF_W'($urandom);
      req_count  = 2'($urandom);
      req_dir    = 1'($urandom);
      rdr_take   = 2'($urandom);
      rdr_index  = (2 * IDXF_W)'($urandom);
      @(posedge clk);
      #1;
    end
    rst_n = 1'b1;
    idle_inputs();
    ftq.clear();
    // Cycle 0 after reset takes no request and no redirect
    tick();
  endtask

  function automatic int random_count(int three_percent);
    int draw = $urandom_range(99);
    if (draw < three_percent) return 3;
    return $urandom_range(2);
  endfunction

  // Request of thread t in this cycle, with the next FTQ index
  task automatic put_request(int t, int count, bit dir);
    req_accept = 1'b1;
    req_thread = 1'(t);
    req_index  = IDXF_W'(ftq.take(t));
    req_count  = 2'(count);
    req_dir    = dir;
  endtask

  task automatic put_request_at(int t, int index, int count, bit dir);
    req_accept = 1'b1;
    req_thread = 1'(t);
    req_index  = IDXF_W'(index);
    req_count  = 2'(count);
    req_dir    = dir;
  endtask

  task automatic put_redirect(int t, int index);
    rdr_take[t] = 1'b1;
    rdr_index[t*IDXF_W+:IDXF_W] = IDXF_W'(index);
  endtask

  // Redirect of thread t to the block at the given distance from its youngest
  task automatic put_redirect_back(int t, int distance);
    int position = ftq.blocks[t].size() - 1 - distance;
    put_redirect(t, ftq.cut(t, position));
  endtask

  task automatic wait_ready(int t);
    while (!model.ready(t)) tick();
  endtask

  task automatic fill(int t, int blocks, int count);
    for (int b = 0; b < blocks; b++) begin
      wait_ready(t);
      put_request(t, (count < 0) ? random_count(0) : count, 1'($urandom));
      tick();
    end
  endtask

  task automatic drain(int t);
    while (ftq.blocks[t].size() > 0) ftq.commit(t);
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================
  // Percentages per cycle. Redirect points are blocks in flight, so the
  // traffic stays legal unless bad_pct asks for points that the front end
  // may not give.
  int req_pct;
  int rdr_pct;
  int cmt_pct;
  int high_pct;
  int bad_pct;
  int three_pct;
  int reset_pct;

  task automatic random_cycle();
    int first = $urandom_range(1);
    bit [1:0] chosen = '0;
    int position[2];

    // Redirect points are chosen before this cycle's request joins the FTQ
    for (int t = 0; t < 2; t++) begin
      if (($urandom_range(99) < rdr_pct) && (ftq.blocks[t].size() > 0)) begin
        chosen[t]   = 1'b1;
        position[t] = $urandom_range(ftq.blocks[t].size() - 1);
      end
    end

    if ($urandom_range(99) < req_pct) begin
      for (int pick = 0; pick < 2; pick++) begin
        int t = (first + pick) % 2;
        if (!req_accept && model.ready(t) && !ftq.full(t)) begin
          if ($urandom_range(99) < high_pct) begin
            put_request_at(t, $urandom_range(INDICES - 1, FTQ_DEPTH), random_count(three_pct),
                           1'($urandom));
          end else begin
            put_request(t, random_count(three_pct), 1'($urandom));
          end
        end
      end
    end

    for (int t = 0; t < 2; t++) begin
      if (chosen[t]) begin
        if ($urandom_range(99) < bad_pct) begin
          put_redirect(t, $urandom_range(INDICES - 1));
          ftq.blocks[t].delete();
        end else begin
          put_redirect(t, ftq.cut(t, position[t]));
        end
      end
      if ($urandom_range(99) < cmt_pct) ftq.commit(t);
    end
    tick();
  endtask

  task automatic random_run(int cycles);
    for (int c = 0; c < cycles; c++) begin
      if ($urandom_range(9999) < reset_pct) do_reset($urandom_range(1, 3));
      random_cycle();
    end
  endtask

  task automatic traffic_defaults();
    req_pct   = 85;
    rdr_pct   = 4;
    cmt_pct   = 45;
    high_pct  = 0;
    bad_pct   = 0;
    three_pct = 0;
    reset_pct = 0;
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic test_reset_zero();
    // Folds of an empty history after reset, from random initial state
    for (int t = 0; t < 2; t++) begin
      put_request(t, 0, 1'b1);
      tick();
    end
    for (int t = 0; t < 2; t++) begin
      put_request(t, 1, 1'b1);
      tick();
      put_request(t, 2, 1'b1);
      tick();
    end
    do_reset(2);
    for (int t = 0; t < 2; t++) begin
      put_request(t, 0, 1'b0);
      tick();
    end
  endtask

  // Every count with no redirect, long enough to wrap both buffers
  task automatic test_insert_counts();
    int requests = 12 * (1 << HIST_W);
    for (int r = 0; r < requests; r++) begin
      int t = $urandom_range(1);
      put_request_at(t, r % INDICES, r % 4, 1'($urandom));
      tick();
    end
  endtask

  task automatic test_count_three();
    int requests = 6 * (1 << HIST_W);
    traffic_defaults();
    three_pct = 60;
    random_run(requests);
  endtask

  // A redirect to every distance of a full FTQ, with the other thread busy
  task automatic test_redirect_distance();
    for (int t = 0; t < 2; t++) begin
      for (int distance = 0; distance < FTQ_DEPTH; distance++) begin
        drain(t);
        fill(t, FTQ_DEPTH, -1);
        put_request(1 - t, random_count(0), 1'($urandom));
        tick();
        put_redirect_back(t, distance);
        put_request(1 - t, random_count(0), 1'($urandom));
        tick();
        for (int c = 0; c < 2; c++) begin
          put_request(1 - t, random_count(0), 1'($urandom));
          ftq.commit(1 - t);
          tick();
        end
        fill(t, 3, -1);
        drain(1 - t);
      end
    end
  endtask

  // FTQ_DEPTH blocks of two bits each repaired to the oldest, at several
  // buffer positions so that the repair crosses the wrap
  task automatic test_full_oldest();
    for (int round = 0; round < 12; round++) begin
      for (int t = 0; t < 2; t++) begin
        drain(t);
        fill(t, $urandom_range(1, 40), -1);
        drain(t);
        fill(t, FTQ_DEPTH, 2);
        tick();
        put_redirect_back(t, FTQ_DEPTH - 1);
        tick();
        fill(t, 2, 2);
      end
    end
  endtask

  // Redirect with a request of its own thread in the same cycle, to the
  // request's own index and to another one, and beside the other thread
  task automatic test_same_cycle();
    for (int round = 0; round < 40; round++) begin
      int t = round % 2;
      drain(t);
      fill(t, $urandom_range(2, FTQ_DEPTH - 1), -1);
      tick();
      case (round % 4)
        0: begin
          put_redirect_back(t, $urandom_range(ftq.blocks[t].size() - 1));
          put_request_at(t, ftq.tail[t], 2, 1'($urandom));
        end
        1: begin
          int point = ftq.blocks[t][0];
          put_redirect(t, point);
          put_request_at(t, point, 1, 1'($urandom));
          void'(ftq.cut(t, 0));
        end
        2: begin
          put_redirect_back(t, 1);
          put_request(1 - t, 2, 1'($urandom));
        end
        default: begin
          put_request_at(t, $urandom_range(FTQ_DEPTH - 1), 3, 1'($urandom));
          put_redirect_back(t, 0);
        end
      endcase
      tick();
      fill(t, 3, -1);
      drain(1 - t);
    end
  endtask

  // Both threads redirected in one cycle, with and without a request
  task automatic test_both_threads();
    for (int round = 0; round < 40; round++) begin
      for (int t = 0; t < 2; t++) begin
        drain(t);
        fill(t, $urandom_range(1, FTQ_DEPTH), -1);
      end
      tick();
      for (int t = 0; t < 2; t++) begin
        put_redirect_back(t, $urandom_range(ftq.blocks[t].size() - 1));
      end
      if (round % 2 == 1) put_request_at(round % 4 / 2, FTQ_DEPTH - 1, 2, 1'($urandom));
      tick();
      for (int t = 0; t < 2; t++) fill(t, 2, -1);
    end
  endtask

  // Redirects of one thread in consecutive cycles, each restarting the
  // repair, while the other thread keeps requesting
  task automatic test_back_to_back();
    for (int round = 0; round < 30; round++) begin
      int t = round % 2;
      int burst = $urandom_range(2, 4);
      drain(t);
      fill(t, FTQ_DEPTH, -1);
      for (int c = 0; c < burst; c++) begin
        put_redirect_back(t, $urandom_range(ftq.blocks[t].size() - 1));
        put_request(1 - t, random_count(0), 1'($urandom));
        ftq.commit(1 - t);
        tick();
      end
      fill(1 - t, 2, -1);
      fill(t, 3, -1);
    end
  endtask

  // Indices past the FTQ write no checkpoint, and a redirect to one keeps
  // the head, also after a request of the thread in the same cycle
  task automatic test_index_high();
    for (int round = 0; round < 60; round++) begin
      int t = round % 2;
      int high = $urandom_range(INDICES - 1, FTQ_DEPTH);
      fill(t, $urandom_range(1, 4), -1);
      wait_ready(t);
      put_request_at(t, high, random_count(20), 1'($urandom));
      tick();
      case (round % 3)
        0: put_redirect(t, high);
        1: begin
          put_redirect(t, $urandom_range(INDICES - 1, FTQ_DEPTH));
          put_request_at(1 - t, high, 2, 1'($urandom));
        end
        default: begin
          put_redirect(t, $urandom_range(INDICES - 1, FTQ_DEPTH));
          put_request_at(t, $urandom_range(INDICES - 1, FTQ_DEPTH), 2, 1'($urandom));
        end
      endcase
      tick();
      fill(t, 2, -1);
      drain(t);
    end
  endtask

  // Long runs of two-bit blocks and deep redirects across the buffer wrap
  task automatic test_wrap();
    traffic_defaults();
    rdr_pct = 6;
    cmt_pct = 20;
    for (int c = 0; c < 60 * (1 << HIST_W); c++) begin
      random_cycle();
    end
  endtask

  task automatic test_reset_traffic();
    traffic_defaults();
    rdr_pct   = 10;
    reset_pct = 40;
    three_pct = 5;
    random_run(20000);
  endtask

  // Redirects that the front end may not give: never requested, dead or
  // random indices. The unit still follows the checkpoint rules.
  task automatic test_illegal_points();
    traffic_defaults();
    rdr_pct   = 8;
    bad_pct   = 50;
    high_pct  = 5;
    reset_pct = 10;
    random_run(15000);
  endtask

  task automatic test_random();
    traffic_defaults();
    rdr_pct   = 1 + seed % 8;
    high_pct  = 2;
    three_pct = 3;
    reset_pct = 2;
    random_run(40000);
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "none";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    first_error = "";
    idle_inputs();
    do_reset(3);
    traffic_defaults();

    case (test_name)
      "reset_zero":        test_reset_zero();
      "insert_counts":     test_insert_counts();
      "count_three":       test_count_three();
      "redirect_distance": test_redirect_distance();
      "full_oldest":       test_full_oldest();
      "same_cycle":        test_same_cycle();
      "both_threads":      test_both_threads();
      "back_to_back":      test_back_to_back();
      "index_high":        test_index_high();
      "wrap":              test_wrap();
      "reset_traffic":     test_reset_traffic();
      "illegal_points":    test_illegal_points();
      "random":            test_random();
      default:             fail($sformatf("unknown test %s", test_name));
    endcase
    tick();
    tick();
    tick();

    if (lookups == 0) fail("no request checked");
    if ((test_name == "both_threads") && (pairs == 0)) fail("no redirect of both threads");
    if ((test_name == "back_to_back") && (restarts == 0)) fail("no redirect during a repair");
    $display("FIGURE %s lookups %0d redirects %0d restarts %0d pairs %0d", test_name, lookups,
             redirects, restarts, pairs);
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s %s (%0d errors)", test_name, first_error, errors);
    $finish;
  end

endmodule
