# Markab-NTB mkb_err layout constraints

source [file join $::env(MKB_SYN_DIR) constraint.sdc]

# Port budgets from the unit clock tree
# Time the ports from a register clock pin instead of the clk port, as the larger units do, so
# that this unit's own insertion delay (about 150 ps at the slow corner) is not charged to the
# neighbour's share of the period. The unit has no macro, so the first register clock pin serves.
# Before clock tree synthesis the pin sits on the ideal clock and adds nothing.
set reference_pin [lindex [all_registers -clock_pins] 0]
set input_delay_min_tree 40

# Clock latency expected at the reference pin, added to the through path limit during the
# layout (see syn/constraint.sdc). The layout report applies the budgets again with the
# latency it measures.
set reference_latency 100

set_port_budgets $input_delay_min_tree $reference_pin $reference_latency
