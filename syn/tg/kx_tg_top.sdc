# ============================================================================
# kx_tg_top.sdc : Kalix-TG timing constraints at 533 MHz
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clk_period      1876
set clk_port        [get_ports clk]

create_clock -name clk -period $clk_period $clk_port

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------
set io_delay        [expr {0.20 * $clk_period}]
set driver_cell     BUFx2_ASAP7_75t_R
set output_load     3.898

# Reset is sampled like any other input because it is synchronous.
set data_inputs     [lsearch -inline -all -not -exact [all_inputs] $clk_port]

# Hold at the ports. A neighbouring flop of this clock can change an input
# right after the edge, and a receiving flop holds for 0 ps, so the earliest
# input arrival and the output hold budget are both 0 ps.
set early_delay     0

# Port delays, drive and load
set_input_delay     -max $io_delay    -clock clk $data_inputs
set_input_delay     -min $early_delay -clock clk $data_inputs
set_output_delay    -max $io_delay    -clock clk [all_outputs]
set_output_delay    -min $early_delay -clock clk [all_outputs]
set_driving_cell    -lib_cell $driver_cell -pin Y $data_inputs
set_load            $output_load [all_outputs]
