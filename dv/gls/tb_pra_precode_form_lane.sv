// Gate-level test of one weight former lane netlist.
`timescale 1ns / 10ps
module tb_pra_precode_form_lane;

  localparam int unsigned AW = 18;
  localparam int unsigned SquareW = 2 * AW - 1;
  localparam int unsigned FlushCycles = 8;
  localparam int unsigned RandomCycles = 400;

  `include "gls_bench.svh"

  // DUT
  // The lane has no reset. With its accumulation restarted for a few cycles,
  // its outputs must be known from then on while the inputs are.
  logic pass_b;
  logic [32-1:0] h;
  logic [2 * AW-1:0] b;
  logic [64-1:0] m;
  logic acc_valid;
  logic acc_first;
  logic [5-1:0] out_shift;
  logic out_symmetric;
  logic [2 * AW-1:0] out;
  logic [SquareW-1:0] square_re;
  logic [SquareW-1:0] square_im;

  pra_precode_form_lane dut (
      .clk_i(clk_i),
      .pass_b_i(pass_b),
      .h_i(h),
      .b_i(b),
      .m_i(m),
      .acc_valid_i(acc_valid),
      .acc_first_i(acc_first),
      .out_shift_i(out_shift),
      .out_symmetric_i(out_symmetric),
      .out_o(out),
      .square_re_o(square_re),
      .square_im_o(square_im)
  );

  task automatic drive_idle();
    pass_b = '0;
    h = '0;
    b = '0;
    m = '0;
    acc_valid = '0;
    acc_first = '0;
    out_shift = '0;
    out_symmetric = '0;
  endtask

  function automatic logic [255:0] random_word();
    return {$random, $random, $random, $random, $random, $random, $random, $random};
  endfunction

  task automatic drive_random(bit flush);
    pass_b = 1'($random);
    h = random_word();
    b = random_word();
    m = random_word();
    acc_valid = flush ? 1'b1 : 1'($random);
    acc_first = flush ? 1'b1 : 1'($random);
    out_shift = random_word();
    out_symmetric = 1'($random);
  endtask

  // OUTPUTS
  bit flushed = 1'b0;

  always @(negedge clk_i) begin
    if (flushed) begin
      `GLS_KNOWN(out)
      `GLS_KNOWN(square_re)
      `GLS_KNOWN(square_im)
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
    gls_finish("pra_precode_form_lane");
  end

endmodule
