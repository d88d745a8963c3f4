// Output record of the factorization: M in depth order, L and the group scalars.
module pra_chol_pack #(
    parameter int unsigned Layers = 8,
    parameter type fact_t = pra_pkg::pra_fact_t,
    localparam int unsigned IdxW = (Layers > 1) ? $clog2(Layers) : 1
) (
    input pra_pkg::pra_job_t job_i,
    input logic signed [pra_pkg::ExpW-1:0] exp_i,
    input logic rank_deficient_i,
    input logic [Layers-1:0][IdxW-1:0] perm_i,
    input pra_pkg::pra_cplx_m_t [Layers-1:0][Layers-1:0] m_i,  // [depth][depth], rounded
    input pra_pkg::pra_cplx_l_t [Layers-1:0][Layers-1:0] l_i,
    input logic [Layers-1:0][pra_pkg::MetricW-1:0] bias_i,  // by layer
    input logic [pra_pkg::MetricW-1:0] radius_i,
    input logic [pra_pkg::MetricW-1:0] seg_step_i,
    input pra_pkg::pra_scale_t llr_scale_i,
    output fact_t fact_o
);

  import pra_pkg::*;

  always_comb begin
    fact_o = '0;
    fact_o.grp.job = job_i;
    fact_o.grp.exp = exp_i;
    fact_o.grp.rank_deficient = rank_deficient_i;
    fact_o.grp.radius = radius_i;
    fact_o.grp.seg_step = seg_step_i;
    fact_o.grp.llr_scale = llr_scale_i;
    for (int unsigned depth = 0; depth < MaxLayers; depth++) begin
      fact_o.grp.perm[depth] = LayerIdxW'(depth);
    end
    for (int unsigned depth = 0; depth < Layers; depth++) begin
      if (depth < int'(job_i.n_layers)) begin
        fact_o.grp.perm[depth] = LayerIdxW'(perm_i[depth]);
        if (job_i.mmse) begin
          fact_o.grp.bias[depth] = bias_i[perm_i[depth]];
        end
        for (int unsigned col = 0; col < Layers; col++) begin
          if (col < int'(job_i.n_layers)) begin
            fact_o.m[depth][col] = m_i[depth][col];
          end
        end
      end
    end
    fact_o.l = l_i;
  end

endmodule
