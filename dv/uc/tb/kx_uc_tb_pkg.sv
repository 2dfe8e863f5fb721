// ==========================================================================
// kx_uc_tb_pkg.sv : Kalix-UC testbench classes and model hooks
// ==========================================================================

`ifndef KX_UC_TB_SETS
`define KX_UC_TB_SETS 32
`endif
`ifndef KX_UC_TB_FILL_LINES
`define KX_UC_TB_FILL_LINES 8
`endif
`ifndef KX_UC_TB_FILL_RUNS
`define KX_UC_TB_FILL_RUNS 4
`endif
`ifndef KX_UC_TB_RSP_DEPTH
`define KX_UC_TB_RSP_DEPTH 4
`endif

package kx_uc_tb_pkg;

  // ------------------------------------------------------------------------
  // Reference model
  // ------------------------------------------------------------------------

  import "DPI-C" function void kx_uc_model_init(input int sets, input int fill_lines, input int fill_runs);
  import "DPI-C" function void kx_uc_model_reset();
  import "DPI-C" function int unsigned kx_uc_model_apb(input int write, input int addr, input int unsigned wdata,
                                                       output int slverr, output int unsigned defined);
  import "DPI-C" function void kx_uc_model_kills(input int flush_valid, input int flush_all, input int flush_thread,
                                                 input int inv_valid, input longint unsigned inv_line,
                                                 input int evict_valid, input int evict_set, input int evict_ways,
                                                 input int place_valid, input int place_ways,
                                                 input int end_valid, input int end_commit,
                                                 output int exp_evict_ways, output int exp_place_ways,
                                                 output int exp_end_commit);
  import "DPI-C" function void kx_uc_model_request(input int thread, input int ftq, input longint unsigned addr,
                                                   input int entry, input int exit_off);
  import "DPI-C" function int kx_uc_model_rsp_head(output int thread, output int ftq, output int hit,
                                                   output int last, output int count, output int end_off,
                                                   output int part, output longint accepted);
  import "DPI-C" function void kx_uc_model_rsp_uop(input int slot, output longint unsigned payload,
                                                   output int offset);
  import "DPI-C" function void kx_uc_model_rsp_pop();
  import "DPI-C" function void kx_uc_model_redirect(input int thread);
  import "DPI-C" function void kx_uc_model_fill_uop(input int slot, input longint unsigned payload,
                                                    input int offset);
  import "DPI-C" function void kx_uc_model_fill(input int thread, input int first, input int last,
                                                input longint unsigned addr, input int entry, input int ticket,
                                                input int count, input int end_off);
  import "DPI-C" function void kx_uc_model_end_cycle();
  import "DPI-C" function int kx_uc_model_epoch();
  import "DPI-C" function int unsigned kx_uc_model_reg(input int addr);
  import "DPI-C" function int kx_uc_model_quiet();
  import "DPI-C" function int kx_uc_model_pending();
  import "DPI-C" function int kx_uc_model_installs_queued();
  import "DPI-C" function int kx_uc_model_open_state(input int thread);
  import "DPI-C" function longint kx_uc_model_cycle();
  import "DPI-C" function int kx_uc_model_line(input int set, input int way, output int thread,
                                               output longint unsigned tag, output int entry, output int part);
  import "DPI-C" function int kx_uc_model_last_drops();
  import "DPI-C" function int kx_uc_model_step_count(input int kind);
  import "DPI-C" function int kx_uc_model_errors();
  import "DPI-C" function string kx_uc_model_error_text();
  import "DPI-C" function void kx_uc_model_clear_errors();

  // ------------------------------------------------------------------------
  // Sizes, codes and register map
  // ------------------------------------------------------------------------

  localparam int SETS       = `KX_UC_TB_SETS;
  localparam int SET_W      = $clog2(SETS);
  localparam int FILL_LINES = `KX_UC_TB_FILL_LINES;
  localparam int FILL_RUNS  = `KX_UC_TB_FILL_RUNS;
  localparam int RSP_DEPTH  = `KX_UC_TB_RSP_DEPTH;

  localparam int DROP_OFF     = 0;
  localparam int DROP_ORPHAN  = 1;
  localparam int DROP_MALFORM = 2;
  localparam int DROP_LENGTH  = 3;
  localparam int DROP_SPACE   = 4;
  localparam int DROP_RESTART = 5;
  localparam int DROP_CROSS   = 6;
  localparam int DROP_STALE   = 7;

  localparam int STEP_REPLACE      = 0;
  localparam int STEP_EVICT        = 1;
  localparam int STEP_PLACE        = 2;
  localparam int STEP_COMMIT       = 3;
  localparam int STEP_STALE        = 4;
  localparam int STEP_REPLACE_HELD = 5;
  localparam int STEP_FREE_NEW_HIT = 6;

  localparam int REG_ID        = 'h000;
  localparam int REG_CTRL      = 'h004;
  localparam int REG_FILL_WAIT = 'h008;
  localparam int REG_STATUS    = 'h00C;
  localparam int REG_INV_COUNT = 'h010;
  localparam int REG_INV_LINES = 'h014;
  localparam int REG_REQ       = 'h040;
  localparam int REG_HIT       = 'h044;
  localparam int REG_UOPS      = 'h048;
  localparam int REG_INSTALL   = 'h04C;
  localparam int REG_DROP      = 'h050;

  function automatic int reg_thread(int base, int thread);
    return base + 'h40 * thread;
  endfunction

  function automatic int reg_drop(int thread, int cause);
    return REG_DROP + 'h40 * thread + 4 * cause;
  endfunction

  bit     verdict_done = 1'b0;
  string  run_name     = "";
  longint cycle_limit  = 200000;

  // ------------------------------------------------------------------------
  // Stimulus generator
  // ------------------------------------------------------------------------

  // One xorshift stream per run keeps every seed reproducible whatever the
  // order in which classes draw from it.
  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic void rng_seed(int unsigned seed);
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (64'(seed) * 64'hBF58_476D_1CE4_E5B9);
    if (rng_state == 0) rng_state = 1;
    repeat (4) void'(rnd32());
  endfunction

  function automatic int unsigned rnd32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic longint unsigned rnd64();
    return {rnd32(), rnd32()};
  endfunction

  function automatic int rnd(int n);
    if (n <= 1) return 0;
    return int'(rnd32() % n);
  endfunction

  function automatic bit chance(int permille);
    return rnd(1000) < permille;
  endfunction

  function automatic int rnd_range(int lo, int hi);
    return lo + rnd(hi - lo + 1);
  endfunction

  // ------------------------------------------------------------------------
  // Addresses
  // ------------------------------------------------------------------------

  // Set numbers of the directed tests fold into the sets of a small build
  function automatic longint unsigned window(longint unsigned tag, int set);
    return (tag << SET_W) | longint'(set % SETS);
  endfunction

  function automatic int set_of(longint unsigned addr);
    return int'(addr & longint'(SETS - 1));
  endfunction

  function automatic longint unsigned line_of(longint unsigned addr);
    return addr >> 1;
  endfunction

  // ------------------------------------------------------------------------
  // Transactions
  // ------------------------------------------------------------------------

  typedef struct {
    bit              thread;
    int              ftq;
    longint unsigned addr;
    int              entry;
    int              exit_off;
  } kx_uc_req_t;

  typedef struct {
    bit              thread;
    bit              first;
    bit              last;
    longint unsigned addr;
    int              entry;
    int              ticket;
    int              count;
    int              end_off;
    longint unsigned uop [6];
    int              off [6];
    longint          not_before;
  } kx_uc_beat_t;

  typedef struct {
    bit          write;
    int          addr;
    int unsigned data;
  } kx_uc_apb_t;

  typedef struct {
    bit              req_valid;
    kx_uc_req_t      req;
    bit              fill_valid;
    kx_uc_beat_t     beat;
    bit              inv_valid;
    longint unsigned inv_line;
    bit              flush_valid;
    bit              flush_all;
    bit              flush_thread;
    bit              rdr_valid;
    bit              rdr_thread;
    bit              rsp_ready;
    bit              apb_psel;
    bit              apb_penable;
    kx_uc_apb_t      apb;
  } kx_uc_cycle_t;

  typedef struct {
    bit           rst_n;
    bit           req_ready;
    bit           rsp_valid;
    bit           rsp_thread;
    int           rsp_ftq;
    bit           rsp_hit;
    bit           rsp_last;
    int           rsp_count;
    bit [383:0]   rsp_uop;
    bit [29:0]    rsp_off;
    int           rsp_end;
    int           epoch;
    bit [31:0]    prdata;
    bit           pslverr;
    bit           evict_valid;
    int           evict_set;
    int           evict_ways;
    bit           place_valid;
    int           place_ways;
    bit           end_valid;
    bit           end_commit;
  } kx_uc_sample_t;

  // Delivered response, for the checks of directed tests
  typedef struct {
    longint          cycle;
    longint          mcycle;
    longint          accepted;
    bit              thread;
    int              ftq;
    bit              hit;
    bit              last;
    int              count;
    int              end_off;
    int              part;
    longint unsigned digest;
  } kx_uc_rsp_log_t;

  // ------------------------------------------------------------------------
  // Driver
  // ------------------------------------------------------------------------

  // Fields that a port ignores in a cycle are driven with random values, so
  // a design that reads them shows up as a mismatch.
  class kx_uc_driver;
    virtual kx_uc_bus bus;
    bit               scramble = 1'b1;

    function new(virtual kx_uc_bus b);
      bus = b;
    endfunction

    function logic [383:0] junk384();
      logic [383:0] v;
      for (int i = 0; i < 12; i++) v[32*i+:32] = scramble ? rnd32() : 32'h0;
      return v;
    endfunction

    function int unsigned junk(int unsigned mask);
      return scramble ? (rnd32() & mask) : 0;
    endfunction

    task drive(input kx_uc_cycle_t c, input bit rst_n);
      kx_uc_beat_t b = c.beat;
      logic [383:0] uop;
      logic [29:0]  off;

      bus.rst_n         <= rst_n;

      bus.s_req_valid   <= c.req_valid;
      bus.s_req_thread  <= c.req_valid ? c.req.thread : 1'(junk(1));
      bus.s_req_ftq     <= c.req_valid ? 6'(c.req.ftq) : 6'(junk(63));
      bus.s_req_addr    <= c.req_valid ? 39'(c.req.addr) : {7'(junk(127)), 32'(junk('1))};
      bus.s_req_entry   <= c.req_valid ? 5'(c.req.entry) : 5'(junk(31));
      bus.s_req_exit    <= c.req_valid ? 5'(c.req.exit_off) : 5'(junk(31));

      bus.m_rsp_ready   <= c.rsp_ready;

      uop = junk384();
      off = 30'(junk('1));
      if (c.fill_valid)
        for (int i = 0; i < 6; i++)
          if (i < b.count) begin
            uop[64*i+:64] = b.uop[i];
            off[5*i+:5]   = 5'(b.off[i]);
          end
      bus.s_fill_valid   <= c.fill_valid;
      bus.s_fill_thread  <= c.fill_valid ? b.thread : 1'(junk(1));
      bus.s_fill_first   <= c.fill_valid ? b.first : 1'(junk(1));
      bus.s_fill_last    <= c.fill_valid ? b.last : 1'(junk(1));
      bus.s_fill_addr    <= (c.fill_valid && b.first) ? 39'(b.addr) : {7'(junk(127)), 32'(junk('1))};
      bus.s_fill_entry   <= (c.fill_valid && b.first) ? 5'(b.entry) : 5'(junk(31));
      bus.s_fill_ticket  <= (c.fill_valid && b.first) ? 8'(b.ticket) : 8'(junk(255));
      bus.s_fill_count   <= c.fill_valid ? 3'(b.count) : 3'(junk(7));
      bus.s_fill_uop     <= uop;
      bus.s_fill_uop_off <= off;
      bus.s_fill_end     <= (c.fill_valid && b.last) ? 6'(b.end_off) : 6'(junk(63));

      bus.s_inv_valid    <= c.inv_valid;
      bus.s_inv_line     <= c.inv_valid ? 38'(c.inv_line) : {6'(junk(63)), 32'(junk('1))};
      bus.s_flush_valid  <= c.flush_valid;
      bus.s_flush_all    <= c.flush_valid ? c.flush_all : 1'(junk(1));
      bus.s_flush_thread <= c.flush_valid ? c.flush_thread : 1'(junk(1));
      bus.s_rdr_valid    <= c.rdr_valid;
      bus.s_rdr_thread   <= c.rdr_valid ? c.rdr_thread : 1'(junk(1));

      bus.s_apb_psel     <= c.apb_psel;
      bus.s_apb_penable  <= c.apb_penable;
      bus.s_apb_pwrite   <= c.apb_psel ? c.apb.write : 1'(junk(1));
      bus.s_apb_paddr    <= c.apb_psel ? 12'(c.apb.addr) : 12'(junk('hFFF));
      bus.s_apb_pwdata   <= (c.apb_psel && c.apb.write) ? c.apb.data : junk('1);
      bus.s_apb_pstrb    <= 4'(junk(15));
      bus.s_apb_pprot    <= 3'(junk(7));
    endtask
  endclass

  // ------------------------------------------------------------------------
  // Monitor
  // ------------------------------------------------------------------------

  class kx_uc_monitor;
    virtual kx_uc_bus bus;

    function new(virtual kx_uc_bus b);
      bus = b;
    endfunction

    function kx_uc_sample_t sample();
      kx_uc_sample_t s;
      s.rst_n       = bus.rst_n;
      s.req_ready   = bus.s_req_ready;
      s.rsp_valid   = bus.m_rsp_valid;
      s.rsp_thread  = bus.m_rsp_thread;
      s.rsp_ftq     = int'(bus.m_rsp_ftq);
      s.rsp_hit     = bus.m_rsp_hit;
      s.rsp_last    = bus.m_rsp_last;
      s.rsp_count   = int'(bus.m_rsp_count);
      s.rsp_uop     = bus.m_rsp_uop;
      s.rsp_off     = bus.m_rsp_uop_off;
      s.rsp_end     = int'(bus.m_rsp_end);
      s.epoch       = int'(bus.m_epoch);
      s.prdata      = bus.s_apb_prdata;
      s.pslverr     = bus.s_apb_pslverr;
      s.evict_valid = bus.obs_evict_valid;
      s.evict_set   = int'(bus.obs_evict_set);
      s.evict_ways  = int'(bus.obs_evict_ways);
      s.place_valid = bus.obs_place_valid;
      s.place_ways  = int'(bus.obs_place_ways);
      s.end_valid   = bus.obs_end_valid;
      s.end_commit  = bus.obs_end_commit;
      return s;
    endfunction
  endclass

  // ------------------------------------------------------------------------
  // Scoreboard
  // ------------------------------------------------------------------------

  // Feeds the transactions of each cycle to the model in the order of the
  // specification and compares every response, register read, epoch and
  // install step with it.
  class kx_uc_scoreboard;
    int               errors;
    string            first_error;
    longint           now;
    bit               in_reset;

    // Per-cycle facts for tests
    bit               accepted;
    kx_uc_req_t       accepted_req;
    bit               handshake;
    kx_uc_rsp_log_t   delivered;
    bit               read_done;
    int unsigned      read_data;
    bit               read_slverr;
    int               drops;
    bit               step_evict;
    bit               step_place;
    bit               step_end;
    bit               step_commit;
    int               step_set;
    int               step_ways;

    kx_uc_rsp_log_t   rsp_log [$];
    bit               keep_log = 1'b1;
    bit               trace = $test$plusargs("trace");
    int               responses;
    int               hits;
    int               quiet_reads;
    int               squashed;
    int               inv_in_flight;
    int               drop_causes [2][8];

    function void err(string text);
      errors++;
      if (errors == 1) first_error = text;
      if (errors <= 20) $display("[%0d] ERROR %s", now, text);
    endfunction

    function longint unsigned digest(bit [383:0] uop, bit [29:0] off, int count);
      longint unsigned d = 64'(count);
      for (int i = 0; i < 6; i++) d = (d ^ uop[64*i+:64] ^ (64'(off[5*i+:5]) << i)) * 64'h100_0000_01B3;
      return d;
    endfunction

    function void check_model(string where);
      if (kx_uc_model_errors() != 0) begin
        err($sformatf("%s: %s", where, kx_uc_model_error_text()));
        kx_uc_model_clear_errors();
      end
    endfunction

    function void check_response(kx_uc_sample_t s, bit ready);
      int              thread, ftq, hit, last, count, end_off, part;
      longint          acc;
      longint unsigned pay;
      int              off;
      string           tx;
      bit [383:0]      exp_uop;
      bit [29:0]       exp_off;

      if (!kx_uc_model_rsp_head(thread, ftq, hit, last, count, end_off, part, acc)) begin
        err($sformatf("response thread %0d ftq 0x%02x hit %0d count %0d presented with none expected",
                      s.rsp_thread, s.rsp_ftq, s.rsp_hit, s.rsp_count));
        return;
      end
      exp_uop = '0;
      exp_off = '0;
      for (int i = 0; i < count; i++) begin
        kx_uc_model_rsp_uop(i, pay, off);
        exp_uop[64*i+:64] = pay;
        exp_off[5*i+:5]   = 5'(off);
      end
      tx = $sformatf("response of thread %0d ftq 0x%02x accepted in model cycle %0d, part %0d", thread, ftq, acc, part);
      if (s.rsp_thread != 1'(thread) || s.rsp_ftq != ftq)
        err($sformatf("%s: seen thread %0d ftq 0x%02x", tx, s.rsp_thread, s.rsp_ftq));
      else if (s.rsp_hit != 1'(hit) || s.rsp_last != 1'(last) || s.rsp_count != count || s.rsp_end != end_off)
        err($sformatf("%s: expected hit %0d last %0d count %0d end %0d, seen hit %0d last %0d count %0d end %0d",
                      tx, hit, last, count, end_off, s.rsp_hit, s.rsp_last, s.rsp_count, s.rsp_end));
      else if (s.rsp_uop != exp_uop || s.rsp_off != exp_off)
        err($sformatf("%s: micro-ops or offsets differ, expected offsets 0x%08x seen 0x%08x", tx, exp_off,
                      s.rsp_off));
      if (kx_uc_model_cycle() < acc + 4 + part)
        err($sformatf("%s: presented %0d cycles after acceptance, earliest %0d", tx, kx_uc_model_cycle() - acc,
                      4 + part));

      if (ready) begin
        kx_uc_model_rsp_pop();
        handshake          = 1'b1;
        delivered.cycle    = now;
        delivered.mcycle   = kx_uc_model_cycle();
        delivered.accepted = acc;
        delivered.thread   = 1'(thread);
        delivered.ftq      = ftq;
        delivered.hit      = 1'(hit);
        delivered.last     = 1'(last);
        delivered.count    = count;
        delivered.end_off  = end_off;
        delivered.part     = part;
        delivered.digest   = digest(exp_uop, exp_off, count);
        responses++;
        if (hit != 0) hits++;
        if (keep_log) rsp_log.push_back(delivered);
      end
    endfunction

    function void process(kx_uc_cycle_t c, kx_uc_sample_t s);
      int          slverr, exp_evict, exp_place, exp_commit;
      int unsigned expect_data, defined;
      int          replace_held;

      accepted    = 1'b0;
      handshake   = 1'b0;
      read_done   = 1'b0;
      drops       = 0;
      step_evict  = s.rst_n && s.evict_valid;
      step_place  = s.rst_n && s.place_valid;
      step_end    = s.rst_n && s.end_valid;
      step_commit = s.end_commit;
      step_set    = s.evict_set;
      step_ways   = s.evict_valid ? s.evict_ways : s.place_ways;

      if (!s.rst_n) begin
        kx_uc_model_reset();
        in_reset = 1'b1;
        now++;
        return;
      end
      in_reset = 1'b0;

      // Register access phase, seen at the start of the cycle
      if (c.apb_psel && c.apb_penable) begin
        expect_data = kx_uc_model_apb(int'(c.apb.write), c.apb.addr, c.apb.data, slverr, defined);
        read_done   = !c.apb.write;
        read_data   = s.prdata;
        read_slverr = s.pslverr;
        if (s.pslverr != 1'(slverr))
          err($sformatf("APB %s 0x%03x: expected PSLVERR %0d, seen %0d", c.apb.write ? "write" : "read",
                        c.apb.addr, slverr, s.pslverr));
        if (!c.apb.write && ((s.prdata ^ expect_data) & defined) != 0)
          err($sformatf("APB read 0x%03x: expected 0x%08x (mask 0x%08x), seen 0x%08x", c.apb.addr, expect_data,
                        defined, s.prdata));
        if (!c.apb.write && c.apb.addr == REG_STATUS && defined == '1) quiet_reads++;
        if (trace)
          $display("[%0d] TRACE apb %s 0x%03x data 0x%08x", now, c.apb.write ? "write" : "read", c.apb.addr,
                   c.apb.write ? c.apb.data : s.prdata);
      end

      if (s.epoch != kx_uc_model_epoch())
        err($sformatf("m_epoch: expected 0x%04x, seen 0x%04x", kx_uc_model_epoch(), s.epoch));

      if (c.inv_valid && kx_uc_model_pending() > 0) inv_in_flight++;

      // Kills and install steps, then the commit
      replace_held = kx_uc_model_step_count(STEP_REPLACE_HELD);
      kx_uc_model_kills(int'(c.flush_valid), int'(c.flush_all), int'(c.flush_thread), int'(c.inv_valid),
                        c.inv_line & 38'h3F_FFFF_FFFF, int'(s.evict_valid), s.evict_set, s.evict_ways, int'(s.place_valid),
                        s.place_ways, int'(s.end_valid), int'(s.end_commit), exp_evict, exp_place, exp_commit);
      replace_held = kx_uc_model_step_count(STEP_REPLACE_HELD) - replace_held;
      if (trace && replace_held != 0) $display("[%0d] TRACE replace step frees a run that a request holds", now);
      if (trace && (s.evict_valid || s.place_valid || s.end_valid || c.inv_valid || c.flush_valid))
        $display("[%0d] TRACE evict %0d set %0d ways %02x (model %02x) place %0d ways %02x (model %02x) end %0d commit %0d (model %0d) inv %0d flush %0d",
                 now, s.evict_valid, s.evict_set, s.evict_ways, exp_evict & 'hFF, s.place_valid, s.place_ways,
                 exp_place & 'hFF, s.end_valid, s.end_commit, exp_commit, c.inv_valid, c.flush_valid);
      check_model("install step");

      // Request accepted in this cycle
      if (c.req_valid && s.req_ready) begin
        kx_uc_model_request(int'(c.req.thread), c.req.ftq & 63, c.req.addr & 39'h7F_FFFF_FFFF, c.req.entry & 31,
                            c.req.exit_off & 31);
        accepted     = 1'b1;
        accepted_req = c.req;
        check_model("request");
      end

      if (trace && c.req_valid && s.req_ready)
        $display("[%0d] TRACE request thread %0d ftq %0d addr %010x set %0d entry %0d exit %0d", now, c.req.thread,
                 c.req.ftq, c.req.addr, set_of(c.req.addr), c.req.entry, c.req.exit_off);
      if (trace && s.rsp_valid)
        $display("[%0d] TRACE response thread %0d ftq %0d hit %0d last %0d count %0d end %0d ready %0d", now,
                 s.rsp_thread, s.rsp_ftq, s.rsp_hit, s.rsp_last, s.rsp_count, s.rsp_end, c.rsp_ready);
      if (s.rsp_valid) check_response(s, c.rsp_ready);
      if (trace && c.rdr_valid) $display("[%0d] TRACE redirect thread %0d", now, c.rdr_thread);

      if (c.rdr_valid) begin
        int pending = kx_uc_model_pending();
        kx_uc_model_redirect(int'(c.rdr_thread));
        squashed += pending - kx_uc_model_pending();
      end

      // The model gets the field values as wide as the ports carry them
      if (c.fill_valid) begin
        for (int i = 0; i < 6; i++) kx_uc_model_fill_uop(i, c.beat.uop[i], c.beat.off[i] & 31);
        kx_uc_model_fill(int'(c.beat.thread), int'(c.beat.first), int'(c.beat.last), c.beat.addr & 39'h7F_FFFF_FFFF,
                         c.beat.entry & 31, c.beat.ticket & 255, c.beat.count & 7, c.beat.end_off & 63);
        drops = kx_uc_model_last_drops();
        if (trace)
          $display("[%0d] TRACE beat thread %0d first %0d last %0d addr %010x entry %0d ticket %0d count %0d end %0d offsets %0d %0d %0d %0d %0d %0d drops %04x",
                   now, c.beat.thread, c.beat.first, c.beat.last, c.beat.addr, c.beat.entry, c.beat.ticket,
                   c.beat.count, c.beat.end_off, c.beat.off[0], c.beat.off[1], c.beat.off[2], c.beat.off[3],
                   c.beat.off[4], c.beat.off[5], drops);
        for (int t = 0; t < 2; t++) for (int k = 0; k < 8; k++) if (drops & (1 << (8 * t + k))) drop_causes[t][k]++;
        check_model("fill beat");
      end

      kx_uc_model_end_cycle();
      check_model("end of cycle");
      now++;
    endfunction
  endclass

  `include "kx_uc_bench.svh"

endpackage
