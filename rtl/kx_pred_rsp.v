// ============================================================================
// kx_pred_rsp.v : Late main selects of the prediction response
// ============================================================================

`include "kx_params.vh"

// Kept as its own module because synthesis sees no input arrival times and
// would otherwise fold the late main inputs deep into the table logic.
(* keep_hierarchy *)
module kx_pred_rsp (
    // Late main inputs
    input wire                   main_dir0,
    input wire [`KX_MCONF_W-1:0] main_conf0,
    input wire [`KX_MCONF_W-1:0] main_conf1,

    // Slot 0 override term and slot 1 tables over the slot 0 confidence
    input wire                          eligible0,
    input wire [(1<<`KX_MCONF_W)-1:0] low_table,
    input wire [(1<<`KX_MCONF_W)-1:0] hit1_if_taken,
    input wire [(1<<`KX_MCONF_W)-1:0] hit1_if_not_taken,
    input wire [(1<<`KX_MCONF_W)-1:0] ovr1_if_taken,
    input wire [(1<<`KX_MCONF_W)-1:0] ovr1_if_not_taken,
    input wire [(1<<`KX_MCONF_W)-1:0] loop1_if_taken,
    input wire [(1<<`KX_MCONF_W)-1:0] loop1_if_not_taken,

    // Response fields driven by the main inputs
    output wire override0,
    output wire hit1,
    output wire override1,
    output wire loop_dir1
);

  localparam MCONF_W      = `KX_MCONF_W;
  localparam MCONF_VALUES = 1 << MCONF_W;

  // The tables are read through a tree of selects rather than an index, so
  // that an unknown confidence over equal entries stays known in a 4-state
  // simulation.
  function automatic conf_pick;
    input [MCONF_VALUES-1:0] values;
    input [MCONF_W-1:0] conf;
    reg [MCONF_VALUES-1:0] level;
    integer bit_index;
    integer value;
    begin
      level = values;
      for (bit_index = 0; bit_index < MCONF_W; bit_index = bit_index + 1) begin
        for (value = 0; value < (MCONF_VALUES >> (bit_index + 1)); value = value + 1) begin
          level[value] = conf[bit_index] ? level[2*value+1] : level[2*value];
        end
      end
      conf_pick = level[0];
    end
  endfunction

  wire hit1_taken      = conf_pick(hit1_if_taken, main_conf0);
  wire hit1_not_taken  = conf_pick(hit1_if_not_taken, main_conf0);
  wire ovr1_taken      = conf_pick(ovr1_if_taken, main_conf0);
  wire ovr1_not_taken  = conf_pick(ovr1_if_not_taken, main_conf0);
  wire loop1_taken     = conf_pick(loop1_if_taken, main_conf0);
  wire loop1_not_taken = conf_pick(loop1_if_not_taken, main_conf0);

  assign override0 = eligible0 && conf_pick(low_table, main_conf0);
  assign hit1      = main_dir0 ? hit1_taken : hit1_not_taken;
  assign override1 = conf_pick(low_table, main_conf1) && (main_dir0 ? ovr1_taken : ovr1_not_taken);
  assign loop_dir1 = main_dir0 ? loop1_taken : loop1_not_taken;

endmodule
