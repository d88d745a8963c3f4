rtl/pra_pkg.sv
rtl/pra_dma_pkg.sv
rtl/pra_ram_1r1w.sv
rtl/pra_fifo.sv
rtl/pra_job_check.sv
rtl/pra_framer.sv
rtl/pra_dma_fetch.sv
rtl/pra_dma_read.sv
rtl/pra_dma_pair.sv
rtl/pra_dma_write.sv
rtl/pra_dma_count.sv
rtl/pra_dma.sv
dv/unit/pra_dma/tb_pra_dma.sv
dv/formal/sva/pra_dma_read_sva.sv
dv/formal/sva/pra_dma_read_bind.sv
dv/formal/sva/pra_dma_write_sva.sv
dv/formal/sva/pra_dma_write_bind.sv
