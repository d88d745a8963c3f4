// Gate-level reset test of the weight former netlist around its lanes.
`timescale 1ns / 10ps
module tb_pra_precode_form;

  localparam int unsigned Layers = 8;
  localparam int unsigned Lanes = 32;
  localparam int unsigned MW = 32;
  localparam int unsigned WeightW = 36;

  `include "gls_bench.svh"

  // DUT
  logic start_valid;
  logic start_ready;
  logic [Layers*Layers*2*MW-1:0] m;
  logic [5:0] exponent;
  logic [3:0] n_layers;
  logic last_block;
  logic bank;
  logic h_read;
  logic [2:0] h_col;
  logic h_block;
  logic [Lanes*32-1:0] h_data;
  logic w_write;
  logic w_bank;
  logic [2:0] w_col;
  logic w_block;
  logic [Lanes*WeightW-1:0] w_data;
  logic done;

  pra_precode_form dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_valid_i(start_valid),
      .start_ready_o(start_ready),
      .m_i          (m),
      .exp_i        (exponent),
      .n_layers_i   (n_layers),
      .last_block_i (last_block),
      .bank_i       (bank),
      .h_read_o     (h_read),
      .h_col_o      (h_col),
      .h_block_o    (h_block),
      .h_data_i     (h_data),
      .w_write_o    (w_write),
      .w_bank_o     (w_bank),
      .w_col_o      (w_col),
      .w_block_o    (w_block),
      .w_data_o     (w_data),
      .done_o       (done)
  );

  task automatic drive_idle();
    start_valid = 1'b0;
    {m, exponent, n_layers, last_block, bank} = `GLS_PAYLOAD;
    h_data = `GLS_PAYLOAD;
  endtask

  // CONTROL OUTPUTS
  // The start ready is high in reset, because the former idles there. The
  // column, block and bank of a read or write address the stores, so they
  // count as control.
  always @(negedge clk_i) begin
    if (check_known) begin
      `GLS_KNOWN(start_ready)
      `GLS_KNOWN(h_read)
      `GLS_KNOWN(h_col)
      `GLS_KNOWN(h_block)
      `GLS_KNOWN(w_write)
      `GLS_KNOWN(w_bank)
      `GLS_KNOWN(w_col)
      `GLS_KNOWN(w_block)
      `GLS_KNOWN(done)
    end
    if (check_quiet) begin
      `GLS_LOW(h_read)
      `GLS_LOW(w_write)
      `GLS_LOW(done)
    end
  end

  initial begin
    gls_reset();
    gls_idle(IdleCycles);
    gls_finish("pra_precode_form");
  end

endmodule
