# Synthesis report by unit

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Write each line at once, so that the lines of this script keep their place among the reports
fconfigure stdout -buffering line

# Tie the build strap of a unit synthesized alone
# sp_node drives ring_enable from its RING_EN parameter, so the port is a constant in the node and
# its paths do not exist there. A unit synthesized alone sees it as a port with the unit budget.
if {$::env(DESIGN_NAME) ne "sp_node"} {
  set strap [get_ports -quiet ring_enable]
  if {[llength $strap] > 0} {
    set ring_value [expr {[string match "*_ring_*" $::env(DESIGN_NICKNAME)] ? 1 : 0}]
    set_case_analysis $ring_value $strap
    puts "units: ring_enable set to $ring_value"
  }
}

# Cells and area
puts "units: cell usage"
report_cell_usage -verbose
report_design_area

# List every macro
set macro_count [dict create]
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    dict incr macro_count [$master getName]
    puts "units: macro [$master getName] [$inst getName]"
  }
}
dict for {name count} $macro_count {
  puts [format "units: %4d x %s" $count $name]
}

# Check that every path is constrained
puts "units: constraint check"
check_setup -verbose

# Worst slack at each corner
foreach corner [sta::scenes] {
  foreach {check delay} {setup max hold min} {
    set path [lindex [find_timing_paths -path_delay $delay -scenes $corner] 0]
    if {$path eq ""} {
      error "report_units: no $check path at $corner"
    }
    puts [format "units: worst %s slack at %s %.1f ps" $check $corner [get_property $path slack]]
  }
}

# Sort endpoints by unit
# In the node, the first pattern that an endpoint's name matches takes it. Names below a kept unit
# use the hierarchy separator of the netlist, and flattened library cells keep their dotted names.
set units {
  "tag pipeline"          {*u_bank/u_pipe/*}
  "data array"            {*u_bank/u_data/*}
  "miss trackers"         {*u_bank/u_tracker/*}
  "bank, other"           {*u_bank/*}
  "core ports"            {u_core_ports/*}
  "coherence engine"      {u_coherence_engine/*}
  "cache agent"           {u_cache_agent/*}
  "writeback buffer"      {u_wb_buffer/*}
  "snoop handler"         {u_snoop_handler/* u_snoop_responder/*}
  "home agent and filter" {u_home/*}
  "memory port"           {u_mem_port/*}
  "router"                {u_router/*}
  "ring stop"             {*u_ring_stop/*}
  "I/O port"              {u_io_port/*}
  "registers"             {u_regs/*}
  "power manager"         {u_power/*}
}
set labels [dict keys $units]

# Collect endpoints
# The macro libraries describe their inputs as register inputs, so the macros are among these.
set endpoints [get_pins [all_registers -edge_triggered -data_pins]]
set unit_pins [dict create]
set unsorted 0

if {$::env(DESIGN_NAME) ne "sp_node"} {
  # Sort a unit synthesized alone by the instance at the top of each name
  # The instance names are compared as text, never as glob patterns, because generate names such
  # as gen_home[0].u_queue hold brackets, which a pattern reads as a set of characters.
  set other "$::env(DESIGN_NAME), other"
  set labels {}
  foreach pin $endpoints {
    set parts [split [get_full_name $pin] /]
    if {[llength $parts] > 2} {
      set label [lindex $parts 0]
    } else {
      set label $other
    }
    if {![dict exists $unit_pins $label] && $label ne $other} {
      lappend labels $label
    }
    dict lappend unit_pins $label $pin
  }
  lappend labels $other
} else {
  foreach pin $endpoints {
    set name [get_full_name $pin]
    set found 0
    foreach {label patterns} $units {
      foreach pattern $patterns {
        if {[string match $pattern $name]} {
          dict lappend unit_pins $label $pin
          set found 1
          break
        }
      }
      if {$found} {
        break
      }
    }
    if {!$found} {
      incr unsorted
      if {$unsorted <= 20} {
        puts "units: endpoint $name belongs to no unit"
      }
    }
  }
}
puts "units: [llength $endpoints] register and macro endpoints, $unsorted in no unit"

# Report the worst setup path of each unit
set summary {}
foreach label $labels {
  if {![dict exists $unit_pins $label]} {
    lappend summary [format "%-22s no endpoints" $label]
    continue
  }
  set pins [dict get $unit_pins $label]
  puts "units: worst setup path of $label ([llength $pins] endpoints)"
  report_checks -path_delay max -to $pins -format full -fields {fanout cap slew}
  set path [lindex [find_timing_paths -path_delay max -to $pins -group_path_count 1] 0]
  if {$path eq ""} {
    lappend summary [format "%-22s %6d endpoints, no constrained path" $label [llength $pins]]
    continue
  }
  set slack [format %.1f [get_property $path slack]]
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  lappend summary [format "%-22s %6d endpoints, slack %8s ps, %s -> %s" \
    $label [llength $pins] $slack $start $end]
}

# Worst path into the output ports
puts "units: worst setup path to an output port"
report_checks -path_delay max -to [all_outputs] -format full -fields {fanout cap slew}

# Paths from an input to an output have logic of neighbours on both sides in the node
puts "units: input to output paths"
report_checks -path_delay max -from [all_inputs -no_clocks] -to [all_outputs] \
  -group_path_count 20 -endpoint_path_count 1 -format end

puts "units: summary"
foreach line $summary {
  puts "units: $line"
}
puts "units: done"
