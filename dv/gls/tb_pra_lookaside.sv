// Gate-level reset, register and descriptor test of the lookaside top netlist.
`timescale 1ns / 10ps
module tb_pra_lookaside;

  `include "gls_axi.svh"

  `include "gls_registers.svh"

  // REGISTERS
  localparam logic [11:0] RegCntDescDone = 12'h0A4;
  localparam logic [11:0] RegCntDescError = 12'h0A8;
  localparam logic [11:0] RegRingBaseLo = 12'h0C0;
  localparam logic [11:0] RegRingBaseHi = 12'h0C4;
  localparam logic [11:0] RegRingSize = 12'h0C8;
  localparam logic [11:0] RegRingTail = 12'h0CC;
  localparam logic [11:0] RegRingHead = 12'h0D0;
  localparam logic [11:0] RegRingCtrl = 12'h0D4;
  localparam logic [11:0] RegDmaRdOut = 12'h0E0;
  localparam logic [11:0] RegDmaRdHwm = 12'h0E4;
  localparam logic [11:0] RegDmaWrOut = 12'h0E8;
  localparam logic [31:0] BuildValue = 32'h0140_8440;  // lookaside, 64 antennas, 4 engines
  localparam logic [31:0] NoQueue = 32'd12;  // push cause

  `include "gls_bench.svh"

  // DUT
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  logic irq;

  pra_lookaside dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp),
      .irq_o    (irq)
  );

  task automatic drive_idle();
    apb_req = `GLS_PAYLOAD;
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
    axi_rsp = `GLS_PAYLOAD;
    axi_rsp.bvalid = 1'b0;
    axi_rsp.rvalid = 1'b0;
    axi_rsp.awready = 1'b1;
    axi_rsp.wready = 1'b1;
    axi_rsp.arready = 1'b1;
  endtask

  // CONTROL OUTPUTS
  always @(negedge clk_i) begin
    if (check_known) begin
      `GLS_KNOWN(apb_rsp.pready)
      `GLS_KNOWN(apb_rsp.pslverr)
      `GLS_KNOWN(axi_req.awvalid)
      `GLS_KNOWN(axi_req.wvalid)
      `GLS_KNOWN(axi_req.wlast)
      `GLS_KNOWN(axi_req.bready)
      `GLS_KNOWN(axi_req.arvalid)
      `GLS_KNOWN(axi_req.rready)
      `GLS_KNOWN(irq)
    end
    if (check_quiet) begin
      `GLS_LOW(apb_rsp.pready)
      `GLS_LOW(axi_req.awvalid)
      `GLS_LOW(axi_req.wvalid)
      `GLS_LOW(axi_req.bready)
      `GLS_LOW(axi_req.arvalid)
      `GLS_LOW(axi_req.rready)
    end
  end

  // APB ACCESS
  `include "gls_apb.svh"

  `include "gls_ring_memory.svh"

  // Ring of 4 with the two descriptors, set up through the registers from a
  // cleared memory model
  task automatic run_ring();
    ring_memory_clear();
    expect_read(RegRingHead, '0, 1'b0);
    expect_read(RegDmaRdOut, '0, 1'b0);
    expect_read(RegDmaWrOut, '0, 1'b0);
    ring_memory_open();
    apb_access(1'b1, RegRingBaseLo, RingBase[31:0]);
    apb_access(1'b1, RegRingBaseHi, RingBase[63:32]);
    apb_access(1'b1, RegRingSize, 32'd4);
    apb_access(1'b1, RegRingTail, 32'd2);
    apb_access(1'b1, RegRingCtrl, 32'd1);
    repeat (200) @(posedge clk_i);
    #1;

    ring_memory_check();
    expect_read(RegRingHead, 32'd2, 1'b0);
    expect_read(RegDmaRdOut, '0, 1'b0);
    expect_read(RegDmaWrOut, '0, 1'b0);
    expect_read(RegCntDescDone, 32'd2, 1'b0);
    expect_read(RegCntDescError, 32'd2, 1'b0);
  endtask

  // STIMULUS
  initial begin
    if ($bits(
            apb_req_t
        ) != 54 || $bits(
            apb_rsp_t
        ) != 34 || $bits(
            axi_req_t
        ) != 744 || $bits(
            axi_rsp_t
        ) != 530) begin
      $display("ERROR: bus layouts do not match the ports");
      $finish;
    end

    gls_reset_read_id();
    gls_idle(IdleCycles);

    if (axi_req.rready !== 1'b1 || axi_req.bready !== 1'b1) begin
      gls_fail("RREADY or BREADY low outside reset");
    end
    expect_read(RegId, IdValue, 1'b0);
    expect_read(RegBuild, BuildValue, 1'b0);
    expect_read(RegStatus, '0, 1'b0);
    expect_read(RegQueue, '0, 1'b0);
    expect_read(RegRobHwm, '0, 1'b0);
    expect_read(RegDmaRdHwm, '0, 1'b0);
    expect_read(RegCntRefused, '0, 1'b0);

    // The lookaside build refuses every push (NO_QUEUE)
    expect_read(RegJobPush, NoQueue << 8, 1'b1);
    expect_read(RegPushCause, NoQueue, 1'b0);
    expect_read(RegCntRefused, 32'd1, 1'b0);
    expect_read(RegStatus, 32'(1 << PushRefused), 1'b0);
    expect_irq(1'b0);

    expect_irq_sequence();
    apb_access(1'b1, RegIrqEnable, '0);

    descriptor[0] = make_descriptor(0, 64'h2_0000, StatusBase);
    descriptor[1] = make_descriptor(32, 64'h2_0020, StatusBase + 64);
    run_ring();

    // The tail moves on by two and wraps to 0, and reset falls right after
    // the first of the two descriptor reads is accepted. The memory is
    // reset with the block, and the ring is set up again from index 0.
    apb_access(1'b1, RegRingTail, 32'd0);
    fork
      wait (reads == 3);
      begin
        repeat (200) @(posedge clk_i);
        gls_fail("no third descriptor read");
        gls_finish("pra_lookaside");
      end
    join_any
    disable fork;
    memory_on = 1'b0;
    @(posedge clk_i);
    #1 gls_reset_mid();
    expect_read(RegRingCtrl, '0, 1'b0);
    expect_read(RegCntDescDone, '0, 1'b0);
    run_ring();

    $display("reads %0d, status writes %0d", reads, writes);
    gls_idle(10);
    gls_finish("pra_lookaside");
  end

endmodule
