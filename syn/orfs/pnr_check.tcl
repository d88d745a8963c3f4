suppress_message STA 1212
define_corners WC BC
foreach lib $::env(SYN_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(SYN_BC_LIBS) {
  read_liberty -corner BC $lib
}
read_db $::env(PNR_RESULTS)/6_final.odb
read_sdc $::env(PNR_RESULTS)/6_1_fill.sdc
read_spef $::env(PNR_RESULTS)/6_final.spef
set_propagated_clock [all_clocks]

set failures {}
proc fail {what} {
  lappend ::failures $what
}

# One number from the metrics a flow step wrote, or an empty string
proc metric {step key} {
  set path $::env(PNR_LOGS)/$step.json
  if {![file readable $path]} {
    return ""
  }
  set file [open $path]
  set value ""
  regexp "\"$key\"\\s*:\\s*(\[0-9.e+-\]+)" [read $file] -> value
  close $file
  return $value
}

# SIZE
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set cell_area 0.0
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
}
set placed [metric 3_5_place_dp detailedplace__design__instance__count__stdcell]
if {$placed eq ""} {
  puts "PNR cells after placement not found"
  fail "placement metrics"
} else {
  puts "PNR cells after placement $placed"
}
puts [format "PNR cells %d and %d macros after routing" $cells $macros]
puts [format "PNR core area %.1f um2" $core_area]
puts [format "PNR utilisation %.1f %%" [expr {100.0 * $cell_area / $core_area}]]

# Largest peak of the layout steps, from the flow's own step logs
set peak_kb 0
foreach log [glob -nocomplain $::env(PNR_LOGS)/\[2-6\]_*.log] {
  set file [open $log]
  foreach {-> kb} [regexp -all -inline {Peak memory: ([0-9]+)KB} [read $file]] {
    if {$kb > $peak_kb} {
      set peak_kb $kb
    }
  }
  close $file
}
if {$peak_kb == 0} {
  puts "PNR peak memory not found"
  fail "step logs"
} else {
  puts [format "PNR peak memory %.1f GB" [expr {$peak_kb / 1048576.0}]]
}

# ROUTING
# A net with fewer than two pins has nothing to route.
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts [format "PNR routed nets %d of %d" [expr {$nets - $unrouted}] $nets]
if {$nets == 0 || $unrouted > 0} {
  fail "unrouted nets"
}

# The router's own count after its last iteration
set drc [metric 5_2_route detailedroute__route__drc_errors]
if {$drc eq ""} {
  puts "PNR DRC count not found"
  fail "DRC count"
} else {
  puts "PNR DRC count $drc"
  if {$drc > 0} {
    fail "DRC"
  }
}

# TIMING
# The worst slack of one path group, or an empty string when it has no path
proc worst_slack {group delay corner args} {
  set ends [find_timing_paths -path_group $group -path_delay $delay -corner $corner \
    -group_path_count 1 {*}$args]
  if {[llength $ends] == 0} {
    return ""
  }
  return [get_property [lindex $ends 0] slack]
}

proc check_slack {name group delay corner args} {
  set slack [worst_slack $group $delay $corner {*}$args]
  if {$slack eq ""} {
    puts "PNR $name no path"
    fail $name
    return
  }
  puts [format "PNR %s %.1f ps" $name $slack]
  if {$slack < 0} {
    fail $name
  }
}

check_slack "setup WC" clk_i max WC
check_slack "setup BC" clk_i max BC
# The register-to-register figure only splits out a part of setup WC, so a
# unit with a single register stage (pra_gram_lane) has none and passes.
set reg_slack [worst_slack clk_i max WC -from [all_registers] -to [all_registers]]
if {$reg_slack eq ""} {
  puts "PNR setup reg-to-reg WC none"
} else {
  puts [format "PNR setup reg-to-reg WC %.1f ps" $reg_slack]
  if {$reg_slack < 0} {
    fail "setup reg-to-reg WC"
  }
}
check_slack "hold BC" clk_i min BC
check_slack "hold WC" clk_i min WC
if {[llength [get_ports -quiet rst_ni]] > 0} {
  check_slack "recovery WC" asynchronous max WC
  check_slack "removal BC" asynchronous min BC
}

puts "TIMING setup clk_i WC"
report_checks -path_delay max -corner WC -path_group clk_i -fields {fanout cap} -digits 1
puts "TIMING setup reg-to-reg WC"
report_checks -path_delay max -corner WC -path_group clk_i -from [all_registers] \
  -to [all_registers] -fields {fanout cap} -digits 1
puts "TIMING hold clk_i BC"
report_checks -path_delay min -corner BC -path_group clk_i -digits 1
puts "TIMING hold clk_i WC"
report_checks -path_delay min -corner WC -path_group clk_i -digits 1
puts "TIMING recovery WC"
report_checks -path_delay max -corner WC -path_group asynchronous -digits 1
puts "TIMING removal BC"
report_checks -path_delay min -corner BC -path_group asynchronous -digits 1
report_tns -digits 1
report_clock_skew -setup -corner WC -digits 1
report_clock_skew -hold -corner BC -digits 1
report_clock_latency -scenes WC -digits 1
report_clock_latency -scenes BC -digits 1

if {[llength $failures] == 0} {
  puts "PNR PASS"
} else {
  puts "PNR FAIL: [join $failures {, }]"
  exit 1
}
