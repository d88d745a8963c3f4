rtl/pra_pkg.sv
rtl/pra_engine_pkg.sv
rtl/pra_extend_pkg.sv
rtl/pra_ram_1p.sv
rtl/pra_ram_1r1w.sv
rtl/pra_fifo.sv
rtl/pra_event_queue.sv
rtl/pra_ring_table.sv
rtl/pra_cordic.sv
rtl/pra_pc.sv
rtl/pra_psk.sv
rtl/pra_ps.sv
rtl/pra_extend.sv
rtl/pra_asort_walk.sv
rtl/pra_asort.sv
rtl/pra_fetch.sv
rtl/pra_llr_leaf.sv
rtl/pra_llr_table.sv
rtl/pra_llr_scale.sv
rtl/pra_llr.sv
rtl/pra_stage_ctrl.sv
rtl/pra_stage.sv
rtl/pra_engine.sv
dv/unit/pra_engine/tb_pra_engine.sv
dv/formal/sva/pra_asort_walk_sva.sv
dv/formal/sva/pra_asort_walk_bind.sv
model/pra_detect_model.cpp
model/pra_group_model.cpp
model/pra_qam.cpp
