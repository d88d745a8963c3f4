// Gate-level reset test of the LLR metric table netlist.
`timescale 1ns / 10ps
module tb_pra_llr_table;

  `include "gls_bench.svh"

  // DUT
  logic beat_valid;
  logic beat_first;
  logic beat_last;
  logic beat_set;
  logic [1:0] leaf_valid;
  logic [75:0] leaf_gamma;
  logic [71:0] leaf_bias_sum;
  logic [127:0] leaf_bits;
  logic [63:0] slot_valid;
  logic [3:0] n_layers;
  logic fill;
  logic [23:0] radius;
  logic out_valid;
  logic out_set;
  logic [2:0] out_depth;
  logic out_last;
  logic [311:0] diff;
  logic [7:0] best_bits;

  pra_llr_table dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .beat_valid_i   (beat_valid),
      .beat_first_i   (beat_first),
      .beat_last_i    (beat_last),
      .beat_set_i     (beat_set),
      .leaf_valid_i   (leaf_valid),
      .leaf_gamma_i   (leaf_gamma),
      .leaf_bias_sum_i(leaf_bias_sum),
      .leaf_bits_i    (leaf_bits),
      .slot_valid_i   (slot_valid),
      .n_layers_i     (n_layers),
      .fill_i         (fill),
      .radius_i       (radius),
      .out_valid_o    (out_valid),
      .out_set_o      (out_set),
      .out_depth_o    (out_depth),
      .out_last_o     (out_last),
      .diff_o         (diff),
      .best_bits_o    (best_bits)
  );

  task automatic drive_idle();
    beat_valid = 1'b0;
    beat_first = 1'b0;
    beat_last = 1'b0;
    beat_set = 1'b0;
    leaf_valid = '0;
    leaf_gamma = `GLS_PAYLOAD;
    leaf_bias_sum = `GLS_PAYLOAD;
    leaf_bits = `GLS_PAYLOAD;
    slot_valid = '0;
    n_layers = '0;
    fill = 1'b0;
    radius = '0;
  endtask

  // CONTROL OUTPUTS
  always @(negedge clk_i) begin
    if (check_known) begin
      `GLS_KNOWN(out_valid)
      `GLS_KNOWN(out_set)
      `GLS_KNOWN(out_depth)
      `GLS_KNOWN(out_last)
    end
    if (check_quiet) begin
      `GLS_LOW(out_valid)
    end
  end

  initial begin
    gls_reset();
    gls_idle(IdleCycles);
    gls_finish("pra_llr_table");
  end

endmodule
