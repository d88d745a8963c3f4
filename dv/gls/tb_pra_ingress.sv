// Gate-level reset test of the ingress netlist.
`timescale 1ns / 10ps
module tb_pra_ingress;

  localparam int unsigned ReqW = 1031;  // tvalid, 1024 data bits, tuser, tlast
  localparam int unsigned ViewW = 928;  // 8 valid bits and 8 jobs
  localparam int unsigned BeatW = 1155;
  localparam int unsigned EventsW = 152;  // 8 events of 19 bits

  `include "gls_bench.svh"

  // DUT
  logic [ReqW-1:0] s_axis_req;
  logic s_axis_rsp;
  logic [ViewW-1:0] jobq_view;
  logic [3:0] jobq_pop;
  logic [EventsW-1:0] events;
  logic [BeatW-1:0] gram_beat;
  logic gram_valid;
  logic gram_ready;
  logic [BeatW-1:0] whiten_beat;
  logic whiten_valid;
  logic whiten_ready;
  logic [BeatW-1:0] precode_beat;
  logic precode_valid;
  logic precode_ready;

  pra_ingress dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axis_req_i   (s_axis_req),
      .s_axis_rsp_o   (s_axis_rsp),
      .jobq_view_i    (jobq_view),
      .jobq_pop_o     (jobq_pop),
      .events_o       (events),
      .gram_beat_o    (gram_beat),
      .gram_valid_o   (gram_valid),
      .gram_ready_i   (gram_ready),
      .whiten_beat_o  (whiten_beat),
      .whiten_valid_o (whiten_valid),
      .whiten_ready_i (whiten_ready),
      .precode_beat_o (precode_beat),
      .precode_valid_o(precode_valid),
      .precode_ready_i(precode_ready)
  );

  task automatic drive_idle();
    s_axis_req = '0;
    jobq_view = '0;
    gram_ready = 1'b1;
    whiten_ready = 1'b1;
    precode_ready = 1'b1;
  endtask

  // CONTROL OUTPUTS
  always @(negedge clk_i) begin
    if (check_known) begin
      `GLS_KNOWN(s_axis_rsp)
      `GLS_KNOWN(jobq_pop)
      `GLS_KNOWN(events)
      `GLS_KNOWN(gram_valid)
      `GLS_KNOWN(whiten_valid)
      `GLS_KNOWN(precode_valid)
    end
    if (check_quiet) begin
      `GLS_LOW(s_axis_rsp)
      `GLS_LOW(jobq_pop)
      `GLS_LOW(gram_valid)
      `GLS_LOW(whiten_valid)
      `GLS_LOW(precode_valid)
    end
  end

  initial begin
    gls_reset();
    gls_idle(IdleCycles);
    if (s_axis_rsp !== 1'b1) gls_fail("TREADY low on an idle stream");
    gls_finish("pra_ingress");
  end

endmodule
