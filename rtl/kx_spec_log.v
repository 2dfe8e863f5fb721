// ============================================================================
// kx_spec_log.v : Banked undo log of one thread
// ============================================================================

`include "kx_params.vh"

module kx_spec_log #(
    parameter THREAD    = 0,
    parameter SETS      = `KX_SETS,
    parameter FTQ_DEPTH = `KX_FTQ_DEPTH,
    parameter LOG_DEPTH = `KX_LOG_DEPTH,
    parameter LOG_BANKS = `KX_LOG_BANKS,
    parameter REC_W     = $clog2(FTQ_DEPTH) + $clog2(SETS) + `KX_CNT_W + `KX_DOM_W + 10
) (
    input wire clk,
    input wire rst_n,

    // Append at the tail, slot 0 first
    input wire [                 `KX_SLOTS-1:0] app_valid,
    input wire [       $clog2(FTQ_DEPTH)+1-1:0] app_ftq,
    input wire [`KX_SLOTS*($clog2(SETS)+2)-1:0] app_entry,
    input wire [                 `KX_SLOTS-1:0] app_gen,
    input wire [       `KX_SLOTS*`KX_CNT_W-1:0] app_old,
    input wire [                 `KX_SLOTS-1:0] app_loop_dir,
    input wire [                 `KX_SLOTS-1:0] app_main_dir,
    input wire [                 `KX_SLOTS-1:0] app_override,
    input wire [                 `KX_SLOTS-1:0] app_confident,
    input wire [                 `KX_DOM_W-1:0] app_domain,
    input wire [                 `KX_SLOTS-1:0] app_dead,

    // Kills
    input wire [                 `KX_LANES-1:0] kill_valid,
    input wire [`KX_LANES*($clog2(SETS)+2)-1:0] kill_entry,
    input wire                                  fl_valid,
    input wire [                           1:0] fl_kind,
    input wire                                  fl_thread,
    input wire [                 `KX_DOM_W-1:0] fl_domain,

    // Head retire and tail removal
    input wire [                    1:0] ret_num,
    input wire [$clog2(LOG_BANKS+1)-1:0] pop_num,

    // Corrected direction
    input wire                         fdir_we,
    input wire [$clog2(LOG_DEPTH)-1:0] fdir_pos,
    input wire                         fdir_value,

    // Pointers and occupancy
    output wire [  $clog2(LOG_DEPTH)-1:0] tail_pos,
    output wire [$clog2(LOG_DEPTH+1)-1:0] occ,
    output wire [$clog2(LOG_DEPTH+1)-1:0] free,

    // Head and head+1 records, with this cycle's kills in the dead bit
    output wire [2*REC_W-1:0] hd_rec,
    output wire [        1:0] hd_dead,

    // Youngest LOG_BANKS records, youngest first
    output wire [LOG_BANKS*REC_W-1:0] grp_rec,
    output wire [      LOG_BANKS-1:0] grp_dead
);

  localparam SET_W = $clog2(SETS);
  localparam ENTRY_W = SET_W + `KX_WAY_W;
  localparam FTQ_PTR_W = $clog2(FTQ_DEPTH) + 1;
  localparam CNT_W = `KX_CNT_W;
  localparam DOM_W = `KX_DOM_W;
  localparam POS_W = $clog2(LOG_DEPTH);
  localparam LOG_CNT_W = $clog2(LOG_DEPTH + 1);
  localparam BANK_W = $clog2(LOG_BANKS);
  localparam BANK_CNT_W = $clog2(LOG_BANKS + 1);
  localparam ROWS = LOG_DEPTH / LOG_BANKS;
  localparam ROW_W = POS_W - BANK_W;
  localparam integer LAST_ROW_INT = ROWS - 1;
  localparam [ROW_W-1:0] LAST_ROW = LAST_ROW_INT[ROW_W-1:0];

  // --------------------------------------------------------------------------
  // Record layout
  // --------------------------------------------------------------------------
  localparam R_DOM = 0;
  localparam R_FDIR = R_DOM + DOM_W;
  localparam R_CONF = R_FDIR + 1;
  localparam R_OVR = R_CONF + 1;
  localparam R_MAIN = R_OVR + 1;
  localparam R_LOOP = R_MAIN + 1;
  localparam R_OLD = R_LOOP + 1;
  localparam R_GEN = R_OLD + CNT_W;
  localparam R_ENTRY = R_GEN + 1;
  localparam R_SLOT = R_ENTRY + ENTRY_W;
  localparam R_FTQ = R_SLOT + 1;

  `include "kx_func.vh"

  // --------------------------------------------------------------------------
  // Position arithmetic modulo LOG_DEPTH
  // --------------------------------------------------------------------------
  function automatic [POS_W-1:0] pos_add;
    input [POS_W-1:0] pos;
    input [POS_W-1:0] delta;
    reg [POS_W:0] sum;
    begin
      sum = {1'b0, pos} + {1'b0, delta};
      if (sum >= LOG_DEPTH) begin
        sum = sum - LOG_DEPTH;
      end
      pos_add = sum[POS_W-1:0];
    end
  endfunction

  function automatic [POS_W-1:0] pos_sub;
    input [POS_W-1:0] pos;
    input [POS_W-1:0] delta;
    reg [POS_W:0] diff;
    begin
      diff = {1'b0, pos} + LOG_DEPTH - {1'b0, delta};
      if (diff >= LOG_DEPTH) begin
        diff = diff - LOG_DEPTH;
      end
      pos_sub = diff[POS_W-1:0];
    end
  endfunction

  function automatic kill_hit;
    input [ENTRY_W-1:0] entry;
    input [DOM_W-1:0] domain;
    begin
      kill_hit = (kill_valid[0] && (kill_entry[0+:ENTRY_W] == entry)) ||
                 (kill_valid[1] && (kill_entry[ENTRY_W+:ENTRY_W] == entry)) ||
                 kx_flush_match(fl_valid, fl_kind, fl_thread, fl_domain, THREAD[0], domain);
    end
  endfunction

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  reg     [LOG_DEPTH*REC_W-1:0] rec_reg;
  reg     [      LOG_DEPTH-1:0] dead_reg;
  reg     [          POS_W-1:0] head_reg;
  reg     [          POS_W-1:0] tail_reg;
  reg     [      LOG_CNT_W-1:0] occ_reg;

  // --------------------------------------------------------------------------
  // Incoming records
  // --------------------------------------------------------------------------
  reg     [`KX_SLOTS*REC_W-1:0] app_rec;
  reg     [      `KX_SLOTS-1:0] app_dead_now;
  integer                       slot;

  always @* begin
    for (slot = 0; slot < `KX_SLOTS; slot = slot + 1) begin
      app_rec[slot*REC_W+R_FTQ+:FTQ_PTR_W] = app_ftq;
      app_rec[slot*REC_W+R_SLOT] = slot[0];
      app_rec[slot*REC_W+R_ENTRY+:ENTRY_W] = app_entry[slot*ENTRY_W+:ENTRY_W];
      app_rec[slot*REC_W+R_GEN] = app_gen[slot];
      app_rec[slot*REC_W+R_OLD+:CNT_W] = app_old[slot*CNT_W+:CNT_W];
      app_rec[slot*REC_W+R_LOOP] = app_loop_dir[slot];
      app_rec[slot*REC_W+R_MAIN] = app_main_dir[slot];
      app_rec[slot*REC_W+R_OVR] = app_override[slot];
      app_rec[slot*REC_W+R_CONF] = app_confident[slot];
      app_rec[slot*REC_W+R_FDIR] = app_override[slot] ? app_loop_dir[slot] : app_main_dir[slot];
      app_rec[slot*REC_W+R_DOM+:DOM_W] = app_domain;
      app_dead_now[slot] = app_dead[slot] || kill_hit(app_entry[slot*ENTRY_W+:ENTRY_W], app_domain);
    end
  end

  // --------------------------------------------------------------------------
  // Pointer update
  // --------------------------------------------------------------------------
  wire [    POS_W-1:0] app_num = {{(POS_W - 1) {1'b0}}, app_valid[0]} +
                                 {{(POS_W - 1) {1'b0}}, app_valid[1]};
  wire [POS_W-1:0] slot1_pos = app_valid[0] ? pos_add(tail_reg, 1) : tail_reg;
  wire [POS_W-1:0] pop_pos = {{(POS_W - BANK_CNT_W) {1'b0}}, pop_num};
  wire [POS_W-1:0] ret_pos = {{(POS_W - 2) {1'b0}}, ret_num};
  wire [LOG_CNT_W-1:0] occ_next = occ_reg + app_num - ret_pos - pop_pos;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg <= {POS_W{1'b0}};
      tail_reg <= {POS_W{1'b0}};
      occ_reg  <= {LOG_CNT_W{1'b0}};
    end else begin
      head_reg <= pos_add(head_reg, ret_pos);
      tail_reg <= pos_sub(pos_add(tail_reg, app_num), pop_pos);
      occ_reg  <= occ_next;
    end
  end

  // --------------------------------------------------------------------------
  // Record storage
  // --------------------------------------------------------------------------
  // Records and dead bits are data. Occupancy bounds every read, so they
  // take no reset.
  genvar pos;
  generate
    for (pos = 0; pos < LOG_DEPTH; pos = pos + 1) begin : gen_pos
      wire [POS_W-1:0] pos_id = pos;
      wire             app0_here = app_valid[0] && (tail_reg == pos_id);
      wire             app1_here = app_valid[1] && (slot1_pos == pos_id);

      always @(posedge clk) begin
        if (app0_here) begin
          rec_reg[pos*REC_W+:REC_W] <= app_rec[0+:REC_W];
          dead_reg[pos] <= app_dead_now[0];
        end else if (app1_here) begin
          rec_reg[pos*REC_W+:REC_W] <= app_rec[REC_W+:REC_W];
          dead_reg[pos] <= app_dead_now[1];
        end else begin
          if (fdir_we && (fdir_pos == pos_id)) begin
            rec_reg[pos*REC_W+R_FDIR] <= fdir_value;
          end
          if (kill_hit(rec_reg[pos*REC_W+R_ENTRY+:ENTRY_W], rec_reg[pos*REC_W+R_DOM+:DOM_W])) begin
            dead_reg[pos] <= 1'b1;
          end
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Head reads
  // --------------------------------------------------------------------------
  wire [POS_W-1:0] head1_pos = pos_add(head_reg, 1);
  wire [REC_W-1:0] head0_rec = rec_reg[head_reg*REC_W+:REC_W];
  wire [REC_W-1:0] head1_rec = rec_reg[head1_pos*REC_W+:REC_W];

  assign hd_rec = {head1_rec, head0_rec};
  assign hd_dead[0] = dead_reg[head_reg] || kill_hit(
      head0_rec[R_ENTRY+:ENTRY_W], head0_rec[R_DOM+:DOM_W]
  );
  assign hd_dead[1] = dead_reg[head1_pos] || kill_hit(
      head1_rec[R_ENTRY+:ENTRY_W], head1_rec[R_DOM+:DOM_W]
  );

  // --------------------------------------------------------------------------
  // Banked group read
  // --------------------------------------------------------------------------
  // Position p sits in bank p % LOG_BANKS, row p / LOG_BANKS. Each bank reads
  // one row, and the banks are rotated so that record 0 is at tail - 1.
  wire [          POS_W-1:0] top_pos = pos_sub(tail_reg, 1);
  wire [         BANK_W-1:0] top_bank = top_pos[BANK_W-1:0];
  wire [          ROW_W-1:0] top_row = top_pos[POS_W-1:BANK_W];
  wire [          ROW_W-1:0] below_row = (top_row == {ROW_W{1'b0}}) ? LAST_ROW : top_row - 1'b1;
  wire [LOG_BANKS*REC_W-1:0] bank_rec;
  wire [      LOG_BANKS-1:0] bank_dead;

  genvar bank;
  generate
    for (bank = 0; bank < LOG_BANKS; bank = bank + 1) begin : gen_bank
      wire [BANK_W-1:0] bank_id = bank;
      wire [ ROW_W-1:0] row;
      wire [ POS_W-1:0] bank_pos = {row, bank_id};
      wire [ REC_W-1:0] rec = rec_reg[bank_pos*REC_W+:REC_W];

      if (bank == 0) begin : gen_first
        assign row = top_row;
      end else begin : gen_other
        assign row = (bank_id > top_bank) ? below_row : top_row;
      end

      assign bank_rec[bank*REC_W+:REC_W] = rec;
      assign bank_dead[bank] = dead_reg[bank_pos] || kill_hit(
          rec[R_ENTRY+:ENTRY_W], rec[R_DOM+:DOM_W]
      );
    end

    for (bank = 0; bank < LOG_BANKS; bank = bank + 1) begin : gen_group
      wire [BANK_W-1:0] index = bank;
      wire [BANK_W-1:0] source = top_bank - index;

      assign grp_rec[bank*REC_W+:REC_W] = bank_rec[source*REC_W+:REC_W];
      assign grp_dead[bank] = bank_dead[source];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign tail_pos = tail_reg;
  assign occ = occ_reg;
  assign free = LOG_DEPTH[LOG_CNT_W-1:0] - occ_reg;

endmodule
