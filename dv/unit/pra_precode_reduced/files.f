rtl/pra_pkg.sv
rtl/pra_ram_1r1w.sv
rtl/pra_rsqrt_table.sv
rtl/pra_chol_seed.sv
rtl/pra_chol_newton.sv
rtl/pra_rsqrt.sv
rtl/pra_precode_copy.sv
rtl/pra_precode_form_lane.sv
rtl/pra_precode_form.sv
rtl/pra_precode_lane.sv
rtl/pra_precode_apply.sv
rtl/pra_precode.sv
dv/unit/pra_precode/tb_pra_precode.sv
dv/unit/pra_precode_reduced/tb_pra_precode_reduced.sv
model/pra_group_model.cpp
model/pra_qam.cpp
model/pra_detect_model.cpp
model/pra_precode_model.cpp
