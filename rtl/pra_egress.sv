// LLR records to 256-bit AXI4-Stream beats.
module pra_egress #(
    parameter type rec_t = pra_pkg::pra_llr_rec_t,
    parameter type axis_req_t = pra_pkg::pra_axis_llr_req_t,
    parameter type axis_rsp_t = pra_pkg::pra_axis_rsp_t
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      rec_valid_i,
    // Tag, RE and sequence number are only for the ROB.
    /* verilator lint_off UNUSEDSIGNAL */
    input  rec_t      rec_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      rec_ready_o,
    output axis_req_t axis_req_o,
    input  axis_rsp_t axis_rsp_i
);

  import pra_pkg::*;

  localparam int unsigned MaxBeats = (MaxBits + LlrPerBeat - 1) / LlrPerBeat;
  localparam int unsigned BeatW = (MaxBeats > 1) ? $clog2(MaxBeats) : 1;
  localparam int unsigned KeepW = LlrDataW / 8;
  localparam int unsigned LaneW = $clog2(LlrPerBeat + 1);
  localparam int unsigned LaneShift = $clog2(LlrPerBeat);

  // RESET RELEASE
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  // RECORD AND BEAT STATE
  logic [MaxBits-1:0][LlrW-1:0] llr_q;
  logic [BitCntW-1:0] n_bits_q;
  logic last_q;
  logic busy_q;
  logic [BeatW-1:0] beat_q;
  logic [BeatW-1:0] last_beat;
  logic beat_taken;
  logic final_beat;
  logic take;

  assign last_beat = BeatW'(((32'(n_bits_q) + LlrPerBeat - 1) >> LaneShift) - 1);
  assign final_beat = (beat_q == last_beat);
  assign beat_taken = busy_q && axis_rsp_i.tready;
  assign rec_ready_o = open_q && (!busy_q || (beat_taken && final_beat));
  assign take = rec_valid_i && rec_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      beat_q <= '0;
      last_q <= 1'b0;
    end else begin
      if (take) begin
        busy_q <= 1'b1;
        beat_q <= '0;
        last_q <= rec_i.last;
      end else if (beat_taken) begin
        if (final_beat) begin
          busy_q <= 1'b0;
        end else begin
          beat_q <= beat_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      llr_q <= rec_i.llr;
      n_bits_q <= rec_i.n_bits;
    end
  end

  // BEAT FORMAT
  logic [LaneW-1:0] lanes;  // LLRs in this beat
  logic [LlrDataW-1:0] data;
  logic [KeepW-1:0] keep;

  always_comb begin
    if (final_beat) begin
      lanes = LaneW'(32'(n_bits_q) - LlrPerBeat * 32'(beat_q));
    end else begin
      lanes = LaneW'(LlrPerBeat);
    end
    for (int i = 0; i < LlrPerBeat; i++) begin
      keep[i] = (i < 32'(lanes));
      data[i*LlrW+:LlrW] = keep[i] ? llr_q[LlrPerBeat*32'(beat_q)+i] : '0;
    end
  end

  always_comb begin
    axis_req_o = '0;
    axis_req_o.tvalid = busy_q;
    axis_req_o.tdata = data;
    axis_req_o.tkeep = keep;
    axis_req_o.tlast = final_beat && last_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic sva_off;
  assign sva_off = !rst_ni;

  stream_stable_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      axis_req_o.tvalid && !axis_rsp_i.tready |=> axis_req_o.tvalid && $stable(
      axis_req_o
  ))
  else $error("pra_egress: beat changed while stalled");

  record_bits_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      rec_valid_i |-> (rec_i.n_bits != '0) && (32'(rec_i.n_bits) <= MaxBits))
  else $error("pra_egress: record with %0d bits", rec_i.n_bits);
`endif

endmodule
