// Context store fixed at the reduced configuration for synthesis.
module pra_ctx_store_reduced #(
    localparam int unsigned NumEngines = pra_pkg::ReducedCfg.num_engines,
    localparam int unsigned NumReq = NumEngines * 5,
    localparam int unsigned Layers = pra_pkg::MaxLayers
) (
    input  logic                                                            clk_i,
    input  logic                                                            rst_ni,
    input  logic                                                            enable_i,
    input  logic                                                            load_valid_i,
    input  pra_pkg::pra_ctx_grp_t                                           load_grp_i,
    input  pra_pkg::pra_cplx_l_t  [         Layers-1:0][        Layers-1:0] load_l_i,
    input  logic                  [pra_pkg::ReCntW-1:0]                     load_count_i,
    output logic                                                            load_ready_o,
    output logic                  [ pra_pkg::SlotW-1:0]                     load_slot_o,
    output logic                                                            stall_o,
    input  logic                  [     NumEngines-1:0]                     release_valid_i,
    input  logic                  [     NumEngines-1:0][pra_pkg::SlotW-1:0] release_slot_i,
    input  logic                  [         NumReq-1:0]                     req_valid_i,
    input  pra_pkg::pra_ctx_req_t                                           req_i          [NumReq],
    output logic                  [         NumReq-1:0]                     req_ready_o,
    output logic                  [         NumReq-1:0]                     rsp_valid_o,
    output pra_pkg::pra_ctx_rsp_t                                           rsp_o
);

  pra_ctx_store #(
      .Cfg(pra_pkg::ReducedCfg)
  ) u_ctx_store (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (enable_i),
      .load_valid_i   (load_valid_i),
      .load_grp_i     (load_grp_i),
      .load_l_i       (load_l_i),
      .load_count_i   (load_count_i),
      .load_ready_o   (load_ready_o),
      .load_slot_o    (load_slot_o),
      .stall_o        (stall_o),
      .release_valid_i(release_valid_i),
      .release_slot_i (release_slot_i),
      .req_valid_i    (req_valid_i),
      .req_i          (req_i),
      .req_ready_o    (req_ready_o),
      .rsp_valid_o    (rsp_valid_o),
      .rsp_o          (rsp_o)
  );

endmodule
