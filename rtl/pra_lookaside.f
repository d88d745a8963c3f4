rtl/pra_pkg.sv
rtl/pra_chol_pkg.sv
rtl/pra_engine_pkg.sv
rtl/pra_extend_pkg.sv
rtl/pra_dma_pkg.sv
rtl/pra_ram_1p.sv
rtl/pra_ram_1r1w.sv
rtl/pra_fifo.sv
rtl/pra_event_queue.sv
rtl/pra_job_check.sv
rtl/pra_jobq.sv
rtl/pra_csr.sv
rtl/pra_framer.sv
rtl/pra_beat_route.sv
rtl/pra_dma_fetch.sv
rtl/pra_dma_read.sv
rtl/pra_dma_pair.sv
rtl/pra_dma_write.sv
rtl/pra_dma_count.sv
rtl/pra_dma.sv
rtl/pra_gram_lane.sv
rtl/pra_gram.sv
rtl/pra_rsqrt_table.sv
rtl/pra_chol_seed.sv
rtl/pra_chol_newton.sv
rtl/pra_rsqrt.sv
rtl/pra_chol_pivot.sv
rtl/pra_chol_scale.sv
rtl/pra_chol_rows_lane.sv
rtl/pra_chol_rows.sv
rtl/pra_chol_matrix.sv
rtl/pra_chol_column.sv
rtl/pra_chol_pack.sv
rtl/pra_chol_scalars.sv
rtl/pra_chol_subst_lane.sv
rtl/pra_chol_subst.sv
rtl/pra_chol.sv
rtl/pra_whiten_rr_arb.sv
rtl/pra_whiten_lane.sv
rtl/pra_whiten_mac.sv
rtl/pra_ctx_store.sv
rtl/pra_dispatch.sv
rtl/pra_whiten_buffers.sv
rtl/pra_whiten.sv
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
rtl/pra_rob.sv
rtl/pra_core.sv
rtl/pra_lookaside.sv
