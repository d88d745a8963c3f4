// Gate-level test of one substitution lane netlist.
`timescale 1ns / 10ps
module tb_pra_chol_subst_lane;

  localparam int unsigned XW = 48;
  localparam int unsigned LpW = 33;
  localparam int unsigned FlushCycles = 8;
  localparam int unsigned RandomCycles = 400;

  `include "gls_bench.svh"

  // DUT
  // The lane has no reset. With its accumulation restarted for a few cycles,
  // its outputs must be known from then on while the inputs are.
  logic [2 * XW-1:0] m;
  logic [XW:0] m_sum;
  logic [2 * LpW-1:0] l;
  logic [LpW:0] l_sum;
  logic acc_valid;
  logic acc_first;
  logic done;
  logic [2 * XW-1:0] v;

  pra_chol_subst_lane dut (
      .clk_i(clk_i),
      .m_i(m),
      .m_sum_i(m_sum),
      .l_i(l),
      .l_sum_i(l_sum),
      .acc_valid_i(acc_valid),
      .acc_first_i(acc_first),
      .done_i(done),
      .v_o(v)
  );

  task automatic drive_idle();
    m = '0;
    m_sum = '0;
    l = '0;
    l_sum = '0;
    acc_valid = '0;
    acc_first = '0;
    done = '0;
  endtask

  function automatic logic [255:0] random_word();
    return {$random, $random, $random, $random, $random, $random, $random, $random};
  endfunction

  task automatic drive_random(bit flush);
    m = random_word();
    m_sum = random_word();
    l = random_word();
    l_sum = random_word();
    acc_valid = flush ? 1'b1 : 1'($random);
    acc_first = flush ? 1'b1 : 1'($random);
    done = flush ? 1'b1 : 1'($random);
  endtask

  // OUTPUTS
  bit flushed = 1'b0;

  always @(negedge clk_i) begin
    if (flushed) begin
      `GLS_KNOWN(v)
    end
  end

  initial begin
    gls_reset();
    gls_idle(IdleCycles);
    for (int n = 0; n < FlushCycles + RandomCycles; n++) begin
      drive_random(n < FlushCycles);
      @(posedge clk_i);
      #1 flushed = (n >= FlushCycles);
    end
    gls_finish("pra_chol_subst_lane");
  end

endmodule
