// Precoder fixed at the reduced configuration for synthesis.
module pra_precode_reduced (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      beat_valid_i,
    output logic                      beat_ready_o,
    input  pra_pkg::pra_beat_t        beat_i,
    input  logic                      fact_valid_i,
    output logic                      fact_ready_o,
    input  pra_pkg::pra_fact_t        fact_i,
    output pra_pkg::pra_axis_dl_req_t dl_req_o,
    input  pra_pkg::pra_axis_rsp_t    dl_rsp_i,
    output pra_pkg::pra_event_t       event_o
);

  pra_precode #(
      .Cfg(pra_pkg::ReducedCfg)
  ) u_precode (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_valid_i(beat_valid_i),
      .beat_ready_o(beat_ready_o),
      .beat_i      (beat_i),
      .fact_valid_i(fact_valid_i),
      .fact_ready_o(fact_ready_o),
      .fact_i      (fact_i),
      .dl_req_o    (dl_req_o),
      .dl_rsp_i    (dl_rsp_i),
      .event_o     (event_o)
  );

endmodule
