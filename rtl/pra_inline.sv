// Inline streaming top: APB4 registers, receive stream in, LLR stream out.
module pra_inline #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    parameter type apb_req_t = pra_pkg::pra_apb_req_t,
    parameter type apb_rsp_t = pra_pkg::pra_apb_rsp_t,
    parameter type rx_req_t = pra_pkg::pra_axis_rx_req_t,
    parameter type llr_req_t = pra_pkg::pra_axis_llr_req_t,
    parameter type dl_req_t = pra_pkg::pra_axis_dl_req_t,
    parameter type axis_rsp_t = pra_pkg::pra_axis_rsp_t
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  apb_req_t  apb_req_i,
    output apb_rsp_t  apb_rsp_o,
    input  rx_req_t   rx_req_i,
    output axis_rsp_t rx_rsp_o,
    output llr_req_t  llr_req_o,
    input  axis_rsp_t llr_rsp_i,
    output dl_req_t   dl_req_o,
    input  axis_rsp_t dl_rsp_i,
    output logic      irq_o
);

  import pra_pkg::*;

  localparam int unsigned Engines = Cfg.num_engines;
  localparam int unsigned QueueDepth = Cfg.job_queue_depth;
  localparam int unsigned NumEvents = QueueDepth + 2 + Engines;
  localparam int unsigned PopW = $clog2(JobQueueDepth + 1);
  localparam int unsigned ListCountW = $clog2(Engines * Cfg.rob_depth + 1);
  localparam int unsigned RobHwmW = 8;

  // REGISTERS AND JOB QUEUE
  pra_jobq_view_t                  jobq_view;
  logic           [      PopW-1:0] jobq_pop;
  pra_event_t     [ NumEvents-1:0] events;
  pra_event_t     [QueueDepth-1:0] framer_events;
  pra_event_t                      chol_event;
  pra_event_t                      precode_event;
  pra_event_t     [   Engines-1:0] engine_events;
  logic                            rob_late;
  logic           [ListCountW-1:0] rob_high_water;
  logic           [   RobHwmW-1:0] rob_hwm;

  assign rob_hwm = RobHwmW'(rob_high_water);

  always_comb begin
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      events[i] = framer_events[i];
    end
    events[QueueDepth] = chol_event;
    for (int unsigned e = 0; e < Engines; e++) begin
      events[QueueDepth+1+e] = engine_events[e];
    end
    events[QueueDepth+1+Engines] = precode_event;
  end

  pra_csr #(
      .Cfg(Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .NumEvents(NumEvents),
      .HasPrecoder(1'b1),
      .RobHwmW(RobHwmW)
  ) u_csr (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .apb_req_i(apb_req_i),
      .apb_rsp_o(apb_rsp_o),
      .events_i(events),
      .rob_late_i(rob_late),
      .rob_hwm_i(rob_hwm),
      .jobq_view_o(jobq_view),
      .jobq_pop_i(jobq_pop),
      .irq_o(irq_o),
      .ring_base_o(),
      .ring_size_o(),
      .ring_tail_o(),
      .ring_enable_o(),
      .ring_restart_o(),
      .ring_head_i('0),
      .ring_idle_i(1'b1),
      .dma_rd_out_i('0),
      .dma_wr_out_i('0)
  );

  // FRAMER
  pra_beat_t gram_beat;
  logic      gram_beat_valid;
  logic      gram_beat_ready;
  pra_beat_t whiten_beat;
  logic      whiten_beat_valid;
  logic      whiten_beat_ready;
  pra_beat_t precode_beat;
  logic      precode_beat_valid;
  logic      precode_beat_ready;

  pra_ingress #(
      .Cfg(Cfg),
      .axis_req_t(rx_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_ingress (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .s_axis_req_i(rx_req_i),
      .s_axis_rsp_o(rx_rsp_o),
      .jobq_view_i(jobq_view),
      .jobq_pop_o(jobq_pop),
      .events_o(framer_events),
      .gram_beat_o(gram_beat),
      .gram_valid_o(gram_beat_valid),
      .gram_ready_i(gram_beat_ready),
      .whiten_beat_o(whiten_beat),
      .whiten_valid_o(whiten_beat_valid),
      .whiten_ready_i(whiten_beat_ready),
      .precode_beat_o(precode_beat),
      .precode_valid_o(precode_beat_valid),
      .precode_ready_i(precode_beat_ready)
  );

  // DETECTION CORE
  // The statistics are read by the testbench only and left to synthesis
  // to remove.
  pra_fact_t                              precode_fact;
  logic                                   precode_fact_valid;
  logic                                   precode_fact_ready;
  pra_llr_rec_t                           out_rec;
  logic                                   out_valid;
  logic                                   out_ready;
  logic         [Engines-1:0][ 3:0][31:0] engine_survivors;
  logic         [Engines-1:0][ 3:0][31:0] engine_examined;
  logic         [Engines-1:0][ 3:0][31:0] engine_occupancy;
  logic         [Engines-1:0][31:0]       engine_vectors;
  logic         [       31:0]             rob_max_latency;

  pra_core #(
      .Cfg(Cfg),
      .HasPrecoder(1'b1)
  ) u_core (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .gram_beat_valid_i(gram_beat_valid),
      .gram_beat_ready_o(gram_beat_ready),
      .gram_beat_i(gram_beat),
      .whiten_beat_valid_i(whiten_beat_valid),
      .whiten_beat_ready_o(whiten_beat_ready),
      .whiten_beat_i(whiten_beat),
      .precode_fact_valid_o(precode_fact_valid),
      .precode_fact_ready_i(precode_fact_ready),
      .precode_fact_o(precode_fact),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_rec_o(out_rec),
      .chol_event_o(chol_event),
      .engine_events_o(engine_events),
      .rob_late_o(rob_late),
      .rob_high_water_o(rob_high_water),
      .engine_vectors_o(engine_vectors),
      .engine_survivors_o(engine_survivors),
      .engine_examined_o(engine_examined),
      .engine_occupancy_o(engine_occupancy),
      .rob_max_latency_o(rob_max_latency)
  );

  // EGRESS
  pra_egress #(
      .axis_req_t(llr_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_egress (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .rec_valid_i(out_valid),
      .rec_i(out_rec),
      .rec_ready_o(out_ready),
      .axis_req_o(llr_req_o),
      .axis_rsp_i(llr_rsp_i)
  );

  // DOWNLINK
  pra_precode #(
      .Cfg(Cfg),
      .axis_req_t(dl_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_precode (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .beat_valid_i(precode_beat_valid),
      .beat_ready_o(precode_beat_ready),
      .beat_i(precode_beat),
      .fact_valid_i(precode_fact_valid),
      .fact_ready_o(precode_fact_ready),
      .fact_i(precode_fact),
      .dl_req_o(dl_req_o),
      .dl_rsp_i(dl_rsp_i),
      .event_o(precode_event)
  );

endmodule
