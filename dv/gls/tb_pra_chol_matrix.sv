// Gate-level test of the factorization matrix store netlist.
`timescale 1ns / 10ps
module tb_pra_chol_matrix;

  localparam int unsigned Layers = 8;
  localparam int unsigned IdxW = 3;
  localparam int unsigned XW = 48;
  localparam int unsigned GramW = 32;
  localparam int unsigned RowW = Layers * 2 * XW;
  localparam int unsigned RandomCycles = 400;

  `include "gls_bench.svh"

  // DUT
  // The store has no control output. After a group load from known inputs
  // every entry must stay known while the writes are known.
  logic load;
  logic [Layers*Layers*2*GramW-1:0] g;
  logic [Layers-1:0] layers;
  logic [31:0] n0;
  logic [5:0] exponent;
  logic mmse;
  logic square_valid;
  logic square_copy;
  logic square_transfer;
  logic [IdxW-1:0] square_pivot;
  logic [XW-1:0] square;
  logic swept_valid;
  logic swept_copy;
  logic swept_transfer;
  logic [IdxW-1:0] swept_pivot;
  logic [RowW-1:0] swept;
  logic row_valid;
  logic row_copy;
  logic row_transfer;
  logic row_diag;
  logic [IdxW-1:0] row_index;
  logic [Layers-1:0] row_mask;
  logic [RowW-1:0] row;
  logic [2*Layers*RowW-1:0] x;

  pra_chol_matrix dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .load_i           (load),
      .g_i              (g),
      .layers_i         (layers),
      .n0_i             (n0),
      .exp_i            (exponent),
      .mmse_i           (mmse),
      .square_valid_i   (square_valid),
      .square_copy_i    (square_copy),
      .square_transfer_i(square_transfer),
      .square_pivot_i   (square_pivot),
      .square_i         (square),
      .swept_valid_i    (swept_valid),
      .swept_copy_i     (swept_copy),
      .swept_transfer_i (swept_transfer),
      .swept_pivot_i    (swept_pivot),
      .swept_i          (swept),
      .row_valid_i      (row_valid),
      .row_copy_i       (row_copy),
      .row_transfer_i   (row_transfer),
      .row_diag_i       (row_diag),
      .row_index_i      (row_index),
      .row_mask_i       (row_mask),
      .row_i            (row),
      .x_o              (x)
  );

  task automatic drive_idle();
    {load, square_valid, swept_valid, row_valid} = '0;
    {square_copy, square_transfer, square_pivot, swept_copy, swept_transfer, swept_pivot} = '0;
    {row_copy, row_transfer, row_diag, row_index, row_mask} = '0;
    {g, layers, n0, exponent, mmse, square, swept, row} = '0;
  endtask

  function automatic logic [RowW-1:0] random_row();
    logic [RowW-1:0] value;
    for (int word = 0; word < RowW / 32; word++) begin
      value[word*32+:32] = $random;
    end
    return value;
  endfunction

  task automatic drive_random();
    {square_valid, swept_valid, row_valid} = $random;
    {square_copy, square_transfer, square_pivot, swept_copy, swept_transfer, swept_pivot} = $random;
    {row_copy, row_transfer, row_diag, row_index, row_mask} = $random;
    square = {$random, $random};
    swept = random_row();
    row = random_row();
  endtask

  // OUTPUTS
  bit loaded = 1'b0;

  always @(negedge clk_i) begin
    if (loaded) begin
      `GLS_KNOWN(x)
    end
  end

  initial begin
    gls_reset();
    gls_idle(IdleCycles);

    // Group load
    load = 1'b1;
    layers = '1;
    n0 = 32'h0001_0000;
    mmse = 1'b1;
    for (int word = 0; word < $bits(g) / 32; word++) begin
      g[word*32+:32] = $random;
    end
    @(posedge clk_i);
    #1 load = 1'b0;
    repeat (2) @(posedge clk_i);
    #1 loaded = 1'b1;

    // Writes
    for (int n = 0; n < RandomCycles; n++) begin
      drive_random();
      @(posedge clk_i);
      #1;
    end
    gls_finish("pra_chol_matrix");
  end

endmodule
