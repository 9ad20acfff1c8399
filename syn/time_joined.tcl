# Timing of units joined at their ports

# Read the slow corner and the joined netlists
foreach lib $::env(SP_LIBS) {
  read_liberty $lib
}
set listing [open netlists.txt]
foreach netlist [split [string trim [read $listing]] "\n"] {
  read_verilog $netlist
}
close $listing
read_verilog joined.v
link_design joined

# Apply the unit constraints and leave the open ports untimed
# Joined ports carry no budget, so a path across a joined port is timed from its launching flop
# to its capturing flop. Paths from and to the ports left open are the units' own figures.
source $::env(SP_ROOT)/syn/unit.sdc
set_false_path -from [all_inputs -no_clocks]
set_false_path -to [all_outputs]

# Tie the build strap
# sp_node drives every ring_enable port from RING_EN, and these runs are of the ring build.
foreach port [get_ports -quiet *__ring_enable] {
  set_case_analysis 1 $port
}
puts "joined: [llength [get_cells -hierarchical *]] cells"

# Report the worst register-to-register path across each joined interface
set groups [dict create]
set listing [open joins.txt]
while {[gets $listing line] >= 0} {
  lassign [split $line " "] net first port second other
  regexp {^[^.]+} $port interface
  dict lappend groups "$first.$interface -> $second" $net
}
close $listing

dict for {group nets} $groups {
  set pins {}
  foreach net $nets {
    # A bus is found by its bits
    set objects [get_nets -quiet $net]
    if {[llength $objects] == 0} {
      set objects [get_nets -quiet "${net}*"]
    }
    if {[llength $objects] == 0} {
      error "time_joined: net $net not found"
    }
    foreach pin [get_pins -of_objects $objects] {
      lappend pins $pin
    }
  }
  set path [lindex [find_timing_paths -path_delay max -through $pins -group_path_count 1] 0]
  if {$path eq ""} {
    puts "joined: $group, no register-to-register path"
    continue
  }
  puts [format "joined: %s, slack %.1f ps, %s -> %s" $group [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
  report_checks -path_delay max -through $pins -format full
}
puts "joined: done"
