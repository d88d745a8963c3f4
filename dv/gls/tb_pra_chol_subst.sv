// Gate-level test of the substitution netlist around its lanes.
`timescale 1ns / 10ps
module tb_pra_chol_subst;

  localparam int unsigned Layers = 8;
  localparam int unsigned IdxW = 3;
  localparam int unsigned XW = 48;
  localparam int unsigned YW = 32;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned LW = 24;
  localparam int unsigned RowW = Layers * 2 * XW;
  localparam int unsigned RandomCycles = 400;

  `include "gls_bench.svh"

  // DUT
  // The substitution has no control output. With every row of L' written
  // from known inputs, the scaled factor must be known once it is converted,
  // and the terms once a row has started.
  logic start;
  logic row_start;
  logic [IdxW-1:0] row;
  logic [IdxW-1:0] row_layer;
  logic [Layers*RowW-1:0] mlay;
  logic [RowW-1:0] v;
  logic diag_valid;
  logic [IdxW-1:0] diag_row;
  logic [YW-1:0] y;
  logic [ShiftW-1:0] shift;
  logic lp_write;
  logic [IdxW-1:0] lp_row;
  logic [Layers-1:0] lp_mask;
  logic [RowW-1:0] lp_value;
  logic conv_valid;
  logic [IdxW-1:0] conv_row;
  logic [Layers*IdxW-1:0] perm;
  logic [2*Layers-1:0] qam;
  logic [Layers*Layers*2*LW-1:0] l_out;

  pra_chol_subst dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start),
      .row_start_i (row_start),
      .row_i       (row),
      .row_layer_i (row_layer),
      .mlay_i      (mlay),
      .v_o         (v),
      .diag_valid_i(diag_valid),
      .diag_row_i  (diag_row),
      .y_i         (y),
      .shift_i     (shift),
      .lp_write_i  (lp_write),
      .lp_row_i    (lp_row),
      .lp_mask_i   (lp_mask),
      .lp_value_i  (lp_value),
      .conv_valid_i(conv_valid),
      .conv_row_i  (conv_row),
      .perm_i      (perm),
      .qam_i       (qam),
      .l_o         (l_out)
  );

  task automatic drive_idle();
    {start, row_start, diag_valid, lp_write, conv_valid} = '0;
    {row, row_layer, diag_row, lp_row, lp_mask, conv_row} = '0;
    {mlay, y, shift, lp_value, perm, qam} = '0;
  endtask

  function automatic logic [Layers*RowW-1:0] random_bits();
    logic [Layers*RowW-1:0] value;
    for (int word = 0; word < Layers * RowW / 32; word++) begin
      value[word*32+:32] = $random;
    end
    return value;
  endfunction

  // OUTPUTS
  bit loaded = 1'b0;

  always @(negedge clk_i) begin
    if (loaded) begin
      `GLS_KNOWN(v)
      `GLS_KNOWN(l_out)
    end
  end

  initial begin
    gls_reset();
    gls_idle(IdleCycles);

    // Every row of L' and its diagonal
    start = 1'b1;
    perm = {3'd7, 3'd6, 3'd5, 3'd4, 3'd3, 3'd2, 3'd1, 3'd0};
    for (int unsigned index = 0; index < Layers; index++) begin
      row_start = 1'b1;
      row = IdxW'(index);
      row_layer = IdxW'(index);
      mlay = random_bits();
      diag_valid = 1'b1;
      diag_row = IdxW'(index);
      y = $random;
      shift = 5'($random);
      lp_write = 1'b1;
      lp_row = IdxW'(index);
      lp_mask = '1;
      lp_value = random_bits();
      @(posedge clk_i);
      #1 start = 1'b0;
    end
    {row_start, diag_valid, lp_write} = '0;

    // Conversion of every row
    for (int unsigned index = 0; index < Layers; index++) begin
      conv_valid = 1'b1;
      conv_row = IdxW'(index);
      qam = $random;
      @(posedge clk_i);
      #1;
    end
    conv_valid = 1'b0;
    repeat (8) @(posedge clk_i);
    #1 loaded = 1'b1;

    // Random terms and rows
    for (int n = 0; n < RandomCycles; n++) begin
      {row_start, diag_valid, lp_write, conv_valid} = $random;
      {row, row_layer, diag_row, lp_row, lp_mask, conv_row} = {$random, $random};
      mlay = random_bits();
      lp_value = random_bits();
      {y, shift} = {$random, $random};
      @(posedge clk_i);
      #1;
    end
    gls_finish("pra_chol_subst");
  end

endmodule
