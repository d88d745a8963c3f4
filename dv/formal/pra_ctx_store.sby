[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS pra_pkg.sv pra_ram_1r1w.sv pra_whiten_rr_arb.sv pra_ctx_store.sv pra_ctx_store_formal.sv --top pra_ctx_store_formal
prep -top pra_ctx_store_formal

[files]
../../rtl/pra_pkg.sv
../../rtl/pra_ram_1r1w.sv
../../rtl/pra_whiten_rr_arb.sv
../../rtl/pra_ctx_store.sv
pra_ctx_store_formal.sv
