// AXI4-Stream ingress that frames groups and routes beats to their consumers.
module pra_ingress #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    parameter type axis_req_t = pra_pkg::pra_axis_rx_req_t,
    parameter type axis_rsp_t = pra_pkg::pra_axis_rsp_t,
    parameter type beat_t = pra_pkg::pra_beat_t,
    parameter type job_t = pra_pkg::pra_job_t,
    parameter type jobq_view_t = pra_pkg::pra_jobq_view_t,
    localparam int unsigned Depth = Cfg.job_queue_depth,
    localparam int unsigned PopW = $clog2(pra_pkg::JobQueueDepth + 1)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  axis_req_t                       s_axis_req_i,
    output axis_rsp_t                       s_axis_rsp_o,
    input  jobq_view_t                      jobq_view_i,
    output logic                [ PopW-1:0] jobq_pop_o,
    output pra_pkg::pra_event_t [Depth-1:0] events_o,
    output beat_t                           gram_beat_o,
    output logic                            gram_valid_o,
    input  logic                            gram_ready_i,
    output beat_t                           whiten_beat_o,
    output logic                            whiten_valid_o,
    input  logic                            whiten_ready_i,
    output beat_t                           precode_beat_o,
    output logic                            precode_valid_o,
    input  logic                            precode_ready_i
);

  import pra_pkg::*;

  localparam int unsigned NumOut = 3;
  localparam int unsigned OutGram = 0;
  localparam int unsigned OutWhiten = 1;
  localparam int unsigned OutPrecode = 2;

  // RECEIVE SKID BUFFER
  // TREADY comes from flops only, because the framer's ready depends on the
  // job match of the beat it is offered. The spare entry takes the beat that
  // was accepted while the framer stalled, so the port keeps full rate.
  typedef struct packed {
    logic [$bits(s_axis_req_i.tdata)-1:0] data;
    logic [$bits(s_axis_req_i.tuser)-1:0] user;
    logic last;
  } rx_beat_t;

  logic alive_q;
  logic main_valid_q;
  logic spare_valid_q;
  rx_beat_t rx_beat;
  rx_beat_t main_q;
  rx_beat_t spare_q;
  logic in_take;
  logic main_take;
  logic framer_ready;

  assign in_take = s_axis_req_i.tvalid && s_axis_rsp_o.tready;
  assign rx_beat = '{
          data: s_axis_req_i.tdata,
          user: s_axis_req_i.tuser,
          last: s_axis_req_i.tlast
      };
  assign main_take = main_valid_q && framer_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
      main_valid_q <= 1'b0;
      spare_valid_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
      if (main_take || !main_valid_q) begin
        main_valid_q  <= spare_valid_q || in_take;
        spare_valid_q <= 1'b0;
      end else if (in_take) begin
        spare_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (main_take || !main_valid_q) begin
      main_q <= spare_valid_q ? spare_q : rx_beat;
    end else if (in_take) begin
      spare_q <= rx_beat;
    end
  end

  always_comb begin
    s_axis_rsp_o = '0;
    s_axis_rsp_o.tready = alive_q && !spare_valid_q;
  end

  // FRAMER
  logic  beat_valid;
  logic  beat_ready;
  beat_t beat;

  pra_framer #(
      .Cfg(Cfg),
      .beat_t(beat_t),
      .job_t(job_t),
      .jobq_view_t(jobq_view_t)
  ) u_framer (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(main_valid_q),
      .in_ready_o(framer_ready),
      .in_start_i(main_q.user[0]),
      .in_seq_i(main_q.user[SeqW:1]),
      .in_last_i(main_q.last),
      .in_data_i(main_q.data),
      .abort_i(1'b0),
      .jobq_view_i(jobq_view_i),
      .jobq_pop_o(jobq_pop_o),
      .events_o(events_o),
      .out_valid_o(beat_valid),
      .out_ready_i(beat_ready),
      .out_beat_o(beat)
  );

  // ROUTING
  logic  [NumOut-1:0] target;
  logic  [NumOut-1:0] out_valid;
  beat_t [NumOut-1:0] out_beat;

  always_comb begin
    target = '0;
    unique case (beat.kind)
      BeatChannel, BeatClose: begin
        target[OutGram] = 1'b1;
        target[OutWhiten] = !beat.job.downlink;
        target[OutPrecode] = beat.job.downlink;
      end
      BeatSample: target[OutWhiten] = 1'b1;
      default: target[OutPrecode] = 1'b1;
    endcase
  end

  pra_beat_route #(
      .NumOut(NumOut),
      .beat_t(beat_t)
  ) u_route (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .beat_valid_i(beat_valid),
      .beat_ready_o(beat_ready),
      .beat_i(beat),
      .target_i(target),
      .valid_o(out_valid),
      .ready_i({precode_ready_i, whiten_ready_i, gram_ready_i}),
      .beat_o(out_beat)
  );

  assign gram_valid_o = out_valid[OutGram];
  assign gram_beat_o = out_beat[OutGram];
  assign whiten_valid_o = out_valid[OutWhiten];
  assign whiten_beat_o = out_beat[OutWhiten];
  assign precode_valid_o = out_valid[OutPrecode];
  assign precode_beat_o = out_beat[OutPrecode];

  // ASSERTIONS
`ifndef SYNTHESIS
  // A copy of the reset for disable iff, because Verilator reports rst_ni
  // there as a synchronous use of an asynchronous reset.
  logic sva_off;
  assign sva_off = !rst_ni;

  skid_order_a :
  assert property (@(posedge clk_i) disable iff (sva_off) spare_valid_q |-> main_valid_q)
  else $error("pra_ingress: spare entry held without a main entry");

  stream_held_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      s_axis_req_i.tvalid && !s_axis_rsp_o.tready |=> s_axis_req_i.tvalid)
  else $error("pra_ingress: TVALID dropped without TREADY");
`endif

endmodule
