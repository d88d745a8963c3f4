// Register block with the parameters and connections of the inline top.
module pra_csr_inline #(
    localparam pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    localparam int unsigned NumEvents = Cfg.job_queue_depth + 2 + Cfg.num_engines,
    localparam int unsigned RobHwmW = 8,
    localparam int unsigned PopW = $clog2(pra_pkg::JobQueueDepth + 1)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  pra_pkg::pra_apb_req_t                   apb_req_i,
    output pra_pkg::pra_apb_rsp_t                   apb_rsp_o,
    input  pra_pkg::pra_event_t     [NumEvents-1:0] events_i,
    input  logic                                    rob_late_i,
    input  logic                    [  RobHwmW-1:0] rob_hwm_i,
    output pra_pkg::pra_jobq_view_t                 jobq_view_o,
    input  logic                    [     PopW-1:0] jobq_pop_i,
    output logic                                    irq_o
);

  // The ring and DMA ports stay open as in pra_inline.
  pra_csr #(
      .Cfg(Cfg),
      .apb_req_t(pra_pkg::pra_apb_req_t),
      .apb_rsp_t(pra_pkg::pra_apb_rsp_t),
      .NumEvents(NumEvents),
      .HasPrecoder(1'b1),
      .RobHwmW(RobHwmW)
  ) u_csr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .apb_req_i  (apb_req_i),
      .apb_rsp_o  (apb_rsp_o),
      .events_i   (events_i),
      .rob_late_i (rob_late_i),
      .rob_hwm_i  (rob_hwm_i),
      .jobq_view_o(jobq_view_o),
      .jobq_pop_i (jobq_pop_i),
      .irq_o      (irq_o)
  );

endmodule
