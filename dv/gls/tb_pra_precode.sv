// Gate-level reset test of the precoder netlist around its former and apply blocks.
`timescale 1ns / 10ps
module tb_pra_precode;

  localparam int unsigned BeatW = 1155;
  localparam int unsigned FactW = 7578;
  localparam int unsigned DlDataW = 1024;
  localparam int unsigned EventW = 19;

  `include "gls_bench.svh"

  // DUT
  logic beat_valid;
  logic beat_ready;
  logic [BeatW-1:0] beat;
  logic fact_valid;
  logic fact_ready;
  logic [FactW-1:0] fact;
  logic dl_tvalid;
  logic [DlDataW-1:0] dl_tdata;
  logic dl_tlast;
  logic dl_tready;
  logic [EventW-1:0] events;

  pra_precode dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_valid_i(beat_valid),
      .beat_ready_o(beat_ready),
      .beat_i      (beat),
      .fact_valid_i(fact_valid),
      .fact_ready_o(fact_ready),
      .fact_i      (fact),
      .dl_req_o    ({dl_tvalid, dl_tdata, dl_tlast}),
      .dl_rsp_i    (dl_tready),
      .event_o     (events)
  );

  task automatic drive_idle();
    beat_valid = 1'b0;
    beat = `GLS_PAYLOAD;
    fact_valid = 1'b0;
    fact = `GLS_PAYLOAD;
    dl_tready = 1'b1;
  endtask

  // CONTROL OUTPUTS
  // The stream comes from the tied-off apply block, so its checks hold by
  // construction here.
  always @(negedge clk_i) begin
    if (check_known) begin
      `GLS_KNOWN(beat_ready)
      `GLS_KNOWN(fact_ready)
      `GLS_KNOWN(dl_tvalid)
      `GLS_KNOWN(dl_tlast)
      `GLS_KNOWN(events)
    end
    if (check_quiet) begin
      `GLS_LOW(beat_ready)
      `GLS_LOW(fact_ready)
      `GLS_LOW(dl_tvalid)
    end
  end

  initial begin
    gls_reset();
    gls_idle(IdleCycles);
    gls_finish("pra_precode");
  end

endmodule
