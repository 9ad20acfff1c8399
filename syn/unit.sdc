# Timing constraints of one unit synthesized alone

# Same clock as the node
set clk_period 2222
create_clock -name clk -period $clk_period [get_ports clk]

# A unit below a clock gate, such as a ring output, also takes the gated clock as a port. It is
# given the node clock's period and edges, because the gate only removes pulses.
set gated_port [get_ports -quiet gated_clk]
if {[llength $gated_port] > 0} {
  create_clock -name gated_clk -period $clk_period $gated_port
}
set_clock_uncertainty 50 [all_clocks]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2 [all_outputs]

# Unit ports
# Neighbouring units launch and capture these from flops, so the outside takes a quarter of the
# period for the flop and the route, as at the core ports. Paths that the unit does not register
# at its edge are therefore timed against three quarters of the period here, which is optimistic
# for a path that crosses two units.
# The minimums are those of the node's ports. An input changes no earlier than the neighbour's
# clock-to-output time at the fast corner, 40 ps. The minimum output delay, -20 ps, makes an
# output hold past the neighbour's hold time at the fast corner, with no route delay assumed.
set unit_inputs [all_inputs -no_clocks]
set unit_outputs [all_outputs]
set_input_delay -clock clk -max 550 $unit_inputs
set_input_delay -clock clk -min 40 $unit_inputs
set_output_delay -clock clk -max 550 $unit_outputs
set_output_delay -clock clk -min -20 $unit_outputs

# Reset paths before placement
# The reset net is not buffered until placement, so only data pins are timed here.
# A unit without a reset port, such as an array, has no exception to set.
set unit_reset [get_ports -quiet rst]
if {[llength $unit_reset] > 0} {
  set_false_path -from $unit_reset
}
