[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS pra_pkg.sv pra_ram_1p.sv pra_asort.sv pra_asort_formal.sv --top pra_asort_formal
prep -top pra_asort_formal

[files]
../../rtl/pra_pkg.sv
../../rtl/pra_ram_1p.sv
../../rtl/pra_asort.sv
pra_asort_formal.sv
