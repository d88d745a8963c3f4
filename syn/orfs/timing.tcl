define_corners WC BC
foreach lib $::env(SYN_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(SYN_BC_LIBS) {
  read_liberty -corner BC $lib
}

# BLACK BOX MODELS
# Every black box is replaced by the timing models that the run of its module
# wrote. slang gives each instance a module of its own, named
# <module>$<instance path>, so the references are renamed to the model cell
# in a copy of the netlist.
set netlist $::env(SYN_NETLIST)
set model_cells {}
set open_boxes {}
suppress_msg 1551
if {[llength $::env(SYN_MODELS)]} {
  set handle [open $netlist]
  set text [read $handle]
  close $handle
  foreach {module folder} $::env(SYN_MODELS) {
    if {![file exists [file join $folder model_WC.lib]] && $::env(SYN_PARTIAL) ne ""} {
      lappend open_boxes $module
      continue
    }
    foreach corner {WC BC} {
      set lib [file join $folder model_$corner.lib]
      if {![file exists $lib]} {
        error "no timing model $lib for the black box $module"
      }
      read_liberty -corner $corner $lib
    }
    regsub -all -line "^(\\s+)\\\\?$module\\\$\\S*" $text "\\1$module" text
    lappend model_cells $module
  }
  foreach {line module} [regexp -all -inline -line {^\s+\\?(pra_\w+)\$\S*} $text] {
    if {$module ni $open_boxes} {
      error "the black box $module has no timing model"
    }
  }
  set netlist [file join $::env(SYN_MODEL_DIR) linked.v]
  set handle [open $netlist w]
  puts -nonewline $handle $text
  close $handle
}

read_verilog $netlist
link_design $::env(SYN_TOP)
read_sdc $::env(SYN_SDC)

# PATH GROUPS
# The clk_i group keeps the flops and ports of this netlist. The data pins of
# the RAM macros and of the black boxes get groups of their own, and the reset
# pins of the black boxes are kept apart from the data pins, because rst_ni is
# not buffered yet.
proc input_pins {cells names} {
  set pins {}
  foreach pin [get_pins -quiet -of_objects $cells -filter "direction == input"] {
    if {![get_property $pin is_clock] && (([get_property $pin name] eq "rst_ni") == ($names eq "reset"))} {
      lappend pins $pin
    }
  }
  return $pins
}

set macros [get_cells -quiet -hierarchical -filter "ref_name =~ fake*"]
set boxes {}
foreach module $model_cells {
  lappend boxes {*}[get_cells -quiet -hierarchical -filter "ref_name == $module"]
}
set groups {clk_i}
foreach {group cells names} [list macro_pins $macros data unit_inputs $boxes data unit_resets $boxes reset] {
  set pins [input_pins $cells $names]
  if {[llength $pins]} {
    group_path -name $group -to $pins
    lappend groups $group
  }
}

# SETUP AT THE SLOW CORNER
foreach group $groups {
  if {$group eq "unit_resets"} {
    continue
  }
  puts "TIMING setup $group WC"
  report_checks -path_delay max -corner WC -path_group $group -fields {fanout} -digits 1
}
foreach group {clk_i macro_pins} {
  if {$group in $groups} {
    puts "TIMING setup reg-to-reg $group WC"
    report_checks -path_delay max -corner WC -path_group $group -from [all_registers] \
      -to [all_registers] -fields {fanout} -digits 1
  }
}
puts "TIMING setup endpoints WC"
report_checks -path_delay max -corner WC -group_path_count 20 -endpoint_path_count 1 \
  -format end -digits 1
report_tns -digits 1

# HOLD AT THE FAST CORNER
foreach group $groups {
  if {$group eq "unit_resets"} {
    continue
  }
  puts "TIMING hold $group BC"
  report_checks -path_delay min -corner BC -path_group $group -digits 1
}

# RESET PINS
puts "TIMING recovery WC"
report_checks -path_delay max -corner WC -path_group asynchronous -digits 1
puts "TIMING removal BC"
report_checks -path_delay min -corner BC -path_group asynchronous -digits 1
if {"unit_resets" in $groups} {
  puts "TIMING unit resets WC BC"
  report_checks -path_delay max -corner WC -path_group unit_resets -digits 1
  report_checks -path_delay min -corner BC -path_group unit_resets -digits 1
}

# SUMMARY
proc worst {delay corner group args} {
  set paths [find_timing_paths -path_delay $delay -corner $corner -path_group $group {*}$args]
  if {![llength $paths]} {
    return "none"
  }
  return [format "%.1f" [get_property [lindex $paths 0] slack]]
}

with_output_to_variable unconstrained {
  check_setup -unconstrained_endpoints
}
set unconstrained_count 0
regexp {(\d+) unconstrained endpoint} $unconstrained unconstrained_match unconstrained_count

puts "TIMING summary"
if {[llength $open_boxes]} {
  puts "partial, no model for [join [lsort -unique $open_boxes] {, }]"
}
puts "unconstrained endpoints $unconstrained_count"
puts [format "%-12s %10s %10s %10s" group "setup WC" "reg-to-reg" "hold BC"]
foreach group [concat $groups asynchronous] {
  set internal [worst max WC $group -from [all_registers] -to [all_registers]]
  puts [format "%-12s %10s %10s %10s" $group [worst max WC $group] $internal [worst min BC $group]]
}

# MODELS
# A unit that is a black box elsewhere leaves one model per corner for its
# parents. Port delays are not part of a model, and a partial run leaves none.
if {$::env(SYN_MODEL_CELL) ne "" && ![llength $open_boxes]} {
  foreach corner {WC BC} {
    write_timing_model -scene $corner -library_name $::env(SYN_MODEL_CELL)_$corner \
      -cell_name $::env(SYN_MODEL_CELL) [file join $::env(SYN_MODEL_DIR) model_$corner.lib]
  }
}
puts "TIMING done"
