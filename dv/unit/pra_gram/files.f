rtl/pra_pkg.sv
rtl/pra_ram_1r1w.sv
rtl/pra_gram_lane.sv
rtl/pra_gram.sv
dv/unit/pra_gram/tb_pra_gram.sv
