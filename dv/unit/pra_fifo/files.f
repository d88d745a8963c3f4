rtl/pra_fifo.sv
dv/unit/pra_fifo/tb_pra_fifo.sv
