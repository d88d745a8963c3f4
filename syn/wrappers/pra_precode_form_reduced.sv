// Weight former fixed at the reduced configuration for synthesis.
module pra_precode_form_reduced #(
    localparam int unsigned Lanes  = pra_pkg::ant_lanes(pra_pkg::ReducedCfg),
    localparam int unsigned Layers = pra_pkg::MaxLayers
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  logic                                                      start_valid_i,
    output logic                                                      start_ready_o,
    input  pra_pkg::pra_cplx_m_t [            Layers-1:0][Layers-1:0] m_i,
    input  logic signed          [     pra_pkg::ExpW-1:0]             exp_i,
    input  logic                 [   pra_pkg::LayerW-1:0]             n_layers_i,
    input  logic                 [pra_pkg::AntBlockW-1:0]             last_block_i,
    input  logic                                                      bank_i,
    output logic                                                      h_read_o,
    output logic                 [pra_pkg::LayerIdxW-1:0]             h_col_o,
    output logic                 [pra_pkg::AntBlockW-1:0]             h_block_o,
    input  pra_pkg::pra_cplx16_t [             Lanes-1:0]             h_data_i,
    output logic                                                      w_write_o,
    output logic                                                      w_bank_o,
    output logic                 [pra_pkg::LayerIdxW-1:0]             w_col_o,
    output logic                 [pra_pkg::AntBlockW-1:0]             w_block_o,
    output pra_pkg::pra_cplx_w_t [             Lanes-1:0]             w_data_o,
    output logic                                                      done_o
);

  pra_precode_form #(
      .Cfg(pra_pkg::ReducedCfg)
  ) u_form (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_valid_i(start_valid_i),
      .start_ready_o(start_ready_o),
      .m_i          (m_i),
      .exp_i        (exp_i),
      .n_layers_i   (n_layers_i),
      .last_block_i (last_block_i),
      .bank_i       (bank_i),
      .h_read_o     (h_read_o),
      .h_col_o      (h_col_o),
      .h_block_o    (h_block_o),
      .h_data_i     (h_data_i),
      .w_write_o    (w_write_o),
      .w_bank_o     (w_bank_o),
      .w_col_o      (w_col_o),
      .w_block_o    (w_block_o),
      .w_data_o     (w_data_o),
      .done_o       (done_o)
  );

endmodule
