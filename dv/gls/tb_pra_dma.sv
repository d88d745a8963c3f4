// Gate-level reset and descriptor test of the DMA netlist.
`timescale 1ns / 10ps
module tb_pra_dma;

  // Icarus does not read pra_pkg, so the AXI layouts are restated here and
  // checked against the port widths.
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

  localparam int unsigned ViewW = 928;
  localparam int unsigned EventsW = 57;  // 3 events of 19 bits

  `include "gls_bench.svh"

  // DUT
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  logic [63:0] ring_base;
  logic [15:0] ring_size;
  logic [15:0] ring_tail;
  logic ring_enable;
  logic [15:0] ring_head;
  logic [7:0] rd_out;
  logic [7:0] wr_out;
  logic [EventsW-1:0] events;
  logic beat_valid;
  logic beat_ready;
  logic beat_start;
  logic [3:0] beat_seq;
  logic beat_last;
  logic [1023:0] beat_data;
  logic abort;
  logic [ViewW-1:0] jobq_view;
  logic rec_valid;
  logic [531:0] rec;
  logic rec_ready;

  pra_dma dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .axi_req_o    (axi_req),
      .axi_rsp_i    (axi_rsp),
      .ring_base_i  (ring_base),
      .ring_size_i  (ring_size),
      .ring_tail_i  (ring_tail),
      .ring_enable_i(ring_enable),
      .ring_head_o  (ring_head),
      .rd_out_o     (rd_out),
      .wr_out_o     (wr_out),
      .events_o     (events),
      .beat_valid_o (beat_valid),
      .beat_ready_i (beat_ready),
      .beat_start_o (beat_start),
      .beat_seq_o   (beat_seq),
      .beat_last_o  (beat_last),
      .beat_data_o  (beat_data),
      .abort_o      (abort),
      .jobq_view_o  (jobq_view),
      .rec_valid_i  (rec_valid),
      .rec_i        (rec),
      .rec_ready_o  (rec_ready)
  );

  task automatic drive_idle();
    axi_rsp = `GLS_PAYLOAD;
    axi_rsp.bvalid = 1'b0;
    axi_rsp.rvalid = 1'b0;
    axi_rsp.awready = 1'b1;
    axi_rsp.wready = 1'b1;
    axi_rsp.arready = 1'b1;
    ring_base = '0;
    ring_size = '0;
    ring_tail = '0;
    ring_enable = 1'b0;
    beat_ready = 1'b1;
    rec_valid = 1'b0;
    rec = `GLS_PAYLOAD;
  endtask

  // CONTROL OUTPUTS
  always @(negedge clk_i) begin
    if (check_known) begin
      `GLS_KNOWN(axi_req.awvalid)
      `GLS_KNOWN(axi_req.wvalid)
      `GLS_KNOWN(axi_req.wlast)
      `GLS_KNOWN(axi_req.bready)
      `GLS_KNOWN(axi_req.arvalid)
      `GLS_KNOWN(axi_req.rready)
      `GLS_KNOWN(ring_head)
      `GLS_KNOWN(rd_out)
      `GLS_KNOWN(wr_out)
      `GLS_KNOWN(events)
      `GLS_KNOWN(beat_valid)
      `GLS_KNOWN(beat_start)
      `GLS_KNOWN(beat_last)
      `GLS_KNOWN(abort)
      `GLS_KNOWN(jobq_view[ViewW-1-:8])
      `GLS_KNOWN(rec_ready)
    end
    if (check_quiet) begin
      `GLS_LOW(axi_req.awvalid)
      `GLS_LOW(axi_req.wvalid)
      `GLS_LOW(axi_req.bready)
      `GLS_LOW(axi_req.arvalid)
      `GLS_LOW(axi_req.rready)
      `GLS_LOW(beat_valid)
    end
  end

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
  int unsigned done_events = 0;
  int unsigned error_events = 0;
  int unsigned bus_events = 0;
  int unsigned beats = 0;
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
      if (beat_valid === 1'b1) beats++;
      for (int entry = 0; entry < 3; entry++) begin
        if (events[entry*19+1] === 1'b1) done_events++;
        if (events[entry*19] === 1'b1) error_events++;
        if (events[entry*19+3] === 1'b1) bus_events++;
      end
    end
  end

  int unsigned answered = 0;
  int unsigned written = 0;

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

  // Ring of 4 with the two descriptors, from a cleared memory model
  task automatic run_ring();
    read_address.delete();
    write_address.delete();
    write_word.delete();
    reads = 0;
    writes = 0;
    responses = 0;
    answered = 0;
    written = 0;
    done_events = 0;
    error_events = 0;
    bus_events = 0;
    beats = 0;
    if (ring_head !== '0 || rd_out !== '0 || wr_out !== '0) begin
      gls_fail("ring head or outstanding counts not zero after reset");
    end
    axi_rsp = '0;
    axi_rsp.awready = 1'b1;
    axi_rsp.wready = 1'b1;
    axi_rsp.arready = 1'b1;
    memory_on = 1'b1;
    ring_base = RingBase;
    ring_size = 16'd4;
    ring_tail = 16'd2;
    #1 ring_enable = 1'b1;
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
    if (ring_head !== 16'd2 || rd_out !== '0 || wr_out !== '0) begin
      gls_fail($sformatf(
               "ring head %0d, reads out %0d, writes out %0d, expected 2, 0, 0",
               ring_head,
               rd_out,
               wr_out
               ));
    end
    if (done_events != 2 || error_events != 2 || bus_events != 0 || beats != 0) begin
      gls_fail($sformatf(
               "events done %0d error %0d bus %0d and %0d beats, expected 2 2 0 0",
               done_events,
               error_events,
               bus_events,
               beats
               ));
    end
  endtask

  initial begin
    if ($bits(axi_req_t) != 744 || $bits(axi_rsp_t) != 530) begin
      $display("ERROR: AXI layouts do not match the ports");
      $finish;
    end
    gls_reset();
    gls_idle(IdleCycles);
    if (axi_req.rready !== 1'b1 || axi_req.bready !== 1'b1) begin
      gls_fail("RREADY or BREADY low outside reset");
    end
    descriptor[0] = make_descriptor(0, 64'h2_0000, StatusBase);
    descriptor[1] = make_descriptor(32, 64'h2_0020, StatusBase + 64);
    run_ring();

    // The tail moves on by two, and reset falls right after the first of
    // the two descriptor reads is accepted. The memory is reset with the
    // block, and the ring is set up again from index 0.
    ring_tail = 16'd4;
    wait (reads == 3);
    memory_on = 1'b0;
    @(posedge clk_i);
    #1 gls_reset_mid();
    run_ring();

    $display("reads %0d, status writes %0d, ring head %0d", reads, writes, ring_head);
    gls_finish("pra_dma");
  end

endmodule
