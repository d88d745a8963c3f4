// Gate-level reset test of the pivot and swept column netlist.
`timescale 1ns / 10ps
module tb_pra_chol_column;

  localparam int unsigned Layers = 8;
  localparam int unsigned IdxW = 3;
  localparam int unsigned TokenW = IdxW + 4;
  localparam int unsigned XW = 48;
  localparam int unsigned YW = 32;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned ColumnW = Layers * 2 * XW;

  `include "gls_bench.svh"

  // DUT
  logic [TokenW-1:0] fetch;
  logic [TokenW-2:0] operand;
  logic [TokenW-2:0] prepare;
  logic [TokenW-1:0] root;
  logic [TokenW-2:0] subst;
  logic [TokenW-1:0] column;
  logic [2*Layers*ColumnW-1:0] x;
  logic [Layers-1:0] layers;
  logic [Layers-1:0] active;
  logic [IdxW-1:0] pivot;
  logic [XW-1:0] pivot_value;
  logic [ColumnW-1:0] subst_v;
  logic [YW-1:0] root_y;
  logic [ShiftW-1:0] root_shift;
  logic [ColumnW-1:0] u;
  logic [Layers*ColumnW-1:0] mlay;
  logic swept_valid;
  logic swept_copy;
  logic swept_transfer;
  logic [IdxW-1:0] swept_pivot;
  logic [ColumnW-1:0] swept;
  logic subst_write;
  logic [IdxW-1:0] subst_row;
  logic [Layers-1:0] subst_mask;
  logic [ColumnW-1:0] subst_value;

  pra_chol_column dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fetch_i         (fetch),
      .operand_i       (operand),
      .prepare_i       (prepare),
      .root_i          (root),
      .subst_i         (subst),
      .column_i        (column),
      .x_i             (x),
      .layers_i        (layers),
      .active_i        (active),
      .pivot_i         (pivot),
      .pivot_value_i   (pivot_value),
      .subst_v_i       (subst_v),
      .root_y_i        (root_y),
      .root_shift_i    (root_shift),
      .u_o             (u),
      .mlay_o          (mlay),
      .swept_valid_o   (swept_valid),
      .swept_copy_o    (swept_copy),
      .swept_transfer_o(swept_transfer),
      .swept_pivot_o   (swept_pivot),
      .swept_o         (swept),
      .subst_write_o   (subst_write),
      .subst_row_o     (subst_row),
      .subst_mask_o    (subst_mask),
      .subst_value_o   (subst_value)
  );

  // The layer masks come from the job and the pivot index from the pivot
  // block, whose index is known after reset, so they stay known.
  task automatic drive_idle();
    {fetch, operand, prepare, root, subst, column} = '0;
    {layers, active, pivot} = '0;
    {x, pivot_value, subst_v, root_y, root_shift} = `GLS_PAYLOAD;
  endtask

  // CONTROL OUTPUTS
  // The copy, transfer flag and pivot of a swept column address its write
  // into the matrix store, and the row and mask address the substitution
  // write, so all of them count as control.
  always @(negedge clk_i) begin
    if (check_known) begin
      `GLS_KNOWN(swept_valid)
      `GLS_KNOWN(swept_copy)
      `GLS_KNOWN(swept_transfer)
      `GLS_KNOWN(swept_pivot)
      `GLS_KNOWN(subst_write)
      `GLS_KNOWN(subst_row)
      `GLS_KNOWN(subst_mask)
    end
    if (check_quiet) begin
      `GLS_LOW(swept_valid)
      `GLS_LOW(subst_write)
    end
  end

  initial begin
    gls_reset();
    gls_idle(IdleCycles);
    gls_finish("pra_chol_column");
  end

endmodule
