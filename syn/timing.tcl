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

# Count cells
puts "== cells"
puts "cells [llength [get_cells *]]"

# Report the worst setup paths
puts "== setup paths"
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1

# Summarize setup slack
puts "== setup summary"
report_worst_slack -max -digits 1
report_tns -digits 1
puts "violating endpoints [sta::endpoint_violation_count max]"
