// Gate-level reset test of the precoder apply netlist around its lanes.
`timescale 1ns / 10ps
module tb_pra_precode_apply;

  localparam int unsigned Blocks = 2;
  localparam int unsigned Lanes = 32;
  localparam int unsigned WeightW = 36;
  localparam int unsigned Layers = 8;
  localparam int unsigned DlDataW = 1024;

  `include "gls_bench.svh"

  // DUT
  logic group_valid;
  logic group_done;
  logic [3:0] n_layers;
  logic last_block;
  logic [4:0] re_count;
  logic read;
  logic [Blocks*3-1:0] col;
  logic [3:0] re;
  logic [Blocks*Lanes*WeightW-1:0] w_data;
  logic [Layers*32-1:0] x_data;
  logic dl_tvalid;
  logic [DlDataW-1:0] dl_tdata;
  logic dl_tlast;
  logic dl_tready;
  logic re_done;

  pra_precode_apply dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .group_valid_i(group_valid),
      .group_done_o (group_done),
      .n_layers_i   (n_layers),
      .last_block_i (last_block),
      .re_count_i   (re_count),
      .read_o       (read),
      .col_o        (col),
      .re_o         (re),
      .w_data_i     (w_data),
      .x_data_i     (x_data),
      .dl_req_o     ({dl_tvalid, dl_tdata, dl_tlast}),
      .dl_rsp_i     (dl_tready),
      .re_done_o    (re_done)
  );

  task automatic drive_idle();
    group_valid = 1'b0;
    {n_layers, last_block, re_count} = `GLS_PAYLOAD;
    {w_data, x_data} = `GLS_PAYLOAD;
    dl_tready = 1'b1;
  endtask

  // CONTROL OUTPUTS
  // The column and RE address the weight and symbol stores with every read,
  // so they count as control.
  always @(negedge clk_i) begin
    if (check_known) begin
      `GLS_KNOWN(group_done)
      `GLS_KNOWN(read)
      `GLS_KNOWN(col)
      `GLS_KNOWN(re)
      `GLS_KNOWN(dl_tvalid)
      `GLS_KNOWN(dl_tlast)
      `GLS_KNOWN(re_done)
    end
    if (check_quiet) begin
      `GLS_LOW(group_done)
      `GLS_LOW(read)
      `GLS_LOW(dl_tvalid)
      `GLS_LOW(re_done)
    end
  end

  initial begin
    gls_reset();
    gls_idle(IdleCycles);
    gls_finish("pra_precode_apply");
  end

endmodule
