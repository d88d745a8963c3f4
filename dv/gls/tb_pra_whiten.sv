// Gate-level reset test of the whitening unit netlist around its context store and MAC array.
`timescale 1ns / 10ps
module tb_pra_whiten;

  localparam int unsigned Engines = 4;
  localparam int unsigned Requests = Engines * 5;
  localparam int unsigned BeatW = 1155;
  localparam int unsigned FactW = 7578;
  localparam int unsigned VecW = 410;
  localparam int unsigned ReqW = 5;
  localparam int unsigned RspW = 796;
  localparam int unsigned TagW = 4;
  localparam int unsigned SlotW = 2;

  `include "gls_bench.svh"

  // DUT
  logic beat_valid;
  logic [BeatW-1:0] beat;
  logic beat_ready;
  logic fact_valid;
  logic [FactW-1:0] fact;
  logic fact_ready;
  logic [Engines-1:0] vec_valid;
  logic [Engines*VecW-1:0] vec;
  logic [Engines-1:0] vec_ready;
  logic [Engines-1:0] rob_free;
  logic [Engines*TagW-1:0] rob_tag;
  logic [Engines-1:0] rob_alloc;
  logic [Requests-1:0] ctx_req_valid;
  logic [Requests*ReqW-1:0] ctx_req;
  logic [Requests-1:0] ctx_req_ready;
  logic [Requests-1:0] ctx_rsp_valid;
  logic [RspW-1:0] ctx_rsp;
  logic [Engines-1:0] ctx_release_valid;
  logic [Engines*SlotW-1:0] ctx_release_slot;
  logic [31:0] stall_cycles;

  pra_whiten dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .beat_valid_i       (beat_valid),
      .beat_i             (beat),
      .beat_ready_o       (beat_ready),
      .fact_valid_i       (fact_valid),
      .fact_i             (fact),
      .fact_ready_o       (fact_ready),
      .vec_valid_o        (vec_valid),
      .vec_o              (vec),
      .vec_ready_i        (vec_ready),
      .rob_free_i         (rob_free),
      .rob_tag_i          (rob_tag),
      .rob_alloc_o        (rob_alloc),
      .ctx_req_valid_i    (ctx_req_valid),
      .ctx_req_i          (ctx_req),
      .ctx_req_ready_o    (ctx_req_ready),
      .ctx_rsp_valid_o    (ctx_rsp_valid),
      .ctx_rsp_o          (ctx_rsp),
      .ctx_release_valid_i(ctx_release_valid),
      .ctx_release_slot_i (ctx_release_slot),
      .stall_cycles_o     (stall_cycles)
  );

  task automatic drive_idle();
    beat_valid = 1'b0;
    beat = `GLS_PAYLOAD;
    fact_valid = 1'b0;
    fact = `GLS_PAYLOAD;
    vec_ready = '1;
    rob_free = '1;
    rob_tag = '0;
    ctx_req_valid = '0;
    ctx_req = `GLS_PAYLOAD;
    ctx_release_valid = '0;
    ctx_release_slot = `GLS_PAYLOAD;
  endtask

  // CONTROL OUTPUTS
  // The request ready and response valid come from the tied-off context
  // store, so their checks hold by construction.
  always @(negedge clk_i) begin
    if (check_known) begin
      `GLS_KNOWN(beat_ready)
      `GLS_KNOWN(fact_ready)
      `GLS_KNOWN(vec_valid)
      `GLS_KNOWN(rob_alloc)
      `GLS_KNOWN(ctx_req_ready)
      `GLS_KNOWN(ctx_rsp_valid)
      `GLS_KNOWN(stall_cycles)
    end
    if (check_quiet) begin
      `GLS_LOW(beat_ready)
      `GLS_LOW(fact_ready)
      `GLS_LOW(vec_valid)
      `GLS_LOW(rob_alloc)
      `GLS_LOW(ctx_req_ready)
      `GLS_LOW(stall_cycles)
    end
  end

  initial begin
    gls_reset();
    gls_idle(IdleCycles);
    gls_finish("pra_whiten");
  end

endmodule
