// PS block with survivor slots, two PSK units and the child merger.
module pra_ps
  import pra_pkg::*;
  import pra_extend_pkg::*;
#(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    parameter int unsigned Block = 0,
    parameter type child_t = pra_pkg::pra_child_t,
    localparam int unsigned Contexts = 1 << StageCtxW
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           token_push_i,
    input  pra_ext_token_t                 token_i,
    output logic                           token_room_o,
    input  pra_ext_ctx_t   [ Contexts-1:0] ctx_i,
    output logic                           child_valid_o,
    output child_t                         child_o,
    input  logic                           child_ready_i,
    output logic                           report_valid_o,
    output logic           [StageCtxW-1:0] report_vid_o,
    output logic           [   CountW-1:0] report_children_o,
    output logic           [   CountW-1:0] report_examined_o,
    input  logic                           report_pop_i
);

  localparam int unsigned ReportDepth = 1 << StageCtxW;  // an attempt of every context

  logic sva_off;

  assign sva_off = !rst_ni;

  // SURVIVOR SLOTS
  logic [SurvSlots-1:0] slot_valid_q;
  logic [SurvSlots-1:0] todo_a_q;
  logic [SurvSlots-1:0] todo_b_q;
  logic [SurvSlotW-1:0] load_slot_q;
  pra_ext_setup_t [SurvSlots-1:0] setup_q;
  pra_ext_q_t [SurvSlots-1:0] q_q;
  pra_path_t [SurvSlots-1:0] path_q;
  logic setup_done_a;
  logic setup_done_b;
  logic [SurvSlotW-1:0] setup_slot_a;
  logic [SurvSlotW-1:0] setup_slot_b;
  logic slot_free;
  logic [SurvSlotW-1:0] free_slot_q;

  // The dealer writes a survivor straight into the next slot, so a slot is
  // the input buffer and no token queue is kept in front of the slots.
  assign token_room_o = !slot_valid_q[load_slot_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      todo_a_q <= '0;
      todo_b_q <= '0;
      load_slot_q <= '0;
    end else begin
      if (token_push_i) begin
        slot_valid_q[load_slot_q] <= 1'b1;
        todo_a_q[load_slot_q] <= 1'b1;
        todo_b_q[load_slot_q] <= 1'b1;
        load_slot_q <= next_slot(load_slot_q);
      end
      if (setup_done_a) todo_a_q[setup_slot_a] <= 1'b0;
      if (setup_done_b) todo_b_q[setup_slot_b] <= 1'b0;
      if (slot_free) slot_valid_q[free_slot_q] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (token_push_i) begin
      setup_q[load_slot_q].vid <= token_i.vid;
      setup_q[load_slot_q].eoa <= token_i.eoa;
      setup_q[load_slot_q].pc2 <= token_i.pc2;
      setup_q[load_slot_q].theta <= token_i.theta;
      setup_q[load_slot_q].margin <= token_i.margin;
      setup_q[load_slot_q].reach_first <= token_i.reach_first;
      setup_q[load_slot_q].reach_end <= token_i.reach_end;
      setup_q[load_slot_q].k0 <= token_i.k0;
      q_q[load_slot_q].re <= token_i.q_re;
      q_q[load_slot_q].im <= token_i.q_im;
      path_q[load_slot_q] <= token_i.path;
    end
  end

  // PSK UNITS
  logic result_valid_a;
  logic result_valid_b;
  pra_ext_result_t result_a;
  pra_ext_result_t result_b;
  logic pop_a;
  logic pop_b;

  pra_psk #(
      .Cfg   (Cfg),
      .Block (Block),
      .Inward(1'b0)
  ) u_psk_a (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .slot_todo_i   (todo_a_q),
      .ctx_i         (ctx_i),
      .setup_i       (setup_q),
      .q_i           (q_q),
      .setup_done_o  (setup_done_a),
      .setup_slot_o  (setup_slot_a),
      .result_valid_o(result_valid_a),
      .result_o      (result_a),
      .result_pop_i  (pop_a)
  );

  pra_psk #(
      .Cfg   (Cfg),
      .Block (Block),
      .Inward(1'b1)
  ) u_psk_b (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .slot_todo_i   (todo_b_q),
      .ctx_i         (ctx_i),
      .setup_i       (setup_q),
      .q_i           (q_q),
      .setup_done_o  (setup_done_b),
      .setup_slot_o  (setup_slot_b),
      .result_valid_o(result_valid_b),
      .result_o      (result_b),
      .result_pop_i  (pop_b)
  );

  // MERGER
  // A child of A goes ahead of a child of B when its point number is not
  // larger, which restores the order A1, B1, A2, B2, ... of the examined
  // points. Both end markers are taken together when they head both queues.
  logic done_a_q;
  logic done_b_q;
  logic use_b;
  pra_ext_result_t result;
  logic res_valid;
  logic other_done;
  logic out_free;
  logic both_done;
  logic take;
  logic take_both;
  logic finish;
  logic emit_child;
  logic emit_eoa;
  logic [IndexW:0] points_taken;
  logic [MetricW:0] metric_sum;
  logic [CountW-1:0] examined_q;
  logic [CountW-1:0] children_q;
  child_t child_q;
  logic child_valid_q;

  always_comb begin
    if (done_a_q) use_b = 1'b1;
    else if (done_b_q) use_b = 1'b0;
    else if (result_valid_a && result_a.done) use_b = 1'b0;
    else if (result_valid_b && result_b.done) use_b = 1'b1;
    else use_b = result_valid_a && result_valid_b && result_b.index < result_a.index;
  end

  assign result = use_b ? result_b : result_a;
  assign res_valid = use_b ? result_valid_b :
      result_valid_a && (done_b_q || result_a.done || result_valid_b);
  assign other_done = use_b ? done_a_q : done_b_q;
  assign out_free = !child_valid_q || child_ready_i;
  assign both_done = !done_a_q && !done_b_q && result_valid_a && result_valid_b && result_a.done &&
      result_b.done;
  assign take_both = both_done && (!result_a.eoa || out_free);
  assign take = !both_done && res_valid &&
      (result.done ? (!other_done || !result.eoa || out_free) : out_free);
  assign pop_a = take_both || (take && !use_b);
  assign pop_b = take_both || (take && use_b);
  assign finish = take_both || (take && result.done && other_done);
  assign emit_child = take && !result.done;
  assign emit_eoa = finish && result.eoa;
  assign slot_free = finish;
  assign metric_sum = (MetricW + 1)'(path_q[free_slot_q].metric) + (MetricW + 1)'(result.delta);

  always_comb begin
    points_taken = '0;
    if (take_both) points_taken = (IndexW + 1)'(result_a.index) + (IndexW + 1)'(result_b.index);
    else if (take && result.done) points_taken = (IndexW + 1)'(result.index);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_a_q <= 1'b0;
      done_b_q <= 1'b0;
      free_slot_q <= '0;
      examined_q <= '0;
      children_q <= '0;
      child_valid_q <= 1'b0;
    end else begin
      if (finish) begin
        done_a_q <= 1'b0;
        done_b_q <= 1'b0;
        free_slot_q <= next_slot(free_slot_q);
      end else if (take && result.done) begin
        if (use_b) done_b_q <= 1'b1;
        else done_a_q <= 1'b1;
      end
      if (emit_eoa) begin
        examined_q <= '0;
        children_q <= '0;
      end else begin
        examined_q <= examined_q + CountW'(points_taken);
        if (emit_child) children_q <= children_q + 1'b1;
      end
      if (emit_child || emit_eoa) child_valid_q <= 1'b1;
      else if (child_ready_i) child_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit_eoa) begin
      child_q <= '0;
      child_q.vid <= setup_q[free_slot_q].vid;
      child_q.eoa <= 1'b1;
    end else if (emit_child) begin
      child_q.path <= path_q[free_slot_q];
      child_q.path.metric <= metric_sum[MetricW] ? '1 : metric_sum[MetricW-1:0];
      child_q.path.sym[ctx_i[setup_q[free_slot_q].vid].depth] <= result.sym;
      child_q.vid <= setup_q[free_slot_q].vid;
      child_q.eoa <= 1'b0;
    end
  end

  assign child_valid_o = child_valid_q;
  assign child_o = child_q;

  // ATTEMPT REPORTS
  logic [ReportDepth-1:0] report_valid_q;
  logic [ReportDepth-1:0][StageCtxW-1:0] report_vid_q;
  logic [ReportDepth-1:0][CountW-1:0] report_children_q;
  logic [ReportDepth-1:0][CountW-1:0] report_examined_q;
  logic [$clog2(ReportDepth)-1:0] report_wr_q;
  logic [$clog2(ReportDepth)-1:0] report_rd_q;
  logic [$clog2(ReportDepth)-1:0] report_slot;
  logic report_push;

  // The counts are written into their entry when the eoa beat is formed, and
  // the entry becomes valid when the beat is accepted. An eoa beat formed
  // in the cycle of that acceptance goes to the next entry.
  assign report_push = child_valid_q && child_ready_i && child_q.eoa;
  assign report_slot = report_wr_q + ($clog2(ReportDepth))'(report_push);

  always_ff @(posedge clk_i) begin
    if (emit_eoa) begin
      report_vid_q[report_slot] <= setup_q[free_slot_q].vid;
      report_children_q[report_slot] <= children_q;
      report_examined_q[report_slot] <= examined_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_valid_q <= '0;
      report_wr_q <= '0;
      report_rd_q <= '0;
    end else begin
      if (report_push) begin
        report_valid_q[report_wr_q] <= 1'b1;
        report_wr_q <= report_wr_q + 1'b1;
      end
      if (report_pop_i) begin
        report_valid_q[report_rd_q] <= 1'b0;
        report_rd_q <= report_rd_q + 1'b1;
      end
    end
  end

  assign report_valid_o = report_valid_q[report_rd_q];
  assign report_vid_o = report_vid_q[report_rd_q];
  assign report_children_o = report_children_q[report_rd_q];
  assign report_examined_o = report_examined_q[report_rd_q];

