// Gate-level test of one rank-one update lane netlist.
`timescale 1ns / 10ps
module tb_pra_chol_rows_lane;

  localparam int unsigned XW = 48;
  localparam int unsigned FlushCycles = 8;
  localparam int unsigned RandomCycles = 400;

  `include "gls_bench.svh"

  // DUT
  // The lane has no reset. Its output must be known a few cycles after its
  // inputs are.
  logic [2 * XW-1:0] a;
  logic [2 * XW-1:0] b;
  logic [XW:0] a_sum;
  logic [XW:0] b_diff;
  logic [2 * XW-1:0] x;
  logic square;
  logic [2 * XW-1:0] x_out;

  pra_chol_rows_lane dut (
      .clk_i(clk_i),
      .a_i(a),
      .b_i(b),
      .a_sum_i(a_sum),
      .b_diff_i(b_diff),
      .x_i(x),
      .square_i(square),
      .x_o(x_out)
  );

  task automatic drive_idle();
    a = '0;
    b = '0;
    a_sum = '0;
    b_diff = '0;
    x = '0;
    square = '0;
  endtask

  function automatic logic [255:0] random_word();
    return {$random, $random, $random, $random, $random, $random, $random, $random};
  endfunction

  task automatic drive_random(bit flush);
    a = random_word();
    b = random_word();
    a_sum = random_word();
    b_diff = random_word();
    x = random_word();
    square = 1'($random);
  endtask

  // OUTPUTS
  bit flushed = 1'b0;

  always @(negedge clk_i) begin
    if (flushed) begin
      `GLS_KNOWN(x_out)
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
    gls_finish("pra_chol_rows_lane");
  end

endmodule
