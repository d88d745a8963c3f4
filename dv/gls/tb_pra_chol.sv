// Gate-level reset test of the factorization netlist around its six blocks.
`timescale 1ns / 10ps
module tb_pra_chol;

  localparam int unsigned GramW = 4217;
  localparam int unsigned FactW = 7578;
  localparam int unsigned EventW = 19;

  `include "gls_bench.svh"

  // DUT
  logic gram_valid;
  logic gram_ready;
  logic [GramW-1:0] gram;
  logic fact_valid;
  logic fact_ready;
  logic [FactW-1:0] fact;
  logic [EventW-1:0] events;

  pra_chol dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .gram_valid_i(gram_valid),
      .gram_ready_o(gram_ready),
      .gram_i      (gram),
      .fact_valid_o(fact_valid),
      .fact_ready_i(fact_ready),
      .fact_o      (fact),
      .event_o     (events)
  );

  task automatic drive_idle();
    gram_valid = 1'b0;
    gram = `GLS_PAYLOAD;
    fact_ready = 1'b1;
  endtask

  // CONTROL OUTPUTS
  always @(negedge clk_i) begin
    if (check_known) begin
      `GLS_KNOWN(gram_ready)
      `GLS_KNOWN(fact_valid)
      `GLS_KNOWN(events)
    end
    if (check_quiet) begin
      `GLS_LOW(gram_ready)
      `GLS_LOW(fact_valid)
      `GLS_LOW(events)
    end
  end

  initial begin
    gls_reset();
    gls_idle(IdleCycles);
    gls_finish("pra_chol");
  end

endmodule
