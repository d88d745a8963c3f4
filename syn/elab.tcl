set top $::env(ELAB_TOP)

# READ
# Processes are lowered after the emptied units are dropped, so their bodies
# cost only the read. Arrays are read as registers unless ELAB_MEMORIES is
# set, because the asynchronous read ports that slang infers for indexed
# arrays are up to thousands of bits wide, which check handles badly (see
# below). A run whose arrays are mostly synchronous RAMs is faster with them
# kept as memories.
# A top that is not in the file list, such as a wrapper that fixes Cfg,
# comes in ELAB_FILES, and parameters of the top in ELAB_PARAMS.
set arrays [expr {$::env(ELAB_MEMORIES) ? {} : {--no-implicit-memories}}]
set extra [expr {[info exists ::env(ELAB_FILES)] ? $::env(ELAB_FILES) : {}}]
set params [expr {[info exists ::env(ELAB_PARAMS)] ? $::env(ELAB_PARAMS) : {}}]
yosys read_slang -DSYNTHESIS -f $::env(ELAB_FILELIST) {*}$extra {*}$params --top $top \
  --keep-hierarchy --no-proc {*}$arrays

# EMPTIED UNITS
# slang refuses a black box with type parameters, so these units are read in
# full and emptied here. Each has a run of its own. slang names the module
# of every instance <name>$<path>.
foreach name $::env(ELAB_EMPTY) {
  yosys blackbox "=${name}\$*"
}
yosys hierarchy -check -top $top
foreach name $::env(ELAB_EMPTY) {
  yosys select -assert-min 1 "t:${name}\$*"
}

# LATCHES
yosys proc
yosys flatten
yosys select -assert-none "t:\$dlatch" "t:\$adlatch" "t:\$dlatchsr"

# PATHS THROUGH EMPTIED UNITS
# The loop check cannot see through an emptied unit. Its own run therefore
# asserts that only the outputs in ELAB_PATHS can be reached from an input
# without a register, and the parent asserts that those outputs reach no
# input of an emptied unit without a register. The clock and the reset are
# left out because no logic drives them.
proc port_list {name} {
  set ports {}
  foreach entry $::env(ELAB_PATHS) {
    lassign [split $entry :] module names
    if {$module eq $name} {
      set ports [split $names ,]
    }
  }
  return $ports
}

# Each list is pushed as a union on the selection stack.
proc union {patterns} {
  set stack [list [lindex $patterns 0]]
  foreach pattern [lrange $patterns 1 end] {
    lappend stack $pattern %u
  }
  return $stack
}

# The cone of a selection through combinational cells, stored under name.
# Asynchronous array reads are crossed as well, because select does not
# count them as combinational. Slang reads every array with asynchronous
# read ports and separate registers, so no synchronous read is crossed. The
# run fails if the cone is still growing after the last round.
proc comb_cone {name stack} {
  set rounds 4
  set expand [list %coe*]
  for {set round 0} {$round < $rounds} {incr round} {
    lappend expand %co2:+\$memrd_v2 %coe*
  }
  yosys select -set $name {*}$stack {*}$expand
  yosys select -assert-none @$name %co2:+\$memrd_v2 %coe* @$name %d
  return @$name
}

set outside {}
if {$::env(ELAB_BOUNDARY)} {
  set outside [list "$top/o:*"]
  set allowed {}
  foreach port [port_list $top] {
    lappend allowed "$top/w:$port"
  }
  if {[llength $allowed] > 0} {
    lappend outside {*}[union $allowed] %d
  }
  set inputs [comb_cone inputs [list "$top/i:*" "$top/w:clk_i" %d "$top/w:rst_ni" %d]]
  yosys select -assert-none $inputs {*}$outside %i
}

set cells {}
set outputs {}
foreach name $::env(ELAB_EMPTY) {
  set unit [list "$top/t:${name}\$*"]
  if {[llength $cells] > 0} {
    lappend cells {*}$unit %u
  } else {
    set cells $unit
  }
  set ports [port_list $name]
  if {[llength $ports] > 0} {
    lappend outputs [concat $unit %x1:+\[[join $ports ,]\] "$top/w:*" %i]
  }
}
if {[llength $outputs] > 0} {
  set stack {}
  foreach output $outputs {
    lappend stack {*}$output
    if {[llength $stack] > [llength $output]} {
      lappend stack %u
    }
  }
  # A listed output of an emptied unit may also not reach an output of this
  # unit when this unit is emptied in turn, or its parent would miss the path.
  set targets [list {*}$cells %ci1 "$top/w:*" %i]
  if {[llength $outside] > 0} {
    lappend targets {*}$outside %u
  }
  set listed [comb_cone listed $stack]
  yosys select -assert-none $listed {*}$targets %i
}

# DRIVERS AND LOOPS
# Wide multiplexers are split into gates first, because check copies the
# whole port for every edge it adds and so grows with the square of the
# port width.
yosys demuxmap
yosys bmuxmap
yosys simplemap
yosys check -assert
