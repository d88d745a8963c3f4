// Reset and register test shared by the gate-level testbenches of the inline tops.
// The including module sets BuildValue, TopName and the macro GLS_INLINE_TOP.

  `include "gls_registers.svh"

  // Icarus does not read pra_pkg, so these layouts are restated here and
  // checked against the port widths.
  typedef struct packed {
    logic         tvalid;
    logic [255:0] tdata;
    logic [31:0]  tkeep;
    logic         tlast;
  } llr_req_t;

  typedef struct packed {
    logic          tvalid;
    logic [1023:0] tdata;
    logic          tlast;
  } dl_req_t;

  `include "gls_bench.svh"

  // DUT
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  logic [1030:0] rx_req;
  logic rx_ready;
  llr_req_t llr_req;
  logic llr_ready;
  dl_req_t dl_req;
  logic dl_ready;
  logic irq;

  `GLS_INLINE_TOP dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .rx_req_i (rx_req),
      .rx_rsp_o (rx_ready),
      .llr_req_o(llr_req),
      .llr_rsp_i(llr_ready),
      .dl_req_o (dl_req),
      .dl_rsp_i (dl_ready),
      .irq_o    (irq)
  );

  task automatic drive_idle();
    apb_req = `GLS_PAYLOAD;
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
    rx_req = `GLS_PAYLOAD;
    rx_req[1030] = 1'b0;  // tvalid
    llr_ready = 1'b1;
    dl_ready = 1'b1;
  endtask

  // CONTROL OUTPUTS
  always @(negedge clk_i) begin
    if (check_known) begin
      `GLS_KNOWN(apb_rsp.pready)
      `GLS_KNOWN(apb_rsp.pslverr)
      `GLS_KNOWN(rx_ready)
      `GLS_KNOWN(llr_req.tvalid)
      `GLS_KNOWN(llr_req.tlast)
      `GLS_KNOWN(dl_req.tvalid)
      `GLS_KNOWN(dl_req.tlast)
      `GLS_KNOWN(irq)
    end
    if (check_quiet) begin
      `GLS_LOW(apb_rsp.pready)
      `GLS_LOW(rx_ready)
      `GLS_LOW(llr_req.tvalid)
      `GLS_LOW(dl_req.tvalid)
    end
  end

  // APB ACCESS
  `include "gls_apb.svh"

  // STIMULUS
  initial begin
    if ($bits(
            apb_req_t
        ) != 54 || $bits(
            apb_rsp_t
        ) != 34 || $bits(
            llr_req_t
        ) != 290 || $bits(
            dl_req_t
        ) != 1026) begin
      $display("ERROR: bus layouts do not match the ports");
      $finish;
    end

    gls_reset_read_id();
    gls_idle(IdleCycles);

    if (rx_ready !== 1'b1) gls_fail("TREADY low on an idle stream");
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
    gls_finish(TopName);
  end
