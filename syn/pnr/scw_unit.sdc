# ============================================================================
# scw_unit.sdc : clock and port constraints of one unit, in picoseconds
# ============================================================================

set clock_period     2604
set input_max        [expr {$clock_period * 0.40}]
set input_min        50
set output_max       [expr {$clock_period * 0.40}]
set output_min       50
set setup_margin     50
set hold_margin      20
set boundary_latency 400

create_clock -name clk -period $clock_period [get_ports clk]

# Port delays are taken from a virtual clock with the insertion delay of a
# large unit's tree, because in the chip the register on the far side of a
# port hangs from the same balanced tree as the one here. 400 ps lies
# within the register latency of scw_wmem and scw_proc.1 between BC and WC,
# so their ports are timed close to the chip on both sides. Units with a
# shallower tree pay for it with hold cells on their outputs. It is a source
# latency, because a propagated virtual clock loses its network latency once
# the tree is built.
create_clock -name clk_boundary -period $clock_period
set_clock_latency -source $boundary_latency [get_clocks clk_boundary]

# The same latency stands for the tree until it is built, so that synthesis
# and placement do not take it off the input paths
set_clock_latency $boundary_latency [get_clocks clk]

# Hold is checked on one edge, so the jitter that the setup margin holds
# cancels there and a smaller margin is kept for the tree's variation.
set_clock_uncertainty -setup $setup_margin [get_clocks {clk clk_boundary}]
set_clock_uncertainty -hold  $hold_margin  [get_clocks {clk clk_boundary}]

# Every input but the clock, reset included, with late and early arrival
set data_inputs [all_inputs -no_clocks]
set_input_delay  -max $input_max  -clock clk_boundary $data_inputs
set_input_delay  -min $input_min  -clock clk_boundary $data_inputs
set_output_delay -max $output_max -clock clk_boundary [all_outputs]
set_output_delay -min $output_min -clock clk_boundary [all_outputs]

set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
