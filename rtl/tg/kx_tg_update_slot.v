// ============================================================================
// kx_tg_update_slot.v : Training rules and allocation of one slot
// ============================================================================

`include "kx_tg_params.vh"

module kx_tg_update_slot (
    // Slot decisions, registered in C1
    input wire                     train,
    input wire                     need,
    input wire                     base_prov,
    input wire [`KX_TG_TABLES-1:0] prov_table,
    input wire [`KX_TG_TABLES-1:0] longer,
    input wire [ `KX_TG_GEN_W-1:0] gen,
    input wire                     taken,
    input wire                     useful_write,
    input wire                     useful_value,

    // Entry view of the slot's banks after forwarding, table 1 low
    input wire [             `KX_TG_TABLES-1:0] view_valid,
    input wire [`KX_TG_TABLES*`KX_TG_CTR_W-1:0] view_ctr,
    input wire [             `KX_TG_TABLES-1:0] view_useful,
    input wire [`KX_TG_TABLES*`KX_TG_GEN_W-1:0] view_gen,
    input wire [         `KX_TG_BASE_CTR_W-1:0] view_base,

    // Bank writes, table 1 low
    output wire [             `KX_TG_TABLES-1:0] wr_en,
    output wire [             `KX_TG_TABLES-1:0] wr_valid,
    output wire [`KX_TG_TABLES*`KX_TG_CTR_W-1:0] wr_ctr,
    output wire [             `KX_TG_TABLES-1:0] wr_useful,
    output wire [`KX_TG_TABLES*`KX_TG_GEN_W-1:0] wr_gen,
    output wire [             `KX_TG_TABLES-1:0] wr_tag_en,

    // Base write
    output wire                         base_wr_en,
    output wire [`KX_TG_BASE_CTR_W-1:0] base_wr_ctr,

    // Rule 3 outcome
    output wire alloc,
    output wire fail
);

  localparam TABLES = `KX_TG_TABLES;
  localparam CTR_W = `KX_TG_CTR_W;
  localparam GEN_W = `KX_TG_GEN_W;
  localparam BCTR_W = `KX_TG_BASE_CTR_W;
  localparam [CTR_W-1:0] CTR_MAX = {CTR_W{1'b1}};
  localparam [BCTR_W-1:0] BCTR_MAX = {BCTR_W{1'b1}};

  // --------------------------------------------------------------------------
  // Allocation choice
  // --------------------------------------------------------------------------
  wire [TABLES-1:0] free = longer & ~(view_valid & view_useful);
  wire [TABLES-1:0] pick = free & (~free + 1'b1);
  wire [TABLES-1:0] table_alloc = need ? pick : {TABLES{1'b0}};
  wire [TABLES-1:0] table_clear = (need && (free == {TABLES{1'b0}})) ? longer : {TABLES{1'b0}};

  assign alloc = need && (free != {TABLES{1'b0}});
  assign fail  = need && (free == {TABLES{1'b0}});

  // --------------------------------------------------------------------------
  // Entry writes
  // --------------------------------------------------------------------------
  genvar table_index;
  generate
    for (table_index = 0; table_index < TABLES; table_index = table_index + 1) begin : g_table
      wire [CTR_W-1:0] ctr = view_ctr[table_index*CTR_W+:CTR_W];
      wire [GEN_W-1:0] entry_gen = view_gen[table_index*GEN_W+:GEN_W];
      wire gen_match = (entry_gen == gen);
      wire provider = train && prov_table[table_index] && gen_match;
      wire new_entry = table_alloc[table_index];
      wire cleared = table_clear[table_index];

      wire [CTR_W-1:0] ctr_step = taken ? ((ctr == CTR_MAX) ? ctr : ctr + 1'b1) :
                                          ((ctr == {CTR_W{1'b0}}) ? ctr : ctr - 1'b1);
      wire [CTR_W-1:0] ctr_alloc = taken ? `KX_TG_CTR_WEAK_T : `KX_TG_CTR_WEAK_NT;

      assign wr_en[table_index] = provider || new_entry || cleared;
      assign wr_valid[table_index] = view_valid[table_index] || new_entry;
      assign wr_ctr[table_index*CTR_W+:CTR_W] = new_entry ? ctr_alloc : provider ? ctr_step : ctr;
      assign wr_useful[table_index] = (new_entry || cleared) ? 1'b0 :
                                      (provider && useful_write) ? useful_value :
                                      view_useful[table_index];
      assign wr_gen[table_index*GEN_W+:GEN_W] = new_entry ? entry_gen + 1'b1 : entry_gen;
      assign wr_tag_en[table_index] = new_entry;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Base counter
  // --------------------------------------------------------------------------
  assign base_wr_en = train && base_prov;
  assign base_wr_ctr = taken ? ((view_base == BCTR_MAX) ? view_base : view_base + 1'b1) :
                               ((view_base == {BCTR_W{1'b0}}) ? view_base : view_base - 1'b1);

endmodule
