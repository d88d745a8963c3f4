bind pra_dma_read pra_dma_read_sva #(
    .TagIdxW(TagIdxW)
) u_sva (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .ar_fire_i  (ar_fire),
    .ar_desc_i  (ar_desc_q),
    .ar_slot_i  (ar_slot_q),
    .ar_len_i   (ar_len_o),
    .r_fire_i   (r_fire),
    .head_desc_i(head_desc),
    .head_slot_i(head_slot),
    .tag_level_i(tag_level),
    .issue_i    (issue),
    .slot_i     (slot_q),
    .aborted_i  (aborted_o)
);
