[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS pra_pkg.sv pra_dma_pkg.sv pra_dma_write.sv pra_dma_write_formal.sv --top pra_dma_write_formal
prep -top pra_dma_write_formal

[files]
../../rtl/pra_pkg.sv
../../rtl/pra_dma_pkg.sv
../../rtl/pra_dma_write.sv
pra_dma_write_formal.sv
