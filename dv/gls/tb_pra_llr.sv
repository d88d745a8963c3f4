// Gate-level reset test of the LLR unit netlist around its table and scaling.
`timescale 1ns / 10ps
module tb_pra_llr;

  localparam int unsigned Sorters = 8;

  `include "gls_bench.svh"

  // DUT
  logic vec_valid;
  logic vec_ready;
  logic [409:0] vec;
  logic vec_bank;
  logic [23:0] vec_radius;
  logic ctx_req_valid;
  logic [4:0] ctx_req;
  logic ctx_req_ready;
  logic ctx_rsp_valid;
  logic [795:0] ctx_rsp;
  logic [Sorters-1:0][1:0] bank_readable;
  logic [Sorters-1:0][1:0][15:0][6:0] seg_count;
  logic [Sorters-1:0] rd_req;
  logic rd_bank;
  logic [3:0] rd_seg;
  logic [5:0] rd_index;
  logic [Sorters-1:0][87:0] rd_data;
  logic release_valid;
  logic release_bank;
  logic rec_valid;
  logic [531:0] rec;
  logic ctx_release_valid;
  logic [1:0] ctx_release_slot;

  pra_llr dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .vec_valid_i        (vec_valid),
      .vec_ready_o        (vec_ready),
      .vec_i              (vec),
      .vec_bank_i         (vec_bank),
      .vec_radius_i       (vec_radius),
      .ctx_req_valid_o    (ctx_req_valid),
      .ctx_req_o          (ctx_req),
      .ctx_req_ready_i    (ctx_req_ready),
      .ctx_rsp_valid_i    (ctx_rsp_valid),
      .ctx_rsp_i          (ctx_rsp),
      .bank_readable_i    (bank_readable),
      .seg_count_i        (seg_count),
      .rd_req_o           (rd_req),
      .rd_bank_o          (rd_bank),
      .rd_seg_o           (rd_seg),
      .rd_index_o         (rd_index),
      .rd_data_i          (rd_data),
      .release_valid_o    (release_valid),
      .release_bank_o     (release_bank),
      .rec_valid_o        (rec_valid),
      .rec_o              (rec),
      .ctx_release_valid_o(ctx_release_valid),
      .ctx_release_slot_o (ctx_release_slot)
  );

  task automatic drive_idle();
    vec_valid = 1'b0;
    vec = `GLS_PAYLOAD;
    vec_bank = `GLS_PAYLOAD;
    vec_radius = `GLS_PAYLOAD;
    ctx_req_ready = 1'b1;
    ctx_rsp_valid = 1'b0;
    ctx_rsp = `GLS_PAYLOAD;
    bank_readable = '0;
    seg_count = '0;
    rd_data = `GLS_PAYLOAD;
  endtask

  // CONTROL OUTPUTS
  always @(negedge clk_i) begin
    if (check_known) begin
      `GLS_KNOWN(vec_ready)
      `GLS_KNOWN(ctx_req_valid)
      `GLS_KNOWN(rd_req)
      `GLS_KNOWN(release_valid)
      `GLS_KNOWN(rec_valid)
      `GLS_KNOWN(ctx_release_valid)
    end
    if (check_quiet) begin
      `GLS_LOW(vec_ready)
    end
  end

  initial begin
    gls_reset();
    gls_idle(IdleCycles);
    gls_finish("pra_llr");
  end

endmodule
