// Gate-level reset test of the pivot selection and root netlist.
`timescale 1ns / 10ps
module tb_pra_chol_pivot;

  localparam int unsigned Layers = 8;
  localparam int unsigned IdxW = 3;
  localparam int unsigned XW = 48;
  localparam int unsigned YW = 32;
  localparam int unsigned ShiftW = 5;

  `include "gls_bench.svh"

  // DUT
  logic [Layers*XW-1:0] diag;
  logic [XW-1:0] aux;
  logic aux_raw;
  logic [2*Layers-1:0] qam;
  logic [Layers-1:0] active;
  logic select;
  logic select_aux;
  logic select_best;
  logic [IdxW-1:0] select_index;
  logic scalar;
  logic [Layers-1:0] select_out;
  logic [IdxW-1:0] index;
  logic [XW-1:0] pivot;
  logic floored;
  logic root_valid;
  logic [YW-1:0] root_y;
  logic [ShiftW-1:0] root_shift;
  logic root_scalar;

  pra_chol_pivot dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .diag_i        (diag),
      .aux_i         (aux),
      .aux_raw_i     (aux_raw),
      .qam_i         (qam),
      .active_i      (active),
      .select_i      (select),
      .select_aux_i  (select_aux),
      .select_best_i (select_best),
      .select_index_i(select_index),
      .scalar_i      (scalar),
      .select_o      (select_out),
      .index_o       (index),
      .pivot_o       (pivot),
      .floored_o     (floored),
      .root_valid_o  (root_valid),
      .root_y_o      (root_y),
      .root_shift_o  (root_shift),
      .root_scalar_o (root_scalar)
  );

  task automatic drive_idle();
    select = 1'b0;
    {select_aux, select_best, select_index, scalar} = '0;
    {diag, aux, aux_raw, qam, active} = `GLS_PAYLOAD;
  endtask

  // CONTROL OUTPUTS
  // The selection steers the column step, and the scalar flag tells a root
  // of the noise from a pivot root, so both count as control.
  always @(negedge clk_i) begin
    if (check_known) begin
      `GLS_KNOWN(select_out)
      `GLS_KNOWN(index)
      `GLS_KNOWN(floored)
      `GLS_KNOWN(root_valid)
      `GLS_KNOWN(root_scalar)
    end
    if (check_quiet) begin
      `GLS_LOW(select_out)
      `GLS_LOW(root_valid)
    end
  end

  initial begin
    gls_reset();
    gls_idle(IdleCycles);
    gls_finish("pra_chol_pivot");
  end

endmodule
