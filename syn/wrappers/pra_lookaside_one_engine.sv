// Lookaside top with one engine, for elaboration checks of the whole design.
module pra_lookaside_one_engine (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  pra_pkg::pra_apb_req_t apb_req_i,
    output pra_pkg::pra_apb_rsp_t apb_rsp_o,
    output pra_pkg::pra_axi_req_t axi_req_o,
    input  pra_pkg::pra_axi_rsp_t axi_rsp_i,
    output logic                  irq_o
);

  localparam pra_pkg::pra_cfg_t Cfg = pra_pkg::derive_cfg(
      pra_pkg::FullCfg, pra_pkg::VariantLookaside, 64, 1
  );

  pra_lookaside #(
      .Cfg(Cfg)
  ) u_lookaside (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .apb_req_i(apb_req_i),
      .apb_rsp_o(apb_rsp_o),
      .axi_req_o(axi_req_o),
      .axi_rsp_i(axi_rsp_i),
      .irq_o(irq_o)
  );

endmodule
