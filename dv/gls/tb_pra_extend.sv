// Gate-level reset test of the extend unit netlist.
`timescale 1ns / 10ps
module tb_pra_extend;

  localparam int unsigned Blocks = 8;
  localparam int unsigned VecW = 465;
  localparam int unsigned SurvW = 91;
  localparam int unsigned ChildW = 91;
  localparam int unsigned ContextW = 2;
  localparam int unsigned CountW = 16;

  `include "gls_bench.svh"

  // DUT
  logic vec_valid;
  logic [VecW-1:0] vec;
  logic vec_ready;
  logic surv_valid;
  logic [SurvW-1:0] surv;
  logic surv_ready;
  logic [Blocks-1:0] child_valid;
  logic [Blocks*ChildW-1:0] child;
  logic [Blocks-1:0] child_ready;
  logic report_valid;
  logic [ContextW-1:0] report_vid;
  logic [CountW-1:0] report_children;
  logic [CountW-1:0] report_examined;

  pra_extend dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .vec_valid_i      (vec_valid),
      .vec_i            (vec),
      .vec_ready_o      (vec_ready),
      .surv_valid_i     (surv_valid),
      .surv_i           (surv),
      .surv_ready_o     (surv_ready),
      .child_valid_o    (child_valid),
      .child_o          (child),
      .child_ready_i    (child_ready),
      .report_valid_o   (report_valid),
      .report_vid_o     (report_vid),
      .report_children_o(report_children),
      .report_examined_o(report_examined)
  );

  task automatic drive_idle();
    vec_valid = 1'b0;
    vec = `GLS_PAYLOAD;
    surv_valid = 1'b0;
    surv = `GLS_PAYLOAD;
    child_ready = '1;
  endtask

  // CONTROL OUTPUTS
  always @(negedge clk_i) begin
    if (check_known) begin
      `GLS_KNOWN(vec_ready)
      `GLS_KNOWN(surv_ready)
      `GLS_KNOWN(child_valid)
      `GLS_KNOWN(report_valid)
      `GLS_KNOWN(report_vid)
    end
    if (check_quiet) begin
      `GLS_LOW(vec_ready)
      `GLS_LOW(surv_ready)
      `GLS_LOW(child_valid)
      `GLS_LOW(report_valid)
    end
  end

  initial begin
    gls_reset();
    gls_idle(IdleCycles);
    gls_finish("pra_extend");
  end

endmodule
