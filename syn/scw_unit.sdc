# ============================================================================
# scw_unit.sdc : unit runs, top constraints plus unit pins
# ============================================================================

# A unit keeps the pin names of its interfaces, which the top-level port
# patterns do not match. Its reset and APB pins get the same delays as the
# top-level ports they come from.
source syn/scw.sdc

set unit_inputs [get_ports {rst apb.paddr* apb.psel apb.penable apb.pwrite apb.pwdata*
                            apb.pstrb* apb.pprot*}]
set_input_delay  -max $input_max -clock clk $unit_inputs
set_input_delay  -min $input_min -clock clk $unit_inputs
set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $unit_inputs
