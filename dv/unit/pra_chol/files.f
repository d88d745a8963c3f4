rtl/pra_pkg.sv
rtl/pra_chol_pkg.sv
rtl/pra_ram_1r1w.sv
rtl/pra_rsqrt_table.sv
rtl/pra_rsqrt.sv
rtl/pra_chol_scalars.sv
rtl/pra_chol_subst_lane.sv
rtl/pra_chol_subst.sv
rtl/pra_chol.sv
-y rtl
dv/unit/pra_chol/tb_pra_chol.sv
model/pra_group_model.cpp
model/pra_qam.cpp
