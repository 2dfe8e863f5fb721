// ============================================================================
// kx_pred_rsp.v : Late main selects of the prediction response
// ============================================================================

`include "kx_params.vh"

// Kept as its own module so that synthesis cannot fold the late main inputs
// back into the slot logic, because it sees no input arrival times. The
// selects are ternaries so that an unknown main input whose selected values
// agree gives a known field in a 4-state simulation.
(* keep_hierarchy *)
module kx_pred_rsp (
    // Late main inputs of slot 0 and slot 1
    input wire                   main_dir0,
    input wire [`KX_MCONF_W-1:0] main_conf0,
    input wire [`KX_MCONF_W-1:0] main_conf1,

    // Slot terms and confidence table
    input wire [         `KX_SLOTS-1:0] hit,
    input wire [         `KX_SLOTS-1:0] hit_loop,
    input wire [         `KX_SLOTS-1:0] eligible,
    input wire                          present0,
    input wire [(1<<`KX_MCONF_W)-1:0] low_table,

    // Response fields
    output wire [`KX_SLOTS-1:0] m_rsp_hit,
    output wire [`KX_SLOTS-1:0] m_rsp_override,
    output wire [`KX_SLOTS-1:0] m_rsp_loop_dir
);

  localparam MCONF_VALUES = 1 << `KX_MCONF_W;

  function select_conf;
    input [MCONF_VALUES-1:0] table_bits;
    input [`KX_MCONF_W-1:0] conf;
    begin
      select_conf = conf[1] ? (conf[0] ? table_bits[3] : table_bits[2]) :
                              (conf[0] ? table_bits[1] : table_bits[0]);
    end
  endfunction

  wire low0 = select_conf(low_table, main_conf0);
  wire low1 = select_conf(low_table, main_conf1);

  // Slot 1 is live unless slot 0 is present with a taken final direction.
  wire live1 = (eligible[0] && low0) ? !(present0 && hit_loop[0]) : !(present0 && main_dir0);

  assign m_rsp_hit      = {hit[1] && live1, hit[0]};
  assign m_rsp_override = {eligible[1] && low1 && live1, eligible[0] && low0};
  assign m_rsp_loop_dir = {hit_loop[1] && live1, hit_loop[0]};

endmodule
