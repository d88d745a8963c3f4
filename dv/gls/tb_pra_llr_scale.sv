// Gate-level reset test of the LLR scaling netlist.
`timescale 1ns / 10ps
module tb_pra_llr_scale;

  `include "gls_bench.svh"

  // DUT
  logic diff_valid;
  logic diff_set;
  logic [2:0] diff_depth;
  logic diff_last;
  logic [311:0] diff;
  logic [7:0] best_bits;
  logic [47:0] scale;
  logic [111:0] offset;
  logic [63:0] bits;
  logic [13:0] n_bits;
  logic [7:0] tag;
  logic [7:0] seq;
  logic [7:0] re;
  logic [1:0] last;
  logic rec_valid;
  logic [531:0] rec;
  logic rec_set;

  pra_llr_scale dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .diff_valid_i(diff_valid),
      .diff_set_i  (diff_set),
      .diff_depth_i(diff_depth),
      .diff_last_i (diff_last),
      .diff_i      (diff),
      .best_bits_i (best_bits),
      .scale_i     (scale),
      .offset_i    (offset),
      .bits_i      (bits),
      .n_bits_i    (n_bits),
      .tag_i       (tag),
      .seq_i       (seq),
      .re_i        (re),
      .last_i      (last),
      .rec_valid_o (rec_valid),
      .rec_o       (rec),
      .rec_set_o   (rec_set)
  );

  task automatic drive_idle();
    diff_valid = 1'b0;
    diff_set = 1'b0;
    diff_depth = '0;
    diff_last = 1'b0;
    diff = `GLS_PAYLOAD;
    best_bits = `GLS_PAYLOAD;
    scale = '0;
    offset = '0;
    bits = '0;
    n_bits = '0;
    tag = '0;
    seq = '0;
    re = '0;
    last = '0;
  endtask

  // CONTROL OUTPUTS
  always @(negedge clk_i) begin
    if (check_known) begin
      `GLS_KNOWN(rec_valid)
      `GLS_KNOWN(rec_set)
    end
    if (check_quiet) begin
      `GLS_LOW(rec_valid)
    end
  end

  initial begin
    gls_reset();
    gls_idle(IdleCycles);
    gls_finish("pra_llr_scale");
  end

endmodule
