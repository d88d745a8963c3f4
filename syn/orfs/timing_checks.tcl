# SETUP AT THE SLOW CORNER
puts "TIMING setup clk_i WC"
report_checks -path_delay max -corner WC -path_group clk_i -fields {fanout} -digits 1
puts "TIMING setup reg-to-reg WC"
report_checks -path_delay max -corner WC -path_group clk_i -from [all_registers] \
  -to [all_registers] -fields {fanout} -digits 1
puts "TIMING setup endpoints WC"
report_checks -path_delay max -corner WC -path_group clk_i -group_path_count 20 \
  -endpoint_path_count 1 -format end -digits 1
report_tns -digits 1

# HOLD AT THE FAST CORNER
puts "TIMING hold clk_i BC"
report_checks -path_delay min -corner BC -path_group clk_i -digits 1

# RESET PINS
# Recovery and removal are listed apart, because rst_ni is not buffered yet.
puts "TIMING recovery WC"
report_checks -path_delay max -corner WC -path_group asynchronous -digits 1
puts "TIMING removal BC"
report_checks -path_delay min -corner BC -path_group asynchronous -digits 1
