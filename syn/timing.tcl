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
  -fields {fanout cap slew} -digits 1

# Summarize setup slack
puts "== setup summary"
report_worst_slack -max -digits 1
report_tns -digits 1
puts "violating endpoints [sta::endpoint_violation_count max]"
