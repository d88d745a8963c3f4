rtl/pra_pkg.sv
rtl/pra_extend_pkg.sv
rtl/pra_ring_table.sv
rtl/pra_cordic.sv
rtl/pra_pc.sv
rtl/pra_psk.sv
rtl/pra_ps.sv
rtl/pra_extend.sv
dv/unit/pra_extend/tb_pra_extend.sv
dv/unit/pra_extend/tb_pra_extend_setup.sv
model/pra_detect_model.cpp
model/pra_qam.cpp
