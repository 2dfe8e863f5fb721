// ============================================================================
// kx_table.v : Entry storage with lookup and training ports
// ============================================================================

`include "kx_params.vh"

module kx_table #(
    parameter SETS = `KX_SETS
) (
    input wire clk,
    input wire rst_n,

    // Lookup read, one row per slot
    input  wire [       `KX_SLOTS*$clog2(SETS)-1:0] lk_set,
    output wire [           `KX_SLOTS*`KX_WAYS-1:0] lk_valid,
    output wire [           `KX_SLOTS*`KX_WAYS-1:0] lk_thread,
    output wire [ `KX_SLOTS*`KX_WAYS*`KX_DOM_W-1:0] lk_domain,
    output wire [ `KX_SLOTS*`KX_WAYS*`KX_TAG_W-1:0] lk_tag,
    output wire [           `KX_SLOTS*`KX_WAYS-1:0] lk_dir,
    output wire [ `KX_SLOTS*`KX_WAYS*`KX_CNT_W-1:0] lk_trip,
    output wire [`KX_SLOTS*`KX_WAYS*`KX_CONF_W-1:0] lk_conf,
    output wire [           `KX_SLOTS*`KX_WAYS-1:0] lk_gen,

    // Training read, one row per lane
    input  wire [       `KX_LANES*$clog2(SETS)-1:0] tr_set,
    output wire [           `KX_LANES*`KX_WAYS-1:0] tr_valid,
    output wire [           `KX_LANES*`KX_WAYS-1:0] tr_thread,
    output wire [ `KX_LANES*`KX_WAYS*`KX_DOM_W-1:0] tr_domain,
    output wire [ `KX_LANES*`KX_WAYS*`KX_TAG_W-1:0] tr_tag,
    output wire [           `KX_LANES*`KX_WAYS-1:0] tr_dir,
    output wire [ `KX_LANES*`KX_WAYS*`KX_CNT_W-1:0] tr_trip,
    output wire [`KX_LANES*`KX_WAYS*`KX_CONF_W-1:0] tr_conf,
    output wire [ `KX_LANES*`KX_WAYS*`KX_AGE_W-1:0] tr_age,
    output wire [           `KX_LANES*`KX_WAYS-1:0] tr_gen,

    // Training row write, one row per lane
    input wire [                    `KX_LANES-1:0] tw_valid,
    input wire [       `KX_LANES*$clog2(SETS)-1:0] tw_set,
    input wire [           `KX_LANES*`KX_WAYS-1:0] tw_row_valid,
    input wire [           `KX_LANES*`KX_WAYS-1:0] tw_row_thread,
    input wire [ `KX_LANES*`KX_WAYS*`KX_DOM_W-1:0] tw_row_domain,
    input wire [ `KX_LANES*`KX_WAYS*`KX_TAG_W-1:0] tw_row_tag,
    input wire [           `KX_LANES*`KX_WAYS-1:0] tw_row_dir,
    input wire [ `KX_LANES*`KX_WAYS*`KX_CNT_W-1:0] tw_row_trip,
    input wire [`KX_LANES*`KX_WAYS*`KX_CONF_W-1:0] tw_row_conf,
    input wire [ `KX_LANES*`KX_WAYS*`KX_AGE_W-1:0] tw_row_age,
    input wire [           `KX_LANES*`KX_WAYS-1:0] tw_row_gen,
    input wire [           `KX_LANES*`KX_WAYS-1:0] tw_next_valid,
    input wire [           `KX_LANES*`KX_WAYS-1:0] tw_next_gen,
    input wire [           `KX_LANES*`KX_WAYS-1:0] tw_alloc,
    input wire [           `KX_LANES*`KX_WAYS-1:0] tw_invert,

    // Training writes of the last cycle, before its flush
    output wire [                    `KX_LANES-1:0] wq_valid,
    output wire [       `KX_LANES*$clog2(SETS)-1:0] wq_set,
    output wire [           `KX_LANES*`KX_WAYS-1:0] wq_row_valid,
    output wire [           `KX_LANES*`KX_WAYS-1:0] wq_row_thread,
    output wire [ `KX_LANES*`KX_WAYS*`KX_DOM_W-1:0] wq_row_domain,
    output wire [ `KX_LANES*`KX_WAYS*`KX_TAG_W-1:0] wq_row_tag,
    output wire [           `KX_LANES*`KX_WAYS-1:0] wq_row_dir,
    output wire [ `KX_LANES*`KX_WAYS*`KX_CNT_W-1:0] wq_row_trip,
    output wire [`KX_LANES*`KX_WAYS*`KX_CONF_W-1:0] wq_row_conf,
    output wire [ `KX_LANES*`KX_WAYS*`KX_AGE_W-1:0] wq_row_age,
    output wire [           `KX_LANES*`KX_WAYS-1:0] wq_row_gen,
    output wire [           `KX_LANES*`KX_WAYS-1:0] wq_alloc,
    output wire [           `KX_LANES*`KX_WAYS-1:0] wq_invert,

    // Decoded flush
    input wire [`KX_THREADS-1:0] fl_threads,
    input wire                   fl_dom_valid,
    input wire [  `KX_DOM_W-1:0] fl_domain,

    // Current entry state
    output wire [           SETS*`KX_WAYS-1:0] ent_valid,
    output wire [           SETS*`KX_WAYS-1:0] ent_thread,
    output wire [           SETS*`KX_WAYS-1:0] ent_gen,
    output wire [ SETS*`KX_WAYS*`KX_DOM_W-1:0] ent_domain,
    output wire [ SETS*`KX_WAYS*`KX_TAG_W-1:0] ent_tag,
    output wire [           SETS*`KX_WAYS-1:0] ent_dir,
    output wire [ SETS*`KX_WAYS*`KX_CNT_W-1:0] ent_trip,
    output wire [SETS*`KX_WAYS*`KX_CONF_W-1:0] ent_conf,
    output wire [ SETS*`KX_WAYS*`KX_AGE_W-1:0] ent_age
);

  localparam SET_W = $clog2(SETS);
  localparam FTQ_DEPTH = `KX_FTQ_DEPTH;
  localparam FTQ_PTR_W = $clog2(FTQ_DEPTH) + 1;
  localparam WAYS = `KX_WAYS;
  localparam DOM_ROW_W = WAYS * `KX_DOM_W;
  localparam TAG_ROW_W = WAYS * `KX_TAG_W;
  localparam CNT_ROW_W = WAYS * `KX_CNT_W;
  localparam CONF_ROW_W = WAYS * `KX_CONF_W;
  localparam AGE_ROW_W = WAYS * `KX_AGE_W;
  localparam READ_PORTS = `KX_SLOTS + `KX_LANES;

  `include "kx_func.vh"

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  reg  [                 WAYS-1:0] valid_reg                                            [0:SETS-1];
  reg  [                 WAYS-1:0] gen_reg                                              [0:SETS-1];
  reg  [                 WAYS-1:0] thread_reg                                           [0:SETS-1];
  reg  [            DOM_ROW_W-1:0] domain_reg                                           [0:SETS-1];
  reg  [            TAG_ROW_W-1:0] tag_reg                                              [0:SETS-1];
  reg  [                 WAYS-1:0] dir_reg                                              [0:SETS-1];
  reg  [            CNT_ROW_W-1:0] trip_reg                                             [0:SETS-1];
  reg  [           CONF_ROW_W-1:0] conf_reg                                             [0:SETS-1];
  reg  [            AGE_ROW_W-1:0] age_reg                                              [0:SETS-1];

  // --------------------------------------------------------------------------
  // Write rows per lane
  // --------------------------------------------------------------------------
  wire [                SET_W-1:0] write_set_0 = tw_set[0+:SET_W];
  wire [                SET_W-1:0] write_set_1 = tw_set[SET_W+:SET_W];

  // Valid and gen of a written row arrive with this cycle's flush applied
  wire [                 WAYS-1:0] write_valid_0 = tw_next_valid[0+:WAYS];
  wire [                 WAYS-1:0] write_valid_1 = tw_next_valid[WAYS+:WAYS];
  wire [                 WAYS-1:0] write_gen_0 = tw_next_gen[0+:WAYS];
  wire [                 WAYS-1:0] write_gen_1 = tw_next_gen[WAYS+:WAYS];
  wire [                 WAYS-1:0] write_thread_0 = tw_row_thread[0+:WAYS];
  wire [                 WAYS-1:0] write_thread_1 = tw_row_thread[WAYS+:WAYS];
  wire [            DOM_ROW_W-1:0] write_domain_0 = tw_row_domain[0+:DOM_ROW_W];
  wire [            DOM_ROW_W-1:0] write_domain_1 = tw_row_domain[DOM_ROW_W+:DOM_ROW_W];
  wire [            TAG_ROW_W-1:0] write_tag_0 = tw_row_tag[0+:TAG_ROW_W];
  wire [            TAG_ROW_W-1:0] write_tag_1 = tw_row_tag[TAG_ROW_W+:TAG_ROW_W];
  wire [                 WAYS-1:0] write_dir_0 = tw_row_dir[0+:WAYS];
  wire [                 WAYS-1:0] write_dir_1 = tw_row_dir[WAYS+:WAYS];
  wire [            CNT_ROW_W-1:0] write_trip_0 = tw_row_trip[0+:CNT_ROW_W];
  wire [            CNT_ROW_W-1:0] write_trip_1 = tw_row_trip[CNT_ROW_W+:CNT_ROW_W];
  wire [           CONF_ROW_W-1:0] write_conf_0 = tw_row_conf[0+:CONF_ROW_W];
  wire [           CONF_ROW_W-1:0] write_conf_1 = tw_row_conf[CONF_ROW_W+:CONF_ROW_W];
  wire [            AGE_ROW_W-1:0] write_age_0 = tw_row_age[0+:AGE_ROW_W];
  wire [            AGE_ROW_W-1:0] write_age_1 = tw_row_age[AGE_ROW_W+:AGE_ROW_W];

  // --------------------------------------------------------------------------
  // Read ports
  // --------------------------------------------------------------------------
  // Ports 0 and 1 are the lookup slots, 2 and 3 the training lanes. Every
  // port returns the registered rows only.
  wire [     READ_PORTS*SET_W-1:0] read_set = {tr_set, lk_set};
  wire [      READ_PORTS*WAYS-1:0] read_valid;
  wire [      READ_PORTS*WAYS-1:0] read_thread;
  wire [      READ_PORTS*WAYS-1:0] read_gen;
  wire [ READ_PORTS*DOM_ROW_W-1:0] read_domain;
  wire [ READ_PORTS*TAG_ROW_W-1:0] read_tag;
  wire [      READ_PORTS*WAYS-1:0] read_dir;
  wire [ READ_PORTS*CNT_ROW_W-1:0] read_trip;
  wire [READ_PORTS*CONF_ROW_W-1:0] read_conf;
  wire [  `KX_LANES*AGE_ROW_W-1:0] read_age;

  genvar port;
  generate
    for (port = 0; port < READ_PORTS; port = port + 1) begin : g_read
      wire [SET_W-1:0] set = read_set[port*SET_W+:SET_W];

      assign read_valid[port*WAYS+:WAYS]            = valid_reg[set];
      assign read_thread[port*WAYS+:WAYS]           = thread_reg[set];
      assign read_gen[port*WAYS+:WAYS]              = gen_reg[set];
      assign read_domain[port*DOM_ROW_W+:DOM_ROW_W] = domain_reg[set];
      assign read_tag[port*TAG_ROW_W+:TAG_ROW_W]    = tag_reg[set];
      assign read_dir[port*WAYS+:WAYS]              = dir_reg[set];
      assign read_trip[port*CNT_ROW_W+:CNT_ROW_W]   = trip_reg[set];
      assign read_conf[port*CONF_ROW_W+:CONF_ROW_W] = conf_reg[set];

      // Age is read by the training lanes only
      if (port >= `KX_SLOTS) begin : g_age
        assign read_age[(port-`KX_SLOTS)*AGE_ROW_W+:AGE_ROW_W] = age_reg[set];
      end
    end
  endgenerate

  assign lk_valid  = read_valid[0+:`KX_SLOTS*WAYS];
  assign lk_thread = read_thread[0+:`KX_SLOTS*WAYS];
  assign lk_gen    = read_gen[0+:`KX_SLOTS*WAYS];
  assign lk_domain = read_domain[0+:`KX_SLOTS*DOM_ROW_W];
  assign lk_tag    = read_tag[0+:`KX_SLOTS*TAG_ROW_W];
  assign lk_dir    = read_dir[0+:`KX_SLOTS*WAYS];
  assign lk_trip   = read_trip[0+:`KX_SLOTS*CNT_ROW_W];
  assign lk_conf   = read_conf[0+:`KX_SLOTS*CONF_ROW_W];

  assign tr_valid  = read_valid[`KX_SLOTS*WAYS+:`KX_LANES*WAYS];
  assign tr_thread = read_thread[`KX_SLOTS*WAYS+:`KX_LANES*WAYS];
  assign tr_gen    = read_gen[`KX_SLOTS*WAYS+:`KX_LANES*WAYS];
  assign tr_domain = read_domain[`KX_SLOTS*DOM_ROW_W+:`KX_LANES*DOM_ROW_W];
  assign tr_tag    = read_tag[`KX_SLOTS*TAG_ROW_W+:`KX_LANES*TAG_ROW_W];
  assign tr_dir    = read_dir[`KX_SLOTS*WAYS+:`KX_LANES*WAYS];
  assign tr_trip   = read_trip[`KX_SLOTS*CNT_ROW_W+:`KX_LANES*CNT_ROW_W];
  assign tr_conf   = read_conf[`KX_SLOTS*CONF_ROW_W+:`KX_LANES*CONF_ROW_W];
  assign tr_age    = read_age;

  // --------------------------------------------------------------------------
  // Next state per set
  // --------------------------------------------------------------------------
  genvar set_index;
  genvar way;
  generate
    for (set_index = 0; set_index < SETS; set_index = set_index + 1) begin : g_set
      wire write_0 = tw_valid[0] && (write_set_0 == set_index);
      wire write_1 = tw_valid[1] && (write_set_1 == set_index);
      wire write_any = write_0 || write_1;

      wire [WAYS-1:0] thread_written = write_1 ? write_thread_1 :
                                       write_0 ? write_thread_0 : thread_reg[set_index];
      wire [DOM_ROW_W-1:0] domain_written = write_1 ? write_domain_1 :
                                            write_0 ? write_domain_0 : domain_reg[set_index];
      wire [AGE_ROW_W-1:0] age_written = write_1 ? write_age_1 :
                                         write_0 ? write_age_0 : age_reg[set_index];

      // Flush of a held row
      wire [WAYS-1:0] hit_held;

      for (way = 0; way < WAYS; way = way + 1) begin : g_way
        assign hit_held[way] = kx_flush_hit(
            fl_threads,
            fl_dom_valid,
            fl_domain,
            thread_reg[set_index][way],
            domain_reg[set_index][way*`KX_DOM_W+:`KX_DOM_W]
        );
      end

      wire [WAYS-1:0] flushed = valid_reg[set_index] & hit_held;

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg[set_index] <= {WAYS{1'b0}};
          gen_reg[set_index]   <= {WAYS{1'b0}};
        end else if (write_1) begin
          valid_reg[set_index] <= write_valid_1;
          gen_reg[set_index]   <= write_gen_1;
        end else if (write_0) begin
          valid_reg[set_index] <= write_valid_0;
          gen_reg[set_index]   <= write_gen_0;
        end else begin
          valid_reg[set_index] <= valid_reg[set_index] & ~flushed;
          gen_reg[set_index]   <= gen_reg[set_index] ^ flushed;
        end
      end

      // Data fields have no reset
      always @(posedge clk) begin
        if (write_any) begin
          thread_reg[set_index] <= thread_written;
          domain_reg[set_index] <= domain_written;
          tag_reg[set_index]    <= write_1 ? write_tag_1 : write_tag_0;
          dir_reg[set_index]    <= write_1 ? write_dir_1 : write_dir_0;
          trip_reg[set_index]   <= write_1 ? write_trip_1 : write_trip_0;
          conf_reg[set_index]   <= write_1 ? write_conf_1 : write_conf_0;
          age_reg[set_index]    <= age_written;
        end
      end

      // Flattened entry arrays
      assign ent_valid[set_index*WAYS+:WAYS] = valid_reg[set_index];
      assign ent_gen[set_index*WAYS+:WAYS] = gen_reg[set_index];
      assign ent_thread[set_index*WAYS+:WAYS] = thread_reg[set_index];
      assign ent_domain[set_index*DOM_ROW_W+:DOM_ROW_W] = domain_reg[set_index];
      assign ent_tag[set_index*TAG_ROW_W+:TAG_ROW_W] = tag_reg[set_index];
      assign ent_dir[set_index*WAYS+:WAYS] = dir_reg[set_index];
      assign ent_trip[set_index*CNT_ROW_W+:CNT_ROW_W] = trip_reg[set_index];
      assign ent_conf[set_index*CONF_ROW_W+:CONF_ROW_W] = conf_reg[set_index];
      assign ent_age[set_index*AGE_ROW_W+:AGE_ROW_W] = age_reg[set_index];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Written rows of the last cycle
  // --------------------------------------------------------------------------
  reg [           `KX_LANES-1:0] wq_valid_reg;
  reg [     `KX_LANES*SET_W-1:0] wq_set_reg;
  reg [      `KX_LANES*WAYS-1:0] wq_row_valid_reg;
  reg [      `KX_LANES*WAYS-1:0] wq_row_thread_reg;
  reg [ `KX_LANES*DOM_ROW_W-1:0] wq_row_domain_reg;
  reg [ `KX_LANES*TAG_ROW_W-1:0] wq_row_tag_reg;
  reg [      `KX_LANES*WAYS-1:0] wq_row_dir_reg;
  reg [ `KX_LANES*CNT_ROW_W-1:0] wq_row_trip_reg;
  reg [`KX_LANES*CONF_ROW_W-1:0] wq_row_conf_reg;
  reg [ `KX_LANES*AGE_ROW_W-1:0] wq_row_age_reg;
  reg [      `KX_LANES*WAYS-1:0] wq_row_gen_reg;
  reg [      `KX_LANES*WAYS-1:0] wq_alloc_reg;
  reg [      `KX_LANES*WAYS-1:0] wq_invert_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wq_valid_reg <= {`KX_LANES{1'b0}};
    end else begin
      wq_valid_reg <= tw_valid;
    end
  end

  always @(posedge clk) begin
    wq_set_reg        <= tw_set;
    wq_row_valid_reg  <= tw_row_valid;
    wq_row_thread_reg <= tw_row_thread;
    wq_row_domain_reg <= tw_row_domain;
    wq_row_tag_reg    <= tw_row_tag;
    wq_row_dir_reg    <= tw_row_dir;
    wq_row_trip_reg   <= tw_row_trip;
    wq_row_conf_reg   <= tw_row_conf;
    wq_row_age_reg    <= tw_row_age;
    wq_row_gen_reg    <= tw_row_gen;
    wq_alloc_reg      <= tw_alloc;
    wq_invert_reg     <= tw_invert;
  end


  assign wq_valid      = wq_valid_reg;
  assign wq_set        = wq_set_reg;
  assign wq_row_valid  = wq_row_valid_reg;
  assign wq_row_thread = wq_row_thread_reg;
  assign wq_row_domain = wq_row_domain_reg;
  assign wq_row_tag    = wq_row_tag_reg;
  assign wq_row_dir    = wq_row_dir_reg;
  assign wq_row_trip   = wq_row_trip_reg;
  assign wq_row_conf   = wq_row_conf_reg;
  assign wq_row_age    = wq_row_age_reg;
  assign wq_row_gen    = wq_row_gen_reg;
  assign wq_alloc      = wq_alloc_reg;
  assign wq_invert     = wq_invert_reg;

endmodule
