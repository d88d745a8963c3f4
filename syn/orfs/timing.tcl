define_corners WC BC
foreach lib $::env(SYN_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(SYN_BC_LIBS) {
  read_liberty -corner BC $lib
}
read_verilog $::env(SYN_NETLIST)
link_design $::env(SYN_TOP)
read_sdc $::env(SYN_SDC)

source [file join [file dirname [info script]] timing_checks.tcl]
