// Testbench wrapper of the gram, chol and whiten chain for the C++ harness.
module tb_pra_group
  import pra_pkg::*;
#(
    localparam int unsigned NumEngines = FullCfg.num_engines,
    localparam int unsigned NumReq = FullCfg.num_engines * 5,
    localparam int unsigned JobW = $bits(pra_job_t)
) (
    input logic clk_i,
    input logic rst_ni,

    // JOB PACKING
    input  logic [       SeqW-1:0] pack_seq_i,
    input  logic                   pack_downlink_i,
    input  logic [        RxW-1:0] pack_n_rx_i,
    input  logic [     LayerW-1:0] pack_n_layers_i,
    input  logic [2*MaxLayers-1:0] pack_qam_i,
    input  logic [         KW-1:0] pack_k_i,
    input  logic [       SegW-1:0] pack_segments_i,
    input  logic [     AlphaW-1:0] pack_alpha_i,
    input  logic [        N0W-1:0] pack_n0_i,
    input  logic [      GainW-1:0] pack_gain_i,
    input  logic [     ReCntW-1:0] pack_group_size_i,
    input  logic                   pack_mmse_i,
    input  logic                   pack_fill_i,
    output logic [       JobW-1:0] pack_job_o,

    // BEATS TO GRAM
    input  logic                 gram_valid_i,
    output logic                 gram_ready_o,
    input  logic [     JobW-1:0] gram_job_i,
    input  logic [          1:0] gram_kind_i,
    input  logic [LayerIdxW-1:0] gram_col_i,
    input  logic [   ReIdxW-1:0] gram_re_i,
    input  logic [AntBlockW-1:0] gram_block_i,
    input  logic                 gram_drop_i,
    input  logic [   ReCntW-1:0] gram_re_count_i,
    input  logic [  RxDataW-1:0] gram_data_i,

    // BEATS TO WHITEN
    input  logic                 whiten_valid_i,
    output logic                 whiten_ready_o,
    input  logic [     JobW-1:0] whiten_job_i,
    input  logic [          1:0] whiten_kind_i,
    input  logic [LayerIdxW-1:0] whiten_col_i,
    input  logic [   ReIdxW-1:0] whiten_re_i,
    input  logic [AntBlockW-1:0] whiten_block_i,
    input  logic                 whiten_drop_i,
    input  logic [   ReCntW-1:0] whiten_re_count_i,
    input  logic [  RxDataW-1:0] whiten_data_i,

    // FACTORIZATION MONITOR
    output logic                                fact_valid_o,
    output logic                                fact_ready_o,
    output logic [                    JobW-1:0] fact_job_o,
    output logic [                    ExpW-1:0] fact_exp_o,
    output logic                                fact_rank_o,
    output logic [     MaxLayers*LayerIdxW-1:0] fact_perm_o,
    output logic [                 MetricW-1:0] fact_radius_o,
    output logic [                 MetricW-1:0] fact_seg_step_o,
    output logic [              ScaleMantW-1:0] fact_scale_mant_o,
    output logic [               ScaleExpW-1:0] fact_scale_exp_o,
    output logic [       MaxLayers*MetricW-1:0] fact_bias_o,
    output logic [MaxLayers*MaxLayers*2*LW-1:0] fact_l_o,
    output logic [MaxLayers*MaxLayers*2*MW-1:0] fact_m_o,
    output logic                                event_rank_o,

    // ENGINES
    output logic [NumEngines-1:0]                     vec_valid_o,
    input  logic [NumEngines-1:0]                     vec_ready_i,
    input  logic [NumEngines-1:0]                     rob_free_i,
    input  logic [NumEngines-1:0][       RobIdxW-1:0] rob_tag_i,
    output logic [NumEngines-1:0]                     rob_alloc_o,
    output logic [NumEngines-1:0][MaxLayers*2*ZW-1:0] vec_z_o,
    output logic [NumEngines-1:0][        LayerW-1:0] vec_n_layers_o,
    output logic [NumEngines-1:0][         SlotW-1:0] vec_slot_o,
    output logic [NumEngines-1:0][       RobIdxW-1:0] vec_tag_o,
    output logic [NumEngines-1:0][        ReIdxW-1:0] vec_re_o,
    output logic [NumEngines-1:0][          SeqW-1:0] vec_seq_o,
    output logic [NumEngines-1:0]                     vec_last_o,

    // CONTEXT READS AND RELEASES
    input  logic [             NumReq-1:0]                ctx_req_valid_i,
    input  logic [             NumReq-1:0][    SlotW-1:0] ctx_req_slot_i,
    input  logic [             NumReq-1:0][LayerIdxW-1:0] ctx_req_depth_i,
    output logic [             NumReq-1:0]                ctx_req_ready_o,
    output logic [             NumReq-1:0]                ctx_rsp_valid_o,
    output logic [               JobW-1:0]                rsp_job_o,
    output logic [               ExpW-1:0]                rsp_exp_o,
    output logic                                          rsp_rank_o,
    output logic [MaxLayers*LayerIdxW-1:0]                rsp_perm_o,
    output logic [            MetricW-1:0]                rsp_radius_o,
    output logic [            MetricW-1:0]                rsp_seg_step_o,
    output logic [         ScaleMantW-1:0]                rsp_scale_mant_o,
    output logic [          ScaleExpW-1:0]                rsp_scale_exp_o,
    output logic [  MaxLayers*MetricW-1:0]                rsp_bias_o,
    output logic [     MaxLayers*2*LW-1:0]                rsp_row_o,
    output logic [                    1:0]                rsp_qam_o,
    input  logic [         NumEngines-1:0]                ctx_release_valid_i,
    input  logic [         NumEngines-1:0][    SlotW-1:0] ctx_release_slot_i,
    output logic [                   31:0]                stall_cycles_o
);

  pra_job_t     pack_job;
  pra_beat_t    gram_beat;
  pra_beat_t    whiten_beat;
  pra_gram_t    gram;
  logic         gram_valid;
  logic         gram_ready;
  pra_fact_t    fact;
  logic         fact_valid;
  logic         fact_ready;
  pra_event_t   chol_event;
  pra_vec_t     vec         [NumEngines];
  pra_ctx_req_t ctx_req     [    NumReq];
  pra_ctx_rsp_t ctx_rsp;

  // JOB PACKING
  always_comb begin
    pack_job = '0;
    pack_job.seq = pack_seq_i;
    pack_job.downlink = pack_downlink_i;
    pack_job.n_rx = pack_n_rx_i;
    pack_job.n_layers = pack_n_layers_i;
    pack_job.qam = pack_qam_i;
    pack_job.k = pack_k_i;
    pack_job.segments = pack_segments_i;
    pack_job.alpha = pack_alpha_i;
    pack_job.n0 = pack_n0_i;
    pack_job.gain = pack_gain_i;
    pack_job.group_size = pack_group_size_i;
    pack_job.mmse = pack_mmse_i;
    pack_job.fill = pra_fill_e'(pack_fill_i);
  end
  assign pack_job_o = pack_job;

  // BEATS
  always_comb begin
    gram_beat.job = gram_job_i;
    gram_beat.kind = pra_beat_kind_e'(gram_kind_i);
    gram_beat.col = gram_col_i;
    gram_beat.re = gram_re_i;
    gram_beat.block = gram_block_i;
    gram_beat.drop = gram_drop_i;
    gram_beat.re_count = gram_re_count_i;
    gram_beat.data = gram_data_i;
    whiten_beat.job = whiten_job_i;
    whiten_beat.kind = pra_beat_kind_e'(whiten_kind_i);
    whiten_beat.col = whiten_col_i;
    whiten_beat.re = whiten_re_i;
    whiten_beat.block = whiten_block_i;
    whiten_beat.drop = whiten_drop_i;
    whiten_beat.re_count = whiten_re_count_i;
    whiten_beat.data = whiten_data_i;
  end

  // CHAIN
  pra_gram #(
      .Cfg(FullCfg)
  ) u_gram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_valid_i(gram_valid_i),
      .beat_ready_o(gram_ready_o),
      .beat_i      (gram_beat),
      .gram_valid_o(gram_valid),
      .gram_ready_i(gram_ready),
      .gram_o      (gram)
  );

  pra_chol #(
      .Cfg(FullCfg)
  ) u_chol (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .gram_valid_i(gram_valid),
      .gram_ready_o(gram_ready),
      .gram_i      (gram),
      .fact_valid_o(fact_valid),
      .fact_ready_i(fact_ready),
      .fact_o      (fact),
      .event_o     (chol_event)
  );

  for (genvar r = 0; r < NumReq; r++) begin : gen_req
    assign ctx_req[r].slot  = ctx_req_slot_i[r];
    assign ctx_req[r].depth = ctx_req_depth_i[r];
  end

  pra_whiten #(
      .Cfg(FullCfg)
  ) u_whiten (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .beat_valid_i       (whiten_valid_i),
      .beat_i             (whiten_beat),
      .beat_ready_o       (whiten_ready_o),
      .fact_valid_i       (fact_valid),
      .fact_i             (fact),
      .fact_ready_o       (fact_ready),
      .vec_valid_o        (vec_valid_o),
      .vec_o              (vec),
      .vec_ready_i        (vec_ready_i),
      .rob_free_i         (rob_free_i),
      .rob_tag_i          (rob_tag_i),
      .rob_alloc_o        (rob_alloc_o),
      .ctx_req_valid_i    (ctx_req_valid_i),
      .ctx_req_i          (ctx_req),
      .ctx_req_ready_o    (ctx_req_ready_o),
      .ctx_rsp_valid_o    (ctx_rsp_valid_o),
      .ctx_rsp_o          (ctx_rsp),
      .ctx_release_valid_i(ctx_release_valid_i),
      .ctx_release_slot_i (ctx_release_slot_i),
      .stall_cycles_o     (stall_cycles_o)
  );

  // MONITORS
  assign fact_valid_o = fact_valid;
  assign fact_ready_o = fact_ready;
  assign fact_job_o = fact.grp.job;
  assign fact_exp_o = fact.grp.exp;
  assign fact_rank_o = fact.grp.rank_deficient;
  assign fact_perm_o = fact.grp.perm;
  assign fact_radius_o = fact.grp.radius;
  assign fact_seg_step_o = fact.grp.seg_step;
  assign fact_scale_mant_o = fact.grp.llr_scale.mant;
  assign fact_scale_exp_o = fact.grp.llr_scale.exp;
  assign fact_bias_o = fact.grp.bias;
  assign fact_l_o = fact.l;
  assign fact_m_o = fact.m;
  assign event_rank_o = chol_event.rank_deficient;

  for (genvar e = 0; e < NumEngines; e++) begin : gen_vec
    assign vec_z_o[e] = vec[e].z;
    assign vec_n_layers_o[e] = vec[e].n_layers;
    assign vec_slot_o[e] = vec[e].slot;
    assign vec_tag_o[e] = vec[e].tag;
    assign vec_re_o[e] = vec[e].re;
    assign vec_seq_o[e] = vec[e].seq;
    assign vec_last_o[e] = vec[e].last;
  end

  assign rsp_job_o = ctx_rsp.grp.job;
  assign rsp_exp_o = ctx_rsp.grp.exp;
  assign rsp_rank_o = ctx_rsp.grp.rank_deficient;
  assign rsp_perm_o = ctx_rsp.grp.perm;
  assign rsp_radius_o = ctx_rsp.grp.radius;
  assign rsp_seg_step_o = ctx_rsp.grp.seg_step;
  assign rsp_scale_mant_o = ctx_rsp.grp.llr_scale.mant;
  assign rsp_scale_exp_o = ctx_rsp.grp.llr_scale.exp;
  assign rsp_bias_o = ctx_rsp.grp.bias;
  assign rsp_row_o = ctx_rsp.row;
  assign rsp_qam_o = ctx_rsp.qam;

endmodule
