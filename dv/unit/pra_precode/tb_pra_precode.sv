// Testbench wrapper that flattens the pra_precode payloads for the C++ harness.
module tb_pra_precode
  import pra_pkg::*;
#(
    parameter pra_cfg_t Cfg = FullCfg
) (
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

  pra_beat_t beat;
  pra_fact_t fact;
  pra_axis_dl_req_t dl_req;
  pra_axis_rsp_t dl_rsp;
  pra_event_t event_out;

  always_comb begin
    beat = '0;
    beat.job.seq = beat_seq_i;
    beat.job.downlink = 1'b1;
    beat.job.n_rx = beat_n_rx_i;
    beat.job.n_layers = beat_n_layers_i;
    beat.kind = pra_beat_kind_e'(beat_kind_i);
    beat.col = beat_col_i;
    beat.re = beat_re_i;
    beat.block = beat_block_i;
    beat.drop = beat_drop_i;
    beat.re_count = beat_re_count_i;
    beat.data = beat_data_i;

    fact = '0;
    fact.grp.job.seq = fact_seq_i;
    fact.grp.job.downlink = 1'b1;
    fact.grp.job.n_layers = fact_n_layers_i;
    fact.grp.exp = fact_exp_i;
    fact.m = fact_m_i;

    dl_rsp = '0;
    dl_rsp.tready = dl_ready_i;
  end

  pra_precode #(
      .Cfg(Cfg)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_valid_i(beat_valid_i),
      .beat_ready_o(beat_ready_o),
      .beat_i      (beat),
      .fact_valid_i(fact_valid_i),
      .fact_ready_o(fact_ready_o),
      .fact_i      (fact),
      .dl_req_o    (dl_req),
      .dl_rsp_i    (dl_rsp),
      .event_o     (event_out)
  );

  assign dl_valid_o = dl_req.tvalid;
  assign dl_data_o = dl_req.tdata;
  assign dl_last_o = dl_req.tlast;
  assign re_precoded_o = event_out.re_precoded;

  always_comb begin
    pra_event_t other;
    other = event_out;
    other.re_precoded = 1'b0;
    event_other_o = (other != '0);
  end

endmodule
