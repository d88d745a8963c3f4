rtl/pra_pkg.sv
rtl/pra_egress.sv
dv/unit/pra_egress/tb_pra_egress.sv
