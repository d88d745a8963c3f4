// Gate-level reset test of the rank-one update netlist around its lanes.
`timescale 1ns / 10ps
module tb_pra_chol_rows;

  localparam int unsigned Lanes = 8;
  localparam int unsigned XW = 48;
  localparam int unsigned TagW = 14;

  `include "gls_bench.svh"

  // DUT
  logic valid;
  logic [Lanes*2*XW-1:0] a;
  logic [Lanes*2*XW-1:0] b;
  logic [Lanes*(XW+1)-1:0] a_sum;
  logic [Lanes*(XW+1)-1:0] b_diff;
  logic square;
  logic [Lanes*2*XW-1:0] x;
  logic [TagW-1:0] tag;
  logic valid_out;
  logic [Lanes*2*XW-1:0] x_out;
  logic [TagW-1:0] tag_out;

  pra_chol_rows dut (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid),
      .a_i     (a),
      .b_i     (b),
      .a_sum_i (a_sum),
      .b_diff_i(b_diff),
      .square_i(square),
      .x_i     (x),
      .tag_i   (tag),
      .valid_o (valid_out),
      .x_o     (x_out),
      .tag_o   (tag_out)
  );

  task automatic drive_idle();
    valid = 1'b0;
    {a, b, a_sum, b_diff, square, x, tag} = `GLS_PAYLOAD;
  endtask

  // CONTROL OUTPUTS
  // The tag names the row that a result belongs to, so it counts as control.
  always @(negedge clk_i) begin
    if (check_known) begin
      `GLS_KNOWN(valid_out)
      `GLS_KNOWN(tag_out)
    end
    if (check_quiet) begin
      `GLS_LOW(valid_out)
    end
  end

  initial begin
    gls_reset();
    gls_idle(IdleCycles);
    gls_finish("pra_chol_rows");
  end

endmodule
