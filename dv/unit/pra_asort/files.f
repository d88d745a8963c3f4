rtl/pra_pkg.sv
rtl/pra_ram_1p.sv
rtl/pra_asort.sv
dv/unit/pra_asort/tb_pra_asort.sv
model/pra_detect_model.cpp
model/pra_qam.cpp
dv/formal/sva/pra_asort_sva.sv
dv/formal/sva/pra_asort_bind.sv
