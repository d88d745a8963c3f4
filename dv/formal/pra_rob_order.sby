[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DROB_ORDER pra_pkg.sv pra_engine_pkg.sv pra_ram_1r1w.sv pra_fifo.sv pra_rob.sv pra_rob_formal.sv --top pra_rob_formal
prep -top pra_rob_formal

[files]
../../rtl/pra_pkg.sv
../../rtl/pra_engine_pkg.sv
../../rtl/pra_ram_1r1w.sv
../../rtl/pra_fifo.sv
../../rtl/pra_rob.sv
pra_rob_formal.sv
