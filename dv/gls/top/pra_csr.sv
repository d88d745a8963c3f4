// Register block taken from the netlist of pra_csr_inline in the harness.
module pra_csr #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    parameter type apb_req_t = pra_pkg::pra_apb_req_t,
    parameter type apb_rsp_t = pra_pkg::pra_apb_rsp_t,
    parameter type job_t = pra_pkg::pra_job_t,
    parameter type jobq_view_t = pra_pkg::pra_jobq_view_t,
    parameter int unsigned NumEvents = 1,
    parameter bit HasPrecoder = 1'b0,
    parameter int unsigned RobHwmW = 8,
    parameter int unsigned RingPtrW = 16,
    parameter int unsigned DmaOutW = 8,
    localparam int unsigned PopW = $clog2(pra_pkg::JobQueueDepth + 1)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  apb_req_t                            apb_req_i,
    output apb_rsp_t                            apb_rsp_o,
    input  pra_pkg::pra_event_t [NumEvents-1:0] events_i,
    input  logic                                rob_late_i,
    input  logic                [  RobHwmW-1:0] rob_hwm_i,
    output jobq_view_t                          jobq_view_o,
    input  logic                [     PopW-1:0] jobq_pop_i,
    output logic                                irq_o,
    output logic                [         63:0] ring_base_o,
    output logic                [ RingPtrW-1:0] ring_size_o,
    output logic                [ RingPtrW-1:0] ring_tail_o,
    output logic                                ring_enable_o,
    output logic                                ring_restart_o,
    input  logic                [ RingPtrW-1:0] ring_head_i,
    input  logic                                ring_idle_i,
    input  logic                [  DmaOutW-1:0] dma_rd_out_i,
    input  logic                [  DmaOutW-1:0] dma_wr_out_i
);

  // The netlist was synthesized at the parameters of the full inline top only
  if (Cfg != pra_pkg::FullCfg || !HasPrecoder || RobHwmW != 8 ||
      NumEvents != pra_pkg::FullCfg.job_queue_depth + 2 + pra_pkg::FullCfg.num_engines) begin : g_config
    $fatal(1, "pra_csr: the netlist is of the full inline top only");
  end

  pra_csr_inline u_netlist (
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

  assign ring_base_o = '0;
  assign ring_size_o = '0;
  assign ring_tail_o = '0;
  assign ring_enable_o = 1'b0;
  assign ring_restart_o = 1'b0;

endmodule
