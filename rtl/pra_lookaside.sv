// Lookaside top: APB4 registers, AXI4 master for descriptors, data and LLRs.
module pra_lookaside #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullLookasideCfg,
    parameter type apb_req_t = pra_pkg::pra_apb_req_t,
    parameter type apb_rsp_t = pra_pkg::pra_apb_rsp_t,
    parameter type axi_req_t = pra_pkg::pra_axi_req_t,
    parameter type axi_rsp_t = pra_pkg::pra_axi_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,
    output logic     irq_o
);

  import pra_pkg::*;

  localparam int unsigned Engines = Cfg.num_engines;
  localparam int unsigned QueueDepth = Cfg.job_queue_depth;
  localparam int unsigned DmaEvents = 3;
  localparam int unsigned NumEvents = QueueDepth + 1 + Engines + DmaEvents;
  localparam int unsigned ListCountW = $clog2(Engines * Cfg.rob_depth + 1);
  localparam int unsigned RobHwmW = 8;
  localparam int unsigned RingPtrW = 16;
  localparam int unsigned DmaOutW = pra_dma_pkg::DmaOutW;

  // REGISTERS
  pra_event_t [ NumEvents-1:0] events;
  pra_event_t [QueueDepth-1:0] framer_events;
  pra_event_t                  chol_event;
  pra_event_t [   Engines-1:0] engine_events;
  pra_event_t [ DmaEvents-1:0] dma_events;
  logic                        rob_late;
  logic       [ListCountW-1:0] rob_high_water;
  logic       [   RobHwmW-1:0] rob_hwm;
  logic       [  AxiAddrW-1:0] ring_base;
  logic       [  RingPtrW-1:0] ring_size;
  logic       [  RingPtrW-1:0] ring_tail;
  logic                        ring_enable;
  logic                        ring_restart;
  logic       [  RingPtrW-1:0] ring_head;
  logic                        ring_idle;
  logic       [   DmaOutW-1:0] dma_rd_out;
  logic       [   DmaOutW-1:0] dma_wr_out;

  assign rob_hwm = RobHwmW'(rob_high_water);

  always_comb begin
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      events[i] = framer_events[i];
    end
    events[QueueDepth] = chol_event;
    for (int unsigned e = 0; e < Engines; e++) begin
      events[QueueDepth+1+e] = engine_events[e];
    end
    for (int unsigned d = 0; d < DmaEvents; d++) begin
      events[QueueDepth+1+Engines+d] = dma_events[d];
    end
  end

  // The job queue is unused here, because every push is refused.
  pra_csr #(
      .Cfg(Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .NumEvents(NumEvents),
      .HasPrecoder(1'b0),
      .RobHwmW(RobHwmW),
      .RingPtrW(RingPtrW),
      .DmaOutW(DmaOutW)
  ) u_csr (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .apb_req_i(apb_req_i),
      .apb_rsp_o(apb_rsp_o),
      .events_i(events),
      .rob_late_i(rob_late),
      .rob_hwm_i(rob_hwm),
      .jobq_view_o(),
      .jobq_pop_i('0),
      .irq_o(irq_o),
      .ring_base_o(ring_base),
      .ring_size_o(ring_size),
      .ring_tail_o(ring_tail),
      .ring_enable_o(ring_enable),
      .ring_restart_o(ring_restart),
      .ring_head_i(ring_head),
      .ring_idle_i(ring_idle),
      .dma_rd_out_i(dma_rd_out),
      .dma_wr_out_i(dma_wr_out)
  );

  // DMA
  pra_jobq_view_t                   dma_view;
  logic                             dma_beat_valid;
  logic                             dma_beat_ready;
  logic                             dma_beat_start;
  logic           [       SeqW-1:0] dma_beat_seq;
  logic                             dma_beat_last;
  pra_cplx16_t    [StreamLanes-1:0] dma_beat_data;
  logic                             dma_abort;
  pra_llr_rec_t                     out_rec;
  logic                             out_valid;
  logic                             out_ready;

  pra_dma #(
      .Cfg(Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .RingPtrW(RingPtrW)
  ) u_dma (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .axi_req_o(axi_req_o),
      .axi_rsp_i(axi_rsp_i),
      .ring_base_i(ring_base),
      .ring_size_i(ring_size),
      .ring_tail_i(ring_tail),
      .ring_enable_i(ring_enable),
      .ring_restart_i(ring_restart),
      .ring_head_o(ring_head),
      .ring_idle_o(ring_idle),
      .rd_out_o(dma_rd_out),
      .wr_out_o(dma_wr_out),
      .events_o(dma_events),
      .beat_valid_o(dma_beat_valid),
      .beat_ready_i(dma_beat_ready),
      .beat_start_o(dma_beat_start),
      .beat_seq_o(dma_beat_seq),
      .beat_last_o(dma_beat_last),
      .beat_data_o(dma_beat_data),
      .abort_o(dma_abort),
      .jobq_view_o(dma_view),
      .rec_valid_i(out_valid),
      .rec_i(out_rec),
      .rec_ready_o(out_ready)
  );

  // FRAMER
  // The DMA pops its own one-job view at each start beat, so the pop count
  // is not needed.
  pra_beat_t framed;
  logic      framed_valid;
  logic      framed_ready;

  pra_framer #(
      .Cfg(Cfg)
  ) u_framer (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(dma_beat_valid),
      .in_ready_o(dma_beat_ready),
      .in_start_i(dma_beat_start),
      .in_seq_i(dma_beat_seq),
      .in_last_i(dma_beat_last),
      .in_data_i(dma_beat_data),
      .abort_i(dma_abort),
      .jobq_view_i(dma_view),
      .jobq_pop_o(),
      .events_o(framer_events),
      .out_valid_o(framed_valid),
      .out_ready_i(framed_ready),
      .out_beat_o(framed)
  );

  // ROUTING
  // Channel and close beats go to gram and whiten, samples to whiten only.
  localparam int unsigned NumOut = 2;
  localparam int unsigned OutGram = 0;
  localparam int unsigned OutWhiten = 1;

  pra_beat_t              gram_beat;
  logic                   gram_beat_valid;
  logic                   gram_beat_ready;
  pra_beat_t              whiten_beat;
  logic                   whiten_beat_valid;
  logic                   whiten_beat_ready;
  logic      [NumOut-1:0] route;
  logic      [NumOut-1:0] route_valid;
  pra_beat_t [NumOut-1:0] route_beat;

  always_comb begin
    route = '0;
    route[OutWhiten] = 1'b1;
    route[OutGram] = (framed.kind != BeatSample);
  end

  pra_beat_route #(
      .NumOut(NumOut),
      .beat_t(pra_beat_t)
  ) u_route (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .beat_valid_i(framed_valid),
      .beat_ready_o(framed_ready),
      .beat_i(framed),
      .target_i(route),
      .valid_o(route_valid),
      .ready_i({whiten_beat_ready, gram_beat_ready}),
      .beat_o(route_beat)
  );

  assign gram_beat_valid = route_valid[OutGram];
  assign gram_beat = route_beat[OutGram];
  assign whiten_beat_valid = route_valid[OutWhiten];
  assign whiten_beat = route_beat[OutWhiten];

  // DETECTION CORE
  // The statistics are read by the testbench only and left to synthesis
  // to remove.
  logic [Engines-1:0][ 3:0][31:0] engine_survivors;
  logic [Engines-1:0][ 3:0][31:0] engine_examined;
  logic [Engines-1:0][ 3:0][31:0] engine_occupancy;
  logic [Engines-1:0][31:0]       engine_vectors;
  logic [       31:0]             rob_max_latency;

  pra_core #(
      .Cfg(Cfg),
      .HasPrecoder(1'b0)
  ) u_core (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .gram_beat_valid_i(gram_beat_valid),
      .gram_beat_ready_o(gram_beat_ready),
      .gram_beat_i(gram_beat),
      .whiten_beat_valid_i(whiten_beat_valid),
      .whiten_beat_ready_o(whiten_beat_ready),
      .whiten_beat_i(whiten_beat),
      .precode_fact_valid_o(),
      .precode_fact_ready_i(1'b0),
      .precode_fact_o(),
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

  // ASSERTIONS
`ifndef SYNTHESIS
  // A copy of the reset for disable iff, because Verilator reports rst_ni
  // there as a synchronous use of an asynchronous reset.
  logic sva_off;
  assign sva_off = !rst_ni;

  no_downlink_a :
  assert property (@(posedge clk_i) disable iff (sva_off) framed_valid |-> !framed.job.downlink)
  else $error("pra_lookaside: downlink job reached the framer");
`endif

endmodule
