bind pra_asort pra_asort_sva #(
    .Cfg    (Cfg),
    .child_t(child_t)
) u_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .child_valid_i(child_valid_i),
    .child_ready_i(child_ready_o),
    .child_i      (child_i),
    .drop_i       (drop_o),
    .s1_child_i   (s1_child),
    .s2_child_i   (s2_child),
    .s2_write_i   (s2_write),
    .s2_bank_i    (s2_bank),
    .release_now_i(release_now),
    .count_i      (count)
);
