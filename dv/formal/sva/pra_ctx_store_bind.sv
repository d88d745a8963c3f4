bind pra_ctx_store pra_ctx_store_sva #(
    .Cfg(Cfg)
) u_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .enable_i       (enable_i),
    .load_ready_i   (load_ready_o),
    .load_slot_i    (load_slot_o),
    .load_count_i   (load_count_i),
    .release_valid_i(release_valid_i),
    .release_slot_i (release_slot_i),
    .load_row_i     (load_row),
    .row_slot_i     (row_slot),
    .count_i        (count_q)
);
