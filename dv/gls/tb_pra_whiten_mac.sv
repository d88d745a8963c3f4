// Gate-level reset test of the whitening MAC array netlist around its lanes.
`timescale 1ns / 10ps
module tb_pra_whiten_mac;

  localparam int unsigned Lanes = 32;
  localparam int unsigned Copies = 3;
  localparam int unsigned AW = 18;

  `include "gls_bench.svh"

  // DUT
  logic op_valid;
  logic op_form;
  logic op_first;
  logic op_last;
  logic op_row_last;
  logic [1:0] op_bank;
  logic [2:0] op_depth;
  logic op_block;
  logic [5:0] op_exp;
  logic [Lanes-1:0] lane_valid;
  logic [63:0] m;
  logic [Lanes*2*AW-1:0] a;
  logic [Lanes*32-1:0] h;
  logic [Lanes*32-1:0] y;
  logic [Copies-1:0] a_wr_valid;
  logic [Copies*2-1:0] a_wr_bank;
  logic [Copies*3-1:0] a_wr_depth;
  logic [Copies-1:0] a_wr_block;
  logic [Lanes*2*AW-1:0] a_wr_data;
  logic z_valid;
  logic [2:0] z_depth;
  logic z_end;
  logic [47:0] z;

  pra_whiten_mac dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .op_valid_i   (op_valid),
      .op_form_i    (op_form),
      .op_first_i   (op_first),
      .op_last_i    (op_last),
      .op_row_last_i(op_row_last),
      .op_bank_i    (op_bank),
      .op_depth_i   (op_depth),
      .op_block_i   (op_block),
      .op_exp_i     (op_exp),
      .lane_valid_i (lane_valid),
      .m_i          (m),
      .a_i          (a),
      .h_i          (h),
      .y_i          (y),
      .a_wr_valid_o (a_wr_valid),
      .a_wr_bank_o  (a_wr_bank),
      .a_wr_depth_o (a_wr_depth),
      .a_wr_block_o (a_wr_block),
      .a_wr_data_o  (a_wr_data),
      .z_valid_o    (z_valid),
      .z_depth_o    (z_depth),
      .z_end_o      (z_end),
      .z_o          (z)
  );

  task automatic drive_idle();
    op_valid = 1'b0;
    {op_form, op_first, op_last, op_row_last, op_bank, op_depth, op_block, op_exp} = `GLS_PAYLOAD;
    lane_valid = `GLS_PAYLOAD;
    {m, a, h, y} = `GLS_PAYLOAD;
  endtask

  // CONTROL OUTPUTS
  // The bank, depth and block of an A write and the depth and end flag of a
  // z entry steer the whitening unit, so they count as control.
  always @(negedge clk_i) begin
    if (check_known) begin
      `GLS_KNOWN(a_wr_valid)
      `GLS_KNOWN(a_wr_bank)
      `GLS_KNOWN(a_wr_depth)
      `GLS_KNOWN(a_wr_block)
      `GLS_KNOWN(z_valid)
      `GLS_KNOWN(z_depth)
      `GLS_KNOWN(z_end)
    end
    if (check_quiet) begin
      `GLS_LOW(a_wr_valid)
      `GLS_LOW(z_valid)
    end
  end

  initial begin
    gls_reset();
    gls_idle(IdleCycles);
    gls_finish("pra_whiten_mac");
  end

endmodule
