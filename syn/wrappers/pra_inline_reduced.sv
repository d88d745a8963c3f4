// Inline top fixed at the reduced configuration for synthesis.
module pra_inline_reduced (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  pra_pkg::pra_apb_req_t      apb_req_i,
    output pra_pkg::pra_apb_rsp_t      apb_rsp_o,
    input  pra_pkg::pra_axis_rx_req_t  rx_req_i,
    output pra_pkg::pra_axis_rsp_t     rx_rsp_o,
    output pra_pkg::pra_axis_llr_req_t llr_req_o,
    input  pra_pkg::pra_axis_rsp_t     llr_rsp_i,
    output pra_pkg::pra_axis_dl_req_t  dl_req_o,
    input  pra_pkg::pra_axis_rsp_t     dl_rsp_i,
    output logic                       irq_o
);

  pra_inline #(
      .Cfg(pra_pkg::ReducedCfg)
  ) u_inline (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .apb_req_i(apb_req_i),
      .apb_rsp_o(apb_rsp_o),
      .rx_req_i (rx_req_i),
      .rx_rsp_o (rx_rsp_o),
      .llr_req_o(llr_req_o),
      .llr_rsp_i(llr_rsp_i),
      .dl_req_o (dl_req_o),
      .dl_rsp_i (dl_rsp_i),
      .irq_o    (irq_o)
  );

endmodule
