bind pra_whiten_rr_arb pra_whiten_rr_arb_sva #(
    .N(N)
) u_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_i        (req_i),
    .advance_i    (advance_i),
    .grant_valid_i(grant_valid_o),
    .grant_idx_i  (grant_idx_o)
);
