// Attempt sequencer of one depth stage, holding up to two overlapped vectors.
module pra_stage_ctrl #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    parameter type tok_t = pra_engine_pkg::pra_token_t,
    parameter type ctx_req_t = pra_pkg::pra_ctx_req_t,
    parameter type ctx_rsp_t = pra_pkg::pra_ctx_rsp_t,
    parameter type stage_vec_t = pra_pkg::pra_stage_vec_t,
    parameter type sort_cfg_t = pra_pkg::pra_sort_cfg_t,
    parameter type surv_t = pra_pkg::pra_surv_t,
    localparam int unsigned Sorters = Cfg.ps_blocks,
    localparam int unsigned ReportW = pra_extend_pkg::CountW
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              tok_valid_i,
    input  tok_t                              tok_i,
    output logic                              tok_ready_o,
    output logic                              tok_valid_o,
    output tok_t                              tok_o,
    input  logic                              tok_ready_i,
    output logic                              ctx_req_valid_o,
    output ctx_req_t                          ctx_req_o,
    input  logic                              ctx_req_ready_i,
    input  logic                              ctx_rsp_valid_i,
    // Only the job, scalars, row and QAM order of the context are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_rsp_t                          ctx_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [         Sorters-1:0] sort_cfg_valid_o,
    output sort_cfg_t                         sort_cfg_o,
    input  logic       [         Sorters-1:0] sort_cfg_ready_i,
    output logic                              stage_vec_valid_o,
    output stage_vec_t                        stage_vec_o,
    input  logic                              stage_vec_ready_i,
    output logic                              fetch_valid_o,
    input  logic                              fetch_ready_i,
    output logic                              fetch_bank_o,
    output logic                              fetch_vid_o,
    output logic       [     pra_pkg::KW-1:0] fetch_k_o,
    output logic                              fetch_best_only_o,
    output logic                              root_valid_o,
    output surv_t                             root_o,
    input  logic                              root_ready_i,
    input  logic                              surv_taken_i,
    input  logic                              surv_taken_vid_i,
    input  logic                              surv_taken_last_i,
    input  logic                              report_valid_i,
    input  logic                              report_vid_i,
    input  logic       [         ReportW-1:0] report_children_i,
    output logic                              close_valid_o,
    output logic                              close_vid_o,
    input  logic       [                 1:0] bank_open_i,
    input  logic       [                 1:0] bank_closed_i,
    input  logic                              nearest_valid_i,
    input  logic                              nearest_vid_i,
    input  logic       [pra_pkg::MetricW-1:0] nearest_radius_i,
    input  logic       [pra_pkg::MetricW-1:0] nearest_step_i,
    output logic                              release_valid_o,
    output logic                              release_bank_o,
    output logic                              retry_o,
    output logic                              fallback_o
);

  import pra_pkg::*;
  import pra_engine_pkg::*;

  typedef enum logic [3:0] {
    EntryIdle,
    EntryCtxReq,
    EntryCtxWait,
    EntryHold,
    EntrySetup,
    EntryStart,
    EntryRun,
    EntryClose,
    EntryOut
  } entry_state_e;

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

  // ENTRY STATE
  // Entry v holds the vector whose output bank pair slot (vid) is v.
  entry_state_e [1:0] state_q;
  entry_state_e [1:0] state_d;
  tok_t [1:0] tok_q;
  logic [1:0][1:0] attempt_q;  // 0 first, 1 retry, 2 fallback
  logic [1:0] child_q;  // the current attempt has a stored child
  logic [1:0] fetched_q;  // the current attempt has sent its last survivor
  logic [1:0] released_q;
  logic [1:0] near_seen_q;  // nearest-mode radius taken from the sorter
  logic [1:0][Sorters-1:0] cfg_done_q;
  logic [1:0] vec_sent_q;
  pra_qam_e [1:0] qam_q;
  pra_cplx_l_t [1:0][MaxLayers-1:0] row_q;
  logic next_vid_q;  // vid of the next token taken
  logic older_q;  // vid of the older vector when both are held

  logic take;
  logic [1:0] committed;  // the other vid may start its attempt
  logic [1:0] may_start;
  logic [1:0] may_setup;
  logic [1:0] is_root;
  logic [1:0] empty_report;
  logic [1:0] good_report;
  logic [1:0] report_hit;
  logic [1:0] release_want;
  logic [1:0] release_grant;
  logic [1:0] out_allowed;
  logic [1:0] fetch_go;
  logic [1:0] root_go;

  for (genvar v = 0; v < 2; v++) begin : gen_entry_flags
    assign is_root[v] = (tok_q[v].depth == '0);
    assign committed[v] = (state_q[v] == EntryIdle) || (state_q[v] == EntryClose)
        || (state_q[v] == EntryOut) || ((state_q[v] == EntryRun) && child_q[v] && fetched_q[v]);
    assign report_hit[v] = report_valid_i && (report_vid_i == 1'(v)) && (state_q[v] == EntryRun);
    assign empty_report[v] = report_hit[v] && (report_children_i == '0);
    assign good_report[v] = report_hit[v] && (report_children_i != '0);
    assign release_want[v] = (state_q[v] == EntryRun || state_q[v] == EntryClose
        || state_q[v] == EntryOut) && child_q[v] && fetched_q[v] && !released_q[v] && !is_root[v];
    assign out_allowed[v] = (state_q[v] == EntryOut)
        && ((older_q == 1'(v)) || (state_q[1-v] == EntryIdle));
    assign may_start[v] = (older_q == 1'(v)) || committed[1-v];
    assign may_setup[v] = (state_q[1-v] != EntrySetup)
        && ((state_q[1-v] != EntryHold) || (older_q == 1'(v)));
    assign fetch_go[v] = (state_q[v] == EntryStart) && !is_root[v] && may_start[v];
    assign root_go[v] = (state_q[v] == EntryStart) && is_root[v] && may_start[v];
  end

  // TOKEN INTAKE
  // A new vector reads its context and sets up while the other vid runs, but
  // starts its attempt only once the other vector has a stored child and has
  // sent its last survivor.
  assign tok_ready_o = open_q && (state_q[next_vid_q] == EntryIdle)
      && (state_q[!next_vid_q] != EntryCtxReq) && (state_q[!next_vid_q] != EntryCtxWait);
  assign take = tok_valid_i && tok_ready_o;

  // CONTEXT REQUEST
  logic ctx_vid;
  logic ctx_wait_vid;

  always_comb begin
    ctx_vid = 1'b0;
    ctx_wait_vid = 1'b0;
    for (int v = 0; v < 2; v++) begin
      if (state_q[v] == EntryCtxReq) begin
        ctx_vid = 1'(v);
      end
      if (state_q[v] == EntryCtxWait) begin
        ctx_wait_vid = 1'(v);
      end
    end
  end

  assign ctx_req_valid_o = (state_q[ctx_vid] == EntryCtxReq);
  assign ctx_req_o.slot  = tok_q[ctx_vid].vec.slot;
  assign ctx_req_o.depth = tok_q[ctx_vid].depth[LayerIdxW-1:0];

  // SETUP OF AN ATTEMPT
  logic setup_vid;
  logic start_vid;

  // The older vector has the start port when both wait there.
  always_comb begin
    setup_vid = (state_q[1] == EntrySetup);
    start_vid = older_q;
    if (state_q[older_q] != EntryStart) begin
      start_vid = !older_q;
    end
  end

  logic in_setup;
  logic [Sorters-1:0] cfg_accept;
  logic vec_accept;
  logic setup_done;

  assign in_setup = (state_q[setup_vid] == EntrySetup);
  assign sort_cfg_valid_o = in_setup ? ~cfg_done_q[setup_vid] : '0;
  assign cfg_accept = sort_cfg_valid_o & sort_cfg_ready_i;
  assign stage_vec_valid_o = in_setup && !vec_sent_q[setup_vid];
  assign vec_accept = stage_vec_valid_o && stage_vec_ready_i;
  assign setup_done = in_setup && (&(cfg_done_q[setup_vid] | cfg_accept))
      && (vec_sent_q[setup_vid] || vec_accept);

  logic setup_nearest;
  logic [LayerIdxW-1:0] setup_depth;

  assign setup_nearest = tok_q[setup_vid].nearest || (attempt_q[setup_vid] == 2'd2);
  assign setup_depth   = tok_q[setup_vid].depth[LayerIdxW-1:0];

  always_comb begin
    sort_cfg_o.vid = setup_vid;
    sort_cfg_o.nearest = setup_nearest;
    sort_cfg_o.radius = setup_nearest ? tok_q[setup_vid].radius0 : tok_q[setup_vid].radius;
    sort_cfg_o.seg_step = tok_q[setup_vid].seg_step;
    sort_cfg_o.segments = tok_q[setup_vid].segments;

    stage_vec_o.vid = setup_vid;
    stage_vec_o.root = (tok_q[setup_vid].depth == '0);
    stage_vec_o.nearest = setup_nearest;
    stage_vec_o.depth = setup_depth;
    stage_vec_o.qam = qam_q[setup_vid];
    stage_vec_o.zt = tok_q[setup_vid].vec.z[setup_depth];
    stage_vec_o.row = row_q[setup_vid];
    stage_vec_o.radius = tok_q[setup_vid].radius;
  end

  // ATTEMPT START
  assign fetch_valid_o = fetch_go[start_vid];
  assign fetch_bank_o = tok_q[start_vid].bank;
  assign fetch_vid_o = start_vid;
  assign fetch_k_o = tok_q[start_vid].k;
  assign fetch_best_only_o = (attempt_q[start_vid] == 2'd2);

  assign root_valid_o = root_go[start_vid];
  assign root_o.path.metric = '0;
  assign root_o.path.sym = '0;
  assign root_o.vid = start_vid;
  assign root_o.last = 1'b1;

  logic start_done;
  assign start_done = (fetch_valid_o && fetch_ready_i) || (root_valid_o && root_ready_i);

  // CLOSE AND INPUT RELEASE
  logic close_vid;
  logic [1:0] close_sent_q;

  always_comb begin
    close_vid = older_q;
    if (state_q[older_q] != EntryClose || close_sent_q[older_q]) begin
      close_vid = !older_q;
    end
  end


  assign close_valid_o = (state_q[close_vid] == EntryClose) && !close_sent_q[close_vid];
  assign close_vid_o   = close_vid;

  always_comb begin
    release_grant = '0;
    if (release_want[older_q]) begin
      release_grant[older_q] = 1'b1;
    end else if (release_want[!older_q]) begin
      release_grant[!older_q] = 1'b1;
    end
  end

  assign release_valid_o = |release_grant;
  assign release_bank_o  = release_grant[1] ? tok_q[1].bank : tok_q[0].bank;

  // TOKEN OUT
  logic out_vid;
  assign out_vid = out_allowed[1] ? 1'b1 : 1'b0;
  assign tok_valid_o = out_allowed[out_vid];

  always_comb begin
    tok_o = tok_q[out_vid];
    tok_o.depth = tok_q[out_vid].depth + 1'b1;
    tok_o.bank = out_vid;
  end

  // STATE UPDATE
  logic [1:0] retry_now;
  logic [1:0] fallback_now;

  always_comb begin
    state_d = state_q;
    retry_now = '0;
    fallback_now = '0;
    for (int v = 0; v < 2; v++) begin
      unique case (state_q[v])
        EntryIdle: begin
          if (take && (next_vid_q == 1'(v))) begin
            state_d[v] = EntryCtxReq;
          end
        end
        EntryCtxReq: begin
          if (ctx_req_ready_i && (ctx_vid == 1'(v))) begin
            state_d[v] = EntryCtxWait;
          end
        end
        EntryCtxWait: begin
          if (ctx_rsp_valid_i && (ctx_wait_vid == 1'(v))) begin
            state_d[v] = EntryHold;
          end
        end
        EntryHold: begin
          if (may_setup[v]) begin
            state_d[v] = EntrySetup;
          end
        end
        EntrySetup: begin
          if (setup_done && (setup_vid == 1'(v))) begin
            state_d[v] = EntryStart;
          end
        end
        EntryStart: begin
          if (start_done && (start_vid == 1'(v))) begin
            state_d[v] = EntryRun;
          end
        end
        EntryRun: begin
          if (good_report[v]) begin
            state_d[v] = EntryClose;
          end else if (empty_report[v]) begin
            state_d[v] = EntryHold;
            if (attempt_q[v] == 2'd0 && !tok_q[v].nearest) begin
              retry_now[v] = 1'b1;
            end else begin
              fallback_now[v] = 1'b1;
            end
          end
        end
        EntryClose: begin
          // The token leaves only once the bank is closed, so a later vector
          // of this vid never sees the old bank as open.
          if (close_sent_q[v] && bank_closed_i[v]
              && (!(tok_q[v].nearest || attempt_q[v] == 2'd2) || near_seen_q[v])) begin
            state_d[v] = EntryOut;
          end
        end
        EntryOut: begin
          if (tok_valid_o && tok_ready_i && (out_vid == 1'(v))) begin
            state_d[v] = EntryIdle;
          end
        end
        default: state_d[v] = EntryIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {EntryIdle, EntryIdle};
      next_vid_q <= 1'b0;
      older_q <= 1'b0;
      attempt_q <= '0;
      child_q <= '0;
      fetched_q <= '0;
      released_q <= '0;
      near_seen_q <= '0;
      cfg_done_q <= '0;
      vec_sent_q <= '0;
      close_sent_q <= '0;
    end else begin
      state_q <= state_d;
      if (take) begin
        next_vid_q <= !next_vid_q;
        if (state_q[!next_vid_q] == EntryIdle) begin
          older_q <= next_vid_q;
        end
      end
      if (tok_valid_o && tok_ready_i) begin
        older_q <= !out_vid;
      end

      for (int v = 0; v < 2; v++) begin
        if (take && (next_vid_q == 1'(v))) begin
          attempt_q[v] <= 2'd0;
          released_q[v] <= 1'b0;
          near_seen_q[v] <= 1'b0;
          close_sent_q[v] <= 1'b0;
        end

        // Per-attempt flags restart with every setup.
        if (state_q[v] == EntrySetup && state_d[v] == EntryStart) begin
          cfg_done_q[v] <= '0;
          vec_sent_q[v] <= 1'b0;
          child_q[v] <= 1'b0;
          fetched_q[v] <= 1'b0;
        end else if (state_q[v] == EntrySetup && setup_vid == 1'(v)) begin
          cfg_done_q[v] <= cfg_done_q[v] | cfg_accept;
          if (vec_accept) begin
            vec_sent_q[v] <= 1'b1;
          end
        end

        if (state_q[v] == EntryRun || state_q[v] == EntryClose) begin
          if (bank_open_i[v]) begin
            child_q[v] <= 1'b1;
          end
        end
        if ((state_q[v] == EntryStart || state_q[v] == EntryRun) && surv_taken_i
            && surv_taken_last_i
            && (surv_taken_vid_i == 1'(v))) begin
          fetched_q[v] <= 1'b1;
        end
        if (retry_now[v] || fallback_now[v]) begin
          attempt_q[v] <= attempt_q[v] + 2'd1;
        end
        if (release_grant[v]) begin
          released_q[v] <= 1'b1;
        end
        if (close_valid_o && (close_vid == 1'(v))) begin
          close_sent_q[v] <= 1'b1;
        end
        if (nearest_valid_i && (nearest_vid_i == 1'(v))) begin
          near_seen_q[v] <= 1'b1;
        end
      end
    end
  end

  // TOKEN PAYLOAD
  always_ff @(posedge clk_i) begin
    for (int v = 0; v < 2; v++) begin
      if (take && (next_vid_q == 1'(v))) begin
        tok_q[v] <= tok_i;
      end

      if (ctx_rsp_valid_i && (ctx_wait_vid == 1'(v)) && (state_q[v] == EntryCtxWait)) begin
        row_q[v] <= ctx_rsp_i.row;
        qam_q[v] <= ctx_rsp_i.qam;
        if (tok_q[v].depth == '0) begin
          tok_q[v].radius <= ctx_rsp_i.grp.radius;
          tok_q[v].seg_step <= ctx_rsp_i.grp.seg_step;
          tok_q[v].radius0 <= ctx_rsp_i.grp.radius;
          tok_q[v].k <= ctx_rsp_i.grp.job.k;
          tok_q[v].segments <= ctx_rsp_i.grp.job.segments;
        end
      end

      if (retry_now[v]) begin
        tok_q[v].radius   <= double_sat(tok_q[v].radius);
        tok_q[v].seg_step <= double_sat(tok_q[v].seg_step);
        tok_q[v].attempts <= tok_q[v].attempts + 1'b1;
      end
      if (fallback_now[v]) begin
        tok_q[v].nearest  <= 1'b1;
        tok_q[v].attempts <= tok_q[v].attempts + 1'b1;
      end
      if (nearest_valid_i && (nearest_vid_i == 1'(v))) begin
        tok_q[v].radius   <= nearest_radius_i;
        tok_q[v].seg_step <= nearest_step_i;
      end
    end
  end

  // EVENTS
  assign retry_o = |retry_now;
  assign fallback_o = |fallback_now;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic sva_off;
  assign sva_off = !rst_ni;

  tok_out_stable_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      tok_valid_o && !tok_ready_i |=> tok_valid_o && $stable(
      tok_o
  ))
  else $error("pra_stage_ctrl: token changed while stalled");

  one_ctx_req_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      !((state_q[0] == EntryCtxReq || state_q[0] == EntryCtxWait)
        && (state_q[1] == EntryCtxReq || state_q[1] == EntryCtxWait)))
  else $error("pra_stage_ctrl: two context reads at once");

  one_setup_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      !((state_q[0] == EntrySetup) && (state_q[1] == EntrySetup)))
  else $error("pra_stage_ctrl: two vectors in set-up");

  one_attempt_start_a :
  assert property (@(posedge clk_i) disable iff (sva_off) !(fetch_go[0] || root_go[0])
      || !(fetch_go[1] || root_go[1]))
  else $error("pra_stage_ctrl: two attempts started at once");

  nearest_single_child_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      report_valid_i && (state_q[report_vid_i] == EntryRun)
      && (tok_q[report_vid_i].nearest || attempt_q[report_vid_i] == 2'd2)
      |-> (report_children_i == ReportW'(1)))
  else $error("pra_stage_ctrl: nearest-point attempt without exactly one child");

  no_third_attempt_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      attempt_q[0] != 2'd3 && attempt_q[1] != 2'd3)
  else $error("pra_stage_ctrl: more than three attempts");

  report_expected_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      report_valid_i |-> (state_q[report_vid_i] == EntryRun))
  else $error("pra_stage_ctrl: attempt report for vid %0d not running", report_vid_i);

  // A set-up follows the last beat of its vid through the sorters by at least
  // one cycle, so a sorter is never busy when it is offered a configuration.
  sort_cfg_ready_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      (sort_cfg_valid_o & ~sort_cfg_ready_i) == '0)
  else $error("pra_stage_ctrl: sorter not ready for a configuration");
`endif

endmodule
