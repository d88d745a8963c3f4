# CLOCK
# The flow hands the value of clk_period to ABC as its delay target.
set clk_period 2220
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# PORT BUDGETS
# A unit port gets 30 percent of the cycle outside the unit for setup. For
# hold, the flop driving an input adds at least 20 ps after its clock edge,
# and the flop capturing an output needs no margin after its own.
set port_max_delay [expr {0.3 * $clk_period}]
set port_min_delay 20

set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]

# The port delays count from the clock pin of one flop of the unit, not from
# the ideal clock edge. In the parent the flops that drive and capture these
# ports sit on the same clock tree as the unit's own, so once the tree is
# built each port sees the insertion delay of that corner. Taken from the
# ideal edge, every input that goes straight into a flop failed hold by about
# the insertion delay (170 ps at the fast corner in pra_ingress). Before the
# tree is built the pin is at the ideal edge, so synthesis sees the same
# budgets. A unit without flops keeps the ideal edge.
set port_clock_pins {}
foreach pin [get_pins -quiet -of_objects [get_cells -quiet -hierarchical -filter "ref_name =~ DFF*"] \
  -filter "direction == input && is_clock"] {
  lappend port_clock_pins [get_full_name $pin]
}
set port_clock_pins [lsort $port_clock_pins]
set port_reference {}
if {[llength $port_clock_pins] > 0} {
  set port_reference [list -reference_pin [get_pins [lindex $port_clock_pins 0]]]
}

set_input_delay -clock clk_i {*}$port_reference -max $port_max_delay $data_inputs
set_input_delay -clock clk_i {*}$port_reference -min $port_min_delay $data_inputs
set_output_delay -clock clk_i {*}$port_reference -max $port_max_delay [all_outputs]
set_output_delay -clock clk_i {*}$port_reference -min 0 [all_outputs]

# BLOCK BUDGETS
# These ports are driven or captured by a flop of the parent, which leaves
# far less than 666 ps outside the block. Each gets the parent's delay
# outside the block, plus 150 ps for the wire to the parent's flop, about
# the setup slack that pra_gram_lane and pra_ingress lost from synthesis to
# layout. For pra_llr_scale the delay outside is the latest arrival at the
# pins of u_scale in pra_llr. For the factorization blocks it is 666 ps
# plus the block's slack in its own run, minus the slack of the same path
# in pra_chol (diag_i -34.2 and 530.0 ps, x_o -4.4 and 384.6 ps).
# Only the maximum delay changes, so the minimum delays still count from
# the reference pin.
set port_wire_delay 150
set block_budgets {
  pra_chol_pivot     input  diag_i     102
  pra_chol_rows_lane output x_o        277
  pra_llr_scale      input  diff_set_i 106
  pra_llr_scale      input  scale_i    110
  pra_llr_scale      input  diff_i     110
}
foreach {block direction port outside} $block_budgets {
  if {[current_design] ne $block} {
    continue
  }
  set block_ports [get_ports -quiet $port]
  if {![llength $block_ports]} {
    error "$block has no port $port"
  }
  set_${direction}_delay -clock clk_i {*}$port_reference -max [expr {$outside + $port_wire_delay}] \
    $block_ports
}

# RESET
# rst_ni is driven by a reset synchronizer flop on clk_i, so its earliest
# change is that flop's clock-to-output delay. 32 ps is the fast-corner
# delay of DFFHQNx1 at its lightest load, which covers the removal time of
# the asynchronous-reset flops (about 26 ps before placement).
set_input_delay -clock clk_i {*}$port_reference -min 32 [get_ports rst_ni]
