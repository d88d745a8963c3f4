// Weight applier fixed at the reduced configuration for synthesis.
module pra_precode_apply_reduced #(
    localparam int unsigned Lanes  = pra_pkg::ant_lanes(pra_pkg::ReducedCfg),
    localparam int unsigned Blocks = pra_pkg::ant_blocks(pra_pkg::ReducedCfg)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic group_valid_i,
    output logic group_done_o,
    input logic [pra_pkg::LayerW-1:0] n_layers_i,
    input logic [pra_pkg::AntBlockW-1:0] last_block_i,
    input logic [pra_pkg::ReCntW-1:0] re_count_i,
    output logic read_o,
    output logic [Blocks-1:0][pra_pkg::LayerIdxW-1:0] col_o,
    output logic [pra_pkg::ReIdxW-1:0] re_o,
    input pra_pkg::pra_cplx_w_t [Blocks-1:0][Lanes-1:0] w_data_i,
    input pra_pkg::pra_cplx16_t [pra_pkg::MaxLayers-1:0] x_data_i,
    output pra_pkg::pra_axis_dl_req_t dl_req_o,
    input pra_pkg::pra_axis_rsp_t dl_rsp_i,
    output logic re_done_o
);

  pra_precode_apply #(
      .Cfg(pra_pkg::ReducedCfg)
  ) u_apply (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .group_valid_i(group_valid_i),
      .group_done_o (group_done_o),
      .n_layers_i   (n_layers_i),
      .last_block_i (last_block_i),
      .re_count_i   (re_count_i),
      .read_o       (read_o),
      .col_o        (col_o),
      .re_o         (re_o),
      .w_data_i     (w_data_i),
      .x_data_i     (x_data_i),
      .dl_req_o     (dl_req_o),
      .dl_rsp_i     (dl_rsp_i),
      .re_done_o    (re_done_o)
  );

endmodule
