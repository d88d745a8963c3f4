// Gram unit fixed at the reduced configuration for synthesis.
module pra_gram_reduced (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               beat_valid_i,
    output logic               beat_ready_o,
    input  pra_pkg::pra_beat_t beat_i,
    output logic               gram_valid_o,
    input  logic               gram_ready_i,
    output pra_pkg::pra_gram_t gram_o
);

  pra_gram #(
      .Cfg(pra_pkg::ReducedCfg)
  ) u_gram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_valid_i(beat_valid_i),
      .beat_ready_o(beat_ready_o),
      .beat_i      (beat_i),
      .gram_valid_o(gram_valid_o),
      .gram_ready_i(gram_ready_i),
      .gram_o      (gram_o)
  );

endmodule
