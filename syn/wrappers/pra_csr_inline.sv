// Register block at the parameters of the full inline top for synthesis.
module pra_csr_inline
  import pra_pkg::*;
#(
    localparam int unsigned NumEvents = FullCfg.job_queue_depth + 2 + FullCfg.num_engines,
    localparam int unsigned PopW = $clog2(JobQueueDepth + 1),
    localparam int unsigned RobHwmW = 8
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  pra_apb_req_t                   apb_req_i,
    output pra_apb_rsp_t                   apb_rsp_o,
    input  pra_event_t     [NumEvents-1:0] events_i,
    input  logic                           rob_late_i,
    input  logic           [  RobHwmW-1:0] rob_hwm_i,
    output pra_jobq_view_t                 jobq_view_o,
    input  logic           [     PopW-1:0] jobq_pop_i,
    output logic                           irq_o
);

  pra_csr #(
      .Cfg        (FullCfg),
      .NumEvents  (NumEvents),
      .HasPrecoder(1'b1),
      .RobHwmW    (RobHwmW)
  ) u_csr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .apb_req_i     (apb_req_i),
      .apb_rsp_o     (apb_rsp_o),
      .events_i      (events_i),
      .rob_late_i    (rob_late_i),
      .rob_hwm_i     (rob_hwm_i),
      .jobq_view_o   (jobq_view_o),
      .jobq_pop_i    (jobq_pop_i),
      .irq_o         (irq_o),
      .ring_base_o   (),
      .ring_size_o   (),
      .ring_tail_o   (),
      .ring_enable_o (),
      .ring_restart_o(),
      .ring_head_i   ('0),
      .ring_idle_i   (1'b1),
      .dma_rd_out_i  ('0),
      .dma_wr_out_i  ('0)
  );

endmodule
