// ============================================================================
// kx_share.v : Quotas, evictions, candidate ways, token buckets
// ============================================================================

`include "kx_params.vh"

module kx_share #(
    parameter SETS = `KX_SETS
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

    // Quota eviction of the table, on the state after this cycle's writes
    input  wire [          SETS*`KX_WAYS-1:0] ev_valid,
    input  wire [          SETS*`KX_WAYS-1:0] ev_thread,
    input  wire [SETS*`KX_WAYS*`KX_AGE_W-1:0] ev_age,
    input  wire [              `KX_LANES-1:0] tr_commit,
    input  wire [ `KX_LANES*$clog2(SETS)-1:0] tr_set,
    output wire [          SETS*`KX_WAYS-1:0] ev_mask,

    // Quota eviction of the T2 rows
    input  wire [          (`KX_WAYS+2)*`KX_WAYS-1:0] er0_valid,
    input  wire [          (`KX_WAYS+2)*`KX_WAYS-1:0] er0_thread,
    input  wire [(`KX_WAYS+2)*`KX_WAYS*`KX_AGE_W-1:0] er0_age,
    output wire [          (`KX_WAYS+2)*`KX_WAYS-1:0] er0_mask,
    input  wire [          (`KX_WAYS+2)*`KX_WAYS-1:0] er1_valid,
    input  wire [          (`KX_WAYS+2)*`KX_WAYS-1:0] er1_thread,
    input  wire [(`KX_WAYS+2)*`KX_WAYS*`KX_AGE_W-1:0] er1_age,
    output wire [          (`KX_WAYS+2)*`KX_WAYS-1:0] er1_mask,

    // Candidate query (T2)
    input  wire [         `KX_LANES-1:0] cd_thread,
    input  wire [`KX_LANES*`KX_WAYS-1:0] cd_valid,
    input  wire [`KX_LANES*`KX_WAYS-1:0] cd_owner,
    output wire [`KX_LANES*`KX_WAYS-1:0] cd_mask,
    output wire [     `KX_THREADS*3-1:0] cd_quota,

    // Lane 1 candidate query per lane 0 allocation (T2)
    input  wire [(`KX_WAYS+1)*`KX_WAYS-1:0] ca_valid,
    input  wire [(`KX_WAYS+1)*`KX_WAYS-1:0] ca_owner,
    output wire [(`KX_WAYS+1)*`KX_WAYS-1:0] ca_mask,

    // Tokens (T2)
    input  wire [  `KX_LANES-1:0] tk_commit,
    input  wire [  `KX_LANES-1:0] tk_thread,
    input  wire [  `KX_LANES-1:0] tk_attempt,
    output reg  [  `KX_LANES-1:0] tk_grant,
    output reg  [`KX_LANES*4-1:0] tk_level,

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
  localparam SET_W = $clog2(SETS);
  localparam AGE_W = `KX_AGE_W;
  localparam RANK_W = 4;
  localparam LIMIT_W = `KX_THREADS * QUOTA_W;
  localparam [QUOTA_W-1:0] NO_LIMIT = WAYS;

  localparam [31:0] CTRL_RESET = `KX_CTRL_RESET;
  localparam [31:0] QUOTA_RESET = `KX_QUOTA_RESET;
  localparam [31:0] TOKEN_RESET = `KX_TOKEN_RESET;

  // --------------------------------------------------------------------------
  // Control fields delayed to T2
  // --------------------------------------------------------------------------
  // Copies are taken every cycle, so the T2 copy is the value of the
  // acceptance cycle of the commits now in T2.
  reg [`KX_THREADS-1:0] active_t1_reg;
  reg [`KX_THREADS-1:0] active_t2_reg;
  reg [            5:0] quota_t1_reg;
  reg [            5:0] quota_t2_reg;
  reg [    LEVEL_W-1:0] depth_t1_reg;
  reg [    LEVEL_W-1:0] depth_t2_reg;
  reg [   REFILL_W-1:0] refill_t1_reg;
  reg [   REFILL_W-1:0] refill_t2_reg;
  reg                   fill_t1_reg;
  reg                   fill_t2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_t1_reg <= CTRL_RESET[5:4];
      active_t2_reg <= CTRL_RESET[5:4];
      quota_t1_reg  <= {QUOTA_RESET[6:4], QUOTA_RESET[2:0]};
      quota_t2_reg  <= {QUOTA_RESET[6:4], QUOTA_RESET[2:0]};
      depth_t1_reg  <= TOKEN_RESET[3:0];
      depth_t2_reg  <= TOKEN_RESET[3:0];
      refill_t1_reg <= TOKEN_RESET[15:8];
      refill_t2_reg <= TOKEN_RESET[15:8];
      fill_t1_reg   <= 1'b0;
      fill_t2_reg   <= 1'b0;
    end else begin
      active_t1_reg <= ctrl_active;
      active_t2_reg <= active_t1_reg;
      quota_t1_reg  <= quota;
      quota_t2_reg  <= quota_t1_reg;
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
  reg [`KX_THREADS*QUOTA_W-1:0] quota_eff;
  integer thread;

  always @* begin
    for (thread = 0; thread < `KX_THREADS; thread = thread + 1) begin
      if (active_t2_reg[1-thread] && (quota_t2_reg[thread*QUOTA_W+:QUOTA_W] < WAYS)) begin
        quota_eff[thread*QUOTA_W+:QUOTA_W] = quota_t2_reg[thread*QUOTA_W+:QUOTA_W];
      end else begin
        quota_eff[thread*QUOTA_W+:QUOTA_W] = WAYS;
      end
    end
  end

  assign cd_quota = quota_eff;

  // --------------------------------------------------------------------------
  // Quota drops
  // --------------------------------------------------------------------------
  // The register copies of this cycle hold a write that completed in the last
  // cycle, and the T1 copies the values before it. A thread set idle is
  // evicted down to 0 ways, which is its thread flush.
  reg [LIMIT_W-1:0] limit_now;
  reg [LIMIT_W-1:0] limit_t1_reg;
  reg [QUOTA_W-1:0] quota_new;
  reg [QUOTA_W-1:0] quota_old;
  integer drop_thread;

  always @* begin
    for (drop_thread = 0; drop_thread < `KX_THREADS; drop_thread = drop_thread + 1) begin
      quota_new = quota[drop_thread*QUOTA_W+:QUOTA_W];
      if (!ctrl_active[1-drop_thread] || (quota_new > NO_LIMIT)) begin
        quota_new = NO_LIMIT;
      end
      quota_old = quota_t1_reg[drop_thread*QUOTA_W+:QUOTA_W];
      if (!active_t1_reg[1-drop_thread] || (quota_old > NO_LIMIT)) begin
        quota_old = NO_LIMIT;
      end

      if (active_t1_reg[drop_thread] && !ctrl_active[drop_thread]) begin
        limit_now[drop_thread*QUOTA_W+:QUOTA_W] = {QUOTA_W{1'b0}};
      end else if (quota_new < quota_old) begin
        limit_now[drop_thread*QUOTA_W+:QUOTA_W] = quota_new;
      end else begin
        limit_now[drop_thread*QUOTA_W+:QUOTA_W] = NO_LIMIT;
      end
    end
  end

  // Commits in T1 now are older than the drop and reapply it in T2
  always @(posedge clk) begin
    if (!rst_n) begin
      limit_t1_reg <= {`KX_THREADS{NO_LIMIT}};
    end else begin
      limit_t1_reg <= limit_now;
    end
  end

  // --------------------------------------------------------------------------
  // Eviction
  // --------------------------------------------------------------------------
  // A way is evicted when fewer than (held - limit) ways of its thread rank
  // below it, ordered by age and then by way number.
  function [WAYS-1:0] evict_row;
    input [WAYS-1:0] row_valid;
    input [WAYS-1:0] row_thread;
    input [WAYS*AGE_W-1:0] row_age;
    input [LIMIT_W-1:0] limit;
    integer way_a;
    integer way_b;
    reg [RANK_W-1:0] held;
    reg [RANK_W-1:0] rank;
    reg [AGE_W-1:0] age_a;
    reg [AGE_W-1:0] age_b;
    reg [QUOTA_W-1:0] way_limit;
    begin
      evict_row = {WAYS{1'b0}};
      for (way_a = 0; way_a < WAYS; way_a = way_a + 1) begin
        held  = {RANK_W{1'b0}};
        rank  = {RANK_W{1'b0}};
        age_a = row_age[way_a*AGE_W+:AGE_W];
        for (way_b = 0; way_b < WAYS; way_b = way_b + 1) begin
          age_b = row_age[way_b*AGE_W+:AGE_W];
          if (row_valid[way_b] && (row_thread[way_b] == row_thread[way_a])) begin
            held = held + 1'b1;
            if ((age_b < age_a) || ((age_b == age_a) && (way_b < way_a))) begin
              rank = rank + 1'b1;
            end
          end
        end
        way_limit = limit[row_thread[way_a]*QUOTA_W+:QUOTA_W];
        evict_row[way_a] = row_valid[way_a] && ((rank + {1'b0, way_limit}) < held);
      end
    end
  endfunction

  // Sets that a commit in T1 will write next cycle are left to its T2 row
  genvar set_index;
  generate
    for (set_index = 0; set_index < SETS; set_index = set_index + 1) begin : g_evict
      wire held_by_t1 = (tr_commit[0] && (tr_set[0+:SET_W] == set_index)) ||
                        (tr_commit[1] && (tr_set[SET_W+:SET_W] == set_index));

      assign ev_mask[set_index*WAYS+:WAYS] = held_by_t1 ? {WAYS{1'b0}} : evict_row(
          ev_valid[set_index*WAYS+:WAYS],
          ev_thread[set_index*WAYS+:WAYS],
          ev_age[set_index*WAYS*AGE_W+:WAYS*AGE_W],
          limit_now
      );
    end
  endgenerate

  // One row per lane 0 outcome, for lane 0 and for lane 1
  genvar row_outcome;
  generate
    for (row_outcome = 0; row_outcome < WAYS + 2; row_outcome = row_outcome + 1) begin : g_evict_row
      assign er0_mask[row_outcome*WAYS+:WAYS] = evict_row(
          er0_valid[row_outcome*WAYS+:WAYS],
          er0_thread[row_outcome*WAYS+:WAYS],
          er0_age[row_outcome*WAYS*AGE_W+:WAYS*AGE_W],
          limit_t1_reg
      );
      assign er1_mask[row_outcome*WAYS+:WAYS] = evict_row(
          er1_valid[row_outcome*WAYS+:WAYS],
          er1_thread[row_outcome*WAYS+:WAYS],
          er1_age[row_outcome*WAYS*AGE_W+:WAYS*AGE_W],
          limit_t1_reg
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Candidate ways
  // --------------------------------------------------------------------------
  localparam CHOICES = WAYS + 1;

  function [WAYS-1:0] candidates;
    input [WAYS-1:0] row_valid;
    input [WAYS-1:0] row_owner;
    input row_query;
    input [LIMIT_W-1:0] limit;
    reg [WAYS-1:0] own_ways;
    reg [WAYS-1:0] other_ways;
    reg [COUNT_W-1:0] own_count;
    reg [COUNT_W-1:0] other_count;
    reg [QUOTA_W-1:0] own_quota;
    reg [QUOTA_W-1:0] other_quota;
    integer way;
    begin
      own_ways    = row_valid & ~(row_owner ^ {WAYS{row_query}});
      other_ways  = row_valid & (row_owner ^ {WAYS{row_query}});
      own_count   = {COUNT_W{1'b0}};
      other_count = {COUNT_W{1'b0}};
      for (way = 0; way < WAYS; way = way + 1) begin
        own_count   = own_count + {{COUNT_W - 1{1'b0}}, own_ways[way]};
        other_count = other_count + {{COUNT_W - 1{1'b0}}, other_ways[way]};
      end
      own_quota   = row_query ? limit[QUOTA_W+:QUOTA_W] : limit[0+:QUOTA_W];
      other_quota = row_query ? limit[0+:QUOTA_W] : limit[QUOTA_W+:QUOTA_W];
      if (own_count < own_quota) begin
        candidates = ~row_valid | own_ways | ((other_count > other_quota) ? other_ways : {WAYS{1'b0}});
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

  // Lane 1 rows are queried for every lane 0 outcome in parallel, and
  // kx_train picks one once lane 0 has allocated.
  genvar choice;
  generate
    for (choice = 0; choice < CHOICES; choice = choice + 1) begin : g_choice
      assign ca_mask[choice*WAYS+:WAYS] = candidates(
          ca_valid[choice*WAYS+:WAYS], ca_owner[choice*WAYS+:WAYS], cd_thread[1], quota_eff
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
