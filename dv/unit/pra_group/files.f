rtl/pra_pkg.sv
rtl/pra_chol_pkg.sv
rtl/pra_ram_1r1w.sv
rtl/pra_gram_lane.sv
rtl/pra_gram.sv
rtl/pra_rsqrt_table.sv
rtl/pra_rsqrt.sv
rtl/pra_chol.sv
rtl/pra_whiten_rr_arb.sv
rtl/pra_ctx_store.sv
rtl/pra_dispatch.sv
rtl/pra_whiten_lane.sv
rtl/pra_whiten_mac.sv
rtl/pra_whiten_buffers.sv
rtl/pra_whiten.sv
dv/unit/pra_group/tb_pra_group.sv
model/pra_group_model.cpp
model/pra_qam.cpp
-y rtl
dv/formal/sva/pra_whiten_rr_arb_sva.sv
dv/formal/sva/pra_whiten_rr_arb_bind.sv
dv/formal/sva/pra_ctx_store_sva.sv
dv/formal/sva/pra_ctx_store_bind.sv
