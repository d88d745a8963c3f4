module tb_pra_ingress;

  import pra_pkg::*;

  localparam int unsigned Depth = 8;
  localparam int unsigned PopW = $clog2(JobQueueDepth + 1);
  localparam int unsigned NumOut = 3;
  localparam int unsigned OutGram = 0;
  localparam int unsigned OutWhiten = 1;
  localparam int unsigned OutPrecode = 2;
  localparam int unsigned WatchdogCycles = 400000;

  typedef logic [RxDataW-1:0] data_t;

  typedef struct {
    data_t      data;
    logic       start;
    logic [3:0] seq;
    logic       last;
  } src_beat_t;

  // CLOCK, RESET, DUT
  logic clk = 1'b0;
  logic rst_ni = 1'b1;
  pra_axis_rx_req_t axis_req;
  pra_axis_rsp_t axis_rsp;
  pra_jobq_view_t view;
  logic [PopW-1:0] pop;
  pra_event_t [Depth-1:0] events;
  pra_beat_t [NumOut-1:0] out_beat;
  logic [NumOut-1:0] out_valid;
  logic [NumOut-1:0] out_ready;

  always #5 clk = ~clk;

  pra_ingress #(
      .Cfg(FullCfg)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_ni),
      .s_axis_req_i(axis_req),
      .s_axis_rsp_o(axis_rsp),
      .jobq_view_i(view),
      .jobq_pop_o(pop),
      .events_o(events),
      .gram_beat_o(out_beat[OutGram]),
      .gram_valid_o(out_valid[OutGram]),
      .gram_ready_i(out_ready[OutGram]),
      .whiten_beat_o(out_beat[OutWhiten]),
      .whiten_valid_o(out_valid[OutWhiten]),
      .whiten_ready_i(out_ready[OutWhiten]),
      .precode_beat_o(out_beat[OutPrecode]),
      .precode_valid_o(out_valid[OutPrecode]),
      .precode_ready_i(out_ready[OutPrecode])
  );

  // The framer sees the beats that leave the receive skid buffer of the DUT
  logic front_valid;
  logic front_ready;
  pra_axis_rx_req_t front;

  assign front_valid = dut.main_valid_q;
  assign front_ready = dut.framer_ready;
  always_comb begin
    front = '0;
    front.tdata = dut.main_q.data;
    front.tuser = dut.main_q.user;
    front.tlast = dut.main_q.last;
  end

  // CHECKING
  int unsigned checks = 0;
  int unsigned cycle = 0;
  string scenario = "reset";
  bit trace = 1'b0;

  task automatic fail(input string what);
    $display("tb_pra_ingress: FAIL at cycle %0d in '%s': %s", cycle, scenario, what);
    $fatal(1, "tb_pra_ingress: FAIL");
  endtask

  task automatic expect_eq(input string what, input logic [63:0] seen, input logic [63:0] want);
    checks++;
    if (seen !== want) fail($sformatf("%s: expected 0x%0h, seen 0x%0h", what, want, seen));
  endtask

  function automatic string beat_text(pra_beat_t b);
    return $sformatf(
        "seq %0d kind %0d col %0d re %0d block %0d drop %0d re_count %0d data %0h..",
        b.job.seq,
        b.kind,
        b.col,
        b.re,
        b.block,
        b.drop,
        b.re_count,
        b.data[0]
    );
  endfunction

  // JOB QUEUE
  // Stands in for the CSR queue. Jobs are pushed in plan order and popped by
  // the count that the ingress returns.
  pra_job_t plan[$];
  int unsigned pushed = 0;
  bit pusher_on = 1'b1;
  pra_job_t hwq[$];

  // MODEL
  typedef enum {
    MIdle,
    MGroup
  } model_state_e;

  model_state_e m_state;
  logic m_alive;
  logic m_quiet;
  logic [3:0] m_last_seq;
  pra_job_t m_job;
  int m_index;
  int m_re_done;
  int m_expect_pop;
  pra_beat_t expected[NumOut][$];
  logic [3:0] expected_events[$];
  logic [3:0] seen_events[$];

  task automatic model_reset();
    m_state = MIdle;
    m_alive = 1'b0;
    m_quiet = 1'b0;
    m_last_seq = '0;
    m_index = 0;
    m_re_done = 0;
    for (int o = 0; o < NumOut; o++) expected[o].delete();
    expected_events.delete();
    seen_events.delete();
  endtask

  function automatic int blocks(pra_job_t job);
    return (int'(job.n_rx) + 31) / 32;
  endfunction

  function automatic int channel_beats(pra_job_t job);
    return int'(job.n_layers) * blocks(job);
  endfunction

  function automatic int re_beats(pra_job_t job);
    return job.downlink ? 1 : blocks(job);
  endfunction

  function automatic int group_beats(pra_job_t job);
    return channel_beats(job) + int'(job.group_size) * re_beats(job);
  endfunction

  task automatic emit(input pra_beat_t b);
    bit to_gram = (b.kind == BeatChannel) || (b.kind == BeatClose);
    bit to_whiten = !b.job.downlink && (b.kind != BeatSymbol);
    bit to_precode = b.job.downlink && (b.kind != BeatSample);
    if (to_gram) expected[OutGram].push_back(b);
    if (to_whiten) expected[OutWhiten].push_back(b);
    if (to_precode) expected[OutPrecode].push_back(b);
  endtask

  task automatic model_close(input bit error);
    pra_beat_t b = '0;
    b.job = m_job;
    b.kind = BeatClose;
    b.drop = (m_re_done == 0);
    b.re_count = ReCntW'(m_re_done);
    emit(b);
    if (error) expected_events.push_back(m_job.seq);
    if (trace)
      $display(
          "%0d: model close seq %0d error %0d re_done %0d", cycle, m_job.seq, error, m_re_done
      );
    m_quiet = 1'b0;
    m_state = MIdle;
  endtask

  task automatic model_group_beat(input src_beat_t s);
    pra_beat_t b = '0;
    int total = group_beats(m_job);
    int channel = channel_beats(m_job);
    bit final_beat = (m_index == total - 1);
    b.job  = m_job;
    b.data = s.data;
    if (m_index < channel) begin
      b.kind  = BeatChannel;
      b.col   = LayerIdxW'(m_index / blocks(m_job));
      b.block = AntBlockW'(m_index % blocks(m_job));
    end else begin
      int d = m_index - channel;
      b.kind = m_job.downlink ? BeatSymbol : BeatSample;
      b.re = ReIdxW'(d / re_beats(m_job));
      b.block = AntBlockW'(d % re_beats(m_job));
      if (d % re_beats(m_job) == re_beats(m_job) - 1) m_re_done++;
    end
    emit(b);
    m_index++;
    if (final_beat || s.last) model_close(!(final_beat && s.last));
  endtask

  // One accepted stream beat
  task automatic model_beat(input src_beat_t s);
    int hit = -1;
    if (m_state == MGroup && s.start) fail("early start beat taken before its close");
    if (m_state == MGroup) begin
      model_group_beat(s);
      return;
    end
    if (!s.start) begin
      if (!m_quiet) expected_events.push_back(m_last_seq);
      m_quiet = 1'b1;
      return;
    end
    if (hwq.size() == 0) fail("start beat taken with an empty queue");
    foreach (hwq[i]) begin
      if (hit < 0 && hwq[i].seq == s.seq) hit = i;
    end
    if (hit < 0) begin
      expected_events.push_back(s.seq);
      m_quiet = 1'b1;
      return;
    end
    for (int i = 0; i < hit; i++) expected_events.push_back(hwq[i].seq);
    m_expect_pop = hit + 1;
    m_job = hwq[hit];
    m_last_seq = s.seq;
    m_quiet = 1'b0;
    m_state = MGroup;
    m_index = 0;
    m_re_done = 0;
    model_group_beat(s);
  endtask

  // SOURCE AND SINKS
  src_beat_t source[$];
  int unsigned source_rate = 100;  // percent of cycles with a new beat offered
  int unsigned sink_rate = 100;  // percent of cycles with ready high
  int unsigned accepted = 0;
  int unsigned first_accept = 0;
  int unsigned last_accept = 0;
  bit source_taken = 1'b0;

  always @(negedge clk) begin
    bit offered;
    offered = axis_req.tvalid;
    if (source_taken) begin
      void'(source.pop_front());
      offered = 1'b0;
    end
    source_taken = 1'b0;

    // A beat once offered is held until it is taken
    if (!rst_ni) begin
      axis_req.tvalid <= 1'b0;
    end else if (!offered) begin
      if (source.size() > 0 && $urandom_range(99) < source_rate) begin
        axis_req.tvalid <= 1'b1;
        axis_req.tdata  <= source[0].data;
        axis_req.tuser  <= {source[0].seq, source[0].start};
        axis_req.tlast  <= source[0].last;
      end else begin
        axis_req.tvalid <= 1'b0;
      end
    end
    for (int o = 0; o < NumOut; o++) out_ready[o] <= ($urandom_range(99) < sink_rate);
  end

  // MONITOR
  always @(posedge clk) begin
    src_beat_t s;
    pra_beat_t b;
    cycle++;
    if (!rst_ni) begin
      expect_eq("TREADY in reset", 64'(axis_rsp.tready), 0);
      model_reset();
      hwq.delete();
      view <= '0;
    end else begin
      if (!m_alive) expect_eq("TREADY in the first cycle after reset", 64'(axis_rsp.tready), 0);

      // Events before the model adds its own
      for (int i = 0; i < Depth; i++) begin
        pra_event_t e;
        e = events[i];
        if (e.framing_error) seen_events.push_back(e.framing_seq);
        if (e.framing_error && trace) $display("%0d: seen framing error %0d", cycle, e.framing_seq);
        e.framing_error = 1'b0;
        e.framing_seq   = '0;
        expect_eq("unused event fields", 64'(e), 0);
      end

      // Stream beat
      if (axis_req.tvalid && axis_rsp.tready) begin
        if (accepted == 0) first_accept = cycle;
        last_accept = cycle;
        accepted++;
        source_taken = 1'b1;
      end

      // Framer input, behind the receive skid buffer
      m_expect_pop = 0;
      if (front_valid) begin
        s.data  = front.tdata;
        s.start = front.tuser[0];
        s.seq   = front.tuser[4:1];
        s.last  = front.tlast;
        if (s.start && m_state == MIdle && hwq.size() == 0) begin
          expect_eq("framer ready for a start beat with an empty queue", 64'(front_ready), 0);
        end
        // An offered start beat cuts the running group before it is taken
        if (s.start && m_state == MGroup) begin
          expect_eq("framer ready for an early start beat", 64'(front_ready), 0);
          model_close(1'b1);
        end
        if (front_ready) begin
          model_beat(s);
        end
      end
      expect_eq("pop count", 64'(pop), 64'(m_expect_pop));
      for (int i = 0; i < m_expect_pop; i++) void'(hwq.pop_front());

      // Consumers
      for (int o = 0; o < NumOut; o++) begin
        if (out_valid[o] && out_ready[o]) begin
          b = out_beat[o];
          checks++;
          if (expected[o].size() == 0)
            fail($sformatf("output %0d: unexpected %s", o, beat_text(b)));
          if (b !== expected[o][0]) begin
            fail($sformatf(
                 "output %0d: expected %s, seen %s", o, beat_text(expected[o][0]), beat_text(b)));
          end
          void'(expected[o].pop_front());
        end
      end

      // Framing errors in order
      while (seen_events.size() > 0 && expected_events.size() > 0) begin
        expect_eq("framing error number", 64'(seen_events[0]), 64'(expected_events[0]));
        void'(seen_events.pop_front());
        void'(expected_events.pop_front());
      end

      // Push judged against the level before the edge
      if (pusher_on && pushed < plan.size() && (hwq.size() + m_expect_pop) < Depth) begin
        hwq.push_back(plan[pushed]);
        pushed++;
      end
      view <= '0;
      for (int i = 0; i < hwq.size(); i++) begin
        view.valid[i] <= 1'b1;
        view.job[i]   <= hwq[i];
      end
      m_alive = 1'b1;
    end
  end

  // ABORT PATH
  // The ingress ties abort_i off, so the DMA's way of closing a group is
  // checked on a second framer driven directly.
  logic f_valid;
  logic f_ready;
  logic f_start;
  logic f_last;
  logic f_abort;
  logic [3:0] f_seq;
  data_t f_data;
  pra_jobq_view_t f_view;
  logic [PopW-1:0] f_pop;
  pra_event_t [Depth-1:0] f_events;
  logic f_out_valid;
  pra_beat_t f_out_beat;

  pra_framer #(
      .Cfg(FullCfg)
  ) u_abort_framer (
      .clk_i(clk),
      .rst_ni(rst_ni),
      .in_valid_i(f_valid),
      .in_ready_o(f_ready),
      .in_start_i(f_start),
      .in_seq_i(f_seq),
      .in_last_i(f_last),
      .in_data_i(f_data),
      .abort_i(f_abort),
      .jobq_view_i(f_view),
      .jobq_pop_o(f_pop),
      .events_o(f_events),
      .out_valid_o(f_out_valid),
      .out_ready_i(1'b1),
      .out_beat_o(f_out_beat)
  );

  // Uplink job of 64 antennas, 2 layers and 4 REs, so 4 channel beats and
  // 2 beats per RE
  task automatic abort_case(input int beats_before, input int re_count);
    pra_job_t job = '0;
    scenario = $sformatf("abort after %0d beats", beats_before);
    job.seq = 4'd5;
    job.n_rx = RxW'(64);
    job.n_layers = LayerW'(2);
    job.group_size = ReCntW'(4);
    job.k = KW'(8);
    job.segments = SegW'(4);
    f_view = '0;
    f_view.valid[0] = 1'b1;
    f_view.job[0] = job;
    for (int i = 0; i < beats_before; i++) begin
      f_valid = 1'b1;
      f_start = (i == 0);
      f_seq   = job.seq;
      f_last  = 1'b0;
      f_data  = random_data();
      #1;
      expect_eq("abort framer ready", 64'(f_ready), 1);
      expect_eq("abort framer pop", 64'(f_pop), (i == 0) ? 1 : 0);
      expect_eq("abort framer beat", 64'(f_out_valid), 1);
      expect_eq("abort framer events", 64'(f_events != '0), 0);
      @(negedge clk);
      f_view = '0;
    end
    f_valid = 1'b0;
    f_abort = 1'b1;
    #1;
    expect_eq("close on abort", 64'(f_out_valid), 1);
    expect_eq("close kind", 64'(f_out_beat.kind), 64'(BeatClose));
    expect_eq("close drop", 64'(f_out_beat.drop), 64'(re_count == 0));
    expect_eq("close REs", 64'(f_out_beat.re_count), 64'(re_count));
    expect_eq("close job", 64'(f_out_beat.job.seq), 5);
    expect_eq("no framing error on abort", 64'(f_events != '0), 0);
    @(negedge clk);
    f_abort = 1'b0;
    f_valid = 1'b1;
    f_start = 1'b0;
    #1;
    expect_eq("stray beat after abort taken", 64'(f_ready), 1);
    expect_eq("stray beat after abort flagged", 64'(f_events[0].framing_error), 1);
    expect_eq("stray beat after abort number", 64'(f_events[0].framing_seq), 5);
    @(negedge clk);
    f_valid = 1'b0;
  endtask

  // STIMULUS
  int unsigned seed = 1;
  logic [3:0] next_seq = '0;

  function automatic data_t random_data();
    data_t d;
    for (int w = 0; w < RxDataW / 32; w++) d[32*w+:32] = $urandom;
    return d;
  endfunction

  // Adds a random job to the plan and returns its index
  task automatic plan_job(output int index, input int downlink = -1);
    pra_job_t job = '0;
    int n_rx = ($urandom_range(2) == 0) ? 64 : $urandom_range(1, 64);
    job.seq = next_seq;
    job.downlink = (downlink < 0) ? 1'($urandom) : 1'(downlink);
    job.n_rx = RxW'(n_rx);
    job.n_layers = LayerW'($urandom_range(1, (n_rx < 8) ? n_rx : 8));
    for (int j = 0; j < MaxLayers; j++) job.qam[j] = pra_qam_e'($urandom_range(3));
    job.k = KW'($urandom_range(1, 64));
    job.segments = SegW'($urandom_range(1, 16));
    job.alpha = AlphaW'($urandom_range(1, 65535));
    job.n0 = $urandom_range(1, 32'hFFFF_FFFF);
    job.gain = GainW'($urandom);
    job.group_size = ReCntW'($urandom_range(1, 16));
    job.mmse = 1'($urandom);
    job.fill = pra_fill_e'($urandom_range(1));
    next_seq++;
    plan.push_back(job);
    index = plan.size() - 1;
  endtask

  task automatic wait_pushed(input int index);
    int unsigned guard = 0;
    while (pushed <= index) begin
      @(negedge clk);
      if (++guard > 2000) fail("job never pushed");
    end
  endtask

  // Queues the beats of a group. Up to send beats go out, and TLAST is set on
  // beat last_at (none when negative).
  task automatic send_group(input int index, input int send = -1, input int last_at = -2,
                            input int seq = -1);
    pra_job_t job = plan[index];
    int total = group_beats(job);
    src_beat_t s;
    if (send < 0) send = total;
    if (last_at == -2) last_at = total - 1;
    for (int i = 0; i < send; i++) begin
      s.data  = random_data();
      s.start = (i == 0);
      s.seq   = (seq < 0) ? job.seq : 4'(seq);
      s.last  = (i == last_at);
      source.push_back(s);
    end
  endtask

  task automatic send_strays(input int count);
    src_beat_t s;
    for (int i = 0; i < count; i++) begin
      s.data  = random_data();
      s.start = 1'b0;
      s.seq   = 4'($urandom);
      s.last  = 1'($urandom);
      source.push_back(s);
    end
  endtask

  task automatic good_group(input int downlink = -1);
    int index;
    plan_job(index, downlink);
    wait_pushed(index);
    send_group(index);
  endtask

  task automatic drain();
    int unsigned guard = 0;
    do begin
      @(negedge clk);
      if (++guard > 20000) fail("stream never drained");
    end while (source.size() > 0 || axis_req.tvalid || expected[0].size() > 0 ||
               expected[1].size() > 0 || expected[2].size() > 0);
    repeat (3) @(negedge clk);
    expect_eq("framing errors reported", 64'(seen_events.size()), 0);
    expect_eq("framing errors expected", 64'(expected_events.size()), 0);
  endtask

  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_ni = 1'b0;
    source.delete();
    plan.delete();
    pushed   = 0;
    next_seq = '0;
    repeat (cycles) @(negedge clk);
  endtask

  // One fault followed by good groups
  task automatic fault_case(input int kind);
    int a, b, c, d, total, k;
    case (kind)
      0: begin
        scenario = "missing TLAST";
        plan_job(a);
        wait_pushed(a);
        send_group(a, -1, -1);
      end
      1: begin
        scenario = "spurious TLAST in the channel part";
        plan_job(a);
        wait_pushed(a);
        k = $urandom_range(channel_beats(plan[a]) - 1);
        send_group(a, ($urandom_range(1) == 0) ? k + 1 : -1, k);
      end
      2: begin
        scenario = "spurious TLAST in the sample part";
        plan_job(a);
        wait_pushed(a);
        total = group_beats(plan[a]);
        k = $urandom_range(channel_beats(plan[a]), total - 2);
        send_group(a, ($urandom_range(1) == 0) ? k + 1 : -1, k);
      end
      3: begin
        scenario = "sequence gap";
        plan_job(a);
        plan_job(b);
        if ($urandom_range(1) == 0) plan_job(c);
        wait_pushed(plan.size() - 1);
        send_group(plan.size() - 1);
      end
      4: begin
        scenario = "resent stale group number";
        plan_job(a);
        wait_pushed(a);
        send_group(a, channel_beats(plan[a]) + 1, channel_beats(plan[a]));
        plan_job(b);
        plan_job(c);
        plan_job(d);
        wait_pushed(d);
        drain();
        expect_eq("jobs queued before the stale group", 64'(hwq.size()), 3);
        send_group(a);
        drain();
        expect_eq("jobs queued after the stale group", 64'(hwq.size()), 3);
        send_group(b);
        send_group(c);
        send_group(d);
      end
      5: begin
        scenario = "early start marker in the channel part";
        plan_job(a);
        wait_pushed(a);
        send_group(a, $urandom_range(1, channel_beats(plan[a])), -1);
      end
      6: begin
        scenario = "early start marker in the sample part";
        plan_job(a);
        wait_pushed(a);
        send_group(a, $urandom_range(channel_beats(plan[a]) + 1, group_beats(plan[a]) - 1), -1);
      end
      default: begin
        scenario = "stray beats between groups";
        good_group();
        send_strays($urandom_range(1, 5));
      end
    endcase
    for (int n = $urandom_range(1, 3); n > 0; n--) good_group();
  endtask

  initial begin
    int index;
    int unsigned beats;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    axis_req = '0;
    out_ready = '0;
    view = '0;
    {f_valid, f_start, f_last, f_abort, f_seq, f_data, f_view} = '0;
    model_reset();
    rst_ni = 1'b0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    // Good groups back to back at full rate
    scenario = "full rate";
    pusher_on = 1'b1;
    beats = 0;
    for (int n = 0; n < 6; n++) plan_job(index, n % 2);
    wait_pushed(5);
    accepted = 0;
    for (int n = 0; n < 6; n++) begin
      send_group(n);
      beats += group_beats(plan[n]);
    end
    drain();
    expect_eq("cycles for six groups at full rate", 64'(last_accept - first_accept + 1),
              64'(beats + 5));

    // Good groups with random backpressure
    scenario = "good groups with backpressure";
    source_rate = 80;
    sink_rate = 60;
    for (int n = 0; n < 20; n++) good_group();
    drain();

    // Start beat waiting for its job
    scenario  = "empty queue";
    pusher_on = 1'b0;
    plan_job(index);
    send_group(index);
    repeat (20) @(negedge clk);
    // The skid buffer takes the start beat and the one after it
    expect_eq("start beat held while the queue is empty", 64'(source.size()), 64'(group_beats(
              plan[index]) - 2));
    pusher_on = 1'b1;
    drain();

    // Every fault, then a random mix
    for (int kind = 0; kind < 8; kind++) begin
      fault_case(kind);
      drain();
    end
    for (int n = 0; n < 120; n++) begin
      source_rate = $urandom_range(50, 100);
      sink_rate   = $urandom_range(30, 100);
      if ($urandom_range(2) == 0) good_group();
      else fault_case($urandom_range(7));
      if ($urandom_range(3) == 0) drain();
    end
    drain();

    // Reset in mid-group, then a beat offered in the first cycle after reset
    for (int n = 0; n < 4; n++) begin
      scenario = "reset in mid-group";
      good_group();
      good_group();
      repeat ($urandom_range(5, 40)) @(negedge clk);
      do_reset($urandom_range(1, 3));
      send_strays(1);
      #1 axis_req.tvalid = 1'b1;
      axis_req.tdata = source[0].data;
      axis_req.tuser = {source[0].seq, source[0].start};
      axis_req.tlast = source[0].last;
      rst_ni = 1'b1;
      scenario = "beat in the first cycle after reset";
      expect_eq("TREADY in the first cycle after reset", 64'(axis_rsp.tready), 0);
      for (int g = 0; g < 3; g++) good_group();
      drain();
    end

    // Group closed by abort_i, in the channel part and in the samples
    abort_case(3, 0);
    abort_case(4, 0);
    abort_case(6, 1);
    abort_case(7, 1);
    abort_case(11, 3);

    $display("tb_pra_ingress: %0d cycles, %0d beats taken", cycle, accepted);
    $display("tb_pra_ingress: PASS (%0d checks)", checks);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    fail("watchdog expired");
  end

endmodule
