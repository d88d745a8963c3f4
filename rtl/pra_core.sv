// Detection core shared by both tops: gram, Cholesky, whitening, engines and reorder buffer.
module pra_core #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    parameter bit HasPrecoder = 1'b1,
    parameter int unsigned ListCountW = $clog2(Cfg.num_engines * Cfg.rob_depth + 1)
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  logic                                                    gram_beat_valid_i,
    output logic                                                    gram_beat_ready_o,
    input  pra_pkg::pra_beat_t                                      gram_beat_i,
    input  logic                                                    whiten_beat_valid_i,
    output logic                                                    whiten_beat_ready_o,
    input  pra_pkg::pra_beat_t                                      whiten_beat_i,
    output logic                                                    precode_fact_valid_o,
    input  logic                                                    precode_fact_ready_i,
    output pra_pkg::pra_fact_t                                      precode_fact_o,
    output logic                                                    out_valid_o,
    input  logic                                                    out_ready_i,
    output pra_pkg::pra_llr_rec_t                                   out_rec_o,
    output pra_pkg::pra_event_t                                     chol_event_o,
    output pra_pkg::pra_event_t   [Cfg.num_engines-1:0]             engine_events_o,
    output logic                                                    rob_late_o,
    output logic                  [     ListCountW-1:0]             rob_high_water_o,
    output logic                  [Cfg.num_engines-1:0][31:0]       engine_vectors_o,
    output logic                  [Cfg.num_engines-1:0][ 3:0][31:0] engine_survivors_o,
    output logic                  [Cfg.num_engines-1:0][ 3:0][31:0] engine_examined_o,
    output logic                  [Cfg.num_engines-1:0][ 3:0][31:0] engine_occupancy_o,
    output logic                  [               31:0]             rob_max_latency_o
);

  import pra_pkg::*;

  localparam int unsigned Engines = Cfg.num_engines;
  localparam int unsigned ReqPerEngine = 5;
  localparam int unsigned NumReq = Engines * ReqPerEngine;

  // GRAM AND FACTORIZATION
  pra_gram_t gram;
  logic      gram_valid;
  logic      gram_ready;
  pra_fact_t fact;
  logic      fact_valid;
  logic      fact_ready;
  pra_fact_t whiten_fact;
  logic      whiten_fact_valid;
  logic      whiten_fact_ready;

  pra_gram #(
      .Cfg(Cfg)
  ) u_gram (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .beat_valid_i(gram_beat_valid_i),
      .beat_ready_o(gram_beat_ready_o),
      .beat_i(gram_beat_i),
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
      .event_o(chol_event_o)
  );

  // FACTOR ROUTING
  if (HasPrecoder) begin : g_fact_route
    // Each factor goes to its own consumer in stream order. An uplink factor
    // waits in its own register for the whitening unit, so a later downlink
    // factor can pass to the precoder, which takes every factor at once.
    pra_fact_t whiten_fact_q;
    logic      whiten_fact_valid_q;
    logic      whiten_fact_take;

    assign whiten_fact_take = fact_valid && !fact.grp.job.downlink &&
        (!whiten_fact_valid_q || whiten_fact_ready);
    assign precode_fact_valid_o = fact_valid && fact.grp.job.downlink;
    assign precode_fact_o = fact;
    assign fact_ready = fact.grp.job.downlink ? precode_fact_ready_i :
        (!whiten_fact_valid_q || whiten_fact_ready);
    assign whiten_fact_valid = whiten_fact_valid_q;
    assign whiten_fact = whiten_fact_q;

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
  end else begin : g_fact_direct
    assign precode_fact_valid_o = 1'b0;
    assign precode_fact_o = '0;
    assign whiten_fact_valid = fact_valid;
    assign whiten_fact = fact;
    assign fact_ready = whiten_fact_ready;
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
      .beat_valid_i(whiten_beat_valid_i),
      .beat_i(whiten_beat_i),
      .beat_ready_o(whiten_beat_ready_o),
      .fact_valid_i(whiten_fact_valid),
      .fact_i(whiten_fact),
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
  pra_llr_rec_t                  [Engines-1:0] llr_rec;
  pra_engine_pkg::pra_rob_info_t [Engines-1:0] llr_info;
  logic                          [Engines-1:0] llr_valid;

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
        .event_o(engine_events_o[e]),
        .retries_o(),
        .fallbacks_o(),
        .dropped_o(),
        .vectors_o(engine_vectors_o[e]),
        .survivors_o(engine_survivors_o[e]),
        .examined_o(engine_examined_o[e]),
        .occupancy_o(engine_occupancy_o[e]),
        .in_stages_o()
    );
  end

  // REORDER BUFFER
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
      .out_valid_o(out_valid_o),
      .out_rec_o(out_rec_o),
      .out_ready_i(out_ready_i),
      .high_water_o(rob_high_water_o),
      .max_latency_o(rob_max_latency_o),
      .late_o(rob_late_o)
  );

endmodule
