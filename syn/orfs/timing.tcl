define_corners WC BC
foreach lib $::env(SYN_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(SYN_BC_LIBS) {
  read_liberty -corner BC $lib
}

# BLACK BOXES
# slang gives each instance a module of its own, named <module>$<instance
# path>, so every black box reference is renamed in a copy of the netlist. A
# block listed in SYN_LINKED is replaced by the netlist of its own run, whose
# black boxes are resolved in turn. Every other block is replaced by the
# timing models that its run wrote.
set model_cells {}
set open_boxes {}
set linked_runs {}
set linked_text ""
suppress_msg 1551

proc box_run {module config} {
  set name ${module}_full
  if {$config eq "reduced" && [file exists [file join $::env(SYN_WRAPPERS) ${module}_reduced.sv]]} {
    set name ${module}_reduced
  }
  return [list $name [file join $::env(SYN_RESULTS) $name base]]
}

proc resolve_boxes {netlist config} {
  global model_cells open_boxes linked_runs linked_text
  set handle [open $netlist]
  set text [read $handle]
  close $handle

  set defined {}
  foreach {line name} [regexp -all -inline -line {^module\s+\\?(\S+)\s*\(} $text] {
    lappend defined $name
  }
  set boxes {}
  foreach {line name module} [regexp -all -inline -line {^\s+\\?((pra_\w+)\$\S*)\s} $text] {
    if {$name ni $defined && $module ni $boxes} {
      lappend boxes $module
    }
  }

  foreach module $boxes {
    lassign [box_run $module $config] run folder
    set block_netlist [file join $folder 1_2_yosys.v]
    if {$module in $::env(SYN_LINKED)} {
      if {![file exists $block_netlist]} {
        if {$::env(SYN_PARTIAL) ne ""} {
          lappend open_boxes $module
          continue
        }
        error "no netlist $block_netlist for the black box $module"
      }
      set top [string map {_full ""} $run]
      if {$run ni $linked_runs} {
        lappend linked_runs $run
        append linked_text [resolve_boxes $block_netlist [expr {[string match *_reduced $run] ? "reduced" : "full"}]]
      }
    } else {
      if {![file exists [file join $folder model_WC.lib]]} {
        if {$::env(SYN_PARTIAL) ne ""} {
          lappend open_boxes $module
          continue
        }
        error "no timing model in $folder for the black box $module"
      }
      if {$module ni $model_cells} {
        foreach corner {WC BC} {
          read_liberty -corner $corner [file join $folder model_$corner.lib]
        }
        lappend model_cells $module
      }
      set top $module
    }
    regsub -all -line "^(\\s+)\\\\?$module\\\$\\S*" $text "\\1$top" text
  }
  return $text
}

set text [resolve_boxes $::env(SYN_NETLIST) $::env(SYN_CONFIG)]
set netlist [file join $::env(SYN_MODEL_DIR) linked.v]
set handle [open $netlist w]
puts -nonewline $handle $text
puts -nonewline $handle $linked_text
close $handle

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

# MODELS
# A unit that is a black box elsewhere leaves one model per corner for its
# parents. Port delays are not part of a model, and a partial run leaves none.
proc write_models {} {
  if {$::env(SYN_MODEL_CELL) ne "" && ![llength $::open_boxes]} {
    foreach corner {WC BC} {
      write_timing_model -scene $corner -library_name $::env(SYN_MODEL_CELL)_$corner \
        -cell_name $::env(SYN_MODEL_CELL) [file join $::env(SYN_MODEL_DIR) model_$corner.lib]
    }
  }
}

# The reports of a large unit take longer than its models, so a model-only
# run skips them when the unit has been timed already
if {$::env(SYN_MODEL_ONLY) ne ""} {
  write_models
  puts "TIMING done"
  exit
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

# BLOCK PORTS
# Worst paths into and out of every block, all instances of a module
# together, so that a block that fails at its own ports is seen in its parent
proc worst_path {delay corner args} {
  set slacks {}
  foreach path [find_timing_paths -path_delay $delay -corner $corner {*}$args] {
    lappend slacks [get_property $path slack]
  }
  if {![llength $slacks]} {
    return "none"
  }
  return [format "%.1f" [tcl::mathfunc::min {*}$slacks]]
}

proc data_pins {cells direction} {
  set pins {}
  foreach pin [get_pins -quiet -of_objects $cells -filter "direction == $direction"] {
    if {[get_property $pin name] ni {clk_i rst_ni}} {
      lappend pins $pin
    }
  }
  return $pins
}

puts "TIMING block ports"
puts [format "%-26s %9s %10s %10s %10s" block instances "setup in" "hold in" "setup out"]
foreach module $model_cells {
  set cells [get_cells -quiet -hierarchical -filter "ref_name == $module"]
  set inputs [data_pins $cells input]
  puts [format "%-26s %9d %10s %10s %10s" $module [llength $cells] [worst_path max WC -to $inputs] \
    [worst_path min BC -to $inputs] [worst_path max WC -from $cells]]
}
foreach run $linked_runs {
  set module [string map {_full ""} $run]
  set cells [get_cells -quiet -hierarchical -filter "ref_name == $module"]
  set inputs [data_pins $cells input]
  set outputs [data_pins $cells output]
  puts [format "%-26s %9d %10s %10s %10s" $module [llength $cells] [worst_path max WC -through $inputs] \
    [worst_path min BC -through $inputs] [worst_path max WC -through $outputs]]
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

proc least {values} {
  set numbers [lsearch -all -inline -not -exact $values none]
  if {![llength $numbers]} {
    return "none"
  }
  return [tcl::mathfunc::min {*}$numbers]
}

puts "TIMING summary"
if {[llength $open_boxes]} {
  puts "partial, no model or netlist for [join [lsort -unique $open_boxes] {, }]"
}
if {[llength $linked_runs]} {
  puts "linked netlists [join $linked_runs {, }]"
}
puts "unconstrained endpoints $unconstrained_count"
puts [format "%-12s %10s %10s %10s" group "setup WC" "reg-to-reg" "hold BC"]
set setup_slacks {}
set hold_slacks {}
foreach group [concat $groups asynchronous] {
  set setup [worst max WC $group]
  set hold [worst min BC $group]
  set internal "-"
  if {$group in {clk_i macro_pins}} {
    set internal [worst max WC $group -from [all_registers] -to [all_registers]]
  }
  puts [format "%-12s %10s %10s %10s" $group $setup $internal $hold]
  if {$group in {clk_i unit_inputs macro_pins}} {
    lappend setup_slacks $setup
  }
  if {$group in {clk_i unit_inputs}} {
    lappend hold_slacks $hold
  }
}

# Hold at the macro pins is left out of the whole figure, because the flat
# 50 ps hold time of the macros is repaired by the layout.
set macro_hold [expr {"macro_pins" in $groups ? [worst min BC macro_pins] : "none"}]
puts "whole setup WC [least $setup_slacks] hold BC [least $hold_slacks] macro hold BC $macro_hold"

write_models
puts "TIMING done"
