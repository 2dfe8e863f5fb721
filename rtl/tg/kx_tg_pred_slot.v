// ============================================================================
// kx_tg_pred_slot.v : P2 provider and alternate select of one slot
// ============================================================================

`include "kx_tg_params.vh"

module kx_tg_pred_slot (
    // Lookup controls sampled in P1
    input wire en,
    input wire alt_allow,

    // Tags formed in P0, T1 first
    input wire [`KX_TG_TABLES*`KX_TG_TAG_W-1:0] tag,

    // Entries of the slot's banks, T1 first
    input wire [`KX_TG_TABLES*`KX_TG_TAG_W-1:0] entry_tag,
    input wire [             `KX_TG_TABLES-1:0] entry_valid,
    input wire [`KX_TG_TABLES*`KX_TG_CTR_W-1:0] entry_ctr,
    input wire [             `KX_TG_TABLES-1:0] entry_useful,
    input wire [`KX_TG_TABLES*`KX_TG_GEN_W-1:0] entry_gen,
    input wire [         `KX_TG_BASE_CTR_W-1:0] base_ctr,

    // Selection
    output reg  [`KX_TG_PROV_W-1:0] provider,
    output reg  [ `KX_TG_GEN_W-1:0] prov_gen,
    output reg                      prov_new,
    output reg                      prov_dir,
    output reg                      alt_dir,
    output wire                     alt_decided,
    output wire                     dir,
    output wire [`KX_TG_CONF_W-1:0] conf
);

  localparam TABLES = `KX_TG_TABLES;
  localparam TAG_W = `KX_TG_TAG_W;
  localparam CTR_W = `KX_TG_CTR_W;
  localparam GEN_W = `KX_TG_GEN_W;
  localparam BCTR_W = `KX_TG_BASE_CTR_W;
  localparam CONF_W = `KX_TG_CONF_W;
  localparam PROV_W = `KX_TG_PROV_W;

  localparam [CTR_W-1:0] CTR_MIN = {CTR_W{1'b0}};
  localparam [CTR_W-1:0] CTR_MAX = {CTR_W{1'b1}};
  localparam [BCTR_W-1:0] BASE_MIN = {BCTR_W{1'b0}};
  localparam [BCTR_W-1:0] BASE_MAX = {BCTR_W{1'b1}};

  localparam [CONF_W-1:0] CONF_NONE = 2'd0;
  localparam [CONF_W-1:0] CONF_LOW = 2'd1;
  localparam [CONF_W-1:0] CONF_MID = 2'd2;
  localparam [CONF_W-1:0] CONF_HIGH = 2'd3;

  // --------------------------------------------------------------------------
  // Entry decode
  // --------------------------------------------------------------------------
  // Everything but the hit comes from the banks' entry flops, so it settles
  // while the tag RAM is still being read.
  wire [       TABLES-1:0] hit;
  wire [       TABLES-1:0] table_dir;
  wire [       TABLES-1:0] table_new;
  wire [TABLES*CONF_W-1:0] table_conf;

  genvar index;
  generate
    for (index = 0; index < TABLES; index = index + 1) begin : g_table
      wire [CTR_W-1:0] ctr = entry_ctr[index*CTR_W+:CTR_W];
      wire             saturated = (ctr == CTR_MIN) || (ctr == CTR_MAX);
      wire             near = (ctr == CTR_MIN + 1'b1) || (ctr == CTR_MAX - 1'b1);
      wire             weak_ctr = (ctr == `KX_TG_CTR_WEAK_NT) || (ctr == `KX_TG_CTR_WEAK_T);

      assign hit[index] = entry_valid[index] &&
                          (entry_tag[index*TAG_W+:TAG_W] == tag[index*TAG_W+:TAG_W]);
      assign table_dir[index] = ctr[CTR_W-1];
      assign table_new[index] = weak_ctr && !entry_useful[index];
      assign table_conf[index*CONF_W+:CONF_W] = saturated ? CONF_HIGH : near ? CONF_MID : CONF_LOW;
    end
  endgenerate

  wire base_dir = base_ctr[BCTR_W-1];
  wire [CONF_W-1:0] base_conf = ((base_ctr == BASE_MIN) || (base_ctr == BASE_MAX)) ?
      CONF_LOW : CONF_NONE;

  // --------------------------------------------------------------------------
  // Provider and alternate
  // --------------------------------------------------------------------------
  // Scanned from T4 down: seen_any marks a hit at or above the table and
  // seen_one exactly one, which is then the provider.
  wire [TABLES:0] seen_any;
  wire [TABLES:0] seen_one;
  wire [TABLES-1:0] prov_sel;
  wire [TABLES-1:0] alt_sel;

  assign seen_any[TABLES] = 1'b0;
  assign seen_one[TABLES] = 1'b0;

  generate
    for (index = 0; index < TABLES; index = index + 1) begin : g_scan
      wire lit = en && hit[index];

      assign seen_any[index] = seen_any[index+1] || lit;
      assign seen_one[index] = (seen_one[index+1] && !lit) || (!seen_any[index+1] && lit);
      assign prov_sel[index] = lit && !seen_any[index+1];
      assign alt_sel[index]  = lit && seen_one[index+1];
    end
  endgenerate

  wire prov_base = !seen_any[0];
  wire alt_base = !seen_any[0] || seen_one[0];

  // --------------------------------------------------------------------------
  // Selected fields
  // --------------------------------------------------------------------------
  reg [CONF_W-1:0] prov_conf;
  reg [CONF_W-1:0] alt_conf;
  reg [PROV_W-1:0] code;

  integer i;
  always @* begin
    provider  = `KX_TG_PROV_BASE;
    prov_gen  = {GEN_W{1'b0}};
    prov_new  = 1'b0;
    prov_dir  = prov_base && base_dir;
    prov_conf = {CONF_W{prov_base}} & base_conf;
    alt_dir   = alt_base && base_dir;
    alt_conf  = {CONF_W{alt_base}} & base_conf;
    code      = `KX_TG_PROV_BASE;
    for (i = 0; i < TABLES; i = i + 1) begin
      code      = code + 1'b1;
      provider  = provider | ({PROV_W{prov_sel[i]}} & code);
      prov_gen  = prov_gen | ({GEN_W{prov_sel[i]}} & entry_gen[i*GEN_W+:GEN_W]);
      prov_new  = prov_new | (prov_sel[i] & table_new[i]);
      prov_dir  = prov_dir | (prov_sel[i] & table_dir[i]);
      prov_conf = prov_conf | ({CONF_W{prov_sel[i]}} & table_conf[i*CONF_W+:CONF_W]);
      alt_dir   = alt_dir | (alt_sel[i] & table_dir[i]);
      alt_conf  = alt_conf | ({CONF_W{alt_sel[i]}} & table_conf[i*CONF_W+:CONF_W]);
    end
  end

  // --------------------------------------------------------------------------
  // Use-alternate rule
  // --------------------------------------------------------------------------
  assign alt_decided = prov_new && alt_allow;
  assign dir         = alt_decided ? alt_dir : prov_dir;
  assign conf        = alt_decided ? alt_conf : prov_conf;

endmodule
