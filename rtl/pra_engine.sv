// Detection engine: input queue, four depth stages in a ring and the LLR unit.
module pra_engine #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    parameter type vec_t = pra_pkg::pra_vec_t,
    parameter type ctx_req_t = pra_pkg::pra_ctx_req_t,
    parameter type ctx_rsp_t = pra_pkg::pra_ctx_rsp_t,
    parameter type path_t = pra_pkg::pra_path_t,
    parameter type rec_t = pra_pkg::pra_llr_rec_t,
    parameter type info_t = pra_engine_pkg::pra_rob_info_t,
    parameter type event_t = pra_pkg::pra_event_t,
    localparam int unsigned Stages = 4,
    localparam int unsigned Requesters = Stages + 1,
    localparam int unsigned InStagesW = $clog2(Cfg.engine_max_vectors + 2)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                vec_valid_i,
    input  vec_t                                vec_i,
    output logic                                vec_ready_o,
    output logic     [    Requesters-1:0]       ctx_req_valid_o,
    output ctx_req_t [    Requesters-1:0]       ctx_req_o,
    input  logic     [    Requesters-1:0]       ctx_req_ready_i,
    input  logic     [    Requesters-1:0]       ctx_rsp_valid_i,
    input  ctx_rsp_t                            ctx_rsp_i,
    output logic                                ctx_release_valid_o,
    output logic     [pra_pkg::SlotW-1:0]       ctx_release_slot_o,
    output logic                                llr_valid_o,
    output rec_t                                llr_rec_o,
    output info_t                               llr_info_o,
    output event_t                              event_o,
    output logic     [              31:0]       retries_o,
    output logic     [              31:0]       fallbacks_o,
    output logic     [              31:0]       dropped_o,
    output logic     [              31:0]       vectors_o,
    output logic     [        Stages-1:0][31:0] survivors_o,
    output logic     [        Stages-1:0][31:0] examined_o,
    output logic     [        Stages-1:0][31:0] occupancy_o,
    output logic     [     InStagesW-1:0]       in_stages_o
);

  import pra_pkg::*;
  import pra_engine_pkg::*;

  localparam int unsigned Sorters = Cfg.ps_blocks;
  localparam int unsigned Segments = Cfg.max_segments;
  localparam int unsigned CountW = $clog2(Cfg.bank_depth + 1);
  localparam int unsigned AddrW = $clog2(Cfg.bank_depth);
  localparam int unsigned ReportW = pra_extend_pkg::CountW;
  localparam int unsigned DropW = $clog2(Sorters + 1);
  localparam int unsigned QueueDepth = Cfg.engine_queue_depth;
  localparam int unsigned StageIdxW = $clog2(Stages);

  // CONFIGURATION CHECK
  // The stages take the sorter sizes from Cfg, but pra_llr sizes its bank
  // ports from the package, so the two must agree.
  if (Cfg.max_segments != MaxSegments || Cfg.bank_depth != BankDepth) begin : gen_sorter_size_check
    $error(
        "pra_engine: Cfg sorter size of %0d segments and %0d paths differs from the package's %0d and %0d",
        Cfg.max_segments,
        Cfg.bank_depth,
        MaxSegments,
        BankDepth
    );
  end

  // RESET RELEASE
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  // INPUT QUEUE
  logic push;
  logic admit;
  logic queue_empty;
  logic queue_full;
  vec_t head_vec;

  assign vec_ready_o = open_q && !queue_full;
  assign push = vec_valid_i && vec_ready_o;

  pra_fifo #(
      .data_t(vec_t),
      .Depth (QueueDepth)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push),
      .data_i (vec_i),
      .pop_i  (admit),
      .data_o (head_vec),
      .empty_o(queue_empty),
      .full_o (queue_full),
      .level_o()
  );

  // ADMISSION
  // A vector of n layers enters at stage 4 - n, or 8 - n when it recirculates.
  // While the head vector or a vector in the stages has more than four
  // layers, the loop limit applies, because only such a vector closes the
  // ring of stages. A vector with more survivors than pra_extend holds can
  // keep its input bank while it waits for its output bank, so a deadlock
  // then needs only one vector per stage. The ring is kept one vector short
  // of that while such a vector and a recirculating one meet.
  localparam int unsigned HeldSurvivors = Cfg.ps_blocks * pra_extend_pkg::SurvSlots
      + pra_extend_pkg::PcStages;
  localparam int unsigned WideLoopVectors = Stages - 1;

  logic [InStagesW-1:0] in_stages_q;
  logic [InStagesW-1:0] long_q;  // vectors of more than four layers in the stages
  logic [InStagesW-1:0] wide_q;  // vectors with K above HeldSurvivors in the stages
  logic [StageIdxW-1:0] entry_stage;
  pra_token_t root_tok;
  logic head_long;
  logic head_wide;
  logic loop_open;
  logic wide_open;
  logic room;

  assign head_long = (head_vec.n_layers > LayerW'(Stages));
  assign head_wide = (32'(head_vec.k) > HeldSurvivors);
  assign loop_open = head_long || (long_q != '0);
  assign wide_open = loop_open && (head_wide || (wide_q != '0));
  assign room = !queue_empty && (32'(in_stages_q) < Cfg.engine_max_vectors)
      && (!loop_open || (32'(in_stages_q) < Cfg.engine_loop_vectors))
      && (!wide_open || (32'(in_stages_q) < WideLoopVectors));
  assign entry_stage = (head_vec.n_layers <= LayerW'(Stages))
      ? StageIdxW'(LayerW'(Stages) - head_vec.n_layers)
      : StageIdxW'(LayerW'(2 * Stages) - head_vec.n_layers);

  always_comb begin
    root_tok = '0;
    root_tok.vec = head_vec;
  end

  // STAGE RING
  logic [Stages-1:0] tok_in_valid;
  pra_token_t [Stages-1:0] tok_in;
  logic [Stages-1:0] tok_in_ready;
  logic [Stages-1:0] tok_out_valid;
  pra_token_t [Stages-1:0] tok_out;
  logic [Stages-1:0] tok_out_ready;
  logic [Stages-1:0] up_valid;
  logic [Stages-1:0] root_sel;
  logic finished;
  logic llr_vec_ready;

  assign finished = (tok_out[Stages-1].depth == tok_out[Stages-1].vec.n_layers);

  // A token from the previous stage always goes before a new root.
  for (genvar s = 0; s < Stages; s++) begin : gen_ring
    if (s == 0) begin : gen_first
      assign up_valid[s] = tok_out_valid[Stages-1] && !finished;
      assign tok_in[s]   = up_valid[s] ? tok_out[Stages-1] : root_tok;
    end else begin : gen_next
      assign up_valid[s] = tok_out_valid[s-1];
      assign tok_in[s] = up_valid[s] ? tok_out[s-1] : root_tok;
      assign tok_out_ready[s-1] = tok_in_ready[s];
    end
    assign root_sel[s] = room && (entry_stage == StageIdxW'(s)) && !up_valid[s];
    assign tok_in_valid[s] = up_valid[s] || root_sel[s];
  end

  assign tok_out_ready[Stages-1] = finished ? llr_vec_ready : tok_in_ready[0];
  assign admit = |(root_sel & tok_in_ready);

  // STAGES
  logic [Stages-1:0][Sorters-1:0][1:0] readable;
  logic [Stages-1:0][Sorters-1:0][1:0][Segments-1:0][CountW-1:0] seg_count;
  logic [Stages-1:0][1:0][Sorters-1:0] rd_req;
  logic [Stages-1:0][1:0] rd_bank;
  logic [Stages-1:0][1:0][SegIdxW-1:0] rd_seg;
  logic [Stages-1:0][1:0][AddrW-1:0] rd_index;
  path_t [Stages-1:0][1:0][Sorters-1:0] rd_data;
  logic [Stages-1:0][1:0] release_valid;
  logic [Stages-1:0][1:0] release_bank;
  logic [Stages-1:0] retry;
  logic [Stages-1:0] fallback;
  logic [Stages-1:0][DropW-1:0] dropped;
  logic [Stages-1:0] survivor;
  logic [Stages-1:0] examined_valid;
  logic [Stages-1:0][ReportW-1:0] examined;
  logic [Stages-1:0][1:0] claimed;
  logic [Stages-1:0][$clog2(Cfg.stage_contexts+1)-1:0] contexts;

  for (genvar s = 0; s < Stages; s++) begin : gen_stage
    localparam int unsigned Prev = (s + Stages - 1) % Stages;

    pra_stage #(
        .Cfg(Cfg),
        .ctx_req_t(ctx_req_t),
        .ctx_rsp_t(ctx_rsp_t),
        .path_t(path_t)
    ) u_stage (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .tok_valid_i         (tok_in_valid[s]),
        .tok_i               (tok_in[s]),
        .tok_ready_o         (tok_in_ready[s]),
        .tok_valid_o         (tok_out_valid[s]),
        .tok_o               (tok_out[s]),
        .tok_ready_i         (tok_out_ready[s]),
        .ctx_req_valid_o     (ctx_req_valid_o[s]),
        .ctx_req_o           (ctx_req_o[s]),
        .ctx_req_ready_i     (ctx_req_ready_i[s]),
        .ctx_rsp_valid_i     (ctx_rsp_valid_i[s]),
        .ctx_rsp_i           (ctx_rsp_i),
        .prev_readable_i     (readable[Prev]),
        .prev_seg_count_i    (seg_count[Prev]),
        .prev_rd_req_o       (rd_req[Prev][0]),
        .prev_rd_bank_o      (rd_bank[Prev][0]),
        .prev_rd_seg_o       (rd_seg[Prev][0]),
        .prev_rd_index_o     (rd_index[Prev][0]),
        .prev_rd_data_i      (rd_data[Prev][0]),
        .prev_release_valid_o(release_valid[Prev][0]),
        .prev_release_bank_o (release_bank[Prev][0]),
        .readable_o          (readable[s]),
        .seg_count_o         (seg_count[s]),
        .rd_req_i            (rd_req[s]),
        .rd_bank_i           (rd_bank[s]),
        .rd_seg_i            (rd_seg[s]),
        .rd_index_i          (rd_index[s]),
        .rd_data_o           (rd_data[s]),
        .release_valid_i     (release_valid[s]),
        .release_bank_i      (release_bank[s]),
        .retry_o             (retry[s]),
        .fallback_o          (fallback[s]),
        .dropped_o           (dropped[s]),
        .survivor_o          (survivor[s]),
        .examined_valid_o    (examined_valid[s]),
        .examined_o          (examined[s]),
        .claimed_o           (claimed[s]),
        .contexts_o          (contexts[s])
    );

    // Only the last stage has a second reader, the LLR unit.
    if (s != Stages - 1) begin : gen_no_llr_port
      assign rd_req[s][1] = '0;
      assign rd_bank[s][1] = 1'b0;
      assign rd_seg[s][1] = '0;
      assign rd_index[s][1] = '0;
      assign release_valid[s][1] = 1'b0;
      assign release_bank[s][1] = 1'b0;
    end
  end

  // LLR UNIT
  logic llr_take;
  logic rec_valid;
  rec_t rec;

  assign llr_take = tok_out_valid[Stages-1] && finished && llr_vec_ready;

  pra_llr #(
      .Cfg(Cfg),
      .path_t(path_t),
      .vec_t(vec_t),
      .ctx_req_t(ctx_req_t),
      .ctx_rsp_t(ctx_rsp_t),
      .rec_t(rec_t)
  ) u_llr (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .vec_valid_i        (tok_out_valid[Stages-1] && finished),
      .vec_ready_o        (llr_vec_ready),
      .vec_i              (tok_out[Stages-1].vec),
      .vec_bank_i         (tok_out[Stages-1].bank),
      .vec_radius_i       (tok_out[Stages-1].radius),
      .ctx_req_valid_o    (ctx_req_valid_o[Stages]),
      .ctx_req_o          (ctx_req_o[Stages]),
      .ctx_req_ready_i    (ctx_req_ready_i[Stages]),
      .ctx_rsp_valid_i    (ctx_rsp_valid_i[Stages]),
      .ctx_rsp_i          (ctx_rsp_i),
      .bank_readable_i    (readable[Stages-1]),
      .seg_count_i        (seg_count[Stages-1]),
      .rd_req_o           (rd_req[Stages-1][1]),
      .rd_bank_o          (rd_bank[Stages-1][1]),
      .rd_seg_o           (rd_seg[Stages-1][1]),
      .rd_index_o         (rd_index[Stages-1][1]),
      .rd_data_i          (rd_data[Stages-1][1]),
      .release_valid_o    (release_valid[Stages-1][1]),
      .release_bank_o     (release_bank[Stages-1][1]),
      .rec_valid_o        (rec_valid),
      .rec_o              (rec),
      .ctx_release_valid_o(ctx_release_valid_o),
      .ctx_release_slot_o (ctx_release_slot_o)
  );

  // Bound parameters are kept by ROB tag until the record appears.
  info_t [RobDepth-1:0] info_q;

  always_ff @(posedge clk_i) begin
    if (llr_take) begin
      info_q[tok_out[Stages-1].vec.tag].k <= tok_out[Stages-1].k;
      info_q[tok_out[Stages-1].vec.tag].segments <= tok_out[Stages-1].segments;
      info_q[tok_out[Stages-1].vec.tag].n_layers <= tok_out[Stages-1].vec.n_layers;
      info_q[tok_out[Stages-1].vec.tag].attempts <= tok_out[Stages-1].attempts;
    end
  end

  assign llr_valid_o = rec_valid;
  assign llr_rec_o   = rec;
  assign llr_info_o  = info_q[rec.tag];

  // OCCUPANCY
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_stages_q <= '0;
      long_q <= '0;
      wide_q <= '0;
    end else begin
      in_stages_q <= in_stages_q + InStagesW'(admit) - InStagesW'(rec_valid);
      long_q <= long_q + InStagesW'(admit && head_long)
          - InStagesW'(rec_valid && (info_q[rec.tag].n_layers > LayerW'(Stages)));
      wide_q <= wide_q + InStagesW'(admit && head_wide)
          - InStagesW'(rec_valid && (32'(info_q[rec.tag].k) > HeldSurvivors));
    end
  end

  assign in_stages_o = in_stages_q;

  // EVENTS
  // Retries and fallbacks that meet in one cycle are handed out one per
  // cycle, from counters sized for the largest backlog the stages can build.
  // Every sorter can drop a path in every cycle, so the drops of a cycle go
  // out whole in the next one.
  localparam int unsigned EventGap = pra_extend_pkg::PcStages;
  localparam int unsigned EventBacklog = event_backlog(Stages, Cfg.engine_max_vectors, EventGap);
  localparam int unsigned PendingW = $clog2(EventBacklog + 1);

  if (Cfg.engine_max_vectors >= EventGap) begin : gen_event_rate_check
    $error(
        "pra_engine: %0d vectors can raise events faster than one a cycle", Cfg.engine_max_vectors
    );
  end

  logic [PendingW-1:0] retry_pending;
  logic [PendingW-1:0] fallback_pending;
  logic [$bits(event_o.paths_dropped)-1:0] drop_q;
  logic [2:0] retry_sum;
  logic [2:0] fallback_sum;
  logic [7:0] drop_sum;
  logic retry_out;
  logic fallback_out;

  always_comb begin
    retry_sum = '0;
    fallback_sum = '0;
    drop_sum = '0;
    for (int s = 0; s < Stages; s++) begin
      retry_sum = retry_sum + 3'(retry[s]);
      fallback_sum = fallback_sum + 3'(fallback[s]);
      drop_sum = drop_sum + 8'(dropped[s]);
    end
  end

  pra_event_queue #(
      .Sources(Stages),
      .Backlog(EventBacklog)
  ) u_retry_queue (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .event_i  (retry),
      .event_o  (retry_out),
      .pending_o(retry_pending)
  );

  pra_event_queue #(
      .Sources(Stages),
      .Backlog(EventBacklog)
  ) u_fallback_queue (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .event_i  (fallback),
      .event_o  (fallback_out),
      .pending_o(fallback_pending)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= '0;
    end else begin
      drop_q <= ($bits(drop_q))'(drop_sum);
    end
  end

  always_comb begin
    event_o = '0;
    event_o.vector_done = rec_valid;
    event_o.paths_dropped = drop_q;
    event_o.retry = retry_out;
    event_o.fallback = fallback_out;
  end

  // COUNTERS
  logic [31:0] retries_q;
  logic [31:0] fallbacks_q;
  logic [31:0] dropped_q;
  logic [31:0] vectors_q;
  logic [Stages-1:0][31:0] survivors_q;
  logic [Stages-1:0][31:0] examined_q;
  logic [Stages-1:0][31:0] occupancy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retries_q   <= '0;
      fallbacks_q <= '0;
      dropped_q   <= '0;
      vectors_q   <= '0;
      survivors_q <= '0;
      examined_q  <= '0;
      occupancy_q <= '0;
    end else begin
      retries_q   <= retries_q + 32'(retry_sum);
      fallbacks_q <= fallbacks_q + 32'(fallback_sum);
      dropped_q   <= dropped_q + 32'(drop_sum);
      vectors_q   <= vectors_q + 32'(rec_valid);
      for (int s = 0; s < Stages; s++) begin
        survivors_q[s] <= survivors_q[s] + 32'(survivor[s]);
        if (examined_valid[s]) begin
          examined_q[s] <= examined_q[s] + 32'(examined[s]);
        end
        occupancy_q[s] <= occupancy_q[s] + 32'(claimed[s]);
      end
    end
  end

  assign retries_o   = retries_q;
  assign fallbacks_o = fallbacks_q;
  assign dropped_o   = dropped_q;
  assign vectors_o   = vectors_q;
  assign survivors_o = survivors_q;
  assign examined_o  = examined_q;
  assign occupancy_o = occupancy_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic sva_off;
  assign sva_off = !rst_ni;

  vector_limit_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      32'(in_stages_q) <= Cfg.engine_max_vectors)
  else $error("pra_engine: %0d vectors in the stages", in_stages_q);

  loop_limit_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      (long_q != '0) |-> (32'(in_stages_q) <= Cfg.engine_loop_vectors))
  else $error("pra_engine: %0d vectors in the stages with a long one", in_stages_q);

  long_count_a :
  assert property (@(posedge clk_i) disable iff (sva_off) long_q <= in_stages_q)
  else $error("pra_engine: more long vectors than vectors in the stages");

  wide_loop_limit_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      (long_q != '0) && (wide_q != '0) |-> (32'(in_stages_q) <= WideLoopVectors))
  else $error("pra_engine: %0d vectors in the stages with a long and a wide one", in_stages_q);

  wide_count_a :
  assert property (@(posedge clk_i) disable iff (sva_off) wide_q <= in_stages_q)
  else $error("pra_engine: more wide vectors than vectors in the stages");

  // The wide count is taken from the vector at admission and given back with
  // the K of the context, so both must agree.
  vector_k_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      llr_take |-> (tok_out[Stages-1].k == tok_out[Stages-1].vec.k))
  else
    $error(
        "pra_engine: vector K %0d differs from the K %0d of its context",
        tok_out[Stages-1].vec.k,
        tok_out[Stages-1].k
    );

  // Every vector in the stages holds at most one context, and a vector
  // passing between stages holds none, so the contexts in use never exceed
  // the vectors in the stages.
  context_count_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      32'(contexts[0]) + 32'(contexts[1]) + 32'(contexts[2]) + 32'(contexts[3])
      <= 32'(in_stages_q))
  else $error("pra_engine: more stage contexts than vectors in the stages");

  record_has_vector_a :
  assert property (@(posedge clk_i) disable iff (sva_off) rec_valid |-> (in_stages_q != '0))
  else $error("pra_engine: LLR record without a vector in the stages");

  pending_bound_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      (32'(retry_pending) <= EventBacklog) && (32'(fallback_pending) <= EventBacklog))
  else $error("pra_engine: %0d retries and %0d fallbacks pending", retry_pending, fallback_pending);

  drop_fits_a :
  assert property (@(posedge clk_i) disable iff (sva_off) 32'(drop_sum) < (32'd1 << $bits(drop_q)))
  else $error("pra_engine: %0d drops in one cycle", drop_sum);

  layers_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      vec_valid_i |-> (vec_i.n_layers != '0) && (32'(vec_i.n_layers) <= Cfg.max_layers))
  else $error("pra_engine: vector with %0d layers", vec_i.n_layers);

  for (genvar s = 0; s < Stages; s++) begin : gen_tok_assert
    tok_in_stable_a :
    assert property (@(posedge clk_i) disable iff (sva_off)
        up_valid[s] && !tok_in_ready[s] |=> up_valid[s])
    else $error("pra_engine: token into stage %0d withdrawn", s);
  end
`endif

endmodule