`ifndef SYNTHESIS
  // ASSERTIONS
  logic [255:0] emitted_q;
  logic [  8:0] survivor_examined_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emitted_q <= '0;
      survivor_examined_q <= '0;
    end else if (slot_free) begin
      emitted_q <= '0;
      survivor_examined_q <= '0;
    end else begin
      survivor_examined_q <= survivor_examined_q + 9'(points_taken);
      if (emit_child) emitted_q[result.sym] <= 1'b1;
    end
  end

  a_no_duplicate_child :
  assert property (@(posedge clk_i) disable iff (sva_off) emit_child |-> !emitted_q[result.sym]);
  a_examined_bounded :
  assert property (@(posedge clk_i) disable iff (sva_off)
      slot_valid_q[free_slot_q] |-> survivor_examined_q <= qam_size(
      ctx_i[setup_q[free_slot_q].vid].qam
  ));
  a_child_stable :
  assert property (@(posedge clk_i) disable iff (sva_off)
      child_valid_q && !child_ready_i |=> child_valid_q && $stable(
      child_q
  ));
  a_slot_no_overwrite :
  assert property (@(posedge clk_i) disable iff (sva_off)
      token_push_i |-> !slot_valid_q[load_slot_q]);
  a_report_no_overflow :
  assert property (@(posedge clk_i) disable iff (sva_off)
      !(report_push && report_valid_q[report_wr_q]) && !(report_pop_i && !report_valid_q[report_rd_q]));
  a_report_entry_free :
  assert property (@(posedge clk_i) disable iff (sva_off)
      emit_eoa |-> !report_valid_q[report_slot] || (report_pop_i && report_slot == report_rd_q));
`endif

endmodule
