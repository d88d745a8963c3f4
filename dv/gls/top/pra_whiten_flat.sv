// Whitening unit as placed by a top netlist, with its array ports flattened.
module pra_whiten_flat #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    localparam int unsigned NumEngines = Cfg.num_engines,
    localparam int unsigned NumReq = Cfg.num_engines * 5,
    localparam int unsigned VecW = $bits(pra_pkg::pra_vec_t),
    localparam int unsigned ReqW = $bits(pra_pkg::pra_ctx_req_t),
    localparam int unsigned SlotW = pra_pkg::SlotW,
    localparam int unsigned TagW = pra_pkg::RobIdxW
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic                                                   beat_valid_i,
    input  pra_pkg::pra_beat_t                                     beat_i,
    output logic                                                   beat_ready_o,
    input  logic                                                   fact_valid_i,
    input  pra_pkg::pra_fact_t                                     fact_i,
    output logic                                                   fact_ready_o,
    output logic                  [     NumEngines-1:0]            vec_valid_o,
    output logic                  [NumEngines*VecW-1:0]            vec_o,
    input  logic                  [     NumEngines-1:0]            vec_ready_i,
    input  logic                  [     NumEngines-1:0]            rob_free_i,
    input  logic                  [     NumEngines-1:0][ TagW-1:0] rob_tag_i,
    output logic                  [     NumEngines-1:0]            rob_alloc_o,
    input  logic                  [         NumReq-1:0]            ctx_req_valid_i,
    input  logic                  [    NumReq*ReqW-1:0]            ctx_req_i,
    output logic                  [         NumReq-1:0]            ctx_req_ready_o,
    output logic                  [         NumReq-1:0]            ctx_rsp_valid_o,
    output pra_pkg::pra_ctx_rsp_t                                  ctx_rsp_o,
    input  logic                  [     NumEngines-1:0]            ctx_release_valid_i,
    input  logic                  [     NumEngines-1:0][SlotW-1:0] ctx_release_slot_i,
    output logic                  [               31:0]            stall_cycles_o
);

  // ARRAY PORTS
  // Element 0 of each array is the top of the netlist vector, the order of a
  // bit-stream cast.
  pra_pkg::pra_vec_t     vec    [NumEngines];
  pra_pkg::pra_ctx_req_t ctx_req[    NumReq];

  always_comb begin
    for (int index = 0; index < NumEngines; index++) begin
      vec_o[(NumEngines-1-index)*VecW+:VecW] = vec[index];
    end
    for (int index = 0; index < NumReq; index++) begin
      ctx_req[index] = ctx_req_i[(NumReq-1-index)*ReqW+:ReqW];
    end
  end

  pra_whiten #(
      .Cfg(Cfg)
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
      .vec_o              (vec),
      .vec_ready_i        (vec_ready_i),
      .rob_free_i         (rob_free_i),
      .rob_tag_i          (rob_tag_i),
      .rob_alloc_o        (rob_alloc_o),
      .ctx_req_valid_i    (ctx_req_valid_i),
      .ctx_req_i          (ctx_req),
      .ctx_req_ready_o    (ctx_req_ready_o),
      .ctx_rsp_valid_o    (ctx_rsp_valid_o),
      .ctx_rsp_o          (ctx_rsp_o),
      .ctx_release_valid_i(ctx_release_valid_i),
      .ctx_release_slot_i (ctx_release_slot_i),
      .stall_cycles_o     (stall_cycles_o)
  );

endmodule
