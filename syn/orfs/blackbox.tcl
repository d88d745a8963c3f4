# yosys-slang refuses a black box with type parameters, so the listed
# modules are elaborated in full and emptied here. slang names every
# instance's module <name>$<path>.
foreach name $::env(SYN_BLACKBOXES) {
  yosys blackbox "=${name}" "=${name}\$*"
}
