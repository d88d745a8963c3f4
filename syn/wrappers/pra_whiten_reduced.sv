// Whitening unit fixed at the reduced configuration for synthesis.
module pra_whiten_reduced #(
    localparam int unsigned NumEngines = pra_pkg::ReducedCfg.num_engines,
    localparam int unsigned NumReq = NumEngines * 5
) (
    input logic clk_i,
    input logic rst_ni,
    input logic beat_valid_i,
    input pra_pkg::pra_beat_t beat_i,
    output logic beat_ready_o,
    input logic fact_valid_i,
    input pra_pkg::pra_fact_t fact_i,
    output logic fact_ready_o,
    output logic [NumEngines-1:0] vec_valid_o,
    output pra_pkg::pra_vec_t vec_o[NumEngines],
    input logic [NumEngines-1:0] vec_ready_i,
    input logic [NumEngines-1:0] rob_free_i,
    input logic [NumEngines-1:0][pra_pkg::RobIdxW-1:0] rob_tag_i,
    output logic [NumEngines-1:0] rob_alloc_o,
    input logic [NumReq-1:0] ctx_req_valid_i,
    input pra_pkg::pra_ctx_req_t ctx_req_i[NumReq],
    output logic [NumReq-1:0] ctx_req_ready_o,
    output logic [NumReq-1:0] ctx_rsp_valid_o,
    output pra_pkg::pra_ctx_rsp_t ctx_rsp_o,
    input logic [NumEngines-1:0] ctx_release_valid_i,
    input logic [NumEngines-1:0][pra_pkg::SlotW-1:0] ctx_release_slot_i,
    output logic [31:0] stall_cycles_o
);

  pra_whiten #(
      .Cfg(pra_pkg::ReducedCfg)
  ) u_whiten (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .beat_valid_i       (beat_valid_i),
      .beat_i             (beat_i),
      .beat_ready_o       (beat_ready_o),
      .fact_valid_i       (fact_valid_i),
      .fact_i             (fact_i),
      .fact_ready_o       (fact_ready_o),
      .vec_valid_o        (vec_valid_o),
      .vec_o              (vec_o),
      .vec_ready_i        (vec_ready_i),
      .rob_free_i         (rob_free_i),
      .rob_tag_i          (rob_tag_i),
      .rob_alloc_o        (rob_alloc_o),
      .ctx_req_valid_i    (ctx_req_valid_i),
      .ctx_req_i          (ctx_req_i),
      .ctx_req_ready_o    (ctx_req_ready_o),
      .ctx_rsp_valid_o    (ctx_rsp_valid_o),
      .ctx_rsp_o          (ctx_rsp_o),
      .ctx_release_valid_i(ctx_release_valid_i),
      .ctx_release_slot_i (ctx_release_slot_i),
      .stall_cycles_o     (stall_cycles_o)
  );

endmodule
