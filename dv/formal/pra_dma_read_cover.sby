[options]
mode cover
depth 20

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS pra_pkg.sv pra_dma_pkg.sv pra_ram_1r1w.sv pra_fifo.sv pra_dma_read.sv pra_dma_pair.sv pra_dma_count.sv pra_dma_read_formal.sv --top pra_dma_read_formal
prep -top pra_dma_read_formal

[files]
../../rtl/pra_pkg.sv
../../rtl/pra_dma_pkg.sv
../../rtl/pra_ram_1r1w.sv
../../rtl/pra_fifo.sv
../../rtl/pra_dma_read.sv
../../rtl/pra_dma_pair.sv
../../rtl/pra_dma_count.sv
pra_dma_read_formal.sv
