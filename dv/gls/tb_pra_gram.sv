// Gate-level reset test of the Gram unit netlist around its lanes.
`timescale 1ns / 10ps
module tb_pra_gram;

  localparam int unsigned BeatW = 1155;
  localparam int unsigned GramW = 4217;

  `include "gls_bench.svh"

  // DUT
  logic beat_valid;
  logic beat_ready;
  logic [BeatW-1:0] beat;
  logic gram_valid;
  logic gram_ready;
  logic [GramW-1:0] gram;

  pra_gram dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_valid_i(beat_valid),
      .beat_ready_o(beat_ready),
      .beat_i      (beat),
      .gram_valid_o(gram_valid),
      .gram_ready_i(gram_ready),
      .gram_o      (gram)
  );

  task automatic drive_idle();
    beat_valid = 1'b0;
    beat = `GLS_PAYLOAD;
    gram_ready = 1'b1;
  endtask

  // CONTROL OUTPUTS
  always @(negedge clk_i) begin
    if (check_known) begin
      `GLS_KNOWN(beat_ready)
      `GLS_KNOWN(gram_valid)
    end
    if (check_quiet) begin
      `GLS_LOW(beat_ready)
      `GLS_LOW(gram_valid)
    end
  end

  initial begin
    gls_reset();
    gls_idle(IdleCycles);
    gls_finish("pra_gram");
  end

endmodule
