// Path extension of one depth stage.
module pra_extend
  import pra_pkg::*;
  import pra_extend_pkg::*;
#(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    parameter type vec_t = pra_pkg::pra_stage_vec_t,
    parameter type surv_t = pra_pkg::pra_surv_t,
    parameter type child_t = pra_pkg::pra_child_t,
    localparam int unsigned Blocks = Cfg.ps_blocks,
    localparam int unsigned Contexts = 1 << StageCtxW
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   vec_valid_i,
    input  vec_t                   vec_i,
    output logic                   vec_ready_o,
    input  logic                   surv_valid_i,
    input  surv_t                  surv_i,
    output logic                   surv_ready_o,
    output logic   [   Blocks-1:0] child_valid_o,
    output child_t [   Blocks-1:0] child_o,
    input  logic   [   Blocks-1:0] child_ready_i,
    output logic                   report_valid_o,
    output logic   [StageCtxW-1:0] report_vid_o,
    output logic   [   CountW-1:0] report_children_o,
    output logic   [   CountW-1:0] report_examined_o
);

  logic sva_off;

  assign sva_off = !rst_ni;

  // PC BLOCK
  logic [Blocks-1:0] token_push;
  logic [Blocks-1:0] token_room;
  pra_ext_token_t token;
  pra_ext_ctx_t [Contexts-1:0] ctx;

  pra_pc #(
      .Cfg   (Cfg),
      .vec_t (vec_t),
      .surv_t(surv_t)
  ) u_pc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .vec_valid_i (vec_valid_i),
      .vec_i       (vec_i),
      .vec_ready_o (vec_ready_o),
      .surv_valid_i(surv_valid_i),
      .surv_i      (surv_i),
      .surv_ready_o(surv_ready_o),
      .token_push_o(token_push),
      .token_o     (token),
      .token_room_i(token_room),
      .ctx_o       (ctx)
  );

  // PS BLOCKS
  logic [Blocks-1:0] block_report_valid;
  logic [Blocks-1:0][StageCtxW-1:0] block_report_vid;
  logic [Blocks-1:0][CountW-1:0] block_report_children;
  logic [Blocks-1:0][CountW-1:0] block_report_examined;
  logic block_report_pop;

  for (genvar b = 0; b < Blocks; b++) begin : gen_ps
    pra_ps #(
        .Cfg    (Cfg),
        .Block  (b),
        .child_t(child_t)
    ) u_ps (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .token_push_i     (token_push[b]),
        .token_i          (token),
        .token_room_o     (token_room[b]),
        .ctx_i            (ctx),
        .child_valid_o    (child_valid_o[b]),
        .child_o          (child_o[b]),
        .child_ready_i    (child_ready_i[b]),
        .report_valid_o   (block_report_valid[b]),
        .report_vid_o     (block_report_vid[b]),
        .report_children_o(block_report_children[b]),
        .report_examined_o(block_report_examined[b]),
        .report_pop_i     (block_report_pop)
    );
  end

  // ATTEMPT REPORT
  // Eight counts are summed in two stages of at most four terms.
  localparam int unsigned Groups = (Blocks + 3) / 4;
  logic group_valid_q;
  logic [StageCtxW-1:0] group_vid_q;
  logic [Groups-1:0][CountW-1:0] group_children;
  logic [Groups-1:0][CountW-1:0] group_examined;
  logic [Groups-1:0][CountW-1:0] group_children_q;
  logic [Groups-1:0][CountW-1:0] group_examined_q;
  logic [CountW-1:0] sum_children;
  logic [CountW-1:0] sum_examined;

  assign block_report_pop = &block_report_valid;

  always_comb begin
    group_children = '0;
    group_examined = '0;
    for (int b = 0; b < int'(Blocks); b++) begin
      group_children[b/4] = group_children[b/4] + block_report_children[b];
      group_examined[b/4] = group_examined[b/4] + block_report_examined[b];
    end
    sum_children = '0;
    sum_examined = '0;
    for (int g = 0; g < int'(Groups); g++) begin
      sum_children = sum_children + group_children_q[g];
      sum_examined = sum_examined + group_examined_q[g];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q  <= 1'b0;
      group_vid_q    <= '0;
      report_valid_o <= 1'b0;
      report_vid_o   <= '0;
    end else begin
      group_valid_q  <= block_report_pop;
      report_valid_o <= group_valid_q;
      report_vid_o   <= group_vid_q;
      if (block_report_pop) begin
        group_vid_q <= block_report_vid[0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    group_children_q  <= group_children;
    group_examined_q  <= group_examined;
    report_children_o <= sum_children;
    report_examined_o <= sum_examined;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  logic [Contexts-1:0] open_q;
  logic [Contexts-1:0] root_q;
  logic [Contexts-1:0] nearest_q;
  logic [Contexts-1:0][MetricW-1:0] radius_q;
  logic [Contexts-1:0][8:0] size_q;
  logic [Contexts-1:0][255:0] root_seen_q;
  logic [Contexts-1:0][255:0] root_seen_next;
  logic report_vids_agree;

  always_comb begin
    report_vids_agree = 1'b1;
    for (int b = 1; b < int'(Blocks); b++) begin
      report_vids_agree &= (block_report_vid[b] == block_report_vid[0]);
    end
  end

  always_comb begin
    root_seen_next = root_seen_q;
    for (int b = 0; b < int'(Blocks); b++) begin
      if (child_valid_o[b] && child_ready_i[b] && !child_o[b].eoa && root_q[child_o[b].vid]) begin
        root_seen_next[child_o[b].vid][child_o[b].path.sym[0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      if (surv_valid_i && surv_ready_o) open_q[surv_i.vid] <= 1'b1;
      if (report_valid_o) open_q[report_vid_o] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    root_seen_q <= root_seen_next;
    if (vec_valid_i && vec_ready_o) begin
      root_q[vec_i.vid] <= vec_i.root && !vec_i.nearest;
      nearest_q[vec_i.vid] <= vec_i.nearest;
      radius_q[vec_i.vid] <= vec_i.radius;
      size_q[vec_i.vid] <= qam_size(vec_i.qam);
      root_seen_q[vec_i.vid] <= '0;
    end
  end

  for (genvar b = 0; b < Blocks; b++) begin : gen_sva
    a_child_in_radius :
    assert property (@(posedge clk_i) disable iff (sva_off)
        child_valid_o[b] && !child_o[b].eoa && !nearest_q[child_o[b].vid] |->
        child_o[b].path.metric <= radius_q[child_o[b].vid]);
    a_child_stable :
    assert property (@(posedge clk_i) disable iff (sva_off)
        child_valid_o[b] && !child_ready_i[b] |=> child_valid_o[b] && $stable(
        child_o[b]
    ));
    a_root_child_once :
    assert property (@(posedge clk_i) disable iff (sva_off)
        child_valid_o[b] && child_ready_i[b] && !child_o[b].eoa && root_q[child_o[b].vid] |->
        !root_seen_q[child_o[b].vid][child_o[b].path.sym[0]]);
  end

  a_vec_held :
  assert property (@(posedge clk_i) disable iff (sva_off)
      vec_valid_i && !vec_ready_o |=> vec_valid_i && $stable(
      vec_i
  ));
  a_surv_held :
  assert property (@(posedge clk_i) disable iff (sva_off)
      surv_valid_i && !surv_ready_o |=> surv_valid_i && $stable(
      surv_i
  ));
  a_vec_not_in_use :
  assert property (@(posedge clk_i) disable iff (sva_off)
      vec_valid_i && vec_ready_o |-> !open_q[vec_i.vid]);
  a_report_same_attempt :
  assert property (@(posedge clk_i) disable iff (sva_off) block_report_pop |-> report_vids_agree);
  a_root_examined_bounded :
  assert property (@(posedge clk_i) disable iff (sva_off)
      report_valid_o && root_q[report_vid_o] |-> report_examined_o <= CountW'(size_q[report_vid_o]));
  a_nearest_one_child :
  assert property (@(posedge clk_i) disable iff (sva_off)
      report_valid_o && nearest_q[report_vid_o] |-> report_children_o == CountW'(1));
`endif

endmodule
