# CLOCK
# The flow hands the value of clk_period to ABC as its delay target.
set clk_period 2220
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# PORT BUDGETS
# A unit port gets 30 percent of the cycle outside the unit for setup. For
# hold, the flop driving an input is assumed to add at least 20 ps, and the
# logic behind an output to need no margin.
set port_max_delay [expr {0.3 * $clk_period}]
set port_min_delay 20

set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]

set_input_delay -clock clk_i -max $port_max_delay $data_inputs
set_input_delay -clock clk_i -min $port_min_delay $data_inputs
set_output_delay -clock clk_i -max $port_max_delay [all_outputs]
set_output_delay -clock clk_i -min 0 [all_outputs]

# RESET
# rst_ni is driven by a reset synchronizer flop on clk_i, so its earliest
# change is that flop's clock-to-output delay. 32 ps is the fast-corner
# delay of DFFHQNx1 at its lightest load, which covers the removal time of
# the asynchronous-reset flops (about 26 ps before placement).
set_input_delay -clock clk_i -min 32 [get_ports rst_ni]
