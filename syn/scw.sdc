# ============================================================================
# scw.sdc : clock and port constraints, times in picoseconds
# ============================================================================

set clock_period 2604
set input_max    [expr {$clock_period * 0.40}]
set input_min    50
set output_max   [expr {$clock_period * 0.40}]
set output_min   50

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Every input but the clock, reset included, with separate late and early
# arrival. Each unit run reads this file too, and its pins take the budget of
# the top's ports because the layout gives every unit pin that budget, so a
# unit timed here meets the arrival that it will see after layout.
set data_inputs  [all_inputs -no_clocks]
set_input_delay  -max $input_max  -clock clk $data_inputs
set_input_delay  -min $input_min  -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
