# Markab-NTB unit timing at the slow corner

# Load libraries and netlist
foreach library $::env(LIB_FILES) {
  read_liberty $library
}
read_verilog $::env(NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# Report constraint gaps
puts "== constraint check"
check_setup -verbose

# Count leaf cells, in all and per top-level instance
puts "== cells"
set leaf_count 0
array set unit_cells {}
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  incr leaf_count
  set name [get_full_name $cell]
  set unit [lindex [split [lindex [split $name "/"] 0] "."] 0]
  if {$unit eq $name} {
    set unit "(top level)"
  }
  if {![info exists unit_cells($unit)]} {
    set unit_cells($unit) 0
  }
  incr unit_cells($unit)
}
puts "cells $leaf_count"
foreach unit [lsort [array names unit_cells]] {
  puts "unit $unit $unit_cells($unit)"
}

# Report the worst setup paths
puts "== setup paths"
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 3

# Print the time one class of port path takes of its budget
# A port path is measured from the port, so the budget it needs is its own delay
# (with the setup time at a register) whatever input or output delay the SDC sets.
proc report_port_path {label args} {
  set ends [find_timing_paths -path_delay max -group_path_count 1 -endpoint_path_count 1 {*}$args]
  if {[llength $ends] == 0} {
    puts "$label none"
    return
  }
  set end [lindex $ends 0]
  set points [get_property $end points]
  set period [get_property [get_clocks clk] period]
  set slack [get_property $end slack]
  set start_arrival [get_property [lindex $points 0] arrival]
  set end_arrival [get_property [lindex $points end] arrival]
  if {$label eq "input"} {
    set used [expr {$period - $start_arrival - $slack}]
  } elseif {$label eq "output"} {
    set used $end_arrival
  } else {
    set used [expr {$end_arrival - $start_arrival}]
  }
  puts [format "%s used %.3f slack %.3f from %s to %s" $label $used $slack \
    [get_full_name [get_property $end startpoint]] [get_full_name [get_property $end endpoint]]]
}

# Measure the port paths
puts "== port paths"
set macros [get_cells -hierarchical -quiet -filter "ref_name =~ fake*"]
set capture_pins [all_registers -data_pins]
if {[llength $macros] > 0} {
  set capture_pins [concat $capture_pins [get_pins -quiet -of_objects $macros -filter "direction == input"]]
}
set launch_cells [concat [all_registers] $macros]
report_port_path input -from [all_inputs -no_clocks] -to $capture_pins
report_port_path output -from $launch_cells -to [all_outputs]
report_port_path through -from [all_inputs -no_clocks] -to [all_outputs]

# Time the paths from a register of one unit to a register of another
# Such a path passes a pin of a top-level instance, so only a netlist that keeps its
# units apart has any. Paths from and to the ports of the design are left to the summary.
set boundary_pins {}
foreach cell [get_cells -quiet *] {
  if {[get_property $cell is_hierarchical]} {
    set boundary_pins [concat $boundary_pins [get_pins -quiet -of_objects $cell]]
  }
}
if {[llength $boundary_pins] > 0} {
  puts "== boundary paths"
  set crossing [list -from $launch_cells -through $boundary_pins -to $capture_pins]
  report_checks -path_delay max {*}$crossing -group_path_count 10 -endpoint_path_count 1 \
    -fields {fanout cap slew} -digits 3
  set ends [find_timing_paths -path_delay max {*}$crossing -group_path_count 1]
  if {[llength $ends] > 0} {
    puts [format "boundary worst slack %.3f" [get_property [lindex $ends 0] slack]]
  } else {
    puts "boundary worst slack none"
  }
}

# Summarize setup slack
puts "== setup summary"
report_worst_slack -max -digits 3
report_tns -digits 3
puts "violating endpoints [sta::endpoint_violation_count max]"
