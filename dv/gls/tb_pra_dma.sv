// Gate-level reset and descriptor test of the DMA netlist.
`timescale 1ns / 10ps
module tb_pra_dma;

  `include "gls_axi.svh"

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
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .axi_req_o     (axi_req),
      .axi_rsp_i     (axi_rsp),
      .ring_base_i   (ring_base),
      .ring_size_i   (ring_size),
      .ring_tail_i   (ring_tail),
      .ring_enable_i (ring_enable),
      .ring_restart_i(1'b0),
      .ring_head_o   (ring_head),
      .ring_idle_o   (),
      .rd_out_o      (rd_out),
      .wr_out_o      (wr_out),
      .events_o      (events),
      .beat_valid_o  (beat_valid),
      .beat_ready_i  (beat_ready),
      .beat_start_o  (beat_start),
      .beat_seq_o    (beat_seq),
      .beat_last_o   (beat_last),
      .beat_data_o   (beat_data),
      .abort_o       (abort),
      .jobq_view_o   (jobq_view),
      .rec_valid_i   (rec_valid),
      .rec_i         (rec),
      .rec_ready_o   (rec_ready)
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

  `include "gls_ring_memory.svh"

  // EVENTS
  int unsigned done_events = 0;
  int unsigned error_events = 0;
  int unsigned bus_events = 0;
  int unsigned beats = 0;

  always @(negedge clk_i) begin
    if (memory_on) begin
      if (beat_valid === 1'b1) beats++;
      for (int entry = 0; entry < 3; entry++) begin
        if (events[entry*19+1] === 1'b1) done_events++;
        if (events[entry*19] === 1'b1) error_events++;
        if (events[entry*19+3] === 1'b1) bus_events++;
      end
    end
  end

  // Ring of 4 with the two descriptors, from a cleared memory model
  task automatic run_ring();
    ring_memory_clear();
    done_events = 0;
    error_events = 0;
    bus_events = 0;
    beats = 0;
    if (ring_head !== '0 || rd_out !== '0 || wr_out !== '0) begin
      gls_fail("ring head or outstanding counts not zero after reset");
    end
    ring_memory_open();
    ring_base = RingBase;
    ring_size = 16'd4;
    ring_tail = 16'd2;
    #1 ring_enable = 1'b1;
    repeat (200) @(posedge clk_i);
    #1;

    ring_memory_check();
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
