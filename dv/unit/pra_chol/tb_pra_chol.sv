// Testbench wrapper that flattens the pra_chol payloads for the C++ harness.
module tb_pra_chol
  import pra_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // JOB AND GRAM INPUT
    input  logic                                          gram_valid_i,
    output logic                                          gram_ready_o,
    input  logic        [                       SeqW-1:0] job_seq_i,
    input  logic                                          job_downlink_i,
    input  logic        [                        RxW-1:0] job_n_rx_i,
    input  logic        [                     LayerW-1:0] job_n_layers_i,
    input  logic        [                2*MaxLayers-1:0] job_qam_i,
    input  logic        [                         KW-1:0] job_k_i,
    input  logic        [                       SegW-1:0] job_segments_i,
    input  logic        [                     AlphaW-1:0] job_alpha_i,
    input  logic        [                        N0W-1:0] job_n0_i,
    input  logic        [                      GainW-1:0] job_gain_i,
    input  logic        [                     ReCntW-1:0] job_group_size_i,
    input  logic                                          job_mmse_i,
    input  logic                                          job_fill_i,
    input  logic signed [                       ExpW-1:0] gram_exp_i,
    input  logic        [MaxLayers*MaxLayers*2*GramW-1:0] gram_g_i,
    output logic        [           $bits(pra_job_t)-1:0] gram_job_o,

    // FACTORIZATION OUTPUT
    output logic                                       fact_valid_o,
    input  logic                                       fact_ready_i,
    output logic        [        $bits(pra_job_t)-1:0] fact_job_o,
    output logic signed [                    ExpW-1:0] fact_exp_o,
    output logic                                       fact_rank_o,
    output logic        [     MaxLayers*LayerIdxW-1:0] fact_perm_o,
    output logic        [                 MetricW-1:0] fact_radius_o,
    output logic        [                 MetricW-1:0] fact_seg_step_o,
    output logic        [              ScaleMantW-1:0] fact_scale_mant_o,
    output logic signed [               ScaleExpW-1:0] fact_scale_exp_o,
    output logic        [       MaxLayers*MetricW-1:0] fact_bias_o,
    output logic        [MaxLayers*MaxLayers*2*LW-1:0] fact_l_o,
    output logic        [MaxLayers*MaxLayers*2*MW-1:0] fact_m_o,
    output logic                                       event_rank_o,
    output logic                                       event_other_o
);

  pra_gram_t  gram;
  pra_fact_t  fact;
  pra_event_t event_q;

  always_comb begin
    gram = '0;
    gram.job.seq = job_seq_i;
    gram.job.downlink = job_downlink_i;
    gram.job.n_rx = job_n_rx_i;
    gram.job.n_layers = job_n_layers_i;
    gram.job.qam = job_qam_i;
    gram.job.k = job_k_i;
    gram.job.segments = job_segments_i;
    gram.job.alpha = job_alpha_i;
    gram.job.n0 = job_n0_i;
    gram.job.gain = job_gain_i;
    gram.job.group_size = job_group_size_i;
    gram.job.mmse = job_mmse_i;
    gram.job.fill = pra_fill_e'(job_fill_i);
    gram.exp = gram_exp_i;
    gram.g = gram_g_i;
  end

  pra_chol #(
      .Cfg(FullCfg)
  ) u_chol (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .gram_valid_i(gram_valid_i),
      .gram_ready_o(gram_ready_o),
      .gram_i      (gram),
      .fact_valid_o(fact_valid_o),
      .fact_ready_i(fact_ready_i),
      .fact_o      (fact),
      .event_o     (event_q)
  );

  assign gram_job_o = gram.job;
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
  assign event_rank_o = event_q.rank_deficient;
  assign event_other_o = |{event_q.vector_done, event_q.paths_dropped, event_q.retry,
                           event_q.fallback, event_q.framing_error, event_q.framing_seq,
                           event_q.bus_error};

endmodule
