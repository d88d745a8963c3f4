// Gate-level reset and register test of the register block netlist.
`timescale 1ns / 10ps
module tb_pra_csr_inline;

  localparam int unsigned NumEvents = 14;
  localparam int unsigned EventW = 19;
  localparam int unsigned Jobs = 8;
  localparam int unsigned JobW = 115;

  `include "gls_registers.svh"

  // REGISTERS
  localparam logic [31:0] BuildValue = 32'h0040_8440;  // 64 antennas, 4 engines

  `include "gls_bench.svh"

  // DUT
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  logic [NumEvents*EventW-1:0] events;
  logic rob_late;
  logic [7:0] rob_hwm;
  logic [Jobs-1:0] view_valid;
  logic [Jobs*JobW-1:0] view_job;
  logic [3:0] jobq_pop;
  logic irq;

  pra_csr_inline dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .events_i(events),
      .rob_late_i(rob_late),
      .rob_hwm_i(rob_hwm),
      .jobq_view_o({view_valid, view_job}),
      .jobq_pop_i(jobq_pop),
      .irq_o(irq)
  );

  task automatic drive_idle();
    apb_req = `GLS_PAYLOAD;
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
    events = '0;
    rob_late = 1'b0;
    rob_hwm = '0;
    jobq_pop = '0;
  endtask

  // CONTROL OUTPUTS
  always @(negedge clk_i) begin
    if (check_known) begin
      `GLS_KNOWN(apb_rsp.pready)
      `GLS_KNOWN(apb_rsp.pslverr)
      `GLS_KNOWN(view_valid)
      `GLS_KNOWN(irq)
    end
    if (check_quiet) begin
      `GLS_LOW(apb_rsp.pready)
      `GLS_LOW(view_valid)
      `GLS_LOW(irq)
    end
  end

  // APB ACCESS
  `include "gls_apb.svh"

  // STIMULUS
  initial begin
    if ($bits(apb_req_t) != 54 || $bits(apb_rsp_t) != 34) begin
      $display("ERROR: bus layouts do not match the ports");
      $finish;
    end

    gls_reset_read_id();
    gls_idle(IdleCycles);

    expect_read(RegId, IdValue, 1'b0);
    expect_read(RegBuild, BuildValue, 1'b0);
    expect_read(RegStatus, '0, 1'b0);
    expect_read(RegQueue, '0, 1'b0);
    expect_read(RegRobHwm, '0, 1'b0);
    expect_read(RegCntRefused, '0, 1'b0);

    // A push of the zero staging registers is refused for N_RX (cause 1)
    expect_read(RegJobPush, 32'h0000_0100, 1'b1);
    expect_read(RegPushCause, 32'd1, 1'b0);
    expect_read(RegCntRefused, 32'd1, 1'b0);
    expect_read(RegStatus, 32'(1 << PushRefused), 1'b0);
    expect_irq(1'b0);

    expect_irq_sequence();
    gls_idle(10);
    gls_finish("pra_csr_inline");
  end

endmodule
