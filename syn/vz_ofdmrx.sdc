# =============================================================================
# vz_ofdmrx.sdc : clock and port timing of the receiver
# =============================================================================

# Standard-cell time unit is the picosecond, load unit the femtofarad
set clk_period   2604
set io_max       [expr {0.30 * $clk_period}]
set io_min       [expr {0.02 * $clk_period}]
set port_load    4.0
set port_driver  BUFx2_ASAP7_75t_R

# The same file serves the top and each unit built alone
set design_name  [current_design]
if {![string match vz_* $design_name]} {
  set design_name [get_name $design_name]
}

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
create_clock -name clk -period $clk_period [get_ports clk]

# Jitter and margin count against setup. Hold compares one edge with itself,
# so it carries only a skew and variation margin; the propagated tree gives
# the real skew after clock tree synthesis.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold  20 [get_clocks clk]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------
# A neighbour is assumed to launch no earlier than io_min after the edge and
# to need its inputs io_max before the next one. Outputs are held to the same
# budget, so a unit's minimum output delay is the negative of io_min.
set inputs [all_inputs -no_clocks]

set_driving_cell -lib_cell $port_driver -pin Y $inputs
set_load $port_load [all_outputs]

set_input_delay  -clock clk -max $io_max $inputs
set_input_delay  -clock clk -min $io_min $inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min [expr {-$io_min}] [all_outputs]

# At the top, rst_n reaches only the asynchronous inputs of the reset
# synchronizers, which release it on clk, so the port carries no timed path.
# A unit's rst_n comes from such a synchronizer and keeps its recovery and
# removal checks.
if {[string match vz_ofdmrx* $design_name]} {
  set_false_path -from [get_ports rst_n]
}
