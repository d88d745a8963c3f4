// Gate-level reset test of the factorization scalars netlist.
`timescale 1ns / 10ps
module tb_pra_chol_scalars;

  localparam int unsigned Layers = 8;
  localparam int unsigned MetricW = 24;

  `include "gls_bench.svh"

  // DUT
  logic start;
  logic [15:0] alpha;
  logic [6:0] n_rx;
  logic [31:0] n0;
  logic [15:0] gain;
  logic [4:0] segments;
  logic [5:0] exponent;
  logic [2*Layers-1:0] qam;
  logic square_valid;
  logic [63:0] square;
  logic [4:0] shift;
  logic done;
  logic [MetricW-1:0] n0_scaled;
  logic [MetricW-1:0] radius;
  logic [MetricW-1:0] seg_step;
  logic [Layers*MetricW-1:0] bias;
  logic [23:0] llr_scale;

  pra_chol_scalars dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start),
      .alpha_i       (alpha),
      .n_rx_i        (n_rx),
      .n0_i          (n0),
      .gain_i        (gain),
      .segments_i    (segments),
      .exp_i         (exponent),
      .qam_i         (qam),
      .square_valid_i(square_valid),
      .square_i      (square),
      .shift_i       (shift),
      .done_o        (done),
      .n0_scaled_o   (n0_scaled),
      .radius_o      (radius),
      .seg_step_o    (seg_step),
      .bias_o        (bias),
      .llr_scale_o   (llr_scale)
  );

  task automatic drive_idle();
    start = 1'b0;
    square_valid = 1'b0;
    {alpha, n_rx, n0, gain, segments, exponent, qam, square, shift} = `GLS_PAYLOAD;
  endtask

  // CONTROL OUTPUTS
  always @(negedge clk_i) begin
    if (check_known) begin
      `GLS_KNOWN(done)
    end
    if (check_quiet) begin
      `GLS_LOW(done)
    end
  end

  initial begin
    gls_reset();
    gls_idle(IdleCycles);
    gls_finish("pra_chol_scalars");
  end

endmodule
