// Gate-level reset, register and descriptor test of the lookaside top netlist.
`timescale 1ns / 10ps
module tb_pra_lookaside;

  // Icarus does not read pra_pkg, so these layouts are restated here and
  // checked against the port widths.
  typedef struct packed {
    logic [11:0] paddr;
    logic [2:0]  pprot;
    logic        psel;
    logic        penable;
    logic        pwrite;
    logic [31:0] pwdata;
    logic [3:0]  pstrb;
  } apb_req_t;

  typedef struct packed {
    logic        pready;
    logic [31:0] prdata;
    logic        pslverr;
  } apb_rsp_t;

  typedef struct packed {
    logic [3:0]   awid;
    logic [63:0]  awaddr;
    logic [7:0]   awlen;
    logic [2:0]   awsize;
    logic [1:0]   awburst;
    logic         awvalid;
    logic [511:0] wdata;
    logic [63:0]  wstrb;
    logic         wlast;
    logic         wvalid;
    logic         bready;
    logic [3:0]   arid;
    logic [63:0]  araddr;
    logic [7:0]   arlen;
    logic [2:0]   arsize;
    logic [1:0]   arburst;
    logic         arvalid;
    logic         rready;
  } axi_req_t;

  typedef struct packed {
    logic         awready;
    logic         wready;
    logic [3:0]   bid;
    logic [1:0]   bresp;
    logic         bvalid;
    logic         arready;
    logic [3:0]   rid;
    logic [511:0] rdata;
    logic [1:0]   rresp;
    logic         rlast;
    logic         rvalid;
  } axi_rsp_t;

  // REGISTERS
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegBuild = 12'h004;
  localparam logic [11:0] RegJobPush = 12'h028;
  localparam logic [11:0] RegPushCause = 12'h02C;
  localparam logic [11:0] RegQueue = 12'h030;
  localparam logic [11:0] RegStatus = 12'h040;
  localparam logic [11:0] RegIrqEnable = 12'h044;
  localparam logic [11:0] RegRobHwm = 12'h04C;
  localparam logic [11:0] RegCntRefused = 12'h098;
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
  localparam logic [11:0] RegUnmapped = 12'hFFC;
  localparam logic [31:0] IdValue = 32'h5052_0100;
  localparam logic [31:0] BuildValue = 32'h0140_8440;  // lookaside, 64 antennas, 4 engines
  localparam logic [31:0] NoQueue = 32'd12;  // push cause
  localparam int unsigned PushRefused = 5;  // status bit
  localparam int unsigned ApbError = 7;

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

  // MEMORY
  // Two descriptors that fail their checks: the first has K = 0 (cause 3) and
  // the second a sample address off the 64-byte grid (cause 11). Each must
  // give one descriptor read and one status write, and no data read.
  localparam logic [63:0] RingBase = 64'h1000;
  localparam logic [63:0] StatusBase = 64'h4_0000;
  localparam logic [31:0] Done = 32'h8000_0000;

  logic [511:0] descriptor[2];
  logic [63:0] read_address[$];
  logic [63:0] write_address[$];
  logic [31:0] write_word[$];
  int unsigned reads = 0;
  int unsigned writes = 0;
  int unsigned responses = 0;
  int unsigned answered = 0;
  int unsigned written = 0;
  bit memory_on = 1'b0;

  function automatic logic [511:0] make_descriptor(int unsigned k, logic [63:0] y_address,
                                                   logic [63:0] status_address);
    logic [511:0] bytes;
    bytes = '0;
    bytes[31:0] = 32'h0004_0220;  // 32 antennas, 2 layers, 4 REs
    bytes[63:32] = 32'h0000_1000 | 32'(k);  // 16 segments
    bytes[127:96] = 32'h0000_0180;  // alpha
    bytes[159:128] = 32'h0100_0000;  // N0
    bytes[191:160] = 32'h0000_1000;  // gain
    bytes[319:256] = 64'h1_0000;
    bytes[383:320] = y_address;
    bytes[447:384] = 64'h3_0000;
    bytes[511:448] = status_address;
    return bytes;
  endfunction

  // Requests are sampled at the falling edge and answered from 1 ns after
  // the next rising edge. Every ready of the memory stays high.
  always @(negedge clk_i) begin
    if (memory_on) begin
      if (axi_req.arvalid === 1'b1) begin
        read_address.push_back(axi_req.araddr);
        reads++;
        if (axi_req.arlen !== 8'd0 || axi_req.arsize !== 3'd6 || axi_req.arburst !== 2'd1 ||
            axi_req.arid !== 4'd0) begin
          gls_fail("descriptor read is not one 64-byte INCR beat on ID 0");
        end
      end
      if (axi_req.awvalid === 1'b1) begin
        write_address.push_back(axi_req.awaddr);
        if (axi_req.awlen !== 8'd0 || axi_req.awsize !== 3'd6 || axi_req.awid !== 4'd0) begin
          gls_fail("status write is not one 64-byte beat on ID 0");
        end
      end
      if (axi_req.wvalid === 1'b1) begin
        write_word.push_back(axi_req.wdata[31:0]);
        writes++;
        if (axi_req.wstrb !== 64'hf || axi_req.wlast !== 1'b1) begin
          gls_fail($sformatf("status write strobe %h last %b", axi_req.wstrb, axi_req.wlast));
        end
      end
      if (axi_rsp.bvalid === 1'b1 && axi_req.bready === 1'b1) responses++;
    end
  end

  always @(posedge clk_i) begin
    #1;
    if (memory_on) begin
      if (axi_rsp.rvalid === 1'b1 && axi_req.rready === 1'b1) axi_rsp.rvalid = 1'b0;
      if (axi_rsp.bvalid === 1'b1 && axi_req.bready === 1'b1) axi_rsp.bvalid = 1'b0;
      if (axi_rsp.rvalid !== 1'b1 && answered < read_address.size()) begin
        axi_rsp.rvalid = 1'b1;
        axi_rsp.rlast = 1'b1;
        axi_rsp.rresp = 2'd0;
        axi_rsp.rid = 4'd0;
        axi_rsp.rdata = descriptor[(read_address[answered]-RingBase)/64%2];
        answered++;
      end
      if (axi_rsp.bvalid !== 1'b1 && written < write_address.size() &&
          written < write_word.size()) begin
        axi_rsp.bvalid = 1'b1;
        axi_rsp.bresp = 2'd0;
        axi_rsp.bid = 4'd0;
        written++;
      end
    end
  end

  // Ring of 4 with the two descriptors, set up through the registers from a
  // cleared memory model
  task automatic run_ring();
    read_address.delete();
    write_address.delete();
    write_word.delete();
    reads = 0;
    writes = 0;
    responses = 0;
    answered = 0;
    written = 0;
    expect_read(RegRingHead, '0, 1'b0);
    expect_read(RegDmaRdOut, '0, 1'b0);
    expect_read(RegDmaWrOut, '0, 1'b0);
    axi_rsp = '0;
    axi_rsp.awready = 1'b1;
    axi_rsp.wready = 1'b1;
    axi_rsp.arready = 1'b1;
    memory_on = 1'b1;
    apb_access(1'b1, RegRingBaseLo, RingBase[31:0]);
    apb_access(1'b1, RegRingBaseHi, RingBase[63:32]);
    apb_access(1'b1, RegRingSize, 32'd4);
    apb_access(1'b1, RegRingTail, 32'd2);
    apb_access(1'b1, RegRingCtrl, 32'd1);
    repeat (200) @(posedge clk_i);
    #1;

    if (reads != 2 || read_address[0] !== RingBase || read_address[1] !== RingBase + 64) begin
      gls_fail($sformatf("%0d reads, expected the two descriptors", reads));
    end
    if (writes != 2 || write_address.size() != 2 || responses != 2) begin
      gls_fail($sformatf(
               "%0d status writes with %0d addresses and %0d responses, expected 2",
               writes,
               write_address.size(),
               responses
               ));
    end else begin
      if (write_address[0] !== StatusBase || write_word[0] !== (Done | 32'd3)) begin
        gls_fail($sformatf(
                 "first status %h at %h, expected %h at %h",
                 write_word[0],
                 write_address[0],
                 Done | 32'd3,
                 StatusBase
                 ));
      end
      if (write_address[1] !== StatusBase + 64 || write_word[1] !== (Done | 32'h1_000b)) begin
        gls_fail($sformatf(
                 "second status %h at %h, expected %h at %h",
                 write_word[1],
                 write_address[1],
                 Done | 32'h1_000b,
                 StatusBase + 64
                 ));
      end
    end
    expect_read(RegRingHead, 32'd2, 1'b0);
    expect_read(RegDmaRdOut, '0, 1'b0);
    expect_read(RegDmaWrOut, '0, 1'b0);
    expect_read(RegCntDescDone, 32'd2, 1'b0);
    expect_read(RegCntDescError, 32'd2, 1'b0);
  endtask

  // STIMULUS
  int unsigned ready_cycles = 0;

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

    // A read of ID whose access phase falls in the first cycle after reset
    fork
      gls_reset();
      begin
        wait (rst_ni === 1'b0);
        repeat (ResetCycles - 1) @(posedge clk_i);
        #1;
        apb_req = '0;
        apb_req.paddr = RegId;
        apb_req.psel = 1'b1;
        @(posedge clk_i);
        #1 apb_req.penable = 1'b1;
        do begin
          @(negedge clk_i);
          ready_cycles++;
        end while (apb_rsp.pready !== 1'b1);
        if (ready_cycles != 2 || apb_rsp.prdata !== IdValue) begin
          gls_fail($sformatf(
                   "first access took %0d cycles and read 0x%08h", ready_cycles, apb_rsp.prdata));
        end
        @(posedge clk_i);
        #1 apb_req = '0;
      end
    join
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

    // Interrupt on, cleared, and raised again by an unmapped access
    apb_access(1'b1, RegIrqEnable, 32'h7ff);
    expect_irq(1'b1);
    apb_access(1'b1, RegStatus, 32'(1 << PushRefused));
    expect_irq(1'b0);
    expect_read(RegUnmapped, '0, 1'b1);
    expect_irq(1'b1);
    expect_read(RegStatus, 32'(1 << ApbError), 1'b0);
    apb_access(1'b1, RegIrqEnable, '0);

    descriptor[0] = make_descriptor(0, 64'h2_0000, StatusBase);
    descriptor[1] = make_descriptor(32, 64'h2_0020, StatusBase + 64);
    run_ring();

    // The tail moves on by two, and reset falls right after the first of
    // the two descriptor reads is accepted. The memory is reset with the
    // block, and the ring is set up again from index 0.
    apb_access(1'b1, RegRingTail, 32'd4);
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
