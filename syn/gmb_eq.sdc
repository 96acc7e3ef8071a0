# Timing constraints of both builds, times in ps

set clock_period 2573
set clock_uncertainty 30

# Neighbors launch and capture on clk, so ports get a share of the period
set input_delay_max [expr {0.25 * $clock_period}]
set input_delay_min 20
set output_delay_max [expr {0.25 * $clock_period}]
set output_delay_min 0

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty $clock_uncertainty [get_clocks clk]

# Port delays count from a virtual clock
# Every unit is laid out alone, but its neighbours sit on the same balanced
# tree. The router gives the virtual clock the latency of the unit's own tree,
# so a port is timed as a path between two registers of that tree. Against the
# ideal edge the minimum delays would miss hold by the whole insertion delay
# and pull long hold chains into the reset and data inputs.
create_clock -name clk_port -period $clock_period
set_clock_uncertainty $clock_uncertainty [get_clocks clk_port]

set data_inputs [all_inputs -no_clocks]

set_input_delay -clock clk_port -max $input_delay_max $data_inputs
set_input_delay -clock clk_port -min $input_delay_min $data_inputs
set_output_delay -clock clk_port -max $output_delay_max [all_outputs]
set_output_delay -clock clk_port -min $output_delay_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]

# Reset recovery and removal untimed before placement
# The synchronized reset reaches every control flop and has no buffer tree
# until placement repairs it, so only data pins are timed in synthesis and
# placement. The layout drops this exception before the clock tree is built
# (syn/gmb_reset_timed.tcl), so the tree, the repairs and the sign-off time
# the reset pins. At the top level this also covers the external rst_n, which
# reaches only the synchronizer's asynchronous pins.
set_false_path -to [all_registers -async_pins]
