// Detection engine with its struct ports flattened for the C++ testbench.
module tb_pra_engine (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         vec_valid_i,
    input  logic [191:0] vec_z_re_i,
    input  logic [191:0] vec_z_im_i,
    input  logic [  3:0] vec_n_layers_i,
    input  logic [  6:0] vec_k_i,
    input  logic [  1:0] vec_slot_i,
    input  logic [  3:0] vec_tag_i,
    input  logic [  3:0] vec_re_i,
    input  logic [  3:0] vec_seq_i,
    input  logic         vec_last_i,
    output logic         vec_ready_o,
    output logic [  4:0] ctx_req_valid_o,
    output logic [  9:0] ctx_req_slot_o,
    output logic [ 14:0] ctx_req_depth_o,
    input  logic [  4:0] ctx_req_ready_i,
    input  logic [  4:0] ctx_rsp_valid_i,
    input  logic [  3:0] rsp_seq_i,
    input  logic [  6:0] rsp_n_rx_i,
    input  logic [  3:0] rsp_n_layers_i,
    input  logic [ 15:0] rsp_job_qam_i,
    input  logic [  6:0] rsp_k_i,
    input  logic [  4:0] rsp_segments_i,
    input  logic [ 15:0] rsp_alpha_i,
    input  logic [ 31:0] rsp_n0_i,
    input  logic [ 15:0] rsp_gain_i,
    input  logic [  4:0] rsp_group_size_i,
    input  logic         rsp_mmse_i,
    input  logic         rsp_fill_i,
    input  logic [  5:0] rsp_exp_i,
    input  logic         rsp_rank_deficient_i,
    input  logic [ 23:0] rsp_perm_i,
    input  logic [ 23:0] rsp_radius_i,
    input  logic [ 23:0] rsp_seg_step_i,
    input  logic [ 15:0] rsp_scale_mant_i,
    input  logic [  7:0] rsp_scale_exp_i,
    input  logic [191:0] rsp_bias_i,
    input  logic [191:0] rsp_row_re_i,
    input  logic [191:0] rsp_row_im_i,
    input  logic [  1:0] rsp_qam_i,
    output logic         ctx_release_valid_o,
    output logic [  1:0] ctx_release_slot_o,
    output logic         llr_valid_o,
    output logic [511:0] llr_o,
    output logic [  6:0] llr_n_bits_o,
    output logic [  3:0] llr_tag_o,
    output logic [  3:0] llr_seq_o,
    output logic [  3:0] llr_re_o,
    output logic         llr_last_o,
    output logic [  6:0] info_k_o,
    output logic [  4:0] info_segments_o,
    output logic [  3:0] info_n_layers_o,
    output logic [  4:0] info_attempts_o,
    output logic         event_vector_done_o,
    output logic [  5:0] event_paths_dropped_o,
    output logic         event_retry_o,
    output logic         event_fallback_o,
    output logic         event_other_o,
    output logic [ 31:0] retries_o,
    output logic [ 31:0] fallbacks_o,
    output logic [ 31:0] dropped_o,
    output logic [ 31:0] vectors_o,
    output logic [127:0] survivors_o,
    output logic [127:0] examined_o,
    output logic [127:0] occupancy_o,
    output logic [  3:0] in_stages_o
);

  pra_pkg::pra_vec_t vec;
  pra_pkg::pra_ctx_req_t [4:0] ctx_req;
  pra_pkg::pra_ctx_rsp_t ctx_rsp;
  pra_pkg::pra_llr_rec_t llr_rec;
  pra_engine_pkg::pra_rob_info_t llr_info;
  pra_pkg::pra_event_t event_out;

  // PACKING
  always_comb begin
    vec = '0;
    for (int depth = 0; depth < 8; depth++) begin
      vec.z[depth].re = vec_z_re_i[24*depth+:24];
      vec.z[depth].im = vec_z_im_i[24*depth+:24];
    end
    vec.n_layers = vec_n_layers_i;
    vec.k = vec_k_i;
    vec.slot = vec_slot_i;
    vec.tag = vec_tag_i;
    vec.re = vec_re_i;
    vec.seq = vec_seq_i;
    vec.last = vec_last_i;
  end

  always_comb begin
    ctx_rsp = '0;
    ctx_rsp.grp.job.seq = rsp_seq_i;
    ctx_rsp.grp.job.n_rx = rsp_n_rx_i;
    ctx_rsp.grp.job.n_layers = rsp_n_layers_i;
    for (int layer = 0; layer < 8; layer++) begin
      ctx_rsp.grp.job.qam[layer] = pra_pkg::pra_qam_e'(rsp_job_qam_i[2*layer+:2]);
      ctx_rsp.row[layer].re = rsp_row_re_i[24*layer+:24];
      ctx_rsp.row[layer].im = rsp_row_im_i[24*layer+:24];
    end
    ctx_rsp.grp.job.k = rsp_k_i;
    ctx_rsp.grp.job.segments = rsp_segments_i;
    ctx_rsp.grp.job.alpha = rsp_alpha_i;
    ctx_rsp.grp.job.n0 = rsp_n0_i;
    ctx_rsp.grp.job.gain = rsp_gain_i;
    ctx_rsp.grp.job.group_size = rsp_group_size_i;
    ctx_rsp.grp.job.mmse = rsp_mmse_i;
    ctx_rsp.grp.job.fill = pra_pkg::pra_fill_e'(rsp_fill_i);
    ctx_rsp.grp.exp = rsp_exp_i;
    ctx_rsp.grp.rank_deficient = rsp_rank_deficient_i;
    ctx_rsp.grp.perm = rsp_perm_i;
    ctx_rsp.grp.radius = rsp_radius_i;
    ctx_rsp.grp.seg_step = rsp_seg_step_i;
    ctx_rsp.grp.llr_scale.mant = rsp_scale_mant_i;
    ctx_rsp.grp.llr_scale.exp = rsp_scale_exp_i;
    ctx_rsp.grp.bias = rsp_bias_i;
    ctx_rsp.qam = pra_pkg::pra_qam_e'(rsp_qam_i);
  end

  always_comb begin
    for (int requester = 0; requester < 5; requester++) begin
      ctx_req_slot_o[2*requester+:2]  = ctx_req[requester].slot;
      ctx_req_depth_o[3*requester+:3] = ctx_req[requester].depth;
    end
  end

  assign llr_o = llr_rec.llr;
  assign llr_n_bits_o = llr_rec.n_bits;
  assign llr_tag_o = llr_rec.tag;
  assign llr_seq_o = llr_rec.seq;
  assign llr_re_o = llr_rec.re;
  assign llr_last_o = llr_rec.last;
  assign info_k_o = llr_info.k;
  assign info_segments_o = llr_info.segments;
  assign info_n_layers_o = llr_info.n_layers;
  assign info_attempts_o = llr_info.attempts;
  assign event_vector_done_o = event_out.vector_done;
  assign event_paths_dropped_o = event_out.paths_dropped;
  assign event_retry_o = event_out.retry;
  assign event_fallback_o = event_out.fallback;
  assign event_other_o = event_out.rank_deficient | event_out.framing_error |
      (|event_out.framing_seq) | event_out.bus_error;

  pra_engine u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .vec_valid_i(vec_valid_i),
      .vec_i(vec),
      .vec_ready_o(vec_ready_o),
      .ctx_req_valid_o(ctx_req_valid_o),
      .ctx_req_o(ctx_req),
      .ctx_req_ready_i(ctx_req_ready_i),
      .ctx_rsp_valid_i(ctx_rsp_valid_i),
      .ctx_rsp_i(ctx_rsp),
      .ctx_release_valid_o(ctx_release_valid_o),
      .ctx_release_slot_o(ctx_release_slot_o),
      .llr_valid_o(llr_valid_o),
      .llr_rec_o(llr_rec),
      .llr_info_o(llr_info),
      .event_o(event_out),
      .retries_o(retries_o),
      .fallbacks_o(fallbacks_o),
      .dropped_o(dropped_o),
      .vectors_o(vectors_o),
      .survivors_o(survivors_o),
      .examined_o(examined_o),
      .occupancy_o(occupancy_o),
      .in_stages_o(in_stages_o)
  );

endmodule
