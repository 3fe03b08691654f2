# Markab-NTB mkb_tx layout constraints

source [file join $::env(MKB_SYN_DIR) constraint.sdc]

# Port budgets from the unit clock tree
# Time the ports from the write clock of the first packer bank macro, as the mkb_order layout
# does. Timed from the clk port, the 150 ps minimum left about 3,800 input endpoints short of
# hold after clock tree synthesis, and their repair reached the flow's buffer limit. The minimum input delay keeps
# the neighbour's clock-to-output delay of 40 ps. Before clock tree synthesis the pin sits on
# the ideal clock and adds nothing.
set reference_pin [get_pins {u_pack.g_bank[0].u_ram.g_rf64.g_tile[0].u_macro/wclk}]
set input_delay_min_tree 40

# Clock latency expected at the reference pin, added to the through path limit during the
# layout (see syn/constraint.sdc). The layout report applies the budgets again with the
# latency it measures.
set reference_latency 100

set_port_budgets $input_delay_min_tree $reference_pin $reference_latency
