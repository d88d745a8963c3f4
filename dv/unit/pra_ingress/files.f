rtl/pra_pkg.sv
rtl/pra_framer.sv
rtl/pra_beat_route.sv
rtl/pra_ingress.sv
dv/unit/pra_ingress/tb_pra_ingress.sv
