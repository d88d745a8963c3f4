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
  localparam int unsigned ReqPerEngine = 5;
  localparam int unsigned NumReq = Engines * ReqPerEngine;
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
      .ring_head_i('0),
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

  // GRAM AND FACTORIZATION
  pra_gram_t gram;
  logic      gram_valid;
  logic      gram_ready;
  pra_fact_t fact;
  logic      fact_valid;
  logic      fact_ready;
  logic      whiten_fact_valid;
  logic      whiten_fact_ready;
  logic      precode_fact_valid;
  logic      precode_fact_ready;

  pra_gram #(
      .Cfg(Cfg)
  ) u_gram (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .beat_valid_i(gram_beat_valid),
      .beat_ready_o(gram_beat_ready),
      .beat_i(gram_beat),
      .gram_valid_o(gram_valid),
      .gram_ready_i(gram_ready),
      .gram_o(gram)
  );

  pra_chol #(
      .Cfg(Cfg)
  ) u_chol (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .gram_valid_i(gram_valid),
      .gram_ready_o(gram_ready),
      .gram_i(gram),
      .fact_valid_o(fact_valid),
      .fact_ready_i(fact_ready),
      .fact_o(fact),
      .event_o(chol_event)
  );

  // FACTOR ROUTING
  // Each factor goes to its own consumer in stream order. An uplink factor
  // waits in its own register for the whitening unit, so a later downlink
  // factor can pass to the precoder, which takes every factor at once.
  pra_fact_t whiten_fact_q;
  logic      whiten_fact_valid_q;
  logic      whiten_fact_take;

  assign whiten_fact_take = fact_valid && !fact.grp.job.downlink &&
      (!whiten_fact_valid_q || whiten_fact_ready);
  assign precode_fact_valid = fact_valid && fact.grp.job.downlink;
  assign fact_ready = fact.grp.job.downlink ? precode_fact_ready :
      (!whiten_fact_valid_q || whiten_fact_ready);
  assign whiten_fact_valid = whiten_fact_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      whiten_fact_valid_q <= 1'b0;
    end else if (whiten_fact_take) begin
      whiten_fact_valid_q <= 1'b1;
    end else if (whiten_fact_ready) begin
      whiten_fact_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (whiten_fact_take) begin
      whiten_fact_q <= fact;
    end
  end

  // WHITENING, CONTEXTS AND DISPATCH
  logic         [Engines-1:0]              vec_valid;
  pra_vec_t                                vec           [Engines];
  logic         [Engines-1:0]              vec_ready;
  logic         [Engines-1:0]              rob_free;
  logic         [Engines-1:0][RobIdxW-1:0] rob_tag;
  logic         [Engines-1:0]              rob_alloc;
  logic         [ NumReq-1:0]              ctx_req_valid;
  pra_ctx_req_t                            ctx_req       [ NumReq];
  logic         [ NumReq-1:0]              ctx_req_ready;
  logic         [ NumReq-1:0]              ctx_rsp_valid;
  pra_ctx_rsp_t                            ctx_rsp;
  logic         [Engines-1:0]              release_valid;
  logic         [Engines-1:0][  SlotW-1:0] release_slot;

  pra_whiten #(
      .Cfg(Cfg)
  ) u_whiten (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .beat_valid_i(whiten_beat_valid),
      .beat_i(whiten_beat),
      .beat_ready_o(whiten_beat_ready),
      .fact_valid_i(whiten_fact_valid),
      .fact_i(whiten_fact_q),
      .fact_ready_o(whiten_fact_ready),
      .vec_valid_o(vec_valid),
      .vec_o(vec),
      .vec_ready_i(vec_ready),
      .rob_free_i(rob_free),
      .rob_tag_i(rob_tag),
      .rob_alloc_o(rob_alloc),
      .ctx_req_valid_i(ctx_req_valid),
      .ctx_req_i(ctx_req),
      .ctx_req_ready_o(ctx_req_ready),
      .ctx_rsp_valid_o(ctx_rsp_valid),
      .ctx_rsp_o(ctx_rsp),
      .ctx_release_valid_i(release_valid),
      .ctx_release_slot_i(release_slot),
      .stall_cycles_o()
  );

  // ENGINES
  // The statistics are read by the testbench only and left to synthesis
  // to remove.
  logic                          [Engines-1:0][ 3:0][31:0] engine_survivors;
  logic                          [Engines-1:0][ 3:0][31:0] engine_examined;
  logic                          [Engines-1:0][ 3:0][31:0] engine_occupancy;
  logic                          [Engines-1:0][31:0]       engine_vectors;
  logic                          [       31:0]             rob_max_latency;
  pra_llr_rec_t                  [Engines-1:0]             llr_rec;
  pra_engine_pkg::pra_rob_info_t [Engines-1:0]             llr_info;
  logic                          [Engines-1:0]             llr_valid;

  for (genvar e = 0; e < Engines; e++) begin : g_engine
    logic         [ReqPerEngine-1:0] engine_req_valid;
    pra_ctx_req_t [ReqPerEngine-1:0] engine_req;

    for (genvar r = 0; r < ReqPerEngine; r++) begin : g_request
      assign ctx_req_valid[e*ReqPerEngine+r] = engine_req_valid[r];
      assign ctx_req[e*ReqPerEngine+r] = engine_req[r];
    end

    pra_engine #(
        .Cfg(Cfg)
    ) u_engine (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .vec_valid_i(vec_valid[e]),
        .vec_i(vec[e]),
        .vec_ready_o(vec_ready[e]),
        .ctx_req_valid_o(engine_req_valid),
        .ctx_req_o(engine_req),
        .ctx_req_ready_i(ctx_req_ready[e*ReqPerEngine+:ReqPerEngine]),
        .ctx_rsp_valid_i(ctx_rsp_valid[e*ReqPerEngine+:ReqPerEngine]),
        .ctx_rsp_i(ctx_rsp),
        .ctx_release_valid_o(release_valid[e]),
        .ctx_release_slot_o(release_slot[e]),
        .llr_valid_o(llr_valid[e]),
        .llr_rec_o(llr_rec[e]),
        .llr_info_o(llr_info[e]),
        .event_o(engine_events[e]),
        .retries_o(),
        .fallbacks_o(),
        .dropped_o(),
        .vectors_o(engine_vectors[e]),
        .survivors_o(engine_survivors[e]),
        .examined_o(engine_examined[e]),
        .occupancy_o(engine_occupancy[e]),
        .in_stages_o()
    );
  end

  // REORDER BUFFER AND EGRESS
  pra_llr_rec_t out_rec;
  logic         out_valid;
  logic         out_ready;

  pra_rob #(
      .Cfg(Cfg)
  ) u_rob (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .rob_free_o(rob_free),
      .rob_tag_o(rob_tag),
      .rob_alloc_i(rob_alloc),
      .wr_valid_i(llr_valid),
      .wr_rec_i(llr_rec),
      .wr_info_i(llr_info),
      .out_valid_o(out_valid),
      .out_rec_o(out_rec),
      .out_ready_i(out_ready),
      .high_water_o(rob_high_water),
      .max_latency_o(rob_max_latency),
      .late_o(rob_late)
  );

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
      .fact_i(fact),
      .dl_req_o(dl_req_o),
      .dl_rsp_i(dl_rsp_i),
      .event_o(precode_event)
  );

endmodule
