bind pra_dma_write pra_dma_write_sva #(
    .MaxWrites(MaxWrites)
) u_sva (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .write_load_i      (write_load),
    .status_load_i     (status_load),
    .status_slot_i     (status_slot),
    .status_skip_i     (status_skip),
    .status_unaligned_i(status_none && !status_entry.read_error),
    .rec_write_i       (rec_write),
    .llr_slot_i        (llr_slot),
    .b_fire_i          (b_fire),
    .head_status_i     (head_status),
    .head_slot_i       (head_slot),
    .b_wr_i            (b_wr_q),
    .b_rd_i            (b_rd_q),
    .pending_i         (pending_q),
    .retire_i          (retire),
    .retire_ptr_i      (retire_ptr_o)
);
