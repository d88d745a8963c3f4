// Precoder testbench wrapper at the reduced configuration.
module tb_pra_precode_reduced
  import pra_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // FRAMED BEATS
    input  logic                 beat_valid_i,
    output logic                 beat_ready_o,
    input  logic [     SeqW-1:0] beat_seq_i,
    input  logic [      RxW-1:0] beat_n_rx_i,
    input  logic [   LayerW-1:0] beat_n_layers_i,
    input  logic [          1:0] beat_kind_i,
    input  logic [LayerIdxW-1:0] beat_col_i,
    input  logic [   ReIdxW-1:0] beat_re_i,
    input  logic [AntBlockW-1:0] beat_block_i,
    input  logic                 beat_drop_i,
    input  logic [   ReCntW-1:0] beat_re_count_i,
    input  logic [  RxDataW-1:0] beat_data_i,

    // FACTOR
    input  logic                                       fact_valid_i,
    output logic                                       fact_ready_o,
    input  logic        [                    SeqW-1:0] fact_seq_i,
    input  logic        [                  LayerW-1:0] fact_n_layers_i,
    input  logic signed [                    ExpW-1:0] fact_exp_i,
    input  logic        [MaxLayers*MaxLayers*2*MW-1:0] fact_m_i,

    // DOWNLINK STREAM
    output logic               dl_valid_o,
    input  logic               dl_ready_i,
    output logic [DlDataW-1:0] dl_data_o,
    output logic               dl_last_o,
    output logic               re_precoded_o,
    output logic               event_other_o
);

  tb_pra_precode #(
      .Cfg(ReducedCfg)
  ) u_tb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .beat_valid_i   (beat_valid_i),
      .beat_ready_o   (beat_ready_o),
      .beat_seq_i     (beat_seq_i),
      .beat_n_rx_i    (beat_n_rx_i),
      .beat_n_layers_i(beat_n_layers_i),
      .beat_kind_i    (beat_kind_i),
      .beat_col_i     (beat_col_i),
      .beat_re_i      (beat_re_i),
      .beat_block_i   (beat_block_i),
      .beat_drop_i    (beat_drop_i),
      .beat_re_count_i(beat_re_count_i),
      .beat_data_i    (beat_data_i),
      .fact_valid_i   (fact_valid_i),
      .fact_ready_o   (fact_ready_o),
      .fact_seq_i     (fact_seq_i),
      .fact_n_layers_i(fact_n_layers_i),
      .fact_exp_i     (fact_exp_i),
      .fact_m_i       (fact_m_i),
      .dl_valid_o     (dl_valid_o),
      .dl_ready_i     (dl_ready_i),
      .dl_data_o      (dl_data_o),
      .dl_last_o      (dl_last_o),
      .re_precoded_o  (re_precoded_o),
      .event_other_o  (event_other_o)
  );

endmodule
