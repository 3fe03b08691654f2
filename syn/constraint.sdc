# Markab-NTB unit constraints

# Core clock, 400 MHz (ASAP7 time unit is 1 ps)
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]

# Port budgets
# Every unit and part is timed with the same shares of the period, so that a path from a
# register of one unit to a register of the next fits the clock. A connection may pass
# combinationally through one other unit on its way, so the period is shared as
#   output budget + wire + through budget + wire + input budget = 2500 ps
# for a forward port (data, valid and status, launched from a register) and for a
# handshake port (ready and pop, which most units compute from their own state).
set wire_budget           100
set through_budget        250
set forward_output_budget 400
set forward_input_budget  [expr {$clk_period - $forward_output_budget - 2 * $wire_budget - $through_budget}]
set handshake_output_budget 1000
set handshake_input_budget  [expr {$clk_period - $handshake_output_budget - 2 * $wire_budget - $through_budget}]

# Through budgets by the classes of the two ports
# A path through a unit spends what the unit that drives its input and the unit that takes its
# output leave of the period. From a forward input to a handshake output that is 850 ps. From a
# handshake input to a forward output it is less than nothing, so such a path must not exist.
proc through_budget_of {input_class output_class} {
  global clk_period wire_budget forward_output_budget handshake_output_budget
  global forward_input_budget handshake_input_budget
  set upstream [expr {$input_class eq "forward" ? $forward_output_budget : $handshake_output_budget}]
  set downstream [expr {$output_class eq "forward" ? $forward_input_budget : $handshake_input_budget}]
  return [expr {$clk_period - $upstream - $downstream - 2 * $wire_budget}]
}

# Minimum delays bound hold at the same edge. The minimum input delay counts the launching
# register's own clock tree insertion delay (about 110 ps in a unit layout) and its clock-to-
# output delay, because after clock tree synthesis every register of this unit captures that
# much after the edge.
set input_delay_min  150
set output_delay_min 0

set data_inputs       [all_inputs -no_clocks]
set handshake_inputs  [get_ports -quiet {*_ready *_pop} -filter "direction == input"]
set forward_inputs    {}
foreach port $data_inputs {
  if {[lsearch -exact $handshake_inputs $port] < 0} {
    lappend forward_inputs $port
  }
}
set handshake_outputs [get_ports -quiet {*_ready *_pop} -filter "direction == output"]
set forward_outputs   {}
foreach port [all_outputs] {
  if {[lsearch -exact $handshake_outputs $port] < 0} {
    lappend forward_outputs $port
  }
}

# Apply the budgets as port delays
# The layout constraint files call this again with a clock tree sink of their own unit as
# the reference, a smaller minimum input delay and the clock latency expected at that sink.
# With a reference pin an input's delay starts at the clock arrival of that pin, while the
# required time of a path delay limit does not move with it, so the latency is added to the
# limit of every path from an input straight to an output. The layout report measures the
# latency of the routed clock tree and applies the budgets again with it.
proc set_port_budgets {input_min {reference_pin {}} {reference_latency 0}} {
  global clk_period input_delay_min output_delay_min
  global forward_inputs handshake_inputs forward_outputs handshake_outputs
  global forward_input_budget handshake_input_budget forward_output_budget handshake_output_budget
  set reference {}
  if {$reference_pin ne {}} {
    set reference [list -reference_pin $reference_pin]
  }
  foreach {ports budget} [list $forward_inputs $forward_input_budget $handshake_inputs $handshake_input_budget] {
    if {[llength $ports] == 0} {
      continue
    }
    set_input_delay -max [expr {$clk_period - $budget}] -clock clk {*}$reference $ports
    set_input_delay -min $input_min -clock clk {*}$reference $ports
  }
  foreach {ports budget} [list $forward_outputs $forward_output_budget $handshake_outputs $handshake_output_budget] {
    if {[llength $ports] == 0} {
      continue
    }
    set_output_delay -max [expr {$clk_period - $budget}] -clock clk {*}$reference $ports
    set_output_delay -min $output_delay_min -clock clk {*}$reference $ports
  }

  # Hold every path from an input straight to an output to the through budget of its classes.
  # The port delays of both ends count in a path delay constraint, so they are added to it.
  foreach {inputs input_budget input_class} [list $forward_inputs $forward_input_budget forward \
                                                  $handshake_inputs $handshake_input_budget handshake] {
    foreach {outputs output_budget output_class} [list $forward_outputs $forward_output_budget forward \
                                                       $handshake_outputs $handshake_output_budget handshake] {
      if {[llength $inputs] == 0 || [llength $outputs] == 0} {
        continue
      }
      set through [through_budget_of $input_class $output_class]
      set limit [expr {2 * $clk_period - $input_budget - $output_budget + $through + $reference_latency}]
      set_max_delay $limit -from $inputs -to $outputs
    }
  }
}
set_port_budgets $input_delay_min

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# Reset before placement
# Drop paths from rst_n while the netlist is unplaced. Its net feeds every register
# and gets buffers only during placement, so its delay means nothing until then.
if {[info exists ::env(MKB_BEFORE_PLACEMENT)] && $::env(MKB_BEFORE_PLACEMENT)} {
  set_false_path -from [get_ports rst_n]
}
