[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DWALK_LANES=1 pra_pkg.sv pra_asort_walk.sv pra_asort_walk_formal.sv --top pra_asort_walk_formal
prep -top pra_asort_walk_formal

[files]
../../rtl/pra_pkg.sv
../../rtl/pra_asort_walk.sv
pra_asort_walk_formal.sv
