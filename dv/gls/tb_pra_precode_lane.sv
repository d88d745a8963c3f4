// Gate-level test of one precoder apply lane netlist.
`timescale 1ns / 10ps
module tb_pra_precode_lane;

  localparam int unsigned WeightW = 18;
  localparam int unsigned SampleW = 16;
  localparam int unsigned ProdW = WeightW + SampleW;
  localparam int unsigned AccW = ProdW + 5;
  localparam int unsigned Layers = 8;
  localparam int unsigned Sums = 40;

  `include "gls_bench.svh"

  // DUT
  // The lane has no reset. Once a sum starts with acc_first_i its outputs
  // must be known and equal to the sum of the layer products.
  logic signed [WeightW-1:0] w_re;
  logic signed [WeightW-1:0] w_im;
  logic signed [SampleW-1:0] x_re;
  logic signed [SampleW-1:0] x_im;
  logic acc_valid;
  logic acc_first;
  logic signed [AccW-1:0] acc_re;
  logic signed [AccW-1:0] acc_im;

  pra_precode_lane dut (
      .clk_i      (clk_i),
      .w_i        ({w_im, w_re}),
      .x_i        ({x_im, x_re}),
      .acc_valid_i(acc_valid),
      .acc_first_i(acc_first),
      .acc_re_o   (acc_re),
      .acc_im_o   (acc_im)
  );

  task automatic drive_idle();
    w_re = '0;
    w_im = '0;
    x_re = '0;
    x_im = '0;
    acc_valid = 1'b0;
    acc_first = 1'b0;
  endtask

  // SUM CHECK
  // Products are registered, so the adder sees the operands of the cycle
  // before acc_valid_i.
  logic signed [AccW-1:0] sum_re;
  logic signed [AccW-1:0] sum_im;
  int unsigned sums_checked = 0;

  task automatic run_sum(int unsigned layers);
    sum_re = '0;
    sum_im = '0;
    for (int layer = 0; layer < layers; layer++) begin
      w_re = $random;
      w_im = $random;
      x_re = $random;
      x_im = $random;
      sum_re += AccW'(w_re * x_re) - AccW'(w_im * x_im);
      sum_im += AccW'(w_re * x_im) + AccW'(w_im * x_re);
      @(posedge clk_i);
      #1;
      acc_valid = 1'b1;
      acc_first = (layer == 0);
      w_re = 'x;
      w_im = 'x;
      x_re = 'x;
      x_im = 'x;
      @(posedge clk_i);
      #1;
      acc_valid = 1'b0;
    end
    @(negedge clk_i);
    `GLS_KNOWN(acc_re)
    `GLS_KNOWN(acc_im)
    if (acc_re !== sum_re || acc_im !== sum_im) begin
      gls_fail($sformatf(
               "sum of %0d layers %0d %0d, expected %0d %0d", layers, acc_re, acc_im, sum_re, sum_im
               ));
    end
    sums_checked++;
  endtask

  initial begin
    gls_reset();
    gls_idle(IdleCycles);
    for (int n = 0; n < Sums; n++) begin
      run_sum(1 + n % Layers);
    end
    $display("sums %0d", sums_checked);
    gls_finish("pra_precode_lane");
  end

endmodule
