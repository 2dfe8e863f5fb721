// ============================================================================
// kx_share.v : Quotas, candidate ways, token buckets
// ============================================================================

`include "kx_params.vh"

module kx_share #(
    parameter SETS    = `KX_SETS,
    parameter QUERIES = 2 + 4 * (`KX_WAYS + 1)
) (
    input wire clk,
    input wire rst_n,

    // Register fields
    input wire [`KX_THREADS-1:0] ctrl_active,
    input wire [            5:0] quota,
    input wire [            3:0] tok_depth,
    input wire [            7:0] tok_refill,
    input wire                   tok_wr,

    // Entry state
    input wire [SETS*`KX_WAYS-1:0] ent_valid,
    input wire [SETS*`KX_WAYS-1:0] ent_thread,

    // Candidate query (T2)
    input  wire [         `KX_LANES-1:0] cd_thread,
    input  wire [`KX_LANES*`KX_WAYS-1:0] cd_valid,
    input  wire [`KX_LANES*`KX_WAYS-1:0] cd_owner,
    output wire [`KX_LANES*`KX_WAYS-1:0] cd_mask,
    output wire [     `KX_THREADS*3-1:0] cd_quota,

    // Candidate queries of the decision variants (T2)
    input  wire [         QUERIES-1:0] cq_thread,
    input  wire [QUERIES*`KX_WAYS-1:0] cq_valid,
    input  wire [QUERIES*`KX_WAYS-1:0] cq_owner,
    output wire [QUERIES*`KX_WAYS-1:0] cq_mask,

    // Tokens (T2)
    input  wire [  `KX_LANES-1:0] tk_commit,
    input  wire [  `KX_LANES-1:0] tk_thread,
    input  wire [  `KX_LANES-1:0] tk_attempt,
    output reg  [  `KX_LANES-1:0] tk_grant,
    output reg  [`KX_LANES*4-1:0] tk_level,
    output wire [            1:0] tk_ready1,

    // Status
    output wire [`KX_THREADS*4-1:0] tokens,
    output wire [`KX_THREADS*9-1:0] occupancy
);

  localparam WAYS = `KX_WAYS;
  localparam ENTRIES = SETS * WAYS;
  localparam QUOTA_W = 3;
  localparam LEVEL_W = 4;
  localparam REFILL_W = 8;
  localparam OCC_W = 9;
  localparam COUNT_W = 3;
  localparam LIMIT_W = `KX_THREADS * QUOTA_W;

  localparam [31:0] CTRL_RESET = `KX_CTRL_RESET;
  localparam [31:0] QUOTA_RESET = `KX_QUOTA_RESET;
  localparam [31:0] TOKEN_RESET = `KX_TOKEN_RESET;

  // --------------------------------------------------------------------------
  // Control fields delayed to T2
  // --------------------------------------------------------------------------
  // Copies are taken every cycle, so the T2 copy is the value of the
  // acceptance cycle of the commits now in T2.
  reg [`KX_THREADS-1:0] active_t1_reg;
  reg [            5:0] quota_t1_reg;
  reg [    LEVEL_W-1:0] depth_t1_reg;
  reg [    LEVEL_W-1:0] depth_t2_reg;
  reg [   REFILL_W-1:0] refill_t1_reg;
  reg [   REFILL_W-1:0] refill_t2_reg;
  reg                   fill_t1_reg;
  reg                   fill_t2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_t1_reg <= CTRL_RESET[5:4];
      quota_t1_reg  <= {QUOTA_RESET[6:4], QUOTA_RESET[2:0]};
      depth_t1_reg  <= TOKEN_RESET[3:0];
      depth_t2_reg  <= TOKEN_RESET[3:0];
      refill_t1_reg <= TOKEN_RESET[15:8];
      refill_t2_reg <= TOKEN_RESET[15:8];
      fill_t1_reg   <= 1'b0;
      fill_t2_reg   <= 1'b0;
    end else begin
      active_t1_reg <= ctrl_active;
      quota_t1_reg  <= quota;
      depth_t1_reg  <= tok_depth;
      depth_t2_reg  <= depth_t1_reg;
      refill_t1_reg <= tok_refill;
      refill_t2_reg <= refill_t1_reg;
      fill_t1_reg   <= tok_wr;
      fill_t2_reg   <= fill_t1_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Effective quotas
  // --------------------------------------------------------------------------
  // Taken from the T1 copies and registered, so the T2 value is that of the
  // commits now in T2.
  reg [`KX_THREADS*QUOTA_W-1:0] quota_eff_t1;
  reg [`KX_THREADS*QUOTA_W-1:0] quota_eff;
  integer thread;

  always @* begin
    for (thread = 0; thread < `KX_THREADS; thread = thread + 1) begin
      if (active_t1_reg[1-thread] && (quota_t1_reg[thread*QUOTA_W+:QUOTA_W] < WAYS)) begin
        quota_eff_t1[thread*QUOTA_W+:QUOTA_W] = quota_t1_reg[thread*QUOTA_W+:QUOTA_W];
      end else begin
        quota_eff_t1[thread*QUOTA_W+:QUOTA_W] = WAYS;
      end
    end
  end

  localparam [QUOTA_W-1:0] RESET_Q0 = QUOTA_RESET[2:0];
  localparam [QUOTA_W-1:0] RESET_Q1 = QUOTA_RESET[6:4];

  always @(posedge clk) begin
    if (!rst_n) begin
      quota_eff <= {RESET_Q1, RESET_Q0};
    end else begin
      quota_eff <= quota_eff_t1;
    end
  end

  assign cd_quota = quota_eff;

  // --------------------------------------------------------------------------
  // Candidate ways
  // --------------------------------------------------------------------------
  // The clause of the other thread's ways above its quota is left out. Every
  // quota drop flushes the thread, so no thread holds more ways of a set than
  // its effective quota at any transaction boundary, and kx_train_chk asserts
  // that for every queried row.
  function automatic [WAYS-1:0] candidates;
    input [WAYS-1:0] row_valid;
    input [WAYS-1:0] row_owner;
    input row_query;
    input [LIMIT_W-1:0] limit;
    reg [WAYS-1:0] own_ways;
    reg [COUNT_W-1:0] own_count;
    reg [QUOTA_W-1:0] own_quota;
    integer way;
    begin
      own_ways  = row_valid & ~(row_owner ^{WAYS{row_query}});
      own_count = {COUNT_W{1'b0}};
      for (way = 0; way < WAYS; way = way + 1) begin
        own_count = own_count + {{COUNT_W - 1{1'b0}}, own_ways[way]};
      end
      own_quota = row_query ? limit[QUOTA_W+:QUOTA_W] : limit[0+:QUOTA_W];
      if (own_count < own_quota) begin
        candidates = ~row_valid | own_ways;
      end else begin
        candidates = own_ways;
      end
    end
  endfunction

  genvar query_lane;
  generate
    for (query_lane = 0; query_lane < `KX_LANES; query_lane = query_lane + 1) begin : g_query
      assign cd_mask[query_lane*WAYS+:WAYS] = candidates(
          cd_valid[query_lane*WAYS+:WAYS],
          cd_owner[query_lane*WAYS+:WAYS],
          cd_thread[query_lane],
          quota_eff
      );
    end
  endgenerate

  // kx_train queries the rows of every decision variant in parallel and
  // selects one once the overflows and lane 0's outcome are known.
  genvar query;
  generate
    for (query = 0; query < QUERIES; query = query + 1) begin : g_variant
      assign cq_mask[query*WAYS+:WAYS] = candidates(
          cq_valid[query*WAYS+:WAYS], cq_owner[query*WAYS+:WAYS], cq_thread[query], quota_eff
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Token buckets
  // --------------------------------------------------------------------------
  reg [`KX_THREADS*LEVEL_W-1:0] level_reg;
  reg [`KX_THREADS*REFILL_W-1:0] refill_count_reg;
  reg [`KX_THREADS*LEVEL_W-1:0] level_next;
  reg [`KX_THREADS*REFILL_W-1:0] refill_count_next;

  // REFILL of 0 acts as 1
  wire [REFILL_W-1:0] refill_limit = (refill_t2_reg == {REFILL_W{1'b0}}) ? {{REFILL_W - 1{1'b0}}, 1'b1}
                                                                         : refill_t2_reg;

  reg [LEVEL_W-1:0] lane_level;
  reg [REFILL_W:0] lane_count;
  integer token_lane;

  // Lane 0 takes and counts before lane 1 looks at the bucket
  always @* begin
    level_next        = level_reg;
    refill_count_next = refill_count_reg;
    tk_grant          = {`KX_LANES{1'b0}};
    tk_level          = {`KX_LANES * LEVEL_W{1'b0}};
    for (token_lane = 0; token_lane < `KX_LANES; token_lane = token_lane + 1) begin
      lane_level = level_next[tk_thread[token_lane]*LEVEL_W+:LEVEL_W];
      lane_count = {1'b0, refill_count_next[tk_thread[token_lane]*REFILL_W+:REFILL_W]} + 1'b1;
      tk_level[token_lane*LEVEL_W+:LEVEL_W] = lane_level;
      if (tk_commit[token_lane]) begin
        if (tk_attempt[token_lane] && (lane_level != {LEVEL_W{1'b0}})) begin
          tk_grant[token_lane] = 1'b1;
          lane_level           = lane_level - 1'b1;
        end
        if (lane_count >= {1'b0, refill_limit}) begin
          lane_count = {REFILL_W + 1{1'b0}};
          if (lane_level < depth_t2_reg) begin
            lane_level = lane_level + 1'b1;
          end
        end
        level_next[tk_thread[token_lane]*LEVEL_W+:LEVEL_W]          = lane_level;
        refill_count_next[tk_thread[token_lane]*REFILL_W+:REFILL_W] = lane_count[REFILL_W-1:0];
      end
    end
  end

  // A TOKEN write lands after the T2 of the commits accepted with it. The new
  // depth is the T1 copy, taken one cycle after the write completed.
  always @(posedge clk) begin
    if (!rst_n) begin
      level_reg        <= {`KX_THREADS{TOKEN_RESET[3:0]}};
      refill_count_reg <= {`KX_THREADS * REFILL_W{1'b0}};
    end else if (fill_t2_reg) begin
      level_reg        <= {`KX_THREADS{depth_t1_reg}};
      refill_count_reg <= {`KX_THREADS * REFILL_W{1'b0}};
    end else begin
      level_reg        <= level_next;
      refill_count_reg <= refill_count_next;
    end
  end

  assign tokens = level_reg;

  // Lane 1's attempt is evaluated for every lane 0 outcome in parallel, and
  // each outcome fixes whether lane 0 took a token, so the two readiness bits
  // below replace lane 1's grant on the critical path.
  wire [LEVEL_W-1:0] level_lane0 = level_reg[tk_thread[0]*LEVEL_W+:LEVEL_W];
  wire [LEVEL_W-1:0] level_lane1 = level_reg[tk_thread[1]*LEVEL_W+:LEVEL_W];
  wire [REFILL_W:0] count_lane0 = {1'b0, refill_count_reg[tk_thread[0]*REFILL_W+:REFILL_W]} + 1'b1;
  wire refill_lane0 = tk_commit[0] && (count_lane0 >= {1'b0, refill_limit});
  wire shared_bucket = tk_commit[0] && (tk_thread[0] == tk_thread[1]);

  wire [LEVEL_W-1:0] level_kept = level_lane0 +
      {{LEVEL_W - 1{1'b0}}, refill_lane0 && (level_lane0 < depth_t2_reg)};
  wire [LEVEL_W-1:0] level_taken = level_lane0 - 1'b1 +
      {{LEVEL_W - 1{1'b0}}, refill_lane0 && ((level_lane0 - 1'b1) < depth_t2_reg)};

  assign tk_ready1[0] = tk_commit[1] && (shared_bucket ? (level_kept != {LEVEL_W{1'b0}}) :
                                                         (level_lane1 != {LEVEL_W{1'b0}}));
  assign tk_ready1[1] = tk_commit[1] && (shared_bucket ? (level_taken != {LEVEL_W{1'b0}}) :
                                                         (level_lane1 != {LEVEL_W{1'b0}}));

  // --------------------------------------------------------------------------
  // Occupancy
  // --------------------------------------------------------------------------
  reg [OCC_W-1:0] occupancy_reg[0:`KX_THREADS-1];
  reg [OCC_W-1:0] count_thread0;
  reg [OCC_W-1:0] count_thread1;
  integer entry;

  always @* begin
    count_thread0 = {OCC_W{1'b0}};
    count_thread1 = {OCC_W{1'b0}};
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      count_thread0 = count_thread0 + {{OCC_W - 1{1'b0}}, ent_valid[entry] & ~ent_thread[entry]};
      count_thread1 = count_thread1 + {{OCC_W - 1{1'b0}}, ent_valid[entry] & ent_thread[entry]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      occupancy_reg[0] <= {OCC_W{1'b0}};
      occupancy_reg[1] <= {OCC_W{1'b0}};
    end else begin
      occupancy_reg[0] <= count_thread0;
      occupancy_reg[1] <= count_thread1;
    end
  end

  assign occupancy = {occupancy_reg[1], occupancy_reg[0]};

endmodule
