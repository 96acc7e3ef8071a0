# Timing constraints of the vectoring block and its units, times in ps

set clock_period 2573
set clock_uncertainty 30

# Port budgets as in the equalizer
set input_delay_max [expr {0.25 * $clock_period}]
set input_delay_min 20
set output_delay_max [expr {0.25 * $clock_period}]
set output_delay_min 0

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty $clock_uncertainty [get_clocks clk]

# Port delays count from a virtual clock
# A unit laid out alone sees its neighbours through its ports, and they hang
# on the same balanced tree. The router gives this clock the latency of the
# unit's own tree, so a port is timed as a path between two registers.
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
# The synchronized reset has no buffer tree until placement builds one.
# syn/gmb_reset_timed.tcl drops this exception before the clock tree, so
# the layout signs off recovery and removal on every reset pin.
set_false_path -to [all_registers -async_pins]
