// Whitening unit taken from its netlist, with the vector and request arrays packed.
module pra_whiten #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    parameter type beat_t = pra_pkg::pra_beat_t,
    parameter type fact_t = pra_pkg::pra_fact_t,
    parameter type grp_t = pra_pkg::pra_ctx_grp_t,
    parameter type vec_t = pra_pkg::pra_vec_t,
    parameter type req_t = pra_pkg::pra_ctx_req_t,
    parameter type rsp_t = pra_pkg::pra_ctx_rsp_t,
    localparam int unsigned NumEngines = Cfg.num_engines,
    localparam int unsigned NumReq = Cfg.num_engines * 5,
    localparam int unsigned SlotW = pra_pkg::SlotW,
    localparam int unsigned TagW = pra_pkg::RobIdxW
) (
    input logic clk_i,
    input logic rst_ni,

    // Framed beats
    input  logic  beat_valid_i,
    input  beat_t beat_i,
    output logic  beat_ready_o,

    // Factorization
    input  logic  fact_valid_i,
    input  fact_t fact_i,
    output logic  fact_ready_o,

    // Engines and ROB banks
    output logic [NumEngines-1:0]           vec_valid_o,
    output vec_t                            vec_o      [NumEngines],
    input  logic [NumEngines-1:0]           vec_ready_i,
    input  logic [NumEngines-1:0]           rob_free_i,
    input  logic [NumEngines-1:0][TagW-1:0] rob_tag_i,
    output logic [NumEngines-1:0]           rob_alloc_o,

    // Context read port and releases
    input  logic [    NumReq-1:0]            ctx_req_valid_i,
    input  req_t                             ctx_req_i          [NumReq],
    output logic [    NumReq-1:0]            ctx_req_ready_o,
    output logic [    NumReq-1:0]            ctx_rsp_valid_o,
    output rsp_t                             ctx_rsp_o,
    input  logic [NumEngines-1:0]            ctx_release_valid_i,
    input  logic [NumEngines-1:0][SlotW-1:0] ctx_release_slot_i,

    output logic [31:0] stall_cycles_o
);

  // Element 0 of each array is the top of its netlist vector, the order of a
  // bit-stream cast.
  logic [NumEngines*$bits(vec_t)-1:0] vec_flat;
  logic [    NumReq*$bits(req_t)-1:0] req_flat;

  always_comb begin
    for (int engine = 0; engine < NumEngines; engine++) begin
      vec_o[engine] = vec_flat[(NumEngines-1-engine)*$bits(vec_t)+:$bits(vec_t)];
    end
    for (int index = 0; index < NumReq; index++) begin
      req_flat[(NumReq-1-index)*$bits(req_t)+:$bits(req_t)] = ctx_req_i[index];
    end
  end

  pra_whiten_netlist u_netlist (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .beat_valid_i       (beat_valid_i),
      .beat_i             (beat_i),
      .beat_ready_o       (beat_ready_o),
      .fact_valid_i       (fact_valid_i),
      .fact_i             (fact_i),
      .fact_ready_o       (fact_ready_o),
      .vec_valid_o        (vec_valid_o),
      .vec_o              (vec_flat),
      .vec_ready_i        (vec_ready_i),
      .rob_free_i         (rob_free_i),
      .rob_tag_i          (rob_tag_i),
      .rob_alloc_o        (rob_alloc_o),
      .ctx_req_valid_i    (ctx_req_valid_i),
      .ctx_req_i          (req_flat),
      .ctx_req_ready_o    (ctx_req_ready_o),
      .ctx_rsp_valid_o    (ctx_rsp_valid_o),
      .ctx_rsp_o          (ctx_rsp_o),
      .ctx_release_valid_i(ctx_release_valid_i),
      .ctx_release_slot_i (ctx_release_slot_i),
      .stall_cycles_o     (stall_cycles_o)
  );

endmodule
