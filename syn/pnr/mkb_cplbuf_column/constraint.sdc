# Markab-NTB mkb_cplbuf_column layout constraints

source [file join $::env(MKB_SYN_DIR) constraint.sdc]

# Port budgets from the part clock tree
# Time the ports from the write clock of the first macro of the lane A write queue, as the
# mkb_order layout does. Every port of the part is a port of mkb_cplbuf or a net between its
# parts, and either end sits on the same balanced tree. The minimum input delay keeps the
# neighbour's clock-to-output delay of 40 ps. Before clock tree synthesis the pin sits on the
# ideal clock and adds nothing.
set reference_pin [get_pins {u_queue_a.g_rf64.g_tile[0].u_macro/wclk}]
set input_delay_min_tree 40

# Clock latency expected at the reference pin, added to the through path limit during the
# layout (see syn/constraint.sdc). The layout report applies the budgets again with the
# latency it measures.
set reference_latency 100

set_port_budgets $input_delay_min_tree $reference_pin $reference_latency
