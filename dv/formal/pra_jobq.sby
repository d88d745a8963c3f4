[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS pra_pkg.sv pra_jobq.sv pra_jobq_formal.sv --top pra_jobq_formal
prep -top pra_jobq_formal

[files]
../../rtl/pra_pkg.sv
../../rtl/pra_jobq.sv
pra_jobq_formal.sv
