# Markab-NTB mkb_rx layout constraints

source [file join $::env(MKB_SYN_DIR) constraint.sdc]

# Port budgets from the unit clock tree
# Time the ports from the clock at one of the unit's registers instead of the clk port, as
# the mkb_order layout does. This unit's tree is five buffers deep (348 to 417 ps at the slow
# corner). Timed from the clk port, the 150 ps minimum left 2,170 input endpoints short of
# hold by up to 191 ps, and their repair took 9,378 buffers. The register sits near the early
# end of the tree. The minimum input delay keeps the neighbour's clock-to-output delay of 40 ps.
set reference_pin [get_pins {s1_last_reg[0]*/CLK}]
set input_delay_min_tree 40

# Clock latency expected at the reference pin, added to the through path limit during the
# layout (see syn/constraint.sdc). The layout report applies the budgets again with the
# latency it measures.
set reference_latency 350

set_port_budgets $input_delay_min_tree $reference_pin $reference_latency
