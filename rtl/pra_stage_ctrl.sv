// Attempt sequencer of one depth stage with four vector contexts.
module pra_stage_ctrl #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    parameter type tok_t = pra_engine_pkg::pra_token_t,
    parameter type ctx_req_t = pra_pkg::pra_ctx_req_t,
    parameter type ctx_rsp_t = pra_pkg::pra_ctx_rsp_t,
    parameter type stage_vec_t = pra_pkg::pra_stage_vec_t,
    parameter type sort_cfg_t = pra_pkg::pra_sort_cfg_t,
    parameter type surv_t = pra_pkg::pra_surv_t,
    parameter type path_t = pra_pkg::pra_path_t,
    localparam int unsigned Sorters = Cfg.ps_blocks,
    localparam int unsigned Contexts = Cfg.stage_contexts,
    localparam int unsigned CtxW = $clog2(Cfg.stage_contexts),
    localparam int unsigned ReportW = pra_extend_pkg::CountW
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          tok_valid_i,
    input  tok_t                                          tok_i,
    output logic                                          tok_ready_o,
    output logic                                          tok_valid_o,
    output tok_t                                          tok_o,
    input  logic                                          tok_ready_i,
    output logic                                          ctx_req_valid_o,
    output ctx_req_t                                      ctx_req_o,
    input  logic                                          ctx_req_ready_i,
    input  logic                                          ctx_rsp_valid_i,
    // Only the job, scalars, row and QAM order of the context are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_rsp_t                                      ctx_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [           Sorters-1:0]           sort_cfg_valid_o,
    output sort_cfg_t                                     sort_cfg_o,
    input  logic       [           Sorters-1:0]           sort_cfg_ready_i,
    output logic                                          stage_vec_valid_o,
    output stage_vec_t                                    stage_vec_o,
    input  logic                                          stage_vec_ready_i,
    output logic                                          fetch_valid_o,
    input  logic                                          fetch_ready_i,
    output logic                                          fetch_bank_o,
    output logic       [              CtxW-1:0]           fetch_vid_o,
    output logic       [       pra_pkg::KW-1:0]           fetch_k_o,
    input  path_t                                         best_i,
    output logic                                          root_valid_o,
    output surv_t                                         root_o,
    input  logic                                          root_ready_i,
    input  logic                                          surv_taken_i,
    input  logic       [              CtxW-1:0]           surv_taken_vid_i,
    input  logic                                          surv_taken_last_i,
    input  logic       [          Contexts-1:0]           pass_i,
    input  logic                                          report_valid_i,
    input  logic       [              CtxW-1:0]           report_vid_i,
    input  logic       [           ReportW-1:0]           report_children_i,
    output logic                                          close_valid_o,
    output logic       [              CtxW-1:0]           close_vid_o,
    input  logic       [                   1:0]           bank_readable_i,
    input  logic       [                   1:0]           bank_owned_i,
    input  logic       [                   1:0][CtxW-1:0] bank_owner_i,
    input  logic                                          nearest_valid_i,
    input  logic       [              CtxW-1:0]           nearest_vid_i,
    input  logic       [  pra_pkg::MetricW-1:0]           nearest_radius_i,
    input  logic       [  pra_pkg::MetricW-1:0]           nearest_step_i,
    input  logic                                          prev_readable_i,
    output logic                                          release_valid_o,
    output logic                                          release_bank_o,
    output logic                                          retry_o,
    output logic                                          fallback_o,
    output logic       [$clog2(Contexts+1)-1:0]           contexts_o
);

  import pra_pkg::*;
  import pra_engine_pkg::*;

  typedef enum logic [2:0] {
    CtxFree,
    CtxRead,
    CtxWait,
    CtxSetup,
    CtxReady,
    CtxRun,
    CtxClose,
    CtxDone
  } ctx_state_e;

  localparam logic [MetricW-1:0] MetricMax = '1;

  function automatic logic [MetricW-1:0] double_sat(logic [MetricW-1:0] value);
    return value[MetricW-1] ? MetricMax : {value[MetricW-2:0], 1'b0};
  endfunction

  // RESET RELEASE
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  // CONTEXT STATE
  // Contexts are taken in turn and leave in the same order, so the vectors
  // in the stage are head_q, head_q + 1, ... up to tail_q. Context c writes
  // output bank c mod 2.
  ctx_state_e [Contexts-1:0] state_q;
  ctx_state_e [Contexts-1:0] state_d;
  tok_t [Contexts-1:0] tok_q;
  pra_qam_e [Contexts-1:0] qam_q;
  pra_cplx_l_t [Contexts-1:0][MaxLayers-1:0] row_q;
  path_t [Contexts-1:0] best_q;  // fallback survivor
  logic [Contexts-1:0][1:0] attempt_q;  // 0 first, 1 retry, 2 fallback
  logic [Contexts-1:0] started_q;  // first attempt started
  logic [Contexts-1:0] passed_q;  // current attempt passed a point
  logic [Contexts-1:0] fetched_q;  // current attempt sent its last survivor
  logic [Contexts-1:0] released_q;
  logic [Contexts-1:0] near_seen_q;
  logic [Contexts-1:0] copy_q;
  logic [Contexts-1:0] close_sent_q;
  logic [CtxW-1:0] head_q;
  logic [CtxW-1:0] tail_q;
  logic stream_q;  // an attempt is still sending survivors
  logic lock_q;  // a start offer waits for its handshake
  logic [CtxW-1:0] lock_ctx_q;

  // Age rank: 0 for the oldest vector of the stage
  function automatic logic [CtxW-1:0] rank(logic [CtxW-1:0] ctx, logic [CtxW-1:0] head);
    return ctx - head;
  endfunction

  logic [Contexts-1:0] busy;
  logic [Contexts-1:0] is_root;
  logic [Contexts-1:0] owns_bank;
  logic [Contexts-1:0] waits_bank;
  logic [Contexts-1:0] again;  // retry or fallback waiting to start
  logic [Contexts-1:0] report_hit;
  logic [Contexts-1:0] good_report;
  logic [Contexts-1:0] empty_report;

  for (genvar c = 0; c < Contexts; c++) begin : gen_ctx_flags
    localparam int unsigned Bank = c % 2;
    assign busy[c] = (state_q[c] != CtxFree);
    assign is_root[c] = (tok_q[c].depth == '0);
    assign owns_bank[c] = bank_owned_i[Bank] && (bank_owner_i[Bank] == CtxW'(c));
    assign waits_bank[c] = busy[c] && started_q[c] && !owns_bank[c];
    assign again[c] = started_q[c] && ((state_q[c] == CtxSetup) || (state_q[c] == CtxReady));
    assign report_hit[c] = report_valid_i && (report_vid_i == CtxW'(c)) && (state_q[c] == CtxRun);
    assign good_report[c] = report_hit[c] && (report_children_i != '0);
    assign empty_report[c] = report_hit[c] && (report_children_i == '0);
  end

  // TOKEN INTAKE
  // One context reads the shared context port at a time.
  logic reading;
  logic take;

  always_comb begin
    reading = 1'b0;
    for (int c = 0; c < int'(Contexts); c++) begin
      if (state_q[c] == CtxRead || state_q[c] == CtxWait) begin
        reading = 1'b1;
      end
    end
  end

  assign tok_ready_o = open_q && (state_q[tail_q] == CtxFree) && !reading;
  assign take = tok_valid_i && tok_ready_o;

  // CONTEXT REQUEST
  logic [CtxW-1:0] read_ctx;

  always_comb begin
    read_ctx = '0;
    for (int c = 0; c < int'(Contexts); c++) begin
      if (state_q[c] == CtxRead || state_q[c] == CtxWait) begin
        read_ctx = CtxW'(c);
      end
    end
  end

  assign ctx_req_valid_o = (state_q[read_ctx] == CtxRead);
  assign ctx_req_o.slot  = tok_q[read_ctx].vec.slot;
  assign ctx_req_o.depth = tok_q[read_ctx].depth[LayerIdxW-1:0];

  // SET-UP OF AN ATTEMPT
  // The oldest context in set-up sends its stage vector, so the tables are
  // formed while older vectors still run. A vector on offer is held until
  // taken, even when an older context enters set-up for a retry meanwhile,
  // because pra_extend requires a stable stage vector.
  logic setup_oldest_any;
  logic [CtxW-1:0] setup_oldest;
  logic setup_lock_q;
  logic [CtxW-1:0] setup_lock_ctx_q;
  logic setup_any;
  logic [CtxW-1:0] setup_ctx;

  always_comb begin
    setup_oldest_any = 1'b0;
    setup_oldest = '0;
    for (int r = int'(Contexts) - 1; r >= 0; r--) begin
      if (state_q[CtxW'(r)+head_q] == CtxSetup) begin
        setup_oldest_any = 1'b1;
        setup_oldest = CtxW'(r) + head_q;
      end
    end
  end

  assign setup_any = setup_lock_q || setup_oldest_any;
  assign setup_ctx = setup_lock_q ? setup_lock_ctx_q : setup_oldest;

  logic setup_done;
  logic [LayerIdxW-1:0] setup_depth;

  assign stage_vec_valid_o = setup_any;
  assign setup_done = stage_vec_valid_o && stage_vec_ready_i;
  assign setup_depth = tok_q[setup_ctx].depth[LayerIdxW-1:0];

  always_comb begin
    stage_vec_o.vid = setup_ctx;
    stage_vec_o.root = is_root[setup_ctx];
    stage_vec_o.nearest = tok_q[setup_ctx].nearest;
    stage_vec_o.depth = setup_depth;
    stage_vec_o.qam = qam_q[setup_ctx];
    stage_vec_o.zt = tok_q[setup_ctx].vec.z[setup_depth];
    stage_vec_o.row = row_q[setup_ctx];
    stage_vec_o.radius = tok_q[setup_ctx].radius;
  end

  // START RULE
  // A retry or fallback goes first, oldest first. A first attempt starts in
  // stage order, and only when no started vector waits for its own bank and
  // the earlier vector on the same bank has passed a point and sent its last
  // survivor.
  logic again_any;
  logic [CtxW-1:0] again_ctx;
  logic first_any;
  logic [CtxW-1:0] first_ctx;
  logic [CtxW-1:0] pair_ctx;
  logic pair_clear;
  logic first_ok;
  logic select_any;
  logic [CtxW-1:0] select_ctx;
  logic start_go;
  logic [CtxW-1:0] start_ctx;
  logic start_inject;
  logic start_done;

  always_comb begin
    again_any = 1'b0;
    again_ctx = '0;
    first_any = 1'b0;
    first_ctx = '0;
    for (int r = int'(Contexts) - 1; r >= 0; r--) begin
      if (again[CtxW'(r)+head_q] && (state_q[CtxW'(r)+head_q] == CtxReady)) begin
        again_any = 1'b1;
        again_ctx = CtxW'(r) + head_q;
      end
      if (busy[CtxW'(r)+head_q] && !started_q[CtxW'(r)+head_q]) begin
        first_any = 1'b1;
        first_ctx = CtxW'(r) + head_q;
      end
    end
  end

  assign pair_ctx = first_ctx ^ CtxW'(2);
  assign pair_clear = !busy[pair_ctx] || (rank(
      pair_ctx, head_q
  ) > rank(
      first_ctx, head_q
  )) || (passed_q[pair_ctx] && fetched_q[pair_ctx]);
  assign first_ok = first_any && (state_q[first_ctx] == CtxReady) && (waits_bank == '0)
      && pair_clear && !(|again);

  always_comb begin
    select_any = 1'b0;
    select_ctx = '0;
    if (!stream_q && again_any) begin
      select_any = 1'b1;
      select_ctx = again_ctx;
    end else if (!stream_q && first_ok) begin
      select_any = 1'b1;
      select_ctx = first_ctx;
    end
  end

  assign start_go = lock_q || select_any;
  assign start_ctx = lock_q ? lock_ctx_q : select_ctx;
  assign start_inject = is_root[start_ctx] || (attempt_q[start_ctx] == 2'd2);

  // The sorter configuration goes out with the start, so configurations of
  // first attempts reach the sorters in stage order and the owner and next
  // owner of a bank follow it. The attempt starts once every sorter has it.
  logic [Sorters-1:0] cfg_done_q;
  logic [Sorters-1:0] cfg_accept;
  logic cfg_all;
  logic start_nearest;

  assign sort_cfg_valid_o = start_go ? ~cfg_done_q : '0;
  assign cfg_accept = sort_cfg_valid_o & sort_cfg_ready_i;
  assign cfg_all = &(cfg_done_q | cfg_accept);
  assign start_nearest = tok_q[start_ctx].nearest;

  always_comb begin
    sort_cfg_o.vid = start_ctx;
    sort_cfg_o.nearest = start_nearest;
    sort_cfg_o.radius = start_nearest ? tok_q[start_ctx].radius0 : tok_q[start_ctx].radius;
    sort_cfg_o.seg_step = tok_q[start_ctx].seg_step;
    sort_cfg_o.segments = tok_q[start_ctx].segments;
  end

  assign fetch_valid_o = start_go && !start_inject && cfg_all;
  assign fetch_bank_o = tok_q[start_ctx].bank;
  assign fetch_vid_o = start_ctx;
  assign fetch_k_o = tok_q[start_ctx].k;

  // A root survivor, or the copied best path of a fallback
  assign root_valid_o = start_go && start_inject && cfg_all;
  assign root_o.path = is_root[start_ctx] ? '0 : best_q[start_ctx];
  assign root_o.vid = start_ctx;
  assign root_o.last = 1'b1;

  assign start_done = (fetch_valid_o && fetch_ready_i) || (root_valid_o && root_ready_i);

  // CLOSE AND INPUT RELEASE
  logic close_any;
  logic [CtxW-1:0] close_ctx;
  logic release_any;
  logic [CtxW-1:0] release_ctx;
  logic [Contexts-1:0] release_want;

  always_comb begin
    close_any   = 1'b0;
    close_ctx   = '0;
    release_any = 1'b0;
    release_ctx = '0;
    for (int c = 0; c < int'(Contexts); c++) begin
      release_want[c] = ((state_q[c] == CtxRun) || (state_q[c] == CtxClose)
          || (state_q[c] == CtxDone)) && passed_q[c] && fetched_q[c] && !released_q[c]
          && !is_root[c];
    end
    for (int r = int'(Contexts) - 1; r >= 0; r--) begin
      if ((state_q[CtxW'(r)+head_q] == CtxClose) && !close_sent_q[CtxW'(r)+head_q]) begin
        close_any = 1'b1;
        close_ctx = CtxW'(r) + head_q;
      end
      if (release_want[CtxW'(r)+head_q]) begin
        release_any = 1'b1;
        release_ctx = CtxW'(r) + head_q;
      end
    end
  end

  assign close_valid_o = close_any;
  assign close_vid_o = close_ctx;
  assign release_valid_o = release_any;
  assign release_bank_o = tok_q[release_ctx].bank;

  // TOKEN OUT
  assign tok_valid_o = (state_q[head_q] == CtxDone);

  always_comb begin
    tok_o = tok_q[head_q];
    tok_o.depth = tok_q[head_q].depth + 1'b1;
    tok_o.bank = head_q[0];
  end

  // STATE UPDATE
  logic [Contexts-1:0] retry_now;
  logic [Contexts-1:0] fallback_now;
  logic [Contexts-1:0] closed;

  always_comb begin
    state_d = state_q;
    retry_now = '0;
    fallback_now = '0;
    for (int v = 0; v < int'(Contexts); v++) begin
      closed[v] = close_sent_q[v] && bank_readable_i[v%2] && owns_bank[v]
          && (!tok_q[v].nearest || near_seen_q[v]);
      unique case (state_q[v])
        CtxFree: begin
          if (take && (tail_q == CtxW'(v))) begin
            state_d[v] = CtxRead;
          end
        end
        CtxRead: begin
          if (ctx_req_ready_i) begin
            state_d[v] = CtxWait;
          end
        end
        CtxWait: begin
          if (ctx_rsp_valid_i) begin
            state_d[v] = CtxSetup;
          end
        end
        CtxSetup: begin
          if (setup_done && (setup_ctx == CtxW'(v))) begin
            state_d[v] = CtxReady;
          end
        end
        CtxReady: begin
          if (start_done && (start_ctx == CtxW'(v))) begin
            state_d[v] = CtxRun;
          end
        end
        CtxRun: begin
          if (good_report[v]) begin
            state_d[v] = CtxClose;
          end else if (empty_report[v]) begin
            state_d[v] = CtxSetup;
            if (attempt_q[v] == 2'd0 && !tok_q[v].nearest) begin
              retry_now[v] = 1'b1;
            end else begin
              fallback_now[v] = 1'b1;
            end
          end
        end
        CtxClose: begin
          if (closed[v]) begin
            state_d[v] = CtxDone;
          end
        end
        CtxDone: begin
          if (tok_valid_o && tok_ready_i && (head_q == CtxW'(v))) begin
            state_d[v] = CtxFree;
          end
        end
        default: state_d[v] = CtxFree;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < int'(Contexts); c++) begin
        state_q[c] <= CtxFree;
      end
      head_q <= '0;
      tail_q <= '0;
      stream_q <= 1'b0;
      lock_q <= 1'b0;
      lock_ctx_q <= '0;
      setup_lock_q <= 1'b0;
      setup_lock_ctx_q <= '0;
      attempt_q <= '0;
      started_q <= '0;
      passed_q <= '0;
      fetched_q <= '0;
      released_q <= '0;
      near_seen_q <= '0;
      copy_q <= '0;
      close_sent_q <= '0;
      cfg_done_q <= '0;
    end else begin
      state_q <= state_d;
      if (take) begin
        tail_q <= tail_q + 1'b1;
      end
      if (tok_valid_o && tok_ready_i) begin
        head_q <= head_q + 1'b1;
      end

      lock_q <= start_go && !start_done;
      setup_lock_q <= setup_any && !setup_done;
      if (setup_any) begin
        setup_lock_ctx_q <= setup_ctx;
      end
      if (start_done) begin
        cfg_done_q <= '0;
      end else if (start_go) begin
        cfg_done_q <= cfg_done_q | cfg_accept;
      end
      if (start_go) begin
        lock_ctx_q <= start_ctx;
      end
      if (start_done) begin
        stream_q <= 1'b1;
      end
      if (surv_taken_i && surv_taken_last_i) begin
        stream_q <= 1'b0;
      end

      for (int c = 0; c < int'(Contexts); c++) begin
        copy_q[c] <= 1'b0;
        if (take && (tail_q == CtxW'(c))) begin
          attempt_q[c] <= 2'd0;
          started_q[c] <= 1'b0;
          released_q[c] <= 1'b0;
          close_sent_q[c] <= 1'b0;
        end

        // An injected survivor is taken in the start cycle, and it is the last
        if (start_done && (start_ctx == CtxW'(c))) begin
          started_q[c] <= 1'b1;
          passed_q[c] <= 1'b0;
          fetched_q[c] <= start_inject;
          near_seen_q[c] <= 1'b0;
        end else begin
          if (pass_i[c] && (state_q[c] == CtxRun)) begin
            passed_q[c] <= 1'b1;
          end
          if (surv_taken_i && surv_taken_last_i && (surv_taken_vid_i == CtxW'(c))) begin
            fetched_q[c] <= 1'b1;
            copy_q[c] <= !is_root[c] && (attempt_q[c] != 2'd2);
          end
          if (nearest_valid_i && (nearest_vid_i == CtxW'(c))) begin
            near_seen_q[c] <= 1'b1;
          end
        end

        if (retry_now[c] || fallback_now[c]) begin
          attempt_q[c] <= attempt_q[c] + 2'd1;
        end
        if (release_any && (release_ctx == CtxW'(c))) begin
          released_q[c] <= 1'b1;
        end
        if (close_any && (close_ctx == CtxW'(c))) begin
          close_sent_q[c] <= 1'b1;
        end
      end
    end
  end

  // CONTEXT PAYLOAD
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < int'(Contexts); c++) begin
      if (take && (tail_q == CtxW'(c))) begin
        tok_q[c] <= tok_i;
      end

      if (ctx_rsp_valid_i && (state_q[c] == CtxWait)) begin
        row_q[c] <= ctx_rsp_i.row;
        qam_q[c] <= ctx_rsp_i.qam;
        if (tok_q[c].depth == '0) begin
          tok_q[c].radius <= ctx_rsp_i.grp.radius;
          tok_q[c].seg_step <= ctx_rsp_i.grp.seg_step;
          tok_q[c].radius0 <= ctx_rsp_i.grp.radius;
          tok_q[c].k <= ctx_rsp_i.grp.job.k;
          tok_q[c].segments <= ctx_rsp_i.grp.job.segments;
        end
      end

      // The fetch updates its best path with the last survivor, so the copy
      // is taken one cycle later.
      if (copy_q[c]) begin
        best_q[c] <= best_i;
      end

      if (retry_now[c]) begin
        tok_q[c].radius   <= double_sat(tok_q[c].radius);
        tok_q[c].seg_step <= double_sat(tok_q[c].seg_step);
        tok_q[c].attempts <= tok_q[c].attempts + 1'b1;
      end
      if (fallback_now[c]) begin
        tok_q[c].nearest  <= 1'b1;
        tok_q[c].attempts <= tok_q[c].attempts + 1'b1;
      end
      if (nearest_valid_i && (nearest_vid_i == CtxW'(c))) begin
        tok_q[c].radius   <= nearest_radius_i;
        tok_q[c].seg_step <= nearest_step_i;
      end
    end
  end

  // EVENTS AND OCCUPANCY
  assign retry_o = |retry_now;
  assign fallback_o = |fallback_now;

  always_comb begin
    contexts_o = '0;
    for (int c = 0; c < int'(Contexts); c++) begin
      contexts_o = contexts_o + ($bits(contexts_o))'(busy[c]);
    end
  end

  // CONFIGURATION CHECK
  // The context ring wraps at 2^CtxW, and the vid fields of the stage
  // payloads are StageCtxW bits wide.
  if (Contexts != (1 << StageCtxW)) begin : gen_contexts_check
    $fatal(1, "pra_stage_ctrl: %0d stage contexts for %0d vid bits", Contexts, StageCtxW);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic sva_off;
  assign sva_off = !rst_ni;

  logic [2:0] waiting_count;

  always_comb begin
    waiting_count = '0;
    for (int c = 0; c < int'(Contexts); c++) begin
      waiting_count = waiting_count + 3'(waits_bank[c] && (state_q[c] != CtxFree));
    end
  end

  // Cycles since each context's attempt started, saturating. The engine
  // sizes its event counters on two reports of one vector being at least
  // the PC block's depth apart.
  localparam int unsigned ReportGap = pra_extend_pkg::PcStages;
  logic [Contexts-1:0][7:0] since_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_start_q <= '0;
    end else begin
      for (int c = 0; c < int'(Contexts); c++) begin
        if (start_done && (start_ctx == CtxW'(c))) begin
          since_start_q[c] <= '0;
        end else if (since_start_q[c] != '1) begin
          since_start_q[c] <= since_start_q[c] + 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < Contexts; c++) begin : gen_report_gap
    report_gap_a :
    assert property (@(posedge clk_i) disable iff (sva_off)
        report_hit[c] |-> (32'(since_start_q[c]) >= ReportGap))
    else
      $error(
          "pra_stage_ctrl: report of context %0d %0d cycles after its start", c, since_start_q[c]
      );
  end

  stage_vec_stable_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      stage_vec_valid_o && !stage_vec_ready_i |=> stage_vec_valid_o && $stable(
      stage_vec_o
  ))
  else $error("pra_stage_ctrl: stage vector changed while on offer");

  tok_out_stable_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      tok_valid_o && !tok_ready_i |=> tok_valid_o && $stable(
      tok_o
  ))
  else $error("pra_stage_ctrl: token changed while stalled");

  contexts_in_turn_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      take |-> (state_q[tail_q] == CtxFree) && (busy == '0 || tail_q != head_q))
  else $error("pra_stage_ctrl: context %0d taken out of turn", tail_q);

  one_waiting_vector_a :
  assert property (@(posedge clk_i) disable iff (sva_off) waiting_count <= 3'd1)
  else $error("pra_stage_ctrl: %0d started vectors wait for their banks", waiting_count);

  first_start_rule_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      start_done && !started_q[start_ctx] |->
      (waits_bank == '0) && !(|again) && (rank(
      start_ctx, head_q
  ) == rank(
      first_ctx, head_q
  )))
  else $error("pra_stage_ctrl: first attempt of context %0d against the start rule", start_ctx);

  input_readable_a :
  assert property (@(posedge clk_i) disable iff (sva_off) fetch_valid_o |-> prev_readable_i)
  else $error("pra_stage_ctrl: fetch start on a bank that is not readable");

  release_once_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      release_valid_o |-> passed_q[release_ctx] && fetched_q[release_ctx]
      && !released_q[release_ctx])
  else $error("pra_stage_ctrl: input bank of context %0d released early", release_ctx);

  fallback_has_best_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      root_valid_o && !is_root[start_ctx] |-> !copy_q[start_ctx])
  else $error("pra_stage_ctrl: fallback before its best path was copied");

  nearest_single_child_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      report_valid_i && (state_q[report_vid_i] == CtxRun) && tok_q[report_vid_i].nearest
      |-> (report_children_i == ReportW'(1)))
  else $error("pra_stage_ctrl: nearest-point attempt without exactly one child");

  no_third_attempt_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      report_valid_i |-> (attempt_q[report_vid_i] != 2'd3))
  else $error("pra_stage_ctrl: more than three attempts");

  report_expected_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      report_valid_i |-> (state_q[report_vid_i] == CtxRun))
  else $error("pra_stage_ctrl: attempt report for context %0d not running", report_vid_i);

  // The sorters take a configuration only while no beat of its context is
  // in flight, and an attempt always starts after its context has drained.
  sort_cfg_ready_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      (sort_cfg_valid_o & ~sort_cfg_ready_i) == '0)
  else $error("pra_stage_ctrl: sorter not ready for a configuration");
`endif

endmodule
