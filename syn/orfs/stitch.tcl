source $::env(STITCH_HIERARCHY)
set start [clock seconds]
proc progress {step} {
  puts "STITCH $step after [expr {[clock seconds] - $::start}] s"
}

sta::set_thread_count $::env(STITCH_THREADS)
define_corners WC BC
foreach lib $::env(SYN_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(SYN_BC_LIBS) {
  read_liberty -corner BC $lib
}
foreach netlist $stitch_netlists {
  read_verilog $netlist
  progress "read [file tail $netlist]"
}
link_design $stitch_top
read_sdc $::env(SYN_SDC)
progress "linked"

# The linked leaf count must equal the sum of the runs' cell counts
set leaf_count [sta::network_leaf_instance_count]
puts "STITCH instances $leaf_count"
if {$leaf_count != $stitch_cells} {
  error "linked design has $leaf_count leaf instances, the runs add up to $stitch_cells"
}

source [file join [file dirname [info script]] timing_checks.tcl]

progress "timed"

# BLOCK BOUNDARIES
# A -through search per boundary takes a full timing update, which is far too
# slow for a top. The worst path through a boundary pin is found from the pin
# slack of its net's leaf loads on the far side instead, because every path
# through such a load passes the single driver and the boundary. An output
# port of the unit counts as a load.
proc far_side_slack {pin path direction} {
  set worst ""
  set worst_pin ""
  set iterator [$pin connected_pin_iterator]
  while {[$iterator has_next]} {
    set other [$iterator next]
    if {[get_property $other is_hierarchical]} {
      continue
    }
    set load_direction [expr {[get_property $other is_port] ? "output" : "input"}]
    if {[get_property $other direction] ne $load_direction} {
      continue
    }
    set inside [expr {[string first "$path/" [get_full_name $other]] == 0}]
    if {$inside != ($direction eq "input")} {
      continue
    }
    set slack [get_property $other slack_max]
    if {$slack ne "INF" && ($worst eq "" || $slack < $worst)} {
      set worst $slack
      set worst_pin $other
    }
  }
  $iterator finish
  return [list $worst $worst_pin]
}

proc slack_text {slack} {
  return [expr {$slack eq "" ? "no path" : [format "%.1f" $slack]}]
}

proc lower {slack other} {
  return [expr {$other ne "" && ($slack eq "" || $other < $slack)}]
}

set port_slack [dict create]
set crossing_slack ""
set crossing_pin ""
puts "TIMING blocks WC"
foreach block $stitch_blocks {
  lassign $block path module
  set cell [get_cells $path]
  if {[llength $cell] != 1} {
    error "block $path not found in the linked design"
  }
  set slack [dict create input "" output ""]
  foreach pin [get_pins -of_objects $cell] {
    set port [regsub {\[[0-9]+\]$} [get_name $pin] ""]
    if {$port in {clk_i rst_ni}} {
      continue
    }
    set direction [get_property $pin direction]
    lassign [far_side_slack $pin $path $direction] pin_slack load
    set key "$module $port $direction"
    if {![dict exists $port_slack $key] || [lower [dict get $port_slack $key] $pin_slack]} {
      dict set port_slack $key $pin_slack
    }
    if {[lower [dict get $slack $direction] $pin_slack]} {
      dict set slack $direction $pin_slack
    }
    if {[lower $crossing_slack $pin_slack]} {
      set crossing_slack $pin_slack
      set crossing_pin $load
    }
  }
  puts [format "%-64s %-24s in %10s out %10s" $path $module \
    [slack_text [dict get $slack input]] [slack_text [dict get $slack output]]]
}

puts "TIMING ports WC"
foreach key [lsort [dict keys $port_slack]] {
  puts [format "%-24s %-28s %-7s %10s" {*}$key [slack_text [dict get $port_slack $key]]]
}

puts "TIMING crossing WC"
if {$crossing_pin ne ""} {
  report_checks -path_delay max -corner WC -through $crossing_pin -fields {fanout} -digits 1
} else {
  puts "no crossing path"
}
progress "done"
