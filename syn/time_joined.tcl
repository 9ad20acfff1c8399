# Timing of units joined at their ports

# Read both corners and the joined netlists
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(SP_LIBS_$corner) {
    read_liberty -corner $corner $lib
  }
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

# Report the worst register-to-register paths across each joined interface
# Setup is checked at the slow corner and hold at the fast one. A negative slack is reported as
# a figure, and make synth-join fails on it after this script is done.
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
  foreach {check delay corner} {setup max WC hold min BC} {
    set path [lindex [find_timing_paths -path_delay $delay -through $pins -scenes $corner \
      -group_path_count 1] 0]
    if {$path eq ""} {
      error "time_joined: $group has no register-to-register $check path at $corner"
    }
    puts [format "joined: %s, %s at %s, slack %.1f ps, %s -> %s" $group $check $corner \
      [get_property $path slack] [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
    report_checks -path_delay $delay -through $pins -scenes $corner -format full
  }
}
puts "joined: done"
