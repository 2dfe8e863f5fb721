// ============================================================================
// kx_tg_tb_pkg.sv : Kalix-TG testbench classes and model hooks
// ============================================================================

package kx_tg_tb_pkg;

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------

  import "DPI-C" function void kx_tg_model_config(
    input int ftq_depth, input int base_w, input int idx_w, input int hist_w,
    input int len1, input int len2, input int len3, input int len4);

  import "DPI-C" function void kx_tg_model_cycle(
    input int rst_n,
    input int req_valid, input int req_thread, input int req_ftq, input longint req_pc,
    input int req_slot_valid, input int req_slot_off, input int req_hist_count,
    input int req_hist_dir,
    input int cmt_valid, input int cmt_thread, input int cmt_ftq, input longint cmt_pc,
    input int cmt_slot_valid, input int cmt_slot_off, input int cmt_taken,
    input int rdr_valid, input int rdr_ftq,
    input int apb_psel, input int apb_penable, input int apb_pwrite, input int apb_paddr,
    input int apb_pwdata,
    output int req_ready,
    output int rsp_valid, output int rsp_thread, output int rsp_ftq, output int rsp_dir,
    output int rsp_conf, output int rsp_provider, output int rsp_alt,
    output int apb_prdata, output int apb_pslverr);

  import "DPI-C" function int kx_tg_model_protocol();
  import "DPI-C" function int kx_tg_model_history(input int thread, input int j);
  import "DPI-C" function int kx_tg_model_fold(input int thread, input int kind, input int tbl);
  import "DPI-C" function int kx_tg_model_entry(input int tbl, input int slot, input int index,
                                                input int field);
  import "DPI-C" function int kx_tg_model_base(input int index);
  import "DPI-C" function int kx_tg_model_use_alt(input int thread);
  import "DPI-C" function int kx_tg_model_hash(input int thread, input longint pc, input int off,
                                               input int tbl, input int kind, input int count,
                                               input int dir);

  // --------------------------------------------------------------------------
  // Front-end replay of the workload flow
  // --------------------------------------------------------------------------

