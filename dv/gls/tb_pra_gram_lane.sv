// Gate-level test of one Gram product lane netlist.
`timescale 1ns / 10ps
module tb_pra_gram_lane;

  localparam int unsigned SampleW = 16;
  localparam int unsigned ProdW = 2 * SampleW;
  localparam int unsigned Samples = 200;

  `include "gls_bench.svh"

  // DUT
  // The lane has no reset and no control output. With known operands its
  // products must be known and exact one cycle later.
  logic signed [SampleW-1:0] row_re;
  logic signed [SampleW-1:0] row_im;
  logic signed [SampleW-1:0] col_re;
  logic signed [SampleW-1:0] col_im;
  logic signed [  ProdW-1:0] rr;
  logic signed [  ProdW-1:0] ii;
  logic signed [  ProdW-1:0] ri;
  logic signed [  ProdW-1:0] ir;

  pra_gram_lane dut (
      .clk_i(clk_i),
      .row_i({row_im, row_re}),
      .col_i({col_im, col_re}),
      .rr_o (rr),
      .ii_o (ii),
      .ri_o (ri),
      .ir_o (ir)
  );

  task automatic drive_idle();
    row_re = '0;
    row_im = '0;
    col_re = '0;
    col_im = '0;
  endtask

  // PRODUCT CHECK
  logic [3:0][ProdW-1:0] expected;
  bit armed = 1'b0;

  always @(negedge clk_i) begin
    if (check_known) begin
      `GLS_KNOWN(rr)
      `GLS_KNOWN(ii)
      `GLS_KNOWN(ri)
      `GLS_KNOWN(ir)
      if (armed && {rr, ii, ri, ir} !== expected) begin
        gls_fail($sformatf(
                 "products %0d %0d %0d %0d, expected %0d %0d %0d %0d",
                 rr,
                 ii,
                 ri,
                 ir,
                 expected[3],
                 expected[2],
                 expected[1],
                 expected[0]
                 ));
      end
    end
  end

  initial begin
    gls_reset();
    gls_idle(IdleCycles);

    // Full-scale corners first, then random operands
    for (int n = 0; n < Samples; n++) begin
      if (n < 4) begin
        row_re = (n[0]) ? -16'sd32768 : 16'sd32767;
        row_im = (n[1]) ? -16'sd32768 : 16'sd32767;
        col_re = -16'sd32768;
        col_im = 16'sd32767;
      end else begin
        row_re = $random;
        row_im = $random;
        col_re = $random;
        col_im = $random;
      end
      @(posedge clk_i);
      expected = {
        ProdW'(row_re * col_re),
        ProdW'(row_im * col_im),
        ProdW'(row_re * col_im),
        ProdW'(row_im * col_re)
      };
      armed = 1'b1;
      #1;
    end
    @(negedge clk_i);
    #1 armed = 1'b0;
    gls_idle(2);
    gls_finish("pra_gram_lane");
  end

endmodule
