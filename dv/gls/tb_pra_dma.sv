// Gate-level reset test of the DMA netlist.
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

  initial begin
    if ($bits(axi_req_t) != 744 || $bits(axi_rsp_t) != 530) begin
      $display("ERROR: AXI layouts do not match the ports");
      $finish;
    end
    gls_reset();
    gls_idle(IdleCycles);
    if (ring_head !== '0 || rd_out !== '0 || wr_out !== '0) begin
      gls_fail("ring head or outstanding counts not zero after reset");
    end
    if (axi_req.rready !== 1'b1 || axi_req.bready !== 1'b1) begin
      gls_fail("RREADY or BREADY low outside reset");
    end
    gls_finish("pra_dma");
  end

endmodule
