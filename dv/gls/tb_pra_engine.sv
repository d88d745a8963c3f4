// Gate-level reset test of the engine netlist around its black boxes.
`timescale 1ns / 10ps
module tb_pra_engine;

  localparam int unsigned Requesters = 5;  // four stages and the LLR unit
  localparam int unsigned Stages = 4;

  `include "gls_bench.svh"

  // DUT
  logic vec_valid;
  logic [409:0] vec;
  logic vec_ready;
  logic [Requesters-1:0] ctx_req_valid;
  logic [Requesters-1:0][4:0] ctx_req;
  logic [Requesters-1:0] ctx_req_ready;
  logic [Requesters-1:0] ctx_rsp_valid;
  logic [795:0] ctx_rsp;
  logic ctx_release_valid;
  logic [1:0] ctx_release_slot;
  logic llr_valid;
  logic [531:0] llr_rec;
  logic [20:0] llr_info;
  logic [18:0] event_out;
  logic [31:0] retries;
  logic [31:0] fallbacks;
  logic [31:0] dropped;
  logic [31:0] vectors;
  logic [Stages-1:0][31:0] survivors;
  logic [Stages-1:0][31:0] examined;
  logic [Stages-1:0][31:0] occupancy;
  logic [3:0] in_stages;

  pra_engine dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .vec_valid_i        (vec_valid),
      .vec_i              (vec),
      .vec_ready_o        (vec_ready),
      .ctx_req_valid_o    (ctx_req_valid),
      .ctx_req_o          (ctx_req),
      .ctx_req_ready_i    (ctx_req_ready),
      .ctx_rsp_valid_i    (ctx_rsp_valid),
      .ctx_rsp_i          (ctx_rsp),
      .ctx_release_valid_o(ctx_release_valid),
      .ctx_release_slot_o (ctx_release_slot),
      .llr_valid_o        (llr_valid),
      .llr_rec_o          (llr_rec),
      .llr_info_o         (llr_info),
      .event_o            (event_out),
      .retries_o          (retries),
      .fallbacks_o        (fallbacks),
      .dropped_o          (dropped),
      .vectors_o          (vectors),
      .survivors_o        (survivors),
      .examined_o         (examined),
      .occupancy_o        (occupancy),
      .in_stages_o        (in_stages)
  );

  task automatic drive_idle();
    vec_valid = 1'b0;
    vec = `GLS_PAYLOAD;
    ctx_req_ready = '1;
    ctx_rsp_valid = '0;
    ctx_rsp = `GLS_PAYLOAD;
  endtask

  // CONTROL OUTPUTS
  always @(negedge clk_i) begin
    if (check_known) begin
      `GLS_KNOWN(vec_ready)
      `GLS_KNOWN(ctx_req_valid)
      `GLS_KNOWN(ctx_release_valid)
      `GLS_KNOWN(llr_valid)
      `GLS_KNOWN(event_out)
      `GLS_KNOWN(retries)
      `GLS_KNOWN(fallbacks)
      `GLS_KNOWN(dropped)
      `GLS_KNOWN(vectors)
      `GLS_KNOWN(survivors)
      `GLS_KNOWN(examined)
      `GLS_KNOWN(occupancy)
      `GLS_KNOWN(in_stages)
    end
    if (check_quiet) begin
      `GLS_LOW(vec_ready)
    end
  end

  initial begin
    gls_reset();
    gls_idle(IdleCycles);
    if (vec_ready !== 1'b1) gls_fail("vec_ready_o low with the queue empty");
    gls_finish("pra_engine");
  end

endmodule
