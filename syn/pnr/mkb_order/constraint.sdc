# Markab-NTB mkb_order layout constraints

source [file join $::env(MKB_SYN_DIR) constraint.sdc]

# Port budgets from the unit clock tree
# Time the ports from the clock at a queue macro instead of the clk port. This unit's tree
# is five buffers deep (about 300 ps at the slow corner), and a neighbouring register on the
# same balanced tree launches and captures that late as well. Timed from the clk port, the
# 150 ps minimum left 4,330 input endpoints short of hold by up to 190 ps after clock tree
# synthesis. The minimum input delay keeps the neighbour's clock-to-output delay of 40 ps.
# Before clock tree synthesis the pin sits on the ideal clock and adds nothing.
set reference_pin [get_pins {u_np.u_ram.g_rf64.g_tile[0].u_macro/wclk}]
set input_delay_min_tree 40

# Clock latency expected at the reference pin, added to the through path limit during the
# layout (see syn/constraint.sdc). The layout report applies the budgets again with the
# latency it measures.
set reference_latency 300

set_port_budgets $input_delay_min_tree $reference_pin $reference_latency
