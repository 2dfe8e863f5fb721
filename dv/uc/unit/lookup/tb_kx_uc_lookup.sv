// ============================================================================
// tb_kx_uc_lookup.sv : Lookup and response queue unit testbench
// ============================================================================

`timescale 1ns / 1ps

`include "kx_uc_params.vh"

module tb_kx_uc_lookup;

  parameter SETS = 4;
  parameter RSP_DEPTH = `KX_UC_RSP_DEPTH;

  localparam SET_W = $clog2(SETS);
  localparam TAG_W = `KX_UC_WIN_W - SET_W;
  localparam FREE_W = $clog2(RSP_DEPTH) + 1;
  localparam WAYS = `KX_UC_WAYS;
  localparam UOPS = `KX_UC_UOPS;
  localparam UOP_W = `KX_UC_UOP_W;
  localparam OFF_W = `KX_UC_OFF_W;
  localparam END_W = `KX_UC_END_W;
  localparam CNT_W = `KX_UC_CNT_W;
  localparam WORD_W = `KX_UC_WORD_W;
  localparam SLOT_W = `KX_UC_SLOT_W;
  localparam PARTS = `KX_UC_PARTS;
  localparam WAY_W = `KX_UC_WAY_W;

  // --------------------------------------------------------------------------
  // Clock, reset and test selection
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  string test_name;
  int seed;
  int errors = 0;
  longint cycle = 0;

  // --------------------------------------------------------------------------
  // Device ports
  // --------------------------------------------------------------------------
  logic s_req_valid;
  logic s_req_ready;
  logic s_req_thread;
  logic [`KX_UC_FTQ_W-1:0] s_req_ftq;
  logic [`KX_UC_WIN_W-1:0] s_req_addr;
  logic [OFF_W-1:0] s_req_entry;
  logic [OFF_W-1:0] s_req_exit;
  logic s_rdr_valid;
  logic s_rdr_thread;
  logic cfg_en;

  logic cmp_valid;
  logic cmp_enable;
  logic cmp_thread;
  logic [SET_W-1:0] cmp_set;
  logic [TAG_W-1:0] cmp_tag;
  logic [OFF_W-1:0] cmp_entry;
  logic [OFF_W-1:0] cmp_exit;
  logic cmp_hit;
  logic [PARTS-1:0] cmp_need;
  logic [PARTS*WAY_W-1:0] cmp_way;
  logic [END_W-1:0] cmp_end;

  logic rd_request;
  logic [SET_W+WAY_W-1:0] rd_addr;
  logic rd_grant;
  logic [WORD_W-1:0] ram_rdata;
  logic port_taken;

  logic push_valid;
  logic push_thread;
  logic [`KX_UC_FTQ_W-1:0] push_ftq;
  logic push_hit;
  logic push_last;
  logic [CNT_W-1:0] push_count;
  logic [UOPS*UOP_W-1:0] push_uop;
  logic [UOPS*OFF_W-1:0] push_uop_off;
  logic [END_W-1:0] push_end;
  logic [SET_W-1:0] push_set;
  logic [WAY_W-1:0] push_way;
  logic [FREE_W-1:0] rsp_free;

  logic [SET_W-1:0] held_set;
  logic [WAYS-1:0] lookup_held;
  logic [WAYS-1:0] rsp_held;

  logic m_rsp_valid;
  logic m_rsp_ready;
  logic m_rsp_thread;
  logic [`KX_UC_FTQ_W-1:0] m_rsp_ftq;
  logic m_rsp_hit;
  logic m_rsp_last;
  logic [CNT_W-1:0] m_rsp_count;
  logic [UOPS*UOP_W-1:0] m_rsp_uop;
  logic [UOPS*OFF_W-1:0] m_rsp_uop_off;
  logic [END_W-1:0] m_rsp_end;

  logic ev_req_valid;
  logic ev_req_thread;
  logic ev_hit_valid;
  logic ev_hit_thread;
  logic ev_uops_valid;
  logic ev_uops_thread;
  logic [CNT_W-1:0] ev_uops_count;

  kx_uc_lookup #(
      .SETS     (SETS),
      .RSP_DEPTH(RSP_DEPTH)
  ) u_lookup (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_req_valid  (s_req_valid),
      .s_req_ready  (s_req_ready),
      .s_req_thread (s_req_thread),
      .s_req_ftq    (s_req_ftq),
      .s_req_addr   (s_req_addr),
      .s_req_entry  (s_req_entry),
      .s_req_exit   (s_req_exit),
      .s_rdr_valid  (s_rdr_valid),
      .s_rdr_thread (s_rdr_thread),
      .cfg_en       (cfg_en),
      .cmp_valid    (cmp_valid),
      .cmp_enable   (cmp_enable),
      .cmp_thread   (cmp_thread),
      .cmp_set      (cmp_set),
      .cmp_tag      (cmp_tag),
      .cmp_entry    (cmp_entry),
      .cmp_exit     (cmp_exit),
      .cmp_hit      (cmp_hit),
      .cmp_need     (cmp_need),
      .cmp_way      (cmp_way),
      .cmp_end      (cmp_end),
      .rd_request   (rd_request),
      .rd_addr      (rd_addr),
      .rd_grant     (rd_grant),
      .ram_rdata    (ram_rdata),
      .push_valid   (push_valid),
      .push_thread  (push_thread),
      .push_ftq     (push_ftq),
      .push_hit     (push_hit),
      .push_last    (push_last),
      .push_count   (push_count),
      .push_uop     (push_uop),
      .push_uop_off (push_uop_off),
      .push_end     (push_end),
      .push_set     (push_set),
      .push_way     (push_way),
      .rsp_free     (rsp_free),
      .held_set     (held_set),
      .lookup_held  (lookup_held),
      .ev_req_valid (ev_req_valid),
      .ev_req_thread(ev_req_thread),
      .ev_hit_valid (ev_hit_valid),
      .ev_hit_thread(ev_hit_thread)
  );

  kx_uc_rsp #(
      .SETS     (SETS),
      .RSP_DEPTH(RSP_DEPTH)
  ) u_rsp (
      .clk           (clk),
      .rst_n         (rst_n),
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
      .m_rsp_valid   (m_rsp_valid),
      .m_rsp_ready   (m_rsp_ready),
      .m_rsp_thread  (m_rsp_thread),
      .m_rsp_ftq     (m_rsp_ftq),
      .m_rsp_hit     (m_rsp_hit),
      .m_rsp_last    (m_rsp_last),
      .m_rsp_count   (m_rsp_count),
      .m_rsp_uop     (m_rsp_uop),
      .m_rsp_uop_off (m_rsp_uop_off),
      .m_rsp_end     (m_rsp_end),
      .s_rdr_valid   (s_rdr_valid),
      .s_rdr_thread  (s_rdr_thread),
      .rsp_free      (rsp_free),
      .held_set      (held_set),
      .rsp_held      (rsp_held),
      .ev_uops_valid (ev_uops_valid),
      .ev_uops_thread(ev_uops_thread),
      .ev_uops_count (ev_uops_count)
  );

  // --------------------------------------------------------------------------
  // Line table and data RAM
  // --------------------------------------------------------------------------
  // The lines never change during a test, so the compare and the expected
  // responses are both taken from this table.
  typedef struct packed {
    logic             valid;
    logic             thread;
    logic [TAG_W-1:0] tag;
    logic [OFF_W-1:0] entry;
    logic [1:0]       part;
    logic             last;
    logic [OFF_W-1:0] first;
    logic [END_W-1:0] run_end;
  } line_t;

  line_t              lines[     SETS] [WAYS];
  logic  [WORD_W-1:0] words[SETS*WAYS];

  typedef struct packed {
    logic             thread;
    logic [TAG_W-1:0] tag;
    logic [OFF_W-1:0] entry;
  } key_t;

  key_t keys[$];

  function automatic bit key_used(int set, key_t key);
    for (int way = 0; way < WAYS; way++) begin
      if (lines[set][way].valid && lines[set][way].part == 0 &&
          lines[set][way].thread == key.thread && lines[set][way].tag == key.tag &&
          lines[set][way].entry == key.entry) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic build_table();
    for (int set = 0; set < SETS; set++) begin
      for (int way = 0; way < WAYS; way++) begin
        lines[set][way] = '0;
        words[set*WAYS+way] = {
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom
        };
      end
      for (int half = 0; half < 2; half++) begin
        int order[4];
        int free_ways;
        for (int index = 0; index < 4; index++) order[index] = half * 4 + index;
        for (int index = 3; index > 0; index--) begin
          int other = $urandom_range(index, 0);
          int swap = order[index];
          order[index] = order[other];
          order[other] = swap;
        end
        free_ways = 4;
        while (free_ways > 0) begin
          int   count = $urandom_range((free_ways < 3) ? free_ways : 3, 1);
          key_t key;
          int   offset;
          if ($urandom_range(5, 0) == 0) begin
            free_ways--;
            continue;
          end
          key.thread = 1'($urandom);
          key.tag = TAG_W'($urandom_range(3, 0));
          key.entry = OFF_W'($urandom_range(24, 0));
          if (key_used(set, key)) begin
            free_ways--;
            continue;
          end
          keys.push_back(key);
          offset = key.entry;
          for (int part = 0; part < count; part++) begin
            int way = order[4-free_ways+part];
            int uops = $urandom_range(UOPS, 1);
            logic [WORD_W-1:0] word;
            word = {
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom
            };
            word[`KX_UC_WORD_CNT_LSB+:CNT_W] = CNT_W'(uops);
            lines[set][way].valid = 1'b1;
            lines[set][way].thread = key.thread;
            lines[set][way].tag = key.tag;
            lines[set][way].entry = key.entry;
            lines[set][way].part = 2'(part);
            lines[set][way].last = (part == count - 1);
            for (int slot = 0; slot < uops; slot++) begin
              if (!(part == 0 && slot == 0) && offset < 31) begin
                offset = offset + $urandom_range(2, 0);
                if (offset > 31) offset = 31;
              end
              if (slot == 0) lines[set][way].first = OFF_W'(offset);
              word[slot*SLOT_W+`KX_UC_SLOT_OFF_LSB+:OFF_W] = OFF_W'(offset);
            end
            words[set*WAYS+way] = word;
          end
          for (int part = 0; part < count; part++) begin
            lines[set][order[4-free_ways+part]].run_end = END_W'(offset + $urandom_range(4, 1));
          end
          free_ways = free_ways - count;
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Compare and RAM models
  // --------------------------------------------------------------------------
  function automatic int find_part(int set, bit thread, logic [TAG_W-1:0] tag,
                                   logic [OFF_W-1:0] entry, int part);
    for (int way = 0; way < WAYS; way++) begin
      if (lines[set][way].valid && lines[set][way].part == part &&
          lines[set][way].thread == thread && lines[set][way].tag == tag &&
          lines[set][way].entry == entry) begin
        return way;
      end
    end
    return -1;
  endfunction

  always_comb begin
    int way;
    int last_way;
    cmp_hit = 1'b0;
    cmp_need = '0;
    cmp_way = '0;
    cmp_end = '0;
    way = find_part(int'(cmp_set), cmp_thread, cmp_tag, cmp_entry, 0);
    if (cmp_enable && (cmp_exit >= cmp_entry) && (way >= 0)) begin
      cmp_hit = 1'b1;
      cmp_need[0] = 1'b1;
      cmp_way[0+:WAY_W] = WAY_W'(way);
      last_way = way;
      for (int part = 1; part < PARTS; part++) begin
        if (cmp_need[part-1] && !lines[cmp_set][last_way].last) begin
          way = find_part(int'(cmp_set), cmp_thread, cmp_tag, cmp_entry, part);
          if (way >= 0 && lines[cmp_set][way].first <= cmp_exit) begin
            cmp_need[part] = 1'b1;
            cmp_way[part*WAY_W+:WAY_W] = WAY_W'(way);
            last_way = way;
          end
        end
      end
      if (lines[cmp_set][last_way].last) begin
        cmp_end = lines[cmp_set][last_way].run_end;
      end else begin
        way = find_part(int'(cmp_set), cmp_thread, cmp_tag, cmp_entry,
                        int'(lines[cmp_set][last_way].part) + 1);
        cmp_end = {1'b0, lines[cmp_set][way].first};
      end
    end
  end

  assign rd_grant = rd_request && !port_taken;

  always_ff @(posedge clk) begin
    if (rd_grant) begin
      ram_rdata <= words[rd_addr];
    end else begin
      ram_rdata <= {
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom
      };
    end
  end

  // --------------------------------------------------------------------------
  // Expected responses
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                  hit;
    logic                  last;
    logic [CNT_W-1:0]      count;
    logic [UOPS*UOP_W-1:0] uop;
    logic [UOPS*OFF_W-1:0] uop_off;
    logic [END_W-1:0]      run_end;
    logic [WAY_W-1:0]      way;
  } response_t;

  typedef struct {
    logic                    thread;
    logic [`KX_UC_FTQ_W-1:0] ftq;
    int                      set;
    int                      parts;
    int                      sent;
    longint                  accepted;
    response_t               responses[PARTS];
  } request_t;

  request_t expected[$];

  // Responses of a request from the table, written from the interface rules
  function automatic request_t expect_request(
      bit thread, logic [`KX_UC_FTQ_W-1:0] ftq, logic [`KX_UC_WIN_W-1:0] addr,
      logic [OFF_W-1:0] entry, logic [OFF_W-1:0] exit_offset, bit enable);
    request_t request;
    int set = int'(addr[SET_W-1:0]);
    logic [TAG_W-1:0] tag = addr[`KX_UC_WIN_W-1:SET_W];
    int ways[PARTS];
    int parts = 0;
    request.thread = thread;
    request.ftq = ftq;
    request.set = set;
    request.sent = 0;
    request.accepted = cycle;
    for (int part = 0; part < PARTS; part++) request.responses[part] = '0;
    ways[0] = find_part(set, thread, tag, entry, 0);
    if (!enable || exit_offset < entry || ways[0] < 0) begin
      request.parts = 1;
      request.responses[0].last = 1'b1;
      return request;
    end
    parts = 1;
    while (parts < PARTS && !lines[set][ways[parts-1]].last) begin
      ways[parts] = find_part(set, thread, tag, entry, parts);
      if (lines[set][ways[parts]].first > exit_offset) break;
      parts++;
    end
    request.parts = parts;
    for (int part = 0; part < parts; part++) begin
      logic [WORD_W-1:0] word = words[set*WAYS+ways[part]];
      int count = 0;
      int dropped = -1;
      response_t response = '0;
      response.hit  = 1'b1;
      response.way  = WAY_W'(ways[part]);
      response.last = (part == parts - 1);
      for (int slot = 0; slot < int'(word[`KX_UC_WORD_CNT_LSB+:CNT_W]); slot++) begin
        logic [OFF_W-1:0] offset = word[slot*SLOT_W+`KX_UC_SLOT_OFF_LSB+:OFF_W];
        if (offset <= exit_offset) begin
          response.uop[count*UOP_W+:UOP_W] = word[slot*SLOT_W+`KX_UC_SLOT_PAY_LSB+:UOP_W];
          response.uop_off[count*OFF_W+:OFF_W] = offset;
          count++;
        end else if (dropped < 0) begin
          dropped = int'(offset);
        end
      end
      response.count = CNT_W'(count);
      if (response.last) begin
        if (dropped >= 0) begin
          response.run_end = END_W'(dropped);
        end else if (!lines[set][ways[part]].last) begin
          response.run_end = {1'b0, lines[set][find_part(set, thread, tag, entry, part+1)].first};
        end else begin
          response.run_end = lines[set][ways[part]].run_end;
        end
      end
      request.responses[part] = response;
    end
    return request;
  endfunction

  function automatic logic [WAYS-1:0] expected_held(int set);
    logic [WAYS-1:0] held = '0;
    foreach (expected[index]) begin
      if (expected[index].set == set && expected[index].accepted <= cycle - 2) begin
        for (int part = expected[index].sent; part < expected[index].parts; part++) begin
          if (expected[index].responses[part].hit) begin
            held[expected[index].responses[part].way] = 1'b1;
          end
        end
      end
    end
    return held;
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus knobs
  // --------------------------------------------------------------------------
  int rate_valid;
  int rate_ready;
  int rate_take;
  int rate_redirect;
  int rate_hit;
  int rate_disable;
  bit single_lines;

  longint accepted_count = 0;
  longint response_count = 0;
  longint ready_low_cycles = 0;
  longint handshakes = 0;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  task automatic new_request();
    if ($urandom_range(99, 0) < rate_hit && keys.size() != 0) begin
      key_t key = keys[$urandom_range(keys.size()-1, 0)];
      int   set;
      bit   found = 1'b0;
      // Find a set that holds the key
      for (int probe = 0; probe < SETS && !found; probe++) begin
        if (key_used(probe, key)) begin
          set   = probe;
          found = 1'b1;
        end
      end
      s_req_thread = key.thread;
      s_req_addr   = {key.tag, SET_W'(set)};
      s_req_entry  = key.entry;
      if (single_lines) begin
        int way = find_part(set, key.thread, key.tag, key.entry, 0);
        s_req_exit = 5'd31;
        if (!lines[set][way].last) begin
          int next = find_part(set, key.thread, key.tag, key.entry, 1);
          if (lines[set][next].first > key.entry) begin
            s_req_exit = lines[set][next].first - 1'b1;
          end else begin
            s_req_addr = {TAG_W'(8), SET_W'(set)};
          end
        end
      end else begin
        s_req_exit = OFF_W'($urandom_range(31, (key.entry > 1) ? key.entry - 2 : 0));
      end
    end else begin
      s_req_thread = 1'($urandom);
      // Tags from 8 on are never in the table
      s_req_addr = {
        TAG_W'($urandom_range(single_lines ? 15 : 7, single_lines ? 8 : 0)), SET_W'($urandom)
      };
      s_req_entry = OFF_W'($urandom_range(31, 0));
      s_req_exit = OFF_W'($urandom_range(31, 0));
    end
    s_req_ftq = 6'($urandom);
  endtask

  // --------------------------------------------------------------------------
  // Cycle loop
  // --------------------------------------------------------------------------
  // Inputs are driven after the falling edge, the cycle is scored once they
  // have settled, and the rising edge commits it.
  bit request_pending;
  int reset_at;

  task automatic drive_idle();
    s_req_valid = 1'b0;
    s_rdr_valid = 1'b0;
    s_rdr_thread = 1'b0;
    m_rsp_ready = 1'b0;
    port_taken = 1'b0;
    cfg_en = 1'b1;
    held_set = '0;
    request_pending = 1'b0;
    new_request();
  endtask

  task automatic run_cycles(int cycles);
    for (int step = 0; step < cycles; step++) begin
      @(negedge clk);
      cycle++;

      if (step == reset_at) begin
        rst_n = 1'b0;
      end else if (step == reset_at + 3) begin
        rst_n = 1'b1;
      end

      if (!request_pending) begin
        new_request();
        request_pending = 1'b1;
      end
      s_req_valid = ($urandom_range(99, 0) < rate_valid);
      m_rsp_ready = ($urandom_range(99, 0) < rate_ready);
      port_taken = ($urandom_range(99, 0) < rate_take);
      s_rdr_valid = ($urandom_range(999, 0) < rate_redirect);
      s_rdr_thread = 1'($urandom);
      cfg_en = !($urandom_range(99, 0) < rate_disable);
      held_set = SET_W'($urandom);
      #0.5;

      if (!rst_n) begin
        expected.delete();
        if (s_req_ready) fail("ready high in reset");
        continue;
      end

      // Held ways of requests past L1 and of queued responses
      if ((lookup_held | rsp_held) != expected_held(int'(held_set))) begin
        fail($sformatf(
             "held ways %b, expected %b in set %0d",
             lookup_held | rsp_held,
             expected_held(
                 int'(held_set)
             ),
             held_set
             ));
      end

      // Presented response
      if (m_rsp_valid) begin
        if (expected.size() == 0) begin
          fail("response with no request in flight");
        end else begin
          response_t want = expected[0].responses[expected[0].sent];
          if (m_rsp_thread != expected[0].thread || m_rsp_ftq != expected[0].ftq ||
              m_rsp_hit != want.hit || m_rsp_last != want.last || m_rsp_count != want.count ||
              m_rsp_uop != want.uop || m_rsp_uop_off != want.uop_off ||
              m_rsp_end != want.run_end) begin
            fail($sformatf(
                 "response t%0d ftq %0d hit %0d last %0d count %0d end %0d, expected t%0d ftq %0d part %0d hit %0d last %0d count %0d end %0d",
                 m_rsp_thread,
                 m_rsp_ftq,
                 m_rsp_hit,
                 m_rsp_last,
                 m_rsp_count,
                 m_rsp_end,
                 expected[0].thread,
                 expected[0].ftq,
                 expected[0].sent,
                 want.hit,
                 want.last,
                 want.count,
                 want.run_end
                 ));
          end
        end
      end

      if (!s_req_ready) ready_low_cycles++;

      // Handshake, acceptance, then the redirect
      if (m_rsp_valid && m_rsp_ready && expected.size() != 0) begin
        handshakes++;
        response_count++;
        expected[0].sent++;
        if (expected[0].sent == expected[0].parts) void'(expected.pop_front());
      end
      if (s_req_valid && s_req_ready) begin
        accepted_count++;
        expected.push_back(expect_request(
                           s_req_thread, s_req_ftq, s_req_addr, s_req_entry, s_req_exit, cfg_en));
        request_pending = 1'b0;
      end
      if (s_rdr_valid) begin
        for (int index = expected.size() - 1; index >= 0; index--) begin
          if (expected[index].thread == s_rdr_thread) expected.delete(index);
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    build_table();

    rate_valid = 70;
    rate_ready = 70;
    rate_take = 10;
    rate_redirect = 20;
    rate_hit = 75;
    rate_disable = 2;
    single_lines = 1'b0;
    reset_at = -10;
    drive_idle();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "random": begin
        reset_at = 3000;
        run_cycles(6000);
      end
      "backpressure": begin
        rate_ready = 15;
        rate_redirect = 5;
        run_cycles(6000);
      end
      "redirect": begin
        rate_redirect = 200;
        rate_valid = 90;
        run_cycles(6000);
      end
      "stream": begin
        // Misses and one-line hits at full rate take one request a cycle
        longint start_accepts;
        longint start_responses;
        rate_valid = 100;
        rate_ready = 100;
        rate_take = 0;
        rate_redirect = 0;
        rate_disable = 0;
        single_lines = 1'b1;
        run_cycles(20);
        start_accepts = accepted_count;
        start_responses = response_count;
        ready_low_cycles = 0;
        run_cycles(2000);
        if (accepted_count - start_accepts != 2000 || ready_low_cycles != 0) begin
          fail($sformatf("stream took %0d requests in 2000 cycles", accepted_count - start_accepts
               ));
        end
        if (response_count - start_responses != 2000) begin
          fail($sformatf(
               "stream returned %0d responses in 2000 cycles", response_count - start_responses));
        end
      end
      default: begin
        fail($sformatf("unknown test %s", test_name));
      end
    endcase

    // Drain
    rate_valid = 0;
    rate_ready = 100;
    rate_take = 0;
    rate_redirect = 0;
    run_cycles(40);
    if (expected.size() != 0) fail($sformatf("%0d requests not answered", expected.size()));

    $display("%s %s seed %0d: %0d requests, %0d responses, %0d errors",
             (errors == 0) ? "PASS" : "FAIL", test_name, seed, accepted_count, response_count,
             errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    #200000;
    $display("FAIL %s seed %0d: watchdog", test_name, seed);
    $finish;
  end

endmodule