`ifdef KX_TG_TB_REPLAY
  import "DPI-C" function int kx_tg_replay_open(input string stream, input int limit,
                                                input int seed);
  import "DPI-C" function void kx_tg_replay_observe(
    input int req_ready, input int rsp_valid, input int rsp_thread, input int rsp_ftq,
    input int rsp_dir, input int rsp_conf, input int rsp_provider, input int rsp_alt);
  import "DPI-C" function void kx_tg_replay_drive(
    output int req_valid, output int req_thread, output int req_ftq, output longint req_pc,
    output int req_slot_valid, output int req_slot_off, output int req_hist_count,
    output int req_hist_dir, output int cmt_valid, output int cmt_thread, output int cmt_ftq,
    output longint cmt_pc, output int cmt_slot_valid, output int cmt_slot_off,
    output int cmt_taken, output int rdr_valid, output int rdr_ftq);
  import "DPI-C" function int kx_tg_replay_done();
  import "DPI-C" function int kx_tg_replay_report(input string kernel);
`endif

  // --------------------------------------------------------------------------
  // Register map and codes
  // --------------------------------------------------------------------------

  localparam int REG_ID      = 'h000;
  localparam int REG_CTRL    = 'h004;
  localparam int REG_STATUS  = 'h008;
  localparam int REG_USE_ALT = 'h00C;
  localparam int REG_PROV    = 'h010;
  localparam int REG_THREAD  = 'h040;

  localparam int CNT_PRED    = 'h00;
  localparam int CNT_ALT     = 'h04;
  localparam int CNT_TRAIN   = 'h08;
  localparam int CNT_MISP    = 'h0C;
  localparam int CNT_ALLOC   = 'h10;
  localparam int CNT_FAIL    = 'h14;
  localparam int CNT_RDR     = 'h18;

  localparam int CTRL_EN     = 1;
  localparam int CTRL_CLR    = 2;

  function automatic int reg_cnt(int thread, int counter);
    return REG_THREAD + 'h40 * thread + counter;
  endfunction

  function automatic int reg_prov(int k);
    return REG_PROV + 4 * k;
  endfunction

  function automatic bit reg_mapped(int addr);
    int a = addr & 'hFFC;
    if (a <= REG_PROV + 16) return 1'b1;
    if (a >= REG_THREAD && a <= REG_THREAD + 'h18) return 1'b1;
    if (a >= REG_THREAD + 'h40 && a <= REG_THREAD + 'h58) return 1'b1;
    return 1'b0;
  endfunction

  localparam int PROTO_HIST_COUNT = 0;
  localparam int PROTO_REQ_INDEX  = 1;
  localparam int PROTO_REQ_LIVE   = 2;
  localparam int PROTO_RDR_POINT  = 3;
  localparam int PROTO_CMT_RECORD = 4;
  localparam int PROTO_CMT_FIELDS = 5;
  localparam int PROTO_SLOT_OFF   = 6;
  localparam int PROTO_FLAGS      = 7;

  function automatic string proto_name(int flag);
    case (flag)
      PROTO_HIST_COUNT: return "hist_count";
      PROTO_REQ_INDEX:  return "req_index";
      PROTO_REQ_LIVE:   return "req_live";
      PROTO_RDR_POINT:  return "rdr_point";
      PROTO_CMT_RECORD: return "cmt_record";
      PROTO_CMT_FIELDS: return "cmt_fields";
      PROTO_SLOT_OFF:   return "slot_off";
      default:          return "unknown";
    endcase
  endfunction

  function automatic string proto_list(int mask);
    string s = "";
    for (int f = 0; f < PROTO_FLAGS; f++)
      if (mask[f]) s = {s, s == "" ? "" : ",", proto_name(f)};
    return s;
  endfunction

  // --------------------------------------------------------------------------
  // Run state
  // --------------------------------------------------------------------------

  bit     verdict_done = 1'b0;
  string  run_name     = "";
  longint cycle_limit  = 200000;

  // --------------------------------------------------------------------------
  // Random numbers
  // --------------------------------------------------------------------------

  // One xorshift stream per run keeps a seed reproducible whatever the order
  // in which the classes draw from it.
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

  // --------------------------------------------------------------------------
  // Transactions
  // --------------------------------------------------------------------------

  typedef struct {
    int ftq_depth;
    int base_w;
    int idx_w;
    int hist_w;
    int len[5];
  } kx_tg_size_t;

  // Inputs of one cycle
  typedef struct {
    bit        rst_n;

    bit        req_valid;
    bit        req_thread;
    bit [6:0]  req_ftq;
    bit [33:0] req_pc;
    bit [1:0]  req_slot_valid;
    bit [7:0]  req_slot_off;
    bit [1:0]  req_hist_count;
    bit        req_hist_dir;

    bit        cmt_valid;
    bit        cmt_thread;
    bit [6:0]  cmt_ftq;
    bit [33:0] cmt_pc;
    bit [1:0]  cmt_slot_valid;
    bit [7:0]  cmt_slot_off;
    bit [1:0]  cmt_taken;

    bit [1:0]  rdr_valid;
    bit [13:0] rdr_ftq;

    bit        apb_psel;
    bit        apb_penable;
    bit        apb_pwrite;
    bit [11:0] apb_paddr;
    bit [31:0] apb_pwdata;
    bit [3:0]  apb_pstrb;
    bit [2:0]  apb_pprot;
  } kx_tg_in_t;

  // Outputs of one cycle
  typedef struct {
    bit [1:0]  req_ready;
    bit        rsp_valid;
    bit        rsp_thread;
    bit [6:0]  rsp_ftq;
    bit [1:0]  rsp_dir;
    bit [3:0]  rsp_conf;
    bit [5:0]  rsp_provider;
    bit [1:0]  rsp_alt;
    bit        apb_pready;
    bit [31:0] apb_prdata;
    bit        apb_pslverr;
    bit [6:0]  proto;
  } kx_tg_out_t;

  // One fetch block as the front end keeps it
  typedef struct {
    int        thread;
    int        ftq;
    bit [33:0] pc;
    bit [1:0]  slot_valid;
    bit [7:0]  slot_off;
    bit [1:0]  hist_count;
    bit        hist_dir;
    bit [1:0]  taken;
    bit [1:0]  guess;
    longint    accepted;
    longint    responded;
    int        commit_delay;
    bit        redirected;
    bit [1:0]  rsp_dir;
    bit [3:0]  rsp_conf;
    bit [5:0]  rsp_provider;
    bit [1:0]  rsp_alt;
    int        head_after;
    int        mark;
  } kx_tg_block_t;

  typedef struct {
    bit          write;
    int          addr;
    int unsigned data;
  } kx_tg_apb_t;

  // History bits a block leaves for the next request of its thread
  function automatic void block_bits(bit [1:0] valid, bit [1:0] dir, output int count,
                                     output int last);
    count = 0;
    last  = 0;
    if (valid[0]) begin
      count = 1;
      last  = dir[0];
    end
    if (valid[1] && !(valid[0] && dir[0])) begin
      count = count + 1;
      last  = dir[1];
    end
  endfunction

  // A slot trains only up to the first taken valid slot
  function automatic bit [1:0] live_slots(bit [1:0] valid, bit [1:0] taken);
    return {valid[1] && !(valid[0] && taken[0]), valid[0]};
  endfunction

  function automatic string in_text(kx_tg_in_t c);
    string s;
    if (!c.rst_n) s = "rst ";
    else s = "";
    if (c.req_valid)
      s = {s, $sformatf("req t%0d ftq %02h pc %09h v%b off %02h h%0d/%0d ", c.req_thread,
                        c.req_ftq, c.req_pc, c.req_slot_valid, c.req_slot_off,
                        c.req_hist_count, c.req_hist_dir)};
    if (c.cmt_valid)
      s = {s, $sformatf("cmt t%0d ftq %02h pc %09h v%b off %02h taken %b ", c.cmt_thread,
                        c.cmt_ftq, c.cmt_pc, c.cmt_slot_valid, c.cmt_slot_off, c.cmt_taken)};
    for (int t = 0; t < 2; t++)
      if (c.rdr_valid[t]) s = {s, $sformatf("rdr t%0d ftq %02h ", t, c.rdr_ftq[7*t+:7])};
    if (c.apb_psel)
      s = {s, $sformatf("apb %s%s %03h %08h ", c.apb_penable ? "access " : "setup ",
                        c.apb_pwrite ? "wr" : "rd", c.apb_paddr, c.apb_pwdata)};
    if (s == "") s = "idle";
    return s;
  endfunction

  function automatic string out_text(kx_tg_out_t o);
    string s = $sformatf("ready %b", o.req_ready);
    if (o.rsp_valid)
      s = {s, $sformatf(" rsp t%0d ftq %02h dir %b conf %h prov %0d/%0d alt %b", o.rsp_thread,
                        o.rsp_ftq, o.rsp_dir, o.rsp_conf, o.rsp_provider[2:0],
                        o.rsp_provider[5:3], o.rsp_alt)};
    if (o.proto != 0) s = {s, " proto ", proto_list(int'(o.proto))};
    return s;
  endfunction

  // --------------------------------------------------------------------------
  // Driver
  // --------------------------------------------------------------------------

  class kx_tg_driver;
    virtual kx_tg_bus bus;

    function new(virtual kx_tg_bus b);
      bus = b;
    endfunction

    function void drive(kx_tg_in_t c);
      bus.rst_n            = c.rst_n;
      bus.s_req_valid      = c.req_valid;
      bus.s_req_thread     = c.req_thread;
      bus.s_req_ftq        = c.req_ftq;
      bus.s_req_pc         = c.req_pc;
      bus.s_req_slot_valid = c.req_slot_valid;
      bus.s_req_slot_off   = c.req_slot_off;
      bus.s_req_hist_count = c.req_hist_count;
      bus.s_req_hist_dir   = c.req_hist_dir;
      bus.s_cmt_valid      = c.cmt_valid;
      bus.s_cmt_thread     = c.cmt_thread;
      bus.s_cmt_ftq        = c.cmt_ftq;
      bus.s_cmt_pc         = c.cmt_pc;
      bus.s_cmt_slot_valid = c.cmt_slot_valid;
      bus.s_cmt_slot_off   = c.cmt_slot_off;
      bus.s_cmt_taken      = c.cmt_taken;
      bus.s_rdr_valid      = c.rdr_valid;
      bus.s_rdr_ftq        = c.rdr_ftq;
      bus.s_apb_psel       = c.apb_psel;
      bus.s_apb_penable    = c.apb_penable;
      bus.s_apb_pwrite     = c.apb_pwrite;
      bus.s_apb_paddr      = c.apb_paddr;
      bus.s_apb_pwdata     = c.apb_pwdata;
      bus.s_apb_pstrb      = c.apb_pstrb;
      bus.s_apb_pprot      = c.apb_pprot;
    endfunction

    function kx_tg_out_t sample();
      kx_tg_out_t o;
      o.req_ready    = bus.s_req_ready;
      o.rsp_valid    = bus.m_rsp_valid;
      o.rsp_thread   = bus.m_rsp_thread;
      o.rsp_ftq      = bus.m_rsp_ftq;
      o.rsp_dir      = bus.m_rsp_dir;
      o.rsp_conf     = bus.m_rsp_conf;
      o.rsp_provider = bus.m_rsp_provider;
      o.rsp_alt      = bus.m_rsp_alt;
      o.apb_pready   = bus.s_apb_pready;
      o.apb_prdata   = bus.s_apb_prdata;
      o.apb_pslverr  = bus.s_apb_pslverr;
      o.proto        = bus.proto_flag;
      return o;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Scoreboard
  // --------------------------------------------------------------------------

  class kx_tg_scoreboard;
    bit        armed;
    bit        model_only;
    bit        trace;
    int        announced;
    int        allowed;
    int        raised;
    int        errors;
    string     first_error;
    longint    trail_cycle [$];
    kx_tg_in_t trail_in [$];
    kx_tg_out_t trail_out [$];

    localparam int TRAIL = 6;

    function new();
      armed      = 1'b0;
      model_only = 1'b0;
      trace      = $test$plusargs("trace");
      announced  = 0;
      allowed    = 0;
      raised     = 0;
      errors     = 0;
    endfunction

    function kx_tg_out_t model(kx_tg_in_t c);
      kx_tg_out_t e;
      int ready, valid, thread, ftq, dir, conf, provider, alt, prdata, pslverr;
      kx_tg_model_cycle(c.rst_n, c.req_valid, c.req_thread, c.req_ftq, longint'(c.req_pc),
                        c.req_slot_valid, c.req_slot_off, c.req_hist_count, c.req_hist_dir,
                        c.cmt_valid, c.cmt_thread, c.cmt_ftq, longint'(c.cmt_pc),
                        c.cmt_slot_valid, c.cmt_slot_off, c.cmt_taken, c.rdr_valid, c.rdr_ftq,
                        c.apb_psel, c.apb_penable, c.apb_pwrite, c.apb_paddr, c.apb_pwdata,
                        ready, valid, thread, ftq, dir, conf, provider, alt, prdata, pslverr);
      e.req_ready    = ready[1:0];
      e.rsp_valid    = valid[0];
      e.rsp_thread   = thread[0];
      e.rsp_ftq      = ftq[6:0];
      e.rsp_dir      = dir[1:0];
      e.rsp_conf     = conf[3:0];
      e.rsp_provider = provider[5:0];
      e.rsp_alt      = alt[1:0];
      e.apb_pready   = 1'b1;
      e.apb_prdata   = prdata;
      e.apb_pslverr  = pslverr[0];
      e.proto        = kx_tg_model_protocol();
      return e;
    endfunction

    function void mismatch(longint now, string what, string expected, string seen);
      errors++;
      if (errors > 1) return;
      first_error = $sformatf("cycle %0d %s expected %s seen %s", now, what, expected, seen);
      $display("[%0d] MISMATCH %s: expected %s, seen %s", now, what, expected, seen);
      foreach (trail_in[i])
        $display("  [%0d] %s -> %s", trail_cycle[i], in_text(trail_in[i]), out_text(trail_out[i]));
    endfunction

    function void field(longint now, string what, longint expected, longint seen);
      if (expected != seen)
        mismatch(now, what, $sformatf("%0h", expected), $sformatf("%0h", seen));
    endfunction

    // Compares every output of one cycle and returns the model's outputs
    function kx_tg_out_t check(longint now, kx_tg_in_t c, kx_tg_out_t s);
      kx_tg_out_t e;
      int         flags;

      e = model(c);
      if (trace) $display("[%0d] %s -> %s", now, in_text(c), out_text(e));
      trail_cycle.push_back(now);
      trail_in.push_back(c);
      trail_out.push_back(e);
      if (trail_in.size() > TRAIL) begin
        void'(trail_cycle.pop_front());
        void'(trail_in.pop_front());
        void'(trail_out.pop_front());
      end

      flags = int'(e.proto) | (model_only ? 0 : int'(s.proto));
      if (armed) raised |= int'(e.proto);
      if (armed && (flags & ~allowed) != 0)
        mismatch(now, "protocol flag", $sformatf("none of %s", proto_list(flags & ~allowed)),
                 $sformatf("model %s design %s", proto_list(int'(e.proto)),
                           proto_list(int'(s.proto))));

      if (!armed || model_only) return e;

      field(now, "s_req_ready", e.req_ready, s.req_ready);
      field(now, "m_rsp_valid", e.rsp_valid, s.rsp_valid);
      if (e.rsp_valid) begin
        field(now, "m_rsp_thread", e.rsp_thread, s.rsp_thread);
        field(now, "m_rsp_ftq", e.rsp_ftq, s.rsp_ftq);
        field(now, "m_rsp_dir", e.rsp_dir, s.rsp_dir);
        field(now, "m_rsp_conf", e.rsp_conf, s.rsp_conf);
        field(now, "m_rsp_provider", e.rsp_provider, s.rsp_provider);
        field(now, "m_rsp_alt", e.rsp_alt, s.rsp_alt);
      end else begin
        field(now, "idle response fields", 0,
              {s.rsp_thread, s.rsp_ftq, s.rsp_dir, s.rsp_conf, s.rsp_provider, s.rsp_alt});
        field(now, "idle response fields of the model", 0,
              {e.rsp_thread, e.rsp_ftq, e.rsp_dir, e.rsp_conf, e.rsp_provider, e.rsp_alt});
      end
      field(now, "s_apb_pready", 1, s.apb_pready);
      if (c.apb_psel && c.apb_penable) begin
        field(now, $sformatf("s_apb_prdata at %03h", c.apb_paddr), e.apb_prdata, s.apb_prdata);
        field(now, $sformatf("s_apb_pslverr at %03h", c.apb_paddr), e.apb_pslverr,
              s.apb_pslverr);
      end
      field(now, "proto_flag", e.proto, s.proto);
      return e;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Front-end state
  // --------------------------------------------------------------------------

  // The blocks in flight of each thread in program order, kept from the
  // inputs and the model's outputs, so that the stimulus stays legal
  // whatever the design does.
  class kx_tg_front;
    typedef struct {
      int     thread;
      int     ftq;
      longint due;
    } kx_tg_due_t;

    int           depth;
    int           buffer_bits;
    int           head [2];
    kx_tg_block_t fq [2][$];
    kx_tg_block_t by_ptr [2][128];
    int           next_ftq [2];
    int           carry_count [2];
    int           carry_dir [2];
    longint       last_rdr [2];
    longint       prev_rdr [2];
    longint       since_reset;
    kx_tg_due_t   due [$];

    // Events of the last update
    bit           accepted;
    kx_tg_block_t accepted_block;
    bit           responded;
    kx_tg_block_t responded_block;
    bit [1:0]     rdr_taken;
    bit           committed;
    kx_tg_block_t committed_block;
    bit           commit_found;

    int           errors;
    string        first_error;

    function new(int d, int hist_w);
      depth       = d;
      buffer_bits = 1 << hist_w;
      errors      = 0;
      reset();
    endfunction

    function void reset();
      for (int t = 0; t < 2; t++) begin
        fq[t].delete();
        next_ftq[t]    = 0;
        head[t]        = 0;
        carry_count[t] = 0;
        carry_dir[t]   = 0;
        last_rdr[t]    = -100;
        prev_rdr[t]    = -100;
      end
      due.delete();
      since_reset = -1;
    endfunction

    function int ptr_next(int p);
      int index = p & 63;
      int wrap  = (p >> 6) & 1;
      index++;
      if (index >= depth) begin
        index = 0;
        wrap  = wrap ^ 1;
      end
      return (wrap << 6) | index;
    endfunction

    function void spec_error(longint now, string text);
      errors++;
      if (errors == 1) first_error = $sformatf("cycle %0d %s", now, text);
      $display("[%0d] SPEC %s", now, text);
    endfunction

    function int find(int t, int ftq);
      foreach (fq[t][i]) if (fq[t][i].ftq == ftq) return i;
      return -1;
    endfunction

    // Cycles r + 1 and r + 2 of a redirect of the thread
    function bit in_repair(longint now, int t);
      longint last = now - last_rdr[t];
      longint prev = now - prev_rdr[t];
      return last == 1 || last == 2 || prev == 1 || prev == 2;
    endfunction

    function int in_flight(int t);
      return fq[t].size();
    endfunction

    function void update(longint now, kx_tg_in_t c, kx_tg_out_t e, kx_tg_block_t offered);
      accepted     = 1'b0;
      responded    = 1'b0;
      rdr_taken    = 2'b00;
      committed    = 1'b0;
      commit_found = 1'b0;
      if (!c.rst_n) begin
        reset();
        return;
      end
      since_reset++;

      // Ready rules of the model against the repair windows
      if (since_reset == 0 && e.req_ready != 0) spec_error(now, "ready high in cycle 0");
      for (int t = 0; t < 2; t++) begin
        if (since_reset > 0 && in_repair(now, t) && e.req_ready[t])
          spec_error(now, $sformatf("ready of thread %0d high in its repair", t));
        if (since_reset > 0 && !e.req_ready[t] && !in_repair(now, t) && e.req_ready[1-t])
          spec_error(now, $sformatf("ready of thread %0d alone low outside a repair", t));
      end

      // Response of the cycle
      begin
        int k = -1;
        foreach (due[i]) if (due[i].due == now) k = i;
        if (e.rsp_valid) begin
          if (k < 0 || due[k].thread != e.rsp_thread || due[k].ftq != e.rsp_ftq)
            spec_error(now, $sformatf("response t%0d ftq %02h not two cycles after a live request",
                                      e.rsp_thread, e.rsp_ftq));
          else begin
            int j = find(e.rsp_thread, e.rsp_ftq);
            kx_tg_block_t b;
            b = by_ptr[e.rsp_thread][e.rsp_ftq];
            b.responded    = now;
            b.rsp_dir      = e.rsp_dir;
            b.rsp_conf     = e.rsp_conf;
            b.rsp_provider = e.rsp_provider;
            b.rsp_alt      = e.rsp_alt;
            by_ptr[e.rsp_thread][e.rsp_ftq] = b;
            if (j >= 0 && fq[e.rsp_thread][j].accepted == now - 2) fq[e.rsp_thread][j] = b;
            responded       = 1'b1;
            responded_block = b;
          end
        end else if (k >= 0)
          spec_error(now, $sformatf("no response for t%0d ftq %02h accepted two cycles before",
                                    due[k].thread, due[k].ftq));
        if (k >= 0) due.delete(k);
      end

      // Cycle 0 ignores requests, commits and redirects
      if (since_reset == 0) return;

      // Request of the cycle
      if (c.req_valid && e.req_ready[c.req_thread]) begin
        kx_tg_block_t b;
        int           t;
        b            = offered;
        t            = c.req_thread;
        b.thread     = t;
        b.ftq        = c.req_ftq;
        b.pc         = c.req_pc;
        b.slot_valid = c.req_slot_valid;
        b.slot_off   = c.req_slot_off;
        b.hist_count = c.req_hist_count;
        b.hist_dir   = c.req_hist_dir;
        b.accepted   = now;
        b.responded  = -1;
        b.redirected = 1'b0;
        b.rsp_dir    = 0;
        b.rsp_conf   = 0;
        b.rsp_provider = 0;
        b.rsp_alt    = 0;
        head[t]      = (head[t] + (c.req_hist_count == 3 ? 2 : int'(c.req_hist_count))) % buffer_bits;
        b.head_after = head[t];
        fq[t].push_back(b);
        by_ptr[t][c.req_ftq] = b;
        due.push_back('{thread: t, ftq: c.req_ftq, due: now + 2});
        next_ftq[t] = ptr_next(c.req_ftq);
        block_bits(b.slot_valid, b.guess, carry_count[t], carry_dir[t]);
        accepted       = 1'b1;
        accepted_block = b;
      end

      // Redirects, after the request of the cycle
      for (int t = 0; t < 2; t++) begin
        int point;
        int ftq;
        if (!c.rdr_valid[t]) continue;
        rdr_taken[t] = 1'b1;
        ftq = c.rdr_ftq[7*t+:7];
        prev_rdr[t] = last_rdr[t];
        last_rdr[t] = now;
        for (int i = due.size() - 1; i >= 0; i--)
          if (due[i].thread == t && due[i].due > now) due.delete(i);
        point = -1;
        foreach (fq[t][i])
          if (fq[t][i].ftq == ftq && fq[t][i].accepted <= now - 2) point = i;
        if (point >= 0) begin
          while (fq[t].size() > point + 1) void'(fq[t].pop_back());
          fq[t][point].redirected = 1'b1;
          by_ptr[t][ftq].redirected = 1'b1;
          next_ftq[t] = ptr_next(ftq);
          head[t]     = fq[t][point].head_after;
          block_bits(fq[t][point].slot_valid, fq[t][point].taken, carry_count[t], carry_dir[t]);
        end else begin
          while (fq[t].size() > 0 && fq[t][$].accepted >= now - 1) void'(fq[t].pop_back());
        end
      end

      // Commit
      if (c.cmt_valid) begin
        int t = c.cmt_thread;
        int j = find(t, c.cmt_ftq);
        committed = 1'b1;
        if (j >= 0) begin
          committed_block = fq[t][j];
          commit_found    = 1'b1;
          fq[t].delete(j);
        end else committed_block = by_ptr[t][c.cmt_ftq];
        committed_block.taken = c.cmt_taken;
      end
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------

  class kx_tg_cover;
    int provider;
    int alt;
    int dir;
    int conf;
    int rdr_stage;
    int rdr_kind;
    int ready_case;
    int proto;
    int apb_reg;
    int apb_kind;
    int cmt_case;
    int depth_case;

    // Provider and alternate as 2 * provider + alt, since the base table
    // never defers
    covergroup cg_slot;
      cp_provider : coverpoint provider { bins base = {0}; bins t1 = {1}; bins t2 = {2};
                                          bins t3 = {3}; bins t4 = {4}; }
      cp_alt      : coverpoint alt { bins provider_decides = {0}; bins alt_decides = {1}; }
      cp_dir      : coverpoint dir { bins not_taken = {0}; bins taken = {1}; }
      cp_conf     : coverpoint conf { bins c0 = {0}; bins c1 = {1}; bins c2 = {2}; bins c3 = {3}; }
      cp_decides  : coverpoint 2 * provider + alt {
        bins t1_provider = {2}; bins t1_alt = {3}; bins t2_provider = {4}; bins t2_alt = {5};
        bins t3_provider = {6}; bins t3_alt = {7}; bins t4_provider = {8}; bins t4_alt = {9};
      }
    endgroup

    // Point stage: 0 in its response cycle, 1 one to three cycles after it,
    // 2 older, 3 the oldest block in flight
    covergroup cg_redirect;
      cp_stage : coverpoint rdr_stage { bins response_cycle = {0}; bins recent = {1};
                                        bins old = {2}; bins oldest = {3}; }
      cp_kind  : coverpoint rdr_kind { bins single = {0}; bins both_threads = {1};
                                       bins in_repair = {2}; bins with_commit = {3};
                                       bins full_ftq = {4}; }
    endgroup

    covergroup cg_ready;
      cp_case : coverpoint ready_case { bins repair_one = {1}; bins repair_both = {2};
                                        bins stall = {3}; bins stall_beside_repair = {4}; }
    endgroup

    covergroup cg_proto;
      cp_flag : coverpoint proto { bins hist_count = {0}; bins req_index = {1};
                                   bins req_live = {2}; bins rdr_point = {3};
                                   bins cmt_record = {4}; bins cmt_fields = {5};
                                   bins slot_off = {6}; }
    endgroup

    covergroup cg_apb;
      cp_reg  : coverpoint apb_reg { bins id = {0}; bins ctrl = {1}; bins status = {2};
                                     bins use_alt = {3}; bins prov = {4}; bins counter = {5};
                                     bins unmapped = {6}; }
      cp_kind : coverpoint apb_kind { bins read = {0}; bins write = {1}; }
      x_reg_kind : cross cp_reg, cp_kind;
    endgroup

    // Commit: 1 one live slot, 2 two live slots, 3 a wrong direction, 4 in
    // the response cycle of its own record, 5 with a redirect of its thread
    covergroup cg_commit;
      cp_case : coverpoint cmt_case { bins one_slot = {1}; bins two_slots = {2};
                                      bins mispredicted = {3}; bins with_response = {4};
                                      bins with_redirect = {5}; }
    endgroup

    covergroup cg_depth;
      cp_depth : coverpoint depth_case { bins empty = {0}; bins half = {1}; bins full = {2}; }
    endgroup

    function new();
      cg_slot     = new();
      cg_redirect = new();
      cg_ready    = new();
      cg_proto    = new();
      cg_apb      = new();
      cg_commit   = new();
      cg_depth    = new();
    endfunction

    function void sample_cycle(longint now, kx_tg_in_t c, kx_tg_out_t e, kx_tg_front f,
                               bit [1:0] repair);
      if (!c.rst_n || f.since_reset <= 0) return;

      if (e.rsp_valid)
        for (int s = 0; s < 2; s++) begin
          if (!f.by_ptr[e.rsp_thread][e.rsp_ftq].slot_valid[s]) continue;
          provider = e.rsp_provider[3*s+:3];
          alt      = e.rsp_alt[s];
          dir      = e.rsp_dir[s];
          conf     = e.rsp_conf[2*s+:2];
          cg_slot.sample();
        end

      if (repair != 0 || e.req_ready != 2'b11) begin
        bit stall = (!e.req_ready[0] && !repair[0]) || (!e.req_ready[1] && !repair[1]);
        if (stall) ready_case = repair != 0 ? 4 : 3;
        else ready_case = repair == 2'b11 ? 2 : 1;
        cg_ready.sample();
      end

      for (int k = 0; k < PROTO_FLAGS; k++)
        if (e.proto[k]) begin
          proto = k;
          cg_proto.sample();
        end

      if (c.apb_psel && c.apb_penable) begin
        int a = c.apb_paddr & 'hFFC;
        if (!reg_mapped(a)) apb_reg = 6;
        else if (a >= REG_THREAD) apb_reg = 5;
        else if (a >= REG_PROV) apb_reg = 4;
        else apb_reg = a >> 2;
        apb_kind = c.apb_pwrite;
        cg_apb.sample();
      end

      for (int t = 0; t < 2; t++) begin
        int n = f.in_flight(t);
        depth_case = n == 0 ? 0 : (n >= f.depth ? 2 : 1);
        cg_depth.sample();
      end
    endfunction

    function void sample_redirect(int stage, int kind);
      rdr_stage = stage;
      rdr_kind  = kind;
      cg_redirect.sample();
    endfunction

    function void sample_commit(int what);
      cmt_case = what;
      cg_commit.sample();
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Bench
  // --------------------------------------------------------------------------

  class kx_tg_bench;
    virtual kx_tg_bus bus;
    kx_tg_size_t      size;
    kx_tg_driver      drv;
    kx_tg_scoreboard  sb;
    kx_tg_front       front;
    kx_tg_cover       cov;

    string            test_name;
    string            name;
    int unsigned      seed;
    longint           now;
    bit               rst_n;
    longint           length;

    // Inputs of the next cycle, set by tests before step()
    kx_tg_in_t        cy;
    kx_tg_block_t     offered;
    kx_tg_out_t       exp;
    kx_tg_out_t       seen;
    bit [1:0]         ready_start;

    // Register port, and one access placed in a given cycle
    longint           sched_at;
    kx_tg_apb_t       sched_op;
    int unsigned      sched_value;
    kx_tg_apb_t       apb_q [$];
    kx_tg_apb_t       apb_cur;
    int               apb_phase;
    bit [3:0]         apb_strb;
    bit [2:0]         apb_prot;
    int unsigned      apb_rdata;
    bit               apb_err;
    int               apb_done;

    // Random traffic, rates per mille per cycle
    bit               traffic;
    bit               replay;
    int               p_req;
    int               p_cmt;
    int               p_rdr;
    int               p_fix;
    int               p_miss;
    int               p_apb;
    int               p_write;
    int               p_en_off;
    int               p_clr;
    int               p_reset;
    int               p_hist_any;
    int               p_slot_none;
    int               cmt_delay_max;
    int               cmt_delay_long;
    bit               ready_aware;
    bit               thread_on [2];
    int               hold_commits;
    kx_tg_block_t     offer [2];
    bit               offer_valid [2];
    bit [33:0]        pool [2][$];
    int               prog_pos [2];
    int               prog_len;
    int               p_jump;
    int               pattern [bit [35:0]];
    int               reset_left;

    // Scenario checks of directed tests
    int               scenario_errors;
    string            scenario_first;

    // Activity of the run
    longint           n_req;
    longint           n_rsp;
    longint           n_cmt;
    longint           n_rdr;
    longint           n_stall;
    longint           n_tagged;
    longint           n_alt;
    longint           n_apb;

    function new(virtual kx_tg_bus b, kx_tg_size_t s, string t, int unsigned sd);
      bus       = b;
      size      = s;
      test_name = t;
      seed      = sd;
      name      = t;
      run_name  = name;
      rng_seed(sd);
      drv   = new(b);
      sb    = new();
      front = new(s.ftq_depth, s.hist_w);
      cov   = new();
      now   = 0;
      rst_n = 1'b0;
      length = 20000;
      apb_phase = 0;
      apb_done  = 0;
      sched_at  = -10;
      scenario_errors = 0;
      traffic = 1'b0;
      replay  = 1'b0;
      default_traffic();
      cy      = '{default: 0};
      offered = '{default: 0};
    endfunction

    function void default_traffic();
      p_req          = 700;
      p_cmt          = 600;
      p_rdr          = 15;
      p_fix          = 250;
      p_miss         = 80;
      p_apb          = 20;
      p_write        = 150;
      p_en_off       = 0;
      p_clr          = 0;
      p_reset        = 0;
      p_hist_any     = 20;
      p_slot_none    = 50;
      p_jump         = 100;
      prog_len       = 12;
      cmt_delay_max  = 12;
      cmt_delay_long = 20;
      ready_aware    = 1'b0;
      hold_commits   = 0;
      reset_left     = 0;
      for (int t = 0; t < 2; t++) begin
        thread_on[t]   = 1'b1;
        offer_valid[t] = 1'b0;
      end
    endfunction

    // ------------------------------------------------------------------------
    // Verdict
    // ------------------------------------------------------------------------

    function void expect_that(bit condition, string text);
      if (condition) return;
      scenario_errors++;
      if (scenario_errors == 1) scenario_first = $sformatf("cycle %0d %s", now, text);
      $display("[%0d] SCENARIO %s", now, text);
    endfunction

    // An announced flag must be raised, an allowed one may be
    function void allow(int flag);
      if (sb.allowed[flag]) return;
      sb.allowed |= 1 << flag;
      $display("EXPECT_PROTOCOL %s", proto_name(flag));
    endfunction

    function void announce(int flag);
      allow(flag);
      sb.announced |= 1 << flag;
    endfunction

    function void verdict(bit pass, string reason);
      if (verdict_done) return;
      verdict_done = 1'b1;
      if (pass) $display("PASS %s", name);
      else $display("FAIL %s %s", name, reason);
      $finish;
    endfunction

    function string failure();
      if (sb.errors > 0) return sb.first_error;
      if (front.errors > 0) return {"model against the specification: ", front.first_error};
      if (scenario_errors > 0) return {"scenario: ", scenario_first};
      return "";
    endfunction

    task finish_test();
      int missing;
      idle(6);
      $display("ACTIVITY %s cycles %0d requests %0d responses %0d tagged %0d alternate %0d commits %0d redirects %0d stalls %0d register %0d",
               name, now, n_req, n_rsp, n_tagged, n_alt, n_cmt, n_rdr, n_stall, n_apb);
      missing = sb.announced & ~sb.raised;
      if (failure() != "") verdict(1'b0, failure());
      else if (missing != 0)
        verdict(1'b0, $sformatf("announced protocol flag %s never raised", proto_list(missing)));
      else if (sb.model_only) verdict(1'b0, "model only run, the design was not compared");
      else verdict(1'b1, "");
    endtask

    // ------------------------------------------------------------------------
    // One clock cycle
    // ------------------------------------------------------------------------

    task step();
      kx_tg_in_t c;
      bit [1:0]  repair;

      ready_start = bus.s_req_ready;
      if (rst_n) begin
`ifdef KX_TG_TB_REPLAY
        if (replay) replay_cycle();
`endif
        if (traffic) gen_traffic();
      end
      if (now == sched_at - 1) stage_setup(sched_op.addr, sched_op.write, sched_op.data);
      if (now == sched_at) begin
        stage_setup(sched_op.addr, sched_op.write, sched_op.data);
        cy.apb_penable = 1'b1;
      end
      apb_engine();
      cy.rst_n = rst_n;
      c = cy;
      drv.drive(c);
      #2;
      seen = drv.sample();
      exp  = sb.check(now, c, seen);
      for (int t = 0; t < 2; t++) repair[t] = front.in_repair(now, t);
      front.update(now, c, exp, offered);
      cov.sample_cycle(now, c, exp, front, repair);
      if (c.rst_n && c.cmt_valid && front.commit_found) begin
        kx_tg_block_t b = front.committed_block;
        bit [1:0] live = live_slots(c.cmt_slot_valid, c.cmt_taken);
        if (live[1] && live[0]) cov.sample_commit(2);
        else if (live != 0) cov.sample_commit(1);
        if (live != 0 && (b.rsp_dir & live) != (c.cmt_taken & live)) cov.sample_commit(3);
        if (c.rdr_valid[c.cmt_thread]) cov.sample_commit(5);
      end
      if (c.rst_n && c.cmt_valid && exp.rsp_valid && exp.rsp_thread == c.cmt_thread &&
          exp.rsp_ftq == c.cmt_ftq)
        cov.sample_commit(4);
      if (c.rst_n) begin
        n_req += front.accepted;
        n_cmt += front.committed;
        n_rdr += $countones(front.rdr_taken);
        n_apb += c.apb_psel && c.apb_penable;
        if (front.since_reset > 0 &&
            ((!exp.req_ready[0] && !repair[0]) || (!exp.req_ready[1] && !repair[1])))
          n_stall++;
        if (front.responded) begin
          n_rsp++;
          for (int s = 0; s < 2; s++) begin
            n_tagged += exp.rsp_provider[3*s+:3] != 0;
            n_alt    += exp.rsp_alt[s];
          end
        end
      end
      apb_after(c);
      if (now == sched_at) sched_value = exp.apb_prdata;
      if (traffic) traffic_after(c);
      if (!c.rst_n) sb.armed = 1'b1;
      if (sb.errors + front.errors + scenario_errors > 0) verdict(1'b0, failure());

      cy      = '{default: 0};
      offered = '{default: 0};
      @(posedge bus.clk);
      #1;
      now++;
    endtask

    task idle(int n);
      repeat (n) step();
    endtask

    // ------------------------------------------------------------------------
    // Reset
    // ------------------------------------------------------------------------

    // Inputs in reset are random, because the block must ignore them. The
    // register port keeps to the APB phases, each setup phase followed by
    // its access phase, and no setup phase is left open at the end.
    kx_tg_apb_t noise_apb = '{write: 0, addr: -1, data: 0};

    function void reset_noise(bit last = 1'b0);
      cy.req_valid      = rnd(2);
      cy.req_thread     = rnd(2);
      cy.req_ftq        = rnd(128);
      cy.req_pc         = {rnd32(), rnd32()};
      cy.req_slot_valid = rnd(4);
      cy.req_slot_off   = rnd(256);
      cy.req_hist_count = rnd(4);
      cy.req_hist_dir   = rnd(2);
      cy.cmt_valid      = rnd(2);
      cy.cmt_thread     = rnd(2);
      cy.cmt_ftq        = rnd(128);
      cy.cmt_pc         = {rnd32(), rnd32()};
      cy.cmt_slot_valid = rnd(4);
      cy.cmt_slot_off   = rnd(256);
      cy.cmt_taken      = rnd(4);
      cy.rdr_valid      = rnd(4);
      cy.rdr_ftq        = rnd32();
      if (noise_apb.addr >= 0) begin
        cy.apb_psel    = 1'b1;
        cy.apb_penable = 1'b1;
        cy.apb_pwrite  = noise_apb.write;
        cy.apb_paddr   = noise_apb.addr;
        cy.apb_pwdata  = noise_apb.data;
        noise_apb.addr = -1;
      end else if (!last && chance(500)) begin
        noise_apb      = '{write: rnd(2), addr: rnd(4096), data: rnd32()};
        cy.apb_psel    = 1'b1;
        cy.apb_pwrite  = noise_apb.write;
        cy.apb_paddr   = noise_apb.addr;
        cy.apb_pwdata  = noise_apb.data;
      end
    endfunction

    task reset_dut(int cycles, bit noise = 1'b1);
      if (apb_phase == 1) noise_apb = apb_cur;
      rst_n = 1'b0;
      for (int i = 0; i < cycles; i++) begin
        if (noise || noise_apb.addr >= 0) reset_noise(i == cycles - 1);
        step();
      end
      rst_n = 1'b1;
      for (int t = 0; t < 2; t++) offer_valid[t] = 1'b0;
      apb_q.delete();
    endtask

    // ------------------------------------------------------------------------
    // Register port
    // ------------------------------------------------------------------------

    function void apb_engine();
      if (!rst_n) begin
        apb_phase = 0;
        return;
      end
      if (apb_phase == 0 && apb_q.size() > 0 && !cy.apb_psel) begin
        apb_cur   = apb_q.pop_front();
        apb_phase = 1;
        apb_strb  = rnd(16);
        apb_prot  = rnd(8);
      end
      if (apb_phase != 0) begin
        cy.apb_psel    = 1'b1;
        cy.apb_penable = apb_phase == 2;
        cy.apb_pwrite  = apb_cur.write;
        cy.apb_paddr   = apb_cur.addr;
        cy.apb_pwdata  = apb_cur.data;
        cy.apb_pstrb   = apb_strb;
        cy.apb_pprot   = apb_prot;
      end
    endfunction

    function void apb_after(kx_tg_in_t c);
      if (!c.rst_n) return;
      if (apb_phase == 1) apb_phase = 2;
      else if (apb_phase == 2) begin
        apb_phase = 0;
        apb_rdata = exp.apb_prdata;
        apb_err   = exp.apb_pslverr;
        apb_done++;
      end
    endfunction

    task reg_access(bit write, int addr, int unsigned data, output int unsigned rdata,
                    output bit err);
      int mark = apb_done;
      apb_q.push_back('{write: write, addr: addr, data: data});
      while (apb_done == mark) step();
      rdata = apb_rdata;
      err   = apb_err;
    endtask

    task reg_read(int addr, output int unsigned data);
      bit err;
      reg_access(1'b0, addr, 0, data, err);
      expect_that(err == !reg_mapped(addr), $sformatf("read of %03h pslverr %0d", addr, err));
    endtask

    task reg_write(int addr, int unsigned data);
      int unsigned rdata;
      bit err;
      reg_access(1'b1, addr, data, rdata, err);
      expect_that(err == !reg_mapped(addr), $sformatf("write of %03h pslverr %0d", addr, err));
    endtask

    // An access whose access phase falls in cycle at, staged by step()
    function void access_at(longint at, bit write, int addr, int unsigned data = 0);
      sched_at = at;
      sched_op = '{write: write, addr: addr, data: data};
    endfunction

    // Read data of the model for the access phase staged in cy this cycle
    function void stage_read(int addr);
      cy.apb_psel    = 1'b1;
      cy.apb_penable = 1'b1;
      cy.apb_pwrite  = 1'b0;
      cy.apb_paddr   = addr;
    endfunction

    function void stage_write(int addr, int unsigned data);
      cy.apb_psel    = 1'b1;
      cy.apb_penable = 1'b1;
      cy.apb_pwrite  = 1'b1;
      cy.apb_paddr   = addr;
      cy.apb_pwdata  = data;
    endfunction

    function void stage_setup(int addr, bit write, int unsigned data = 0);
      cy.apb_psel    = 1'b1;
      cy.apb_penable = 1'b0;
      cy.apb_pwrite  = write;
      cy.apb_paddr   = addr;
      cy.apb_pwdata  = data;
    endfunction

    // ------------------------------------------------------------------------
    // Requests, commits and redirects
    // ------------------------------------------------------------------------

    function void stage_req(int t, bit [33:0] pc, bit [1:0] valid, bit [7:0] off,
                            int count, int dir, int ftq = -1);
      cy.req_valid      = 1'b1;
      cy.req_thread     = t;
      cy.req_ftq        = ftq < 0 ? front.next_ftq[t] : ftq;
      cy.req_pc         = pc;
      cy.req_slot_valid = valid;
      cy.req_slot_off   = off;
      cy.req_hist_count = count;
      cy.req_hist_dir   = dir;
      offered           = '{default: 0};
    endfunction

    function void stage_block(kx_tg_block_t b);
      int count = front.carry_count[b.thread];
      int dir   = front.carry_dir[b.thread];
      if (chance(p_hist_any)) begin
        count = rnd(3);
        dir   = rnd(2);
      end else if (count == 0) dir = rnd(2);
      stage_req(b.thread, b.pc, b.slot_valid, b.slot_off, count, dir);
      offered = b;
    endfunction

    // Holds the request until it is accepted
    task send(int t, bit [33:0] pc, bit [1:0] valid, bit [7:0] off, int count, int dir,
              output int ftq, input int limit = 400);
      for (int i = 0; i < limit; i++) begin
        stage_req(t, pc, valid, off, count, dir);
        step();
        if (front.accepted && front.accepted_block.thread == t) begin
          ftq = front.accepted_block.ftq;
          return;
        end
      end
      expect_that(1'b0, $sformatf("request of thread %0d not accepted in %0d cycles", t, limit));
      verdict(1'b0, failure());
    endtask

    // The same with a given FTQ pointer, for protocol errors
    task send_at(int t, bit [33:0] pc, bit [1:0] valid, bit [7:0] off, int count, int dir,
                 int at, output int ftq);
      for (int i = 0; i < 400; i++) begin
        stage_req(t, pc, valid, off, count, dir, at);
        step();
        if (front.accepted && front.accepted_block.thread == t) begin
          ftq = at;
          return;
        end
      end
      expect_that(1'b0, $sformatf("request of thread %0d not accepted", t));
      verdict(1'b0, failure());
    endtask

    task wait_response(int t, int ftq, int limit = 20);
      for (int i = 0; i < limit; i++) begin
        if (front.by_ptr[t][ftq].responded >= front.by_ptr[t][ftq].accepted) return;
        step();
      end
      expect_that(1'b0, $sformatf("no response for thread %0d ftq %02h", t, ftq));
      verdict(1'b0, failure());
    endtask

    // Lookup with the history held, so that the folds do not move
    task look(int t, bit [33:0] pc, bit [1:0] valid, bit [7:0] off, output kx_tg_block_t b);
      int ftq;
      send(t, pc, valid, off, 0, 0, ftq);
      wait_response(t, ftq);
      b = front.by_ptr[t][ftq];
    endtask

    function void stage_cmt(int t, int ftq, bit [1:0] taken);
      kx_tg_block_t b = front.by_ptr[t][ftq];
      cy.cmt_valid      = 1'b1;
      cy.cmt_thread     = t;
      cy.cmt_ftq        = ftq;
      cy.cmt_pc         = b.pc;
      cy.cmt_slot_valid = b.slot_valid;
      cy.cmt_slot_off   = b.slot_off;
      cy.cmt_taken      = taken;
    endfunction

    function void stage_rdr(int t, int ftq);
      cy.rdr_valid[t]       = 1'b1;
      cy.rdr_ftq[7*t+:7]    = ftq;
    endfunction

    // Commits the oldest block of the thread once its response is out
    task retire(int t, bit [1:0] taken);
      kx_tg_block_t b;
      expect_that(front.fq[t].size() > 0, $sformatf("no block of thread %0d to commit", t));
      if (front.fq[t].size() == 0) return;
      b = front.fq[t][0];
      while (front.by_ptr[t][b.ftq].responded < 0 ||
             front.by_ptr[t][b.ftq].responded >= now) step();
      stage_cmt(t, b.ftq, taken);
      step();
    endtask

    // Commits every block of the thread with its own outcome
    task drain(int t);
      while (front.fq[t].size() > 0) retire(t, front.fq[t][0].taken);
    endtask

    task drain_all();
      drain(0);
      drain(1);
      idle(4);
    endtask

    // History bits through blocks without branches, which train nothing
    task push_history(int t, bit [63:0] bits, int count);
      int ftq;
      for (int i = 0; i < count; i++) begin
        if (front.fq[t].size() >= size.ftq_depth) retire(t, front.fq[t][0].taken);
        send(t, 34'h3_0000_0000 | (34'(i) << 4), 2'b00, 8'h00, 1, bits[i], ftq);
      end
    endtask

    // ------------------------------------------------------------------------
    // Hash aiming, with the thread's history as it stands
    // ------------------------------------------------------------------------

    function int index_of(int t, bit [33:0] pc, int off, int tbl);
      return kx_tg_model_hash(t, longint'(pc), off, tbl, 0, 0, 0);
    endfunction

    function int tag_of(int t, bit [33:0] pc, int off, int tbl);
      return kx_tg_model_hash(t, longint'(pc), off, tbl, 1, 0, 0);
    endfunction

    // A block address of thread t whose slot 0 at offset off lands on the
    // given entry of table tbl with another tag
    function bit [33:0] alias_pc(int t, int off, int tbl, int index, int tag, bit [33:0] from);
      for (int k = 1; k < 200000; k++) begin
        bit [33:0] pc = from ^ 34'(k);
        if (index_of(t, pc, off, tbl) == index && tag_of(t, pc, off, tbl) != tag) return pc;
      end
      expect_that(1'b0, $sformatf("no alias found for table %0d entry %0d", tbl, index));
      return from;
    endfunction

    function int entry(int tbl, int slot, int index, int fld);
      return kx_tg_model_entry(tbl, slot, index, fld);
    endfunction

    // Whether slot 0 of pc hits its own entry of table tbl now
    function bit hits(int t, bit [33:0] pc, int off, int tbl);
      int index = index_of(t, pc, off, tbl);
      return entry(tbl, 0, index, 0) != 0 && entry(tbl, 0, index, 1) == tag_of(t, pc, off, tbl);
    endfunction

    // ------------------------------------------------------------------------
    // Random traffic
    // ------------------------------------------------------------------------

    function void build_pool(int own, int shared);
      bit [33:0] common [$];
      for (int i = 0; i < shared; i++) common.push_back({rnd32(), rnd32()});
      for (int t = 0; t < 2; t++) begin
        pool[t].delete();
        for (int i = 0; i < own; i++) pool[t].push_back({rnd32(), rnd32()});
        foreach (common[i]) pool[t].push_back(common[i]);
      end
    endfunction

    // Outcome patterns per branch: biased, alternating, short loops, random
    function bit outcome(bit [33:0] pc, int slot);
      bit [35:0] key = {pc, 2'(slot)};
      int        kind = int'((pc ^ (pc >> 7) ^ (pc >> 19)) % 6 + slot) % 6;
      int        n;
      if (!pattern.exists(key)) pattern[key] = 0;
      n = pattern[key];
      pattern[key] = n + 1;
      case (kind)
        0: return 1'b1;
        1: return 1'b0;
        2: return n[0];
        3: return (n % 5) != 4;
        4: return (n % 3) == 0;
        default: return chance(600);
      endcase
    endfunction

    // Blocks mostly follow a fixed program of the first entries of the
    // pool, so that histories repeat and the tagged tables take part, with
    // a jump to any entry now and then
    function kx_tg_block_t new_block(int t);
      kx_tg_block_t b = '{default: 0};
      int           shape = rnd(1000);
      int           off0, off1;
      int           pos;
      if (chance(p_jump)) pos = rnd(pool[t].size());
      else pos = (prog_pos[t] + 1) % (prog_len < pool[t].size() ? prog_len : pool[t].size());
      prog_pos[t] = pos;
      b.thread = t;
      b.mark   = pos;
      b.pc     = pool[t][pos];
      if (shape < p_slot_none) b.slot_valid = 2'b00;
      else if (shape < 600) b.slot_valid = 2'b11;
      else if (shape < 850) b.slot_valid = 2'b01;
      else b.slot_valid = 2'b10;
      off0 = int'(b.pc[3:0]);
      off1 = (off0 + 1 + int'(b.pc[7:4] % 15)) % 16;
      b.slot_off = {4'(off1), 4'(off0)};
      for (int s = 0; s < 2; s++) begin
        b.taken[s] = b.slot_valid[s] ? outcome(b.pc, s) : 1'b0;
        b.guess[s] = chance(p_miss) ? !b.taken[s] : b.taken[s];
      end
      b.commit_delay = chance(100) ? rnd_range(1, cmt_delay_long) : rnd_range(1, cmt_delay_max);
      return b;
    endfunction

    function bit mispredicted(kx_tg_block_t b);
      int gc, gd, tc, td;
      block_bits(b.slot_valid, b.guess, gc, gd);
      block_bits(b.slot_valid, b.taken, tc, td);
      return gc != tc || gd != td;
    endfunction

    function bit can_commit(kx_tg_block_t b);
      kx_tg_block_t r = front.by_ptr[b.thread][b.ftq];
      if (r.responded < 0 || r.responded >= now) return 1'b0;
      if (mispredicted(b) && !r.redirected) return 1'b0;
      return now >= r.responded + b.commit_delay;
    endfunction

    // A point that has responded by this cycle, chosen by stage
    function int pick_point(int t, int stage, int skip_ftq);
      int cand [$];
      int p2 = -1;
      foreach (front.fq[t][i]) begin
        kx_tg_block_t b = front.fq[t][i];
        if (b.ftq == skip_ftq) continue;
        if (b.accepted == now - 2) p2 = i;
        if (front.by_ptr[t][b.ftq].responded >= 0 || b.accepted == now - 2) cand.push_back(i);
      end
      if (cand.size() == 0) return -1;
      case (stage)
        0: return p2 >= 0 ? p2 : cand[$];
        1: return cand[$];
        3: return cand[0];
        default: return cand[rnd(cand.size())];
      endcase
    endfunction

    function int point_stage(int t, int i);
      kx_tg_block_t b = front.fq[t][i];
      longint r;
      if (b.accepted == now - 2) return 0;
      if (i == 0) return 3;
      r = front.by_ptr[t][b.ftq].responded;
      return now - r <= 3 ? 1 : 2;
    endfunction

    function void gen_traffic();
      int skip [2];
      skip[0] = -1;
      skip[1] = -1;

      if (reset_left > 0) return;

      // Request, from a thread with room in its queue
      if (!cy.req_valid && chance(p_req)) begin
        int cand [$];
        for (int t = 0; t < 2; t++)
          if (thread_on[t] && front.fq[t].size() < size.ftq_depth) cand.push_back(t);
        if (ready_aware && cand.size() == 2 && ready_start != 2'b11 && ready_start != 2'b00)
          cand = '{ready_start[1] ? 1 : 0};
        if (cand.size() > 0) begin
          int t = cand[rnd(cand.size())];
          if (!offer_valid[t]) begin
            offer[t]       = new_block(t);
            offer_valid[t] = 1'b1;
          end
          stage_block(offer[t]);
        end
      end

      // Commit of the oldest block of one thread
      if (!cy.cmt_valid && hold_commits == 0 && chance(p_cmt)) begin
        int first = rnd(2);
        for (int k = 0; k < 2; k++) begin
          int t = first ^ k;
          if (front.fq[t].size() == 0 || !can_commit(front.fq[t][0])) continue;
          stage_cmt(t, front.fq[t][0].ftq, front.fq[t][0].taken);
          skip[t] = front.fq[t][0].ftq;

          // A redirect that ended the block at a taken slot 0 drops slot 1
          if (front.by_ptr[t][cy.cmt_ftq].redirected && cy.cmt_slot_valid == 2'b11 &&
              cy.cmt_taken[0] && chance(500))
            cy.cmt_slot_valid = 2'b01;
          break;
        end
      end

      // Redirects: the oldest wrong guess, or a point at any stage
      for (int t = 0; t < 2; t++) begin
        int point = -1;
        foreach (front.fq[t][i]) begin
          kx_tg_block_t b = front.fq[t][i];
          if (b.ftq == skip[t] || front.by_ptr[t][b.ftq].redirected) continue;
          if (mispredicted(b) && front.by_ptr[t][b.ftq].responded >= 0) begin
            if (chance(p_fix)) point = i;
            break;
          end
        end
        if (point < 0 && chance(p_rdr)) point = pick_point(t, rnd(4), skip[t]);
        if (point >= 0) begin
          int kind = 0;
          if (front.in_repair(now, t)) kind = 2;
          else if (cy.rdr_valid[1-t]) kind = 1;
          else if (cy.cmt_valid) kind = 3;
          if (front.fq[t].size() >= size.ftq_depth) kind = 4;
          cov.sample_redirect(point_stage(t, point), kind);
          stage_rdr(t, front.fq[t][point].ftq);
        end
      end

      // Register traffic
      if (apb_phase == 0 && apb_q.size() == 0 && chance(p_apb)) begin
        kx_tg_apb_t op;
        int         pick = rnd(1000);
        op.write = 1'b0;
        op.data  = rnd32();
        if (pick < p_write) begin
          op.write = 1'b1;
          op.addr  = REG_CTRL;
          op.data  = (chance(p_en_off) ? 0 : CTRL_EN) | (chance(p_clr) ? CTRL_CLR : 0) |
                     (rnd32() & 'hFFFF_FFFC);
        end else if (pick < p_write + 30) begin
          op.write = 1'b1;
          op.addr  = rnd(24) * 4;
        end else if (pick < p_write + 60) op.addr = 'h100 + rnd(3800);
        else if (pick < p_write + 160) op.addr = REG_STATUS;
        else if (pick < p_write + 260) op.addr = reg_prov(rnd(5));
        else if (pick < p_write + 400) op.addr = rnd(4) * 4;
        else op.addr = reg_cnt(rnd(2), 4 * rnd(7));
        op.addr = op.addr | rnd(4);
        apb_q.push_back(op);
      end

      // Reset under traffic
      if (chance(p_reset)) reset_left = rnd_range(1, 4);
    endfunction

    // After a redirect the program goes on from the point
    function void traffic_after(kx_tg_in_t c);
      for (int t = 0; t < 2; t++) begin
        if (front.accepted && front.accepted_block.thread == t) offer_valid[t] = 1'b0;
        if (front.rdr_taken[t]) begin
          offer_valid[t] = 1'b0;
          if (front.fq[t].size() > 0) prog_pos[t] = front.fq[t][$].mark;
        end
      end
      if (hold_commits > 0) hold_commits--;
    endfunction

    // Resets under traffic run as a few cycles with rst_n low
    task traffic_step();
      if (reset_left > 0) begin
        reset_dut(reset_left);
        reset_left = 0;
      end else step();
    endtask

    task run_traffic(longint cycles);
      traffic = 1'b1;
      for (longint i = 0; i < cycles; i++) traffic_step();
      traffic = 1'b0;
    endtask

    // ------------------------------------------------------------------------
    // Tests
    // ------------------------------------------------------------------------

    `include "kx_tg_tests.svh"
    `include "kx_tg_tests_review.svh"
    `include "kx_tg_tests_err.svh"
    `include "kx_tg_tests_regs.svh"
    `include "kx_tg_tests_rand.svh"
    `include "kx_tg_tests_spec.svh"
    `include "kx_tg_tests_mut.svh"

    task dispatch();
      case (test_name)
        "random":             t_random();
        "random_backpressure": t_random_backpressure();
        "random_redirect":    t_random_redirect();
        "random_full":        t_random_full();
        "random_reset":       t_random_reset();
        "random_regs":        t_random_regs();
        "random_ready":       t_random_ready();
        "rdr_p2_point":        t_rdr_p2_point();
        "rdr_back_to_back":    t_rdr_back_to_back();
        "rdr_both_threads":    t_rdr_both_threads();
        "rdr_full_ftq":        t_rdr_full_ftq();
        "rdr_in_repair":       t_rdr_in_repair();
        "hist_wrap":           t_hist_wrap();
        "cmt_req_boundary":    t_cmt_req_boundary();
        "cmt_back_to_back":    t_cmt_back_to_back();
        "alloc_both_banks":    t_alloc_both_banks();
        "alloc_fail":          t_alloc_fail();
        "realloc_in_flight":   t_realloc_in_flight();
        "generation_alias":    t_generation_alias();
        "use_alt_boundary":    t_use_alt_boundary();
        "stall_beside_repair": t_stall_beside_repair();
        "stall_from_record":   t_stall_from_record();
        "use_alt_sampled_p1":  t_use_alt_sampled_p1();
        "repair_both_threads": t_repair_both_threads();
        "generation_two_bits": t_generation_two_bits();
        "squash_window":       t_squash_window();
        "ready_per_thread":    t_ready_per_thread();
        "dead_record_commit":  t_dead_record_commit();
        "cmt_cycle_reuse":     t_cmt_cycle_reuse();
        "cmt_slot_cleared":    t_cmt_slot_cleared();
        "err_hist_count":      t_err_hist_count();
        "err_req_index":       t_err_req_index();
        "err_req_live":        t_err_req_live();
        "err_rdr_point":       t_err_rdr_point();
        "err_cmt_record":      t_err_cmt_record();
        "err_cmt_fields":      t_err_cmt_fields();
        "err_slot_off":        t_err_slot_off();
        "reg_reset":           t_reg_reset();
        "reg_unmapped":        t_reg_unmapped();
        "reg_counters":        t_reg_counters();
        "reg_clr_collision":   t_reg_clr_collision();
        "reg_ctrl_en":         t_reg_ctrl_en();
        "reg_status":          t_reg_status();
        "reset_traffic":      t_reset_traffic();
        "reset_ignore":       t_reset_ignore();
        "base_sweep":         t_base_sweep();
        "both_t4":            t_both_t4();
        "use_alt_two_up":     t_use_alt_two_up();
        "alloc_fail_both":    t_alloc_fail_both();
        "workload":           t_workload();
        default:              verdict(1'b0, {"unknown test ", test_name});
      endcase
    endtask

    task run();
      longint limit = 0;
      kx_tg_model_config(size.ftq_depth, size.base_w, size.idx_w, size.hist_w, size.len[1],
                         size.len[2], size.len[3], size.len[4]);
      void'($value$plusargs("cycles=%d", length));
      if ($value$plusargs("name=%s", name)) run_name = name;
      sb.model_only = $test$plusargs("model_only");
      cycle_limit = 20 * length + 200000;
      if ($value$plusargs("max_cycles=%d", limit)) cycle_limit = limit;
      build_pool(24, 8);
      reset_dut(3);
      dispatch();
      finish_test();
    endtask
  endclass

endpackage
