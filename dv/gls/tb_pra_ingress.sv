// Gate-level reset and framing test of the ingress netlist.
`timescale 1ns / 10ps
module tb_pra_ingress;

  localparam int unsigned Jobs = 8;
  localparam int unsigned Events = 8;
  localparam int unsigned Consumers = 3;  // gram, whiten, precode

  // Icarus does not read pra_pkg, so these layouts are restated here and
  // checked against the port widths.
  typedef struct packed {
    logic [3:0]  seq;
    logic        downlink;
    logic [6:0]  n_rx;
    logic [3:0]  n_layers;
    logic [15:0] qam;
    logic [6:0]  k;
    logic [4:0]  segments;
    logic [15:0] alpha;
    logic [31:0] n0;
    logic [15:0] gain;
    logic [4:0]  group_size;
    logic        mmse;
    logic        fill;
  } job_t;

  typedef struct packed {
    job_t          job;
    logic [1:0]    kind;
    logic [2:0]    col;
    logic [3:0]    re;
    logic          block;
    logic          drop;
    logic [4:0]    re_count;
    logic [1023:0] data;
  } beat_t;

  typedef struct packed {
    logic          tvalid;
    logic [1023:0] tdata;
    logic [3:0]    seq;
    logic          start;
    logic          tlast;
  } axis_t;

  localparam int unsigned EventW = 19;
  localparam int unsigned FramingError = 8;  // bit of an event entry
  localparam int unsigned FramingSeq = 4;  // low bit of its number

  localparam logic [1:0] KindChannel = 2'd0;
  localparam logic [1:0] KindSample = 2'd1;
  localparam logic [1:0] KindSymbol = 2'd2;
  localparam logic [1:0] KindClose = 2'd3;

  `include "gls_bench.svh"

  // DUT
  axis_t s_axis_req;
  logic s_axis_rsp;
  logic [Jobs-1:0] view_valid;
  job_t [Jobs-1:0] view_job;
  logic [3:0] jobq_pop;
  logic [Events*EventW-1:0] events;
  beat_t [Consumers-1:0] out_beat;
  logic [Consumers-1:0] out_valid;
  logic [Consumers-1:0] out_ready;

  pra_ingress dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axis_req_i   (s_axis_req),
      .s_axis_rsp_o   (s_axis_rsp),
      .jobq_view_i    ({view_valid, view_job}),
      .jobq_pop_o     (jobq_pop),
      .events_o       (events),
      .gram_beat_o    (out_beat[0]),
      .gram_valid_o   (out_valid[0]),
      .gram_ready_i   (out_ready[0]),
      .whiten_beat_o  (out_beat[1]),
      .whiten_valid_o (out_valid[1]),
      .whiten_ready_i (out_ready[1]),
      .precode_beat_o (out_beat[2]),
      .precode_valid_o(out_valid[2]),
      .precode_ready_i(out_ready[2])
  );

  task automatic drive_idle();
    s_axis_req = `GLS_PAYLOAD;
    s_axis_req.tvalid = 1'b0;
    view_valid = '0;
    view_job = `GLS_PAYLOAD;
    out_ready = '1;
  endtask

  // CONTROL OUTPUTS
  always @(negedge clk_i) begin
    if (check_known) begin
      `GLS_KNOWN(s_axis_rsp)
      `GLS_KNOWN(jobq_pop)
      `GLS_KNOWN(events)
      `GLS_KNOWN(out_valid)
    end
    if (check_quiet) begin
      `GLS_LOW(s_axis_rsp)
      `GLS_LOW(jobq_pop)
      `GLS_LOW(out_valid)
    end
  end

  // JOB QUEUE
  // The queue pops at the edge after jobq_pop_o is seen, as in pra_csr.
  logic [$bits(job_t)-1:0] queue[$];
  int unsigned pops = 0;

  task automatic show_queue();
    view_valid = '0;
    view_job   = '0;
    for (int n = 0; n < queue.size() && n < Jobs; n++) begin
      view_valid[n] = 1'b1;
      view_job[n]   = queue[n];
    end
  endtask

  // SCOREBOARD
  // Icarus keeps no queue of structs and no array of queues
  logic [$bits(beat_t)-1:0] expected_gram[$];
  logic [$bits(beat_t)-1:0] expected_whiten[$];
  logic [$bits(beat_t)-1:0] expected_precode[$];

  function automatic int unsigned waiting(int consumer);
    case (consumer)
      0: return expected_gram.size();
      1: return expected_whiten.size();
      default: return expected_precode.size();
    endcase
  endfunction

  function automatic void expect_beat(int consumer, beat_t beat);
    case (consumer)
      0: expected_gram.push_back(beat);
      1: expected_whiten.push_back(beat);
      default: expected_precode.push_back(beat);
    endcase
  endfunction

  function automatic beat_t next_beat(int consumer);
    case (consumer)
      0: return expected_gram.pop_front();
      1: return expected_whiten.pop_front();
      default: return expected_precode.pop_front();
    endcase
  endfunction

  int unsigned framing_errors = 0;
  int unsigned beats_checked = 0;
  logic [3:0] framing_seq;
  int unsigned first_taken_cycle = 0;
  int unsigned first_out_cycle = 0;
  int unsigned taken_cycle = 0;
  int unsigned release_cycle = 0;

  always @(negedge clk_i) begin
    if (check_known && !check_quiet) begin
      for (int consumer = 0; consumer < Consumers; consumer++) begin
        if (out_valid[consumer] === 1'b1 && out_ready[consumer] === 1'b1) begin
          check_beat(consumer);
        end
      end
      for (int entry = 0; entry < Events; entry++) begin
        if (events[entry*EventW+FramingError] === 1'b1) begin
          framing_errors++;
          framing_seq = events[entry*EventW+FramingSeq+:4];
        end
      end
      if (jobq_pop !== 4'd0) begin
        @(posedge clk_i);
        for (int n = 0; n < jobq_pop && queue.size() > 0; n++) begin
          void'(queue.pop_front());
        end
        pops += jobq_pop;
        #1 show_queue();
      end
    end
  end

  function automatic void check_beat(int consumer);
    beat_t seen;
    beat_t want;
    seen = out_beat[consumer];
    if (first_out_cycle == 0) first_out_cycle = cycle;
    if (waiting(consumer) == 0) begin
      gls_fail($sformatf("consumer %0d: unexpected beat of kind %0d", consumer, seen.kind));
      return;
    end
    want = next_beat(consumer);
    beats_checked++;
    // Only a close beat carries a defined job
    if (seen.kind != KindClose) begin
      seen.job = want.job;
    end
    if (seen.data !== want.data || seen.job !== want.job) begin
      gls_fail($sformatf(
               "consumer %0d: data or job of a beat of kind %0d differ", consumer, seen.kind));
    end
    seen.data = want.data;
    seen.job  = want.job;
    if (seen !== want) begin
      gls_fail($sformatf(
               "consumer %0d: kind %0d col %0d re %0d block %0d drop %0d count %0d",
               consumer,
               seen.kind,
               seen.col,
               seen.re,
               seen.block,
               seen.drop,
               seen.re_count
               ));
      gls_fail($sformatf(
               "consumer %0d: expected %0d %0d %0d %0d %0d %0d",
               consumer,
               want.kind,
               want.col,
               want.re,
               want.block,
               want.drop,
               want.re_count
               ));
    end
  endfunction

  // STIMULUS
  function automatic logic [1023:0] lanes(int unsigned serial, int unsigned used);
    logic [1023:0] data;
    data = '0;
    for (int lane = 0; lane < used; lane++) begin
      data[lane*32+:32] = {16'(serial * 7 + lane), 16'(serial * 3 + lane * 5)};
    end
    return data;
  endfunction

  function automatic beat_t routed(logic [1:0] kind, int unsigned col, int unsigned re,
                                   logic [1023:0] data);
    beat_t beat;
    beat = '0;
    beat.kind = kind;
    beat.col = 3'(col);
    beat.re = 4'(re);
    beat.data = data;
    return beat;
  endfunction

  function automatic beat_t close(job_t job, int unsigned re_count);
    beat_t beat;
    beat = '0;
    beat.job = job;
    beat.kind = KindClose;
    beat.re_count = 5'(re_count);
    beat.drop = re_count == 0;
    return beat;
  endfunction

  // A beat is offered from 1 ns after an edge until TREADY is seen high at a
  // falling edge, and is taken at the next rising edge.
  task automatic send(logic [1023:0] data, bit start, int unsigned seq, bit last);
    s_axis_req.tvalid = 1'b1;
    s_axis_req.tdata = data;
    s_axis_req.start = start;
    s_axis_req.seq = 4'(seq);
    s_axis_req.tlast = last;
    do @(negedge clk_i); while (s_axis_rsp !== 1'b1);
    if (first_taken_cycle == 0) first_taken_cycle = cycle;
    taken_cycle = cycle;
    @(posedge clk_i);
    #1 s_axis_req = '0;
  endtask

  function automatic job_t make_job(int unsigned seq, bit downlink, int unsigned layers,
                                    int unsigned group_size);
    job_t job;
    job = '0;
    job.seq = 4'(seq);
    job.downlink = downlink;
    job.n_rx = 7'd32;
    job.n_layers = 4'(layers);
    job.qam = 16'haaaa;
    job.k = 7'd32;
    job.segments = 5'd16;
    job.alpha = 16'h0180;
    job.n0 = 32'h0100_0000;
    job.gain = 16'h1000;
    job.group_size = 5'(group_size);
    return job;
  endfunction

  job_t uplink;
  job_t downlink;
  logic [1023:0] data;

  initial begin
    if ($bits(job_t) != 115 || $bits(beat_t) != 1155 || $bits(axis_t) != 1031) begin
      $display("ERROR: job, beat or stream layout does not match the ports");
      $finish;
    end
    gls_reset();
    gls_idle(IdleCycles);
    if (s_axis_rsp !== 1'b1) gls_fail("TREADY low on an idle stream");

    // Uplink job 0 (two layers, three REs) and downlink job 1 (one layer,
    // two REs), both on 32 antennas, so one beat per column or RE
    uplink   = make_job(0, 1'b0, 2, 3);
    downlink = make_job(1, 1'b1, 1, 2);
    queue.push_back(uplink);
    queue.push_back(downlink);
    #1 show_queue();
    @(posedge clk_i);
    #1;

    // The uplink group, with the whitening input stalled every third cycle
    fork
      begin
        for (int n = 0; n < 40; n++) begin
          out_ready[1] = (n % 3) != 2;
          @(posedge clk_i);
          #1;
        end
        out_ready[1] = 1'b1;
      end
    join_none
    for (int col = 0; col < 2; col++) begin
      data = lanes(col, 32);
      expect_beat(0, routed(KindChannel, col, 0, data));
      expect_beat(1, routed(KindChannel, col, 0, data));
      send(data, col == 0, 0, 1'b0);
    end
    for (int re = 0; re < 3; re++) begin
      data = lanes(10 + re, 32);
      expect_beat(1, routed(KindSample, 0, re, data));
      send(data, 1'b0, 0, re == 2);
    end
    expect_beat(0, close(uplink, 3));
    expect_beat(1, close(uplink, 3));

    // A group whose number 5 matches no queued job is discarded whole
    send(lanes(20, 32), 1'b1, 5, 1'b0);
    send(lanes(21, 32), 1'b0, 0, 1'b1);

    // The downlink group. Symbol lanes above the layer count are zero.
    data = lanes(30, 32);
    expect_beat(0, routed(KindChannel, 0, 0, data));
    expect_beat(2, routed(KindChannel, 0, 0, data));
    send(data, 1'b1, 1, 1'b0);
    for (int re = 0; re < 2; re++) begin
      data = lanes(40 + re, 1);
      expect_beat(2, routed(KindSymbol, 0, re, data));
      send(data, 1'b0, 0, re == 1);
    end
    expect_beat(0, close(downlink, 2));
    expect_beat(2, close(downlink, 2));
    gls_idle(40);
    show_queue();
    gls_idle(10);

    // RESULTS
    if (first_out_cycle != first_taken_cycle + 2) begin
      gls_fail($sformatf(
               "first beat taken in cycle %0d and offered in %0d, expected %0d",
               first_taken_cycle,
               first_out_cycle,
               first_taken_cycle + 2
               ));
    end
    for (int consumer = 0; consumer < Consumers; consumer++) begin
      if (waiting(consumer) != 0) begin
        gls_fail($sformatf("consumer %0d: %0d beats missing", consumer, waiting(consumer)));
      end
    end
    if (pops != 2 || queue.size() != 0) begin
      gls_fail($sformatf("%0d jobs popped, expected 2", pops));
    end
    if (framing_errors != 1 || framing_seq !== 4'd5) begin
      gls_fail($sformatf(
               "%0d framing errors (last number %0d), expected one with number 5",
               framing_errors,
               framing_seq
               ));
    end
    $display("beats %0d, pops %0d, framing errors %0d", beats_checked, pops, framing_errors);

    // Reset right after the start beat of job 2 is taken. Nothing of that
    // group may reach a consumer and no error is raised. The queue restarts
    // at number 0, and its first beat is offered from the first cycle after
    // the reset.
    queue.push_back(make_job(2, 1'b0, 1, 1));
    show_queue();
    @(posedge clk_i);
    #1 send(lanes(50, 32), 1'b1, 2, 1'b0);
    fork
      gls_reset_mid();
      begin
        @(posedge rst_ni);
        release_cycle = cycle;
        queue.delete();
        pops   = 0;
        uplink = make_job(0, 1'b0, 1, 1);
        queue.push_back(uplink);
        show_queue();
        data = lanes(60, 32);
        expect_beat(0, routed(KindChannel, 0, 0, data));
        expect_beat(1, routed(KindChannel, 0, 0, data));
        send(data, 1'b1, 0, 1'b0);
      end
    join
    if (taken_cycle != release_cycle + 1) begin
      gls_fail($sformatf(
               "first beat after the reset taken in cycle %0d, expected %0d",
               taken_cycle,
               release_cycle + 1
               ));
    end
    data = lanes(61, 32);
    expect_beat(1, routed(KindSample, 0, 0, data));
    send(data, 1'b0, 0, 1'b1);
    expect_beat(0, close(uplink, 1));
    expect_beat(1, close(uplink, 1));
    gls_idle(20);
    for (int consumer = 0; consumer < Consumers; consumer++) begin
      if (waiting(consumer) != 0) begin
        gls_fail($sformatf(
                 "consumer %0d: %0d beats missing after the reset", consumer, waiting(consumer)));
      end
    end
    if (pops != 1 || framing_errors != 1) begin
      gls_fail($sformatf(
               "after the reset: %0d pops and %0d framing errors in all, expected 1 and 1",
               pops,
               framing_errors
               ));
    end
    gls_finish("pra_ingress");
  end

endmodule
