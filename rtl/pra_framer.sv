// Group framer that pairs stream beats with queued jobs and closes every group.
module pra_framer #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    parameter type beat_t = pra_pkg::pra_beat_t,
    parameter type job_t = pra_pkg::pra_job_t,
    parameter type jobq_view_t = pra_pkg::pra_jobq_view_t,
    localparam int unsigned Depth = Cfg.job_queue_depth,
    localparam int unsigned PopW = $clog2(pra_pkg::JobQueueDepth + 1)
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            in_valid_i,
    output logic                                            in_ready_o,
    input  logic                                            in_start_i,
    input  logic                 [       pra_pkg::SeqW-1:0] in_seq_i,
    input  logic                                            in_last_i,
    input  pra_pkg::pra_cplx16_t [pra_pkg::StreamLanes-1:0] in_data_i,
    input  logic                                            abort_i,
    input  jobq_view_t                                      jobq_view_i,
    output logic                 [                PopW-1:0] jobq_pop_o,
    output pra_pkg::pra_event_t  [               Depth-1:0] events_o,
    output logic                                            out_valid_o,
    input  logic                                            out_ready_i,
    output beat_t                                           out_beat_o
);

  import pra_pkg::*;

  typedef enum logic [1:0] {
    StIdle,
    StGroup,
    StClose
  } state_e;

  // STATE
  state_e state_q;
  logic alive_q;  // low in the first cycle after reset
  logic quiet_q;  // stray beats already flagged
  logic [SeqW-1:0] last_seq_q;
  job_t job_q;
  logic data_part_q;  // past the channel columns
  logic [LayerIdxW-1:0] col_q;
  logic [ReIdxW-1:0] re_q;
  logic [AntBlockW-1:0] block_q;
  logic [ReCntW-1:0] re_done_q;
  logic end_error_q;

  // START MATCH
  // Queued numbers are consecutive and at most 8 apart, so at most one
  // entry can match and the lowest hit is the only one.
  logic [Depth-1:0] hit;
  logic any_hit;
  logic [PopW-1:0] hit_index;
  logic queue_empty;

  always_comb begin
    any_hit   = 1'b0;
    hit_index = '0;
    for (int i = Depth - 1; i >= 0; i--) begin
      hit[i] = jobq_view_i.valid[i] && (jobq_view_i.job[i].seq == in_seq_i);
      if (hit[i]) begin
        any_hit   = 1'b1;
        hit_index = PopW'(i);
      end
    end
  end

  assign queue_empty = !jobq_view_i.valid[0];

  // BEAT POSITION
  // In IDLE the position is that of the first channel beat of the new job.
  logic idle;
  job_t job_cur;
  logic data_part;
  logic [LayerIdxW-1:0] col;
  logic [ReIdxW-1:0] re;
  logic [AntBlockW-1:0] block;
  logic [AntBlockW-1:0] last_block;
  logic [RxW-1:0] rx_minus_one;
  logic [AntBlockW-1:0] rx_last_block;
  logic block_done;
  logic final_beat;

  assign idle = (state_q == StIdle);
  assign job_cur = idle ? jobq_view_i.job[hit_index[$clog2(JobQueueDepth)-1:0]] : job_q;
  assign data_part = idle ? 1'b0 : data_part_q;
  assign col = idle ? '0 : col_q;
  assign re = idle ? '0 : re_q;
  assign block = idle ? '0 : block_q;

  // Antenna blocks per vector are ceil(n_rx / 32), and a symbol beat is one.
  assign rx_minus_one = job_cur.n_rx - 1'b1;
  assign rx_last_block = AntBlockW'(rx_minus_one >> $clog2(StreamLanes));
  assign last_block = (data_part && job_cur.downlink) ? '0 : rx_last_block;
  assign block_done = (block == last_block);
  assign final_beat = data_part && block_done && (ReCntW'(re) == job_cur.group_size - 1'b1);

  // CONTROL
  logic take;
  logic cut;
  logic close_out;
  logic start_group;
  logic [ReCntW-1:0] re_count;

  assign cut = (state_q == StGroup) && (abort_i || (in_valid_i && in_start_i));
  assign close_out = (state_q == StClose) || cut;
  assign re_count = re_done_q;

  always_comb begin
    in_ready_o  = 1'b0;
    out_valid_o = 1'b0;
    start_group = 1'b0;
    unique case (state_q)
      StIdle: begin
        if (alive_q) begin
          if (!in_start_i) begin
            in_ready_o = 1'b1;
          end else if (!queue_empty) begin
            in_ready_o  = any_hit ? out_ready_i : 1'b1;
            out_valid_o = in_valid_i && any_hit;
            start_group = in_valid_i && any_hit && out_ready_i;
          end
        end
      end
      StGroup: begin
        out_valid_o = in_valid_i || cut;
        in_ready_o  = !cut && out_ready_i;
      end
      default: begin
        out_valid_o = 1'b1;
      end
    endcase
  end

  assign take = (in_valid_i && in_ready_o && !idle) || start_group;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
      state_q <= StIdle;
      quiet_q <= 1'b0;
      last_seq_q <= '0;
      data_part_q <= 1'b0;
      col_q <= '0;
      re_q <= '0;
      block_q <= '0;
      re_done_q <= '0;
      end_error_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;

      // Stray beats in IDLE
      if (idle && in_valid_i && in_ready_o && !start_group) begin
        quiet_q <= 1'b1;
      end

      // Group start
      if (start_group) begin
        state_q <= StGroup;
        quiet_q <= 1'b0;
        last_seq_q <= job_cur.seq;
        re_done_q <= '0;
      end

      // Beat count
      if (take) begin
        block_q <= block_done ? '0 : block + 1'b1;
        data_part_q <= data_part;
        col_q <= col;
        re_q <= re;
        if (block_done && !data_part) begin
          if (32'(col) == 32'(job_cur.n_layers) - 1) begin
            data_part_q <= 1'b1;
            col_q <= '0;
          end else begin
            col_q <= col + 1'b1;
          end
        end
        if (block_done && data_part) begin
          re_q <= re + 1'b1;
          re_done_q <= re_done_q + 1'b1;
        end
        if (final_beat || in_last_i) begin
          state_q <= StClose;
          end_error_q <= !(final_beat && in_last_i);
        end
      end

      // Group end
      if (close_out && out_ready_i) begin
        state_q <= StIdle;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_group) begin
      job_q <= job_cur;
    end
  end

  // OUTPUT BEAT
  always_comb begin
    out_beat_o = '0;
    out_beat_o.job = job_cur;
    if (close_out) begin
      out_beat_o.kind = BeatClose;
      out_beat_o.drop = (re_count == '0);
      out_beat_o.re_count = re_count;
    end else begin
      out_beat_o.data  = in_data_i;
      out_beat_o.block = block;
      if (!data_part) begin
        out_beat_o.kind = BeatChannel;
        out_beat_o.col  = col;
      end else begin
        out_beat_o.kind = job_cur.downlink ? BeatSymbol : BeatSample;
        out_beat_o.re   = re;
      end
    end
  end

  // POPS AND EVENTS
  always_comb begin
    jobq_pop_o = '0;
    events_o   = '0;
    if (start_group) begin
      jobq_pop_o = hit_index + 1'b1;
      for (int i = 0; i < Depth; i++) begin
        if (PopW'(i) < hit_index) begin
          events_o[i].framing_error = 1'b1;
          events_o[i].framing_seq   = jobq_view_i.job[i].seq;
        end
      end
    end else if (idle && in_valid_i && in_ready_o) begin
      if (in_start_i) begin
        events_o[0].framing_error = 1'b1;
        events_o[0].framing_seq   = in_seq_i;
      end else if (!quiet_q) begin
        events_o[0].framing_error = 1'b1;
        events_o[0].framing_seq   = last_seq_q;
      end
    end else if (close_out && out_ready_i && (cut ? !abort_i : end_error_q)) begin
      events_o[0].framing_error = 1'b1;
      events_o[0].framing_seq   = job_q.seq;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // A copy of the reset for disable iff, because Verilator reports rst_ni
  // there as a synchronous use of an asynchronous reset.
  logic sva_off;
  assign sva_off = !rst_ni;

  out_stable_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      out_valid_o && !out_ready_i && !close_out |=> close_out || $stable(
      out_beat_o
  ))
  else $error("pra_framer: beat changed while stalled");

  close_held_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      (state_q == StClose) && !out_ready_i |=> (state_q == StClose))
  else $error("pra_framer: close beat withdrawn");

  not_ready_after_reset_a :
  assert property (@(posedge clk_i) disable iff (sva_off) !alive_q |-> !in_ready_o)
  else $error("pra_framer: ready in the first cycle after reset");

  pop_only_at_start_a :
  assert property (@(posedge clk_i) disable iff (sva_off) (jobq_pop_o != '0) |-> start_group)
  else $error("pra_framer: pop outside a group start");

  group_job_sane_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      start_group |-> (job_cur.n_layers != '0) && (job_cur.group_size != '0) &&
      (job_cur.n_rx != '0))
  else $error("pra_framer: group started with an unchecked job");

  re_count_in_range_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      close_out |-> (re_count <= job_q.group_size))
  else $error("pra_framer: close with %0d REs", re_count);
`endif

endmodule
