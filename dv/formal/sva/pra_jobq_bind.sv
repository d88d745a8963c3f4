bind pra_jobq pra_jobq_sva #(
    .Cfg        (Cfg),
    .job_t      (job_t),
    .jobq_view_t(jobq_view_t)
) u_sva (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .push_i    (push_i),
    .push_job_i(push_job_i),
    .full_i    (full_o),
    .next_seq_i(next_seq_o),
    .level_i   (level_o),
    .pop_i     (pop_i),
    .view_i    (view_o)
);
