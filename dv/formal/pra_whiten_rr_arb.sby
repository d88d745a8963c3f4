[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS pra_whiten_rr_arb.sv pra_whiten_rr_arb_formal.sv --top pra_whiten_rr_arb_formal
prep -top pra_whiten_rr_arb_formal

[files]
../../rtl/pra_whiten_rr_arb.sv
pra_whiten_rr_arb_formal.sv
