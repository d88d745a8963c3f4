bind pra_asort_walk pra_asort_walk_sva #(
    .Cfg  (Cfg),
    .Lanes(Lanes)
) u_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start_i      (start_i),
    .k_i          (k_i),
    .active_i     (active_o),
    .lane_sorter_i(lane_sorter_o),
    .lane_valid_i (lane_valid_o)
);
