// Test plan cover points of the lookaside build, seen at its ports only.
module pra_cover_lookaside
  import pra_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input pra_apb_req_t apb_req_i,
    input pra_apb_rsp_t apb_rsp_o,
    input pra_axi_req_t axi_req_o,
    input pra_axi_rsp_t axi_rsp_i,
    input logic         irq_o
);

  // REGISTER ADDRESSES
  localparam logic [ApbAddrW-1:0] AddrCntDropped = 'h084;
  localparam logic [ApbAddrW-1:0] AddrCntRetry = 'h088;
  localparam logic [ApbAddrW-1:0] AddrCntFallback = 'h08C;
  localparam logic [ApbAddrW-1:0] AddrCntBusError = 'h09C;
  localparam logic [ApbAddrW-1:0] AddrCntDescDone = 'h0A4;
  localparam logic [ApbAddrW-1:0] AddrCntDescError = 'h0A8;
  localparam logic [ApbAddrW-1:0] AddrRingTail = 'h0CC;
  localparam logic [ApbAddrW-1:0] AddrDmaRdHwm = 'h0E4;

  localparam int unsigned BurstsInFlight = 32;
  localparam int unsigned BeatBytes = AxiDataW / 8;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;

  // APB TRANSFERS
  logic apb_done;
  logic apb_write;
  logic apb_read;

  assign apb_done = apb_req_i.psel && apb_req_i.penable && apb_rsp_o.pready;
  assign apb_write = apb_done && apb_req_i.pwrite;
  assign apb_read = apb_done && !apb_req_i.pwrite && !apb_rsp_o.pslverr;

  function automatic logic read_nonzero(logic [ApbAddrW-1:0] address);
    return apb_read && apb_req_i.paddr == address && apb_rsp_o.prdata != '0;
  endfunction

  // AXI TRAFFIC
  logic        ar_taken;
  logic        r_last;
  logic        aw_taken;
  logic        b_taken;
  logic        r_error;
  logic        b_error;
  logic [12:0] ar_end;  // first byte past the burst, within its 4 KB page
  logic [7:0]  reads_out_q;
  logic [7:0]  writes_out_q;
  logic [15:0] tail_q;

  assign ar_taken = axi_req_o.arvalid && axi_rsp_i.arready;
  assign r_last = axi_rsp_i.rvalid && axi_req_o.rready && axi_rsp_i.rlast;
  assign aw_taken = axi_req_o.awvalid && axi_rsp_i.awready;
  assign b_taken = axi_rsp_i.bvalid && axi_req_o.bready;
  assign r_error = axi_rsp_i.rvalid && axi_req_o.rready && axi_rsp_i.rresp[1];
  assign b_error = b_taken && axi_rsp_i.bresp[1];
  assign ar_end = 13'(axi_req_o.araddr[11:0]) + 13'((int'(axi_req_o.arlen) + 1) * BeatBytes);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_out_q <= '0;
      writes_out_q <= '0;
      tail_q <= '0;
    end else begin
      reads_out_q <= reads_out_q + 8'(ar_taken) - 8'(r_last);
      writes_out_q <= writes_out_q + 8'(aw_taken) - 8'(b_taken);
      if (apb_write && apb_req_i.paddr == AddrRingTail) tail_q <= apb_req_i.pwdata[15:0];
    end
  end

  // RESET OBSERVATION
  // These flops have no reset, because they must still hold the traffic
  // state of the cycle before a reset while the reset is asserted.
  logic rst_q;
  logic busy_hold;

  initial begin
    rst_q = 1'b0;
    busy_hold = 1'b0;
  end

  always @(posedge clk_i) begin
    rst_q <= rst_ni;
    if (rst_ni) busy_hold <= reads_out_q != 0 || writes_out_q != 0;
  end

  // COVER POINTS
  reset_mid_job: cover property (@(posedge clk_i) !rst_ni && rst_q && busy_hold);
  apb_first_cycle_after_reset: cover property (@(posedge clk_i) rst_ni && !rst_q && apb_req_i.psel);

  read_slverr: cover property (@(posedge clk_i) disable iff (!rst_ni)
      r_error && axi_rsp_i.rresp == RespSlverr);
  read_decerr: cover property (@(posedge clk_i) disable iff (!rst_ni)
      r_error && axi_rsp_i.rresp == RespDecerr);
  write_bus_error: cover property (@(posedge clk_i) disable iff (!rst_ni) b_error);
  bus_error_counted: cover property (@(posedge clk_i) disable iff (!rst_ni) read_nonzero(AddrCntBusError));
  descriptor_error: cover property (@(posedge clk_i) disable iff (!rst_ni) read_nonzero(AddrCntDescError));
  descriptor_done: cover property (@(posedge clk_i) disable iff (!rst_ni) read_nonzero(AddrCntDescDone));

  reads_in_flight_32: cover property (@(posedge clk_i) disable iff (!rst_ni)
      reads_out_q >= 8'(BurstsInFlight));
  read_hwm_32: cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_req_i.paddr == AddrDmaRdHwm && apb_rsp_o.prdata[7:0] >= 8'(BurstsInFlight));
  // A burst shorter than 256 bytes that ends on a 4 KB boundary was split there
  burst_split_at_4k: cover property (@(posedge clk_i) disable iff (!rst_ni)
      ar_taken && ar_end == 13'h1000 && (int'(axi_req_o.arlen) + 1) * BeatBytes < 256);
  read_stall: cover property (@(posedge clk_i) disable iff (!rst_ni)
      reads_out_q != 0 && !axi_rsp_i.rvalid);
  write_backpressure: cover property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.wvalid && !axi_rsp_i.wready);
  ring_wrap: cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_req_i.paddr == AddrRingTail && apb_req_i.pwdata[15:0] < tail_q);

  all_children_fail: cover property (@(posedge clk_i) disable iff (!rst_ni) read_nonzero(AddrCntRetry));
  fallback: cover property (@(posedge clk_i) disable iff (!rst_ni) read_nonzero(AddrCntFallback));
  paths_dropped: cover property (@(posedge clk_i) disable iff (!rst_ni) read_nonzero(AddrCntDropped));
  irq_raised: cover property (@(posedge clk_i) disable iff (!rst_ni) irq_o);

endmodule

bind pra_lookaside pra_cover_lookaside u_pra_cover_lookaside (.*);
