# Markab-NTB mkb_split layout constraints

source [file join $::env(MKB_SYN_DIR) constraint.sdc]

# Port budgets from the unit clock tree
# Time the ports from a register clock pin instead of the clk port, so that this unit's own
# insertion delay is not charged to the neighbour's share of the period. A neighbouring
# register on the same balanced tree launches and captures that late as well. The minimum
# input delay keeps the neighbour's clock-to-output delay of 40 ps. Before clock tree
# synthesis the pin sits on the ideal clock and adds nothing.
set reference_pin [lindex [all_registers -clock_pins] 0]
set input_delay_min_tree 40

# Clock latency expected at the reference pin, added to the through path limit during the
# layout (see syn/constraint.sdc). The layout report applies the budgets again with the
# latency it measures.
set reference_latency 100

set_port_budgets $input_delay_min_tree $reference_pin $reference_latency
