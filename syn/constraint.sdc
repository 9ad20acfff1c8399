# sp_node timing constraints

current_design sp_node

# Clock for the whole node, ring interface included
# The flow reads the period from the line below by its name, so keep it as clk_period.
set clk_period 2222
create_clock -name clk -period $clk_period [get_ports clk]

# Jitter and the skew of a clock tree that is not yet built
set_clock_uncertainty 50 [get_clocks clk]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2 [all_outputs]

# Set the delays of one port group
proc sp_port_delay {direction patterns max_delay min_delay} {
  set ports [get_ports -quiet -filter "direction == ${direction}put" $patterns]
  if {[llength $ports] == 0} {
    error "sp_port_delay: no ${direction}put matches $patterns"
  }
  if {$direction eq "in"} {
    set_input_delay -clock clk -max $max_delay $ports
    set_input_delay -clock clk -min $min_delay $ports
  } else {
    set_output_delay -clock clk -max $max_delay $ports
    set_output_delay -clock clk -min $min_delay $ports
  }
}

# Every neighbour launches from a flop and captures in a flop on the same clock. The minimum
# input delay, 40 ps, is that flop's clock-to-output time at the fast corner, so a hold check
# sees the earliest change that the neighbour can make. The minimum output delay, -20 ps, asks
# our outputs to hold past the neighbour's hold time at the fast corner, with no route delay
# assumed.
set in_min 40
set out_min -20

# Core ports
# Each core launches its channels from flops and captures ours in flops. The maximum is that
# flop plus the route from the core to the node, about a quarter of the period.
sp_port_delay in  {core_*} 550 $in_min
sp_port_delay out {core_*} 550 $out_min

# Ring links
# The die-to-die adapter registers every flit on both sides, but it sits at the die edge, so
# the route takes about a third of the period.
sp_port_delay in  {east_* west_*} 750 $in_min
sp_port_delay out {east_* west_*} 750 $out_min

# Memory master and I/O slave
# The memory controller and the I/O bridge drive and capture AXI from flops next to the node.
sp_port_delay in  {m_axi_* s_axi_*} 550 $in_min
sp_port_delay out {m_axi_* s_axi_*} 550 $out_min

# Register bus, power handshake and interrupt
# These cross the SoC's own decode and interrupt logic before a flop, so half the period is
# given to the outside.
sp_port_delay in  {apb_*} 1100 $in_min
sp_port_delay out {apb_*} 1100 $out_min
sp_port_delay in  {power_req_*} 1100 $in_min
sp_port_delay out {power_* irq} 1100 $out_min

# Straps and reset
# node_id and test_enable are set before reset ends and do not change in mission mode, and
# the reset controller drives rst from a flop. They get the same budget as the register bus.
sp_port_delay in  {node_id* test_enable rst} 1100 $in_min

# Reset paths before placement
# The reset nets are not buffered until placement, so their unbuffered fanout would hide every
# data path. Only data pins are timed here. The exceptions cover the external reset and the cache
# domain reset (rst_cache), which the power manager also asserts from its own flop during cache
# off. syn/pre_cts.tcl removes both before clock tree synthesis, once placement has buffered
# the reset nets, so routing times them.
set_false_path -from [get_ports rst]
set sp_cache_reset [get_nets -quiet rst_cache]
if {[llength $sp_cache_reset] == 0} {
  error "constraint.sdc: net rst_cache not found"
}
set_false_path -through $sp_cache_reset
