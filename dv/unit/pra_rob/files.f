rtl/pra_pkg.sv
rtl/pra_engine_pkg.sv
rtl/pra_ram_1r1w.sv
rtl/pra_fifo.sv
rtl/pra_rob.sv
dv/unit/pra_rob/tb_pra_rob.sv
dv/formal/sva/pra_rob_sva.sv
dv/formal/sva/pra_rob_bind.sv
