// One depth stage: sequencer, fetch from the previous stage, extend and sorters.
module pra_stage #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    parameter type tok_t = pra_engine_pkg::pra_token_t,
    parameter type ctx_req_t = pra_pkg::pra_ctx_req_t,
    parameter type ctx_rsp_t = pra_pkg::pra_ctx_rsp_t,
    parameter type path_t = pra_pkg::pra_path_t,
    localparam int unsigned Sorters = Cfg.ps_blocks,
    localparam int unsigned Segments = Cfg.max_segments,
    localparam int unsigned CountW = $clog2(Cfg.bank_depth + 1),
    localparam int unsigned AddrW = $clog2(Cfg.bank_depth),
    localparam int unsigned ReportW = pra_extend_pkg::CountW,
    localparam int unsigned DropW = $clog2(Sorters + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic tok_valid_i,
    input tok_t tok_i,
    output logic tok_ready_o,
    output logic tok_valid_o,
    output tok_t tok_o,
    input logic tok_ready_i,
    output logic ctx_req_valid_o,
    output ctx_req_t ctx_req_o,
    input logic ctx_req_ready_i,
    input logic ctx_rsp_valid_i,
    input ctx_rsp_t ctx_rsp_i,
    input logic [Sorters-1:0][1:0] prev_readable_i,
    input logic [Sorters-1:0][1:0][Segments-1:0][CountW-1:0] prev_seg_count_i,
    output logic [Sorters-1:0] prev_rd_req_o,
    output logic prev_rd_bank_o,
    output logic [pra_pkg::SegIdxW-1:0] prev_rd_seg_o,
    output logic [AddrW-1:0] prev_rd_index_o,
    input path_t [Sorters-1:0] prev_rd_data_i,
    output logic prev_release_valid_o,
    output logic prev_release_bank_o,
    output logic [Sorters-1:0][1:0] readable_o,
    output logic [Sorters-1:0][1:0][Segments-1:0][CountW-1:0] seg_count_o,
    input logic [1:0][Sorters-1:0] rd_req_i,
    input logic [1:0] rd_bank_i,
    input logic [1:0][pra_pkg::SegIdxW-1:0] rd_seg_i,
    input logic [1:0][AddrW-1:0] rd_index_i,
    output path_t [1:0][Sorters-1:0] rd_data_o,
    input logic [1:0] release_valid_i,
    input logic [1:0] release_bank_i,
    output logic retry_o,
    output logic fallback_o,
    output logic [DropW-1:0] dropped_o,
    output logic survivor_o,
    output logic examined_valid_o,
    output logic [ReportW-1:0] examined_o,
    output logic [1:0] claimed_o,
    output logic [$clog2(Cfg.stage_contexts+1)-1:0] contexts_o
);

  import pra_pkg::*;

  // SEQUENCER
  logic [Sorters-1:0] sort_cfg_valid;
  pra_sort_cfg_t sort_cfg;
  logic [Sorters-1:0] sort_cfg_ready;
  logic stage_vec_valid;
  pra_stage_vec_t stage_vec;
  logic stage_vec_ready;
  logic fetch_valid;
  logic fetch_ready;
  logic fetch_bank;
  logic [StageCtxW-1:0] fetch_vid;
  logic [KW-1:0] fetch_k;
  logic root_valid;
  pra_surv_t root;
  logic root_ready;
  logic surv_valid;
  pra_surv_t surv;
  logic surv_ready;
  logic report_valid;
  logic [StageCtxW-1:0] report_vid;
  logic [ReportW-1:0] report_children;
  logic [ReportW-1:0] report_examined;
  logic close_valid;
  logic [StageCtxW-1:0] close_vid;
  logic [1:0] bank_open_any;
  logic [1:0] bank_readable_all;
  logic [Cfg.stage_contexts-1:0] pass;
  logic prev_readable;
  path_t best;
  // Every sorter follows the same configurations and releases, so the owner
  // state of sorter 0 stands for all of them.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Sorters-1:0][1:0] bank_owned;
  logic [Sorters-1:0][1:0][StageCtxW-1:0] bank_owner;
  /* verilator lint_on UNUSEDSIGNAL */
  // Only sorter 0 sees a nearest-point child, so the other sorters'
  // outputs are left unread.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Sorters-1:0] nearest_valid;
  logic [Sorters-1:0][StageCtxW-1:0] nearest_vid;
  logic [Sorters-1:0][MetricW-1:0] nearest_radius;
  logic [Sorters-1:0][MetricW-1:0] nearest_step;
  /* verilator lint_on UNUSEDSIGNAL */
  logic release_valid;
  logic release_bank;

  pra_stage_ctrl #(
      .Cfg(Cfg),
      .tok_t(tok_t),
      .ctx_req_t(ctx_req_t),
      .ctx_rsp_t(ctx_rsp_t),
      .path_t(path_t)
  ) u_ctrl (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .tok_valid_i      (tok_valid_i),
      .tok_i            (tok_i),
      .tok_ready_o      (tok_ready_o),
      .tok_valid_o      (tok_valid_o),
      .tok_o            (tok_o),
      .tok_ready_i      (tok_ready_i),
      .ctx_req_valid_o  (ctx_req_valid_o),
      .ctx_req_o        (ctx_req_o),
      .ctx_req_ready_i  (ctx_req_ready_i),
      .ctx_rsp_valid_i  (ctx_rsp_valid_i),
      .ctx_rsp_i        (ctx_rsp_i),
      .sort_cfg_valid_o (sort_cfg_valid),
      .sort_cfg_o       (sort_cfg),
      .sort_cfg_ready_i (sort_cfg_ready),
      .stage_vec_valid_o(stage_vec_valid),
      .stage_vec_o      (stage_vec),
      .stage_vec_ready_i(stage_vec_ready),
      .fetch_valid_o    (fetch_valid),
      .fetch_ready_i    (fetch_ready),
      .fetch_bank_o     (fetch_bank),
      .fetch_vid_o      (fetch_vid),
      .fetch_k_o        (fetch_k),
      .best_i           (best),
      .root_valid_o     (root_valid),
      .root_o           (root),
      .root_ready_i     (root_ready),
      .surv_taken_i     (surv_valid && surv_ready),
      .surv_taken_vid_i (surv.vid),
      .surv_taken_last_i(surv.last),
      .pass_i           (pass),
      .report_valid_i   (report_valid),
      .report_vid_i     (report_vid),
      .report_children_i(report_children),
      .close_valid_o    (close_valid),
      .close_vid_o      (close_vid),
      .bank_readable_i  (bank_readable_all),
      .bank_owned_i     (bank_owned[0]),
      .bank_owner_i     (bank_owner[0]),
      .nearest_valid_i  (nearest_valid[0]),
      .nearest_vid_i    (nearest_vid[0]),
      .nearest_radius_i (nearest_radius[0]),
      .nearest_step_i   (nearest_step[0]),
      .prev_readable_i  (prev_readable),
      .release_valid_o  (release_valid),
      .release_bank_o   (release_bank),
      .retry_o          (retry_o),
      .fallback_o       (fallback_o),
      .contexts_o       (contexts_o)
  );

  // FETCH
  logic fetch_surv_valid;
  pra_surv_t fetch_surv;
  // The fallback survivor is copied by the sequencer, so the fetch's own
  // best-path flag is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic best_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  pra_fetch #(
      .Cfg(Cfg),
      .path_t(path_t)
  ) u_fetch (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_valid_i    (fetch_valid),
      .start_ready_o    (fetch_ready),
      .start_bank_i     (fetch_bank),
      .start_vid_i      (fetch_vid),
      .start_k_i        (fetch_k),
      .start_best_only_i(1'b0),
      .surv_valid_o     (fetch_surv_valid),
      .surv_ready_i     (surv_ready && !root_valid),
      .surv_o           (fetch_surv),
      .best_valid_o     (best_valid),
      .best_o           (best),
      .release_valid_i  (release_valid),
      .release_bank_i   (release_bank),
      .bank_readable_i  (prev_readable_i),
      .seg_count_i      (prev_seg_count_i),
      .rd_req_o         (prev_rd_req_o),
      .rd_bank_o        (prev_rd_bank_o),
      .rd_seg_o         (prev_rd_seg_o),
      .rd_index_o       (prev_rd_index_o),
      .rd_data_i        (prev_rd_data_i),
      .release_valid_o  (prev_release_valid_o),
      .release_bank_o   (prev_release_bank_o)
  );

  // The root of an entry stage and the fetch never stream at the same time.
  assign surv_valid = root_valid || fetch_surv_valid;
  assign surv = root_valid ? root : fetch_surv;
  assign root_ready = surv_ready;

  // EXTEND
  logic [Sorters-1:0] child_valid;
  pra_child_t [Sorters-1:0] child;
  logic [Sorters-1:0] child_ready;

  pra_extend #(
      .Cfg(Cfg)
  ) u_extend (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .vec_valid_i      (stage_vec_valid),
      .vec_i            (stage_vec),
      .vec_ready_o      (stage_vec_ready),
      .surv_valid_i     (surv_valid),
      .surv_i           (surv),
      .surv_ready_o     (surv_ready),
      .child_valid_o    (child_valid),
      .child_o          (child),
      .child_ready_i    (child_ready),
      .report_valid_o   (report_valid),
      .report_vid_o     (report_vid),
      .report_children_o(report_children),
      .report_examined_o(report_examined)
  );

  // A point of a context has passed once a child of it leaves a PS block.
  always_comb begin
    pass = '0;
    for (int b = 0; b < Sorters; b++) begin
      if (child_valid[b] && !child[b].eoa) begin
        pass[child[b].vid] = 1'b1;
      end
    end
    prev_readable = 1'b1;
    for (int i = 0; i < Sorters; i++) begin
      prev_readable &= prev_readable_i[i][fetch_bank];
    end
  end

  // SORTERS
  logic [Sorters-1:0][1:0] bank_open;
  logic [Sorters-1:0] drop;
  // The fetch and the LLR unit take the segment count from the context.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Sorters-1:0][1:0][SegW-1:0] bank_segments;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar i = 0; i < Sorters; i++) begin : gen_sorter
    logic  [1:0] rd_req;
    path_t [1:0] rd_data;

    assign rd_req = {rd_req_i[1][i], rd_req_i[0][i]};
    assign rd_data_o[0][i] = rd_data[0];
    assign rd_data_o[1][i] = rd_data[1];

    pra_asort #(
        .Cfg(Cfg),
        .path_t(path_t)
    ) u_asort (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .cfg_valid_i     (sort_cfg_valid[i]),
        .cfg_ready_o     (sort_cfg_ready[i]),
        .cfg_i           (sort_cfg),
        .child_valid_i   (child_valid[i]),
        .child_ready_o   (child_ready[i]),
        .child_i         (child[i]),
        .close_valid_i   (close_valid),
        .close_vid_i     (close_vid),
        .bank_owner_o    (bank_owner[i]),
        .bank_owned_o    (bank_owned[i]),
        .bank_open_o     (bank_open[i]),
        .bank_readable_o (readable_o[i]),
        .bank_segments_o (bank_segments[i]),
        .seg_count_o     (seg_count_o[i]),
        .rd_req_i        (rd_req),
        .rd_bank_i       (rd_bank_i),
        .rd_seg_i        (rd_seg_i),
        .rd_index_i      (rd_index_i),
        .rd_data_o       (rd_data),
        .release_valid_i (release_valid_i),
        .release_bank_i  (release_bank_i),
        .drop_o          (drop[i]),
        .nearest_valid_o (nearest_valid[i]),
        .nearest_vid_o   (nearest_vid[i]),
        .nearest_radius_o(nearest_radius[i]),
        .nearest_step_o  (nearest_step[i])
    );
  end

  // BANK SUMMARY
  always_comb begin
    bank_open_any = '0;
    bank_readable_all = '1;
    claimed_o = '0;
    for (int v = 0; v < 2; v++) begin
      for (int i = 0; i < Sorters; i++) begin
        bank_open_any[v] |= bank_open[i][v];
        bank_readable_all[v] &= readable_o[i][v];
      end
    end
    for (int v = 0; v < 2; v++) begin
      if (bank_open_any[v] || bank_readable_all[v]) begin
        claimed_o = claimed_o + 2'd1;
      end
    end
  end

  // STATISTICS
  always_comb begin
    dropped_o = '0;
    for (int i = 0; i < Sorters; i++) begin
      dropped_o = dropped_o + DropW'(drop[i]);
    end
  end

  assign survivor_o = surv_valid && surv_ready;
  assign examined_valid_o = report_valid;
  assign examined_o = report_examined;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic sva_off;
  assign sva_off = !rst_ni;

  root_alone_a :
  assert property (@(posedge clk_i) disable iff (sva_off) !(root_valid && fetch_surv_valid))
  else $error("pra_stage: root and fetched survivor at once");

  nearest_in_first_sorter_a :
  assert property (@(posedge clk_i) disable iff (sva_off) nearest_valid[Sorters-1:1] == '0)
  else $error("pra_stage: nearest-point child outside sorter 0");

  owners_agree_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      (bank_owned == {Sorters{bank_owned[0]}}) && (bank_owner == {Sorters{bank_owner[0]}}))
  else $error("pra_stage: sorters disagree on a bank owner");
`endif

endmodule
