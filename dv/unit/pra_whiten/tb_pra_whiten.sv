// Self-checking testbench of the whitening unit with engine and ROB models.
module tb_pra_whiten;

  import pra_pkg::*;
  import tb_whiten_pkg::*;

  localparam pra_cfg_t Cfg = FullCfg;
  localparam int NumEngines = Cfg.num_engines;
  localparam int NumReq = NumEngines * 5;
  localparam int Slots = Cfg.ctx_slots;
  localparam longint Watchdog = 200000;

  // DUT
  logic                                       clk;
  logic                                       rst_n = 1'b1;
  logic                                       beat_valid;
  pra_beat_t                                  beat;
  logic                                       beat_ready;
  logic                                       fact_valid;
  pra_fact_t                                  fact;
  logic                                       fact_ready;
  logic         [NumEngines-1:0]              vec_valid;
  pra_vec_t                                   vec           [NumEngines];
  logic         [NumEngines-1:0]              vec_ready;
  logic         [NumEngines-1:0]              rob_free;
  logic         [NumEngines-1:0][RobIdxW-1:0] rob_tag;
  logic         [NumEngines-1:0]              rob_alloc;
  logic         [    NumReq-1:0]              req_valid;
  pra_ctx_req_t                               req           [    NumReq];
  logic         [    NumReq-1:0]              req_ready;
  logic         [    NumReq-1:0]              rsp_valid;
  pra_ctx_rsp_t                               rsp;
  logic         [NumEngines-1:0]              release_valid;
  logic         [NumEngines-1:0][  SlotW-1:0] release_slot;
  logic         [          31:0]              stall_cycles;

  pra_whiten #(
      .Cfg(Cfg)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .beat_valid_i       (beat_valid),
      .beat_i             (beat),
      .beat_ready_o       (beat_ready),
      .fact_valid_i       (fact_valid),
      .fact_i             (fact),
      .fact_ready_o       (fact_ready),
      .vec_valid_o        (vec_valid),
      .vec_o              (vec),
      .vec_ready_i        (vec_ready),
      .rob_free_i         (rob_free),
      .rob_tag_i          (rob_tag),
      .rob_alloc_o        (rob_alloc),
      .ctx_req_valid_i    (req_valid),
      .ctx_req_i          (req),
      .ctx_req_ready_o    (req_ready),
      .ctx_rsp_valid_o    (rsp_valid),
      .ctx_rsp_o          (rsp),
      .ctx_release_valid_i(release_valid),
      .ctx_release_slot_i (release_slot),
      .stall_cycles_o     (stall_cycles)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // TESTBENCH STATE
  // Loop bounds add this variable so that the simulator keeps the loops
  // rolled, which keeps the build short.
  int rolled;
  longint cycle;
  longint since_reset;
  int checks;
  string phase;

  pra_beat_t beat_q[$];
  int beat_gap_q[$];
  whiten_group beat_group_q[$];
  int beat_mark_q[$];  // 1 last channel beat, 2 close
  int beat_rate;
  bit beat_in_reset;

  whiten_group fact_group_q[$];
  longint fact_time[int];
  longint fact_ack[int];
  bit closed[int];

  whiten_group expect_group_q[$];
  int expect_re_q[$];

  held_vector held[NumEngines][$];
  ctx_read read_q[NumReq][$];
  ctx_read pending_q[NumReq][$];
  int slot_owner[Slots];
  int slot_remaining[Slots];
  logic [RobIdxW-1:0] tag_count[NumEngines];

  int ready_rate;
  int rob_rate;
  int release_min;
  int release_span;
  bit hold_releases;
  bit sync_releases;
  int multi_release_cycles;
  int same_slot_release_cycles;
  int next_gid;
  int first_cycle_beats;

  longint vector_cycle[int][int];  // [gid][re]

  for (genvar engine = 0; engine < NumEngines; engine++) begin : gen_tags
    assign rob_tag[engine] = tag_count[engine];
  end

  function automatic void fail(string what);
    $display("tb_pra_whiten: FAIL in phase '%s' at cycle %0d: %s", phase, cycle, what);
    $fatal(1, "tb_pra_whiten: FAIL");
  endfunction

  function automatic void clear_state();
    last_engine = NumEngines - 1;
    last_requester = NumReq - 1;
    beat_q.delete();
    beat_gap_q.delete();
    beat_group_q.delete();
    beat_mark_q.delete();
    fact_group_q.delete();
    expect_group_q.delete();
    expect_re_q.delete();
    for (int engine = 0; engine < NumEngines + rolled; engine++) begin
      held[engine].delete();
      tag_count[engine] = '0;
    end
    for (int r = 0; r < NumReq + rolled; r++) begin
      read_q[r].delete();
      pending_q[r].delete();
    end
    for (int slot = 0; slot < Slots + rolled; slot++) begin
      slot_owner[slot] = -1;
      slot_remaining[slot] = 0;
    end
  endfunction

  // GROUP STIMULUS
  function automatic whiten_group make_group(int n_rx, int n_layers, int size, int count,
                                             real cond);
    whiten_group group;
    group = new(next_gid, n_rx, n_layers, size, count, cond);
    next_gid++;
    return group;
  endfunction

  function automatic void push_beat(whiten_group group, pra_beat_t value, int gap, int mark);
    beat_q.push_back(value);
    beat_gap_q.push_back(gap);
    beat_group_q.push_back(group);
    beat_mark_q.push_back(mark);
  endfunction

  function automatic void send_group(whiten_group group);
    int channel_beats;
    int sent;
    channel_beats = group.n_layers * group.n_blocks;
    sent = 0;
    for (int col = 0; col < group.n_layers; col++) begin
      for (int block = 0; block < group.n_blocks; block++) begin
        if (!group.drop || sent < group.drop_beats) begin
          push_beat(group, group.beat(BeatChannel, col, block), 0,
                    (sent == channel_beats - 1) ? 1 : 0);
        end
        sent++;
      end
    end
    if (!group.drop) begin
      for (int re = 0; re < group.re_count; re++) begin
        for (int block = 0; block < group.n_blocks; block++) begin
          push_beat(group, group.beat(BeatSample, re, block), 0, 0);
        end
      end
      if (group.partial_re && group.re_count < group.group_size) begin
        push_beat(group, group.beat(BeatSample, group.re_count, 0), 0, 0);
      end
      fact_group_q.push_back(group);
      for (int re = 0; re < group.re_count; re++) begin
        expect_group_q.push_back(group);
        expect_re_q.push_back(re);
      end
    end
    push_beat(group, group.close_beat(), group.pause_before_close, 2);
  endfunction

  // BEAT DRIVER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= beat_in_reset && (beat_q.size() > 0);
      if (beat_q.size() > 0) beat <= beat_q[0];
    end else begin
      bit waiting;
      waiting = beat_valid && !beat_ready;
      if (beat_valid && beat_ready) begin
        whiten_group group;
        group = beat_group_q[0];
        if (beat_q.size() == 0 || beat != beat_q[0]) fail("beat driver lost its beat");
        if (beat_mark_q[0] == 1) fact_time[group.gid] = cycle + group.fact_delay;
        if (beat_mark_q[0] == 2) closed[group.gid] = 1'b1;
        void'(beat_q.pop_front());
        void'(beat_gap_q.pop_front());
        void'(beat_group_q.pop_front());
        void'(beat_mark_q.pop_front());
      end
      if (!waiting) begin
        beat_valid <= 1'b0;
        if (beat_q.size() > 0) begin
          if (beat_gap_q[0] > 0) begin
            beat_gap_q[0]--;
          end else if (int'($urandom % 100) < beat_rate) begin
            beat_valid <= 1'b1;
            beat <= beat_q[0];
          end
        end
      end
    end
  end

  // FACTORIZATION DRIVER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fact_valid <= 1'b0;
    end else begin
      bit waiting;
      waiting = fact_valid && !fact_ready;
      if (fact_valid && fact_ready) begin
        whiten_group group;
        group = fact_group_q.pop_front();
        if (!closed.exists(group.gid))
          fail($sformatf("group %0d factorization taken before its close", group.gid));
        fact_ack[group.gid] = cycle;
        checks++;
      end
      if (!waiting) begin
        fact_valid <= 1'b0;
        if (fact_group_q.size() > 0 && fact_time.exists(
                fact_group_q[0].gid
            ) && cycle >= fact_time[fact_group_q[0].gid]) begin
          fact_valid <= 1'b1;
          fact <= fact_group_q[0].fact;
        end
      end
    end
  end

  // ENGINES, ROB AND CONTEXT READS
  int last_engine;
  int last_requester;

  function automatic int next_choice(logic [NumReq-1:0] requests, int last, int count);
    for (int offset = 1; offset <= count + rolled; offset++) begin
      int index;
      index = (last + offset) % count;
      if (requests[index]) return index;
    end
    return -1;
  endfunction

  function automatic void check_vector(int engine, pra_vec_t seen);
    whiten_group group;
    int re;
    held_vector entry;
    if (expect_group_q.size() == 0)
      fail($sformatf("unexpected vector re %0d seq %0d", seen.re, seen.seq));
    group = expect_group_q.pop_front();
    re = expect_re_q.pop_front();
    if (seen.re != ReIdxW'(re) || seen.seq != group.job.seq || seen.n_layers != group.job.n_layers
        || seen.last != (re == group.re_count - 1)) begin
      fail($sformatf(
           "group %0d: expected re %0d seq %0d layers %0d last %0d, seen re %0d seq %0d layers %0d last %0d",
           group.gid,
           re,
           group.job.seq,
           group.n_layers,
           re == group.re_count - 1,
           seen.re,
           seen.seq,
           seen.n_layers,
           seen.last
           ));
    end
    for (int depth = 0; depth < MaxLayers + rolled; depth++) begin
      pra_cplx_z_t expected;
      expected = (depth < group.n_layers) ? group.z[re][depth] : '0;
      if (seen.z[depth] != expected) begin
        fail($sformatf(
             "group %0d (%0d layers, %0d antennas, exp %0d) re %0d depth %0d: expected z (%0d, %0d), seen (%0d, %0d)",
             group.gid,
             group.n_layers,
             group.n_rx,
             group.exp,
             re,
             depth,
             $signed(
                 expected.re
             ),
             $signed(
                 expected.im
             ),
             $signed(
                 seen.z[depth].re
             ),
             $signed(
                 seen.z[depth].im
             )
             ));
      end
    end
    if (seen.tag != tag_count[engine])
      fail($sformatf("engine %0d tag %0d, offered %0d", engine, seen.tag, tag_count[engine]));
    if (!closed.exists(group.gid))
      fail($sformatf("group %0d dispatched before its close beat", group.gid));
    if (!fact_ack.exists(group.gid))
      fail($sformatf("group %0d dispatched before its load", group.gid));
    if (re == 0) begin
      if (slot_owner[seen.slot] != -1) begin
        fail($sformatf(
             "group %0d loaded slot %0d still held by group %0d",
             group.gid,
             seen.slot,
             slot_owner[seen.slot]
             ));
      end
      slot_owner[seen.slot] = group.gid;
      slot_remaining[seen.slot] = group.re_count;
      group.slot = int'(seen.slot);
    end else if (int'(seen.slot) != group.slot) begin
      fail($sformatf(
           "group %0d re %0d in slot %0d, group slot %0d", group.gid, re, seen.slot, group.slot));
    end
    vector_cycle[group.gid][re] = cycle;
    checks++;

    entry = new();
    entry.group = group;
    entry.re = re;
    entry.slot = group.slot;
    entry.reads_left = 0;
    entry.release_time = cycle + release_min + ((release_span > 0) ? ($urandom % release_span) : 0);
    held[engine].push_back(entry);
    for (int depth = 0; depth <= group.n_layers + rolled; depth++) begin
      ctx_read read;
      read = new();
      read.owner = entry;
      read.depth = (depth == group.n_layers) ? int'($urandom % group.n_layers) : depth;
      read_q[engine*5+((depth==group.n_layers)?4 : depth%4)].push_back(read);
      entry.reads_left++;
    end
  endfunction

  function automatic void check_response(int requester, ctx_read read);
    whiten_group group;
    group = read.owner.group;
    if (read.due != cycle)
      fail($sformatf("requester %0d response at %0d, due %0d", requester, cycle, read.due));
    if (rsp.grp != group.fact.grp)
      fail($sformatf("requester %0d group %0d: scalars differ", requester, group.gid));
    if (rsp.qam != group.job.qam[group.perm[read.depth]]) begin
      fail($sformatf(
           "requester %0d group %0d depth %0d: qam %0d, expected %0d",
           requester,
           group.gid,
           read.depth,
           rsp.qam,
           group.job.qam[group.perm[read.depth]]
           ));
    end
    for (int col = 0; col < MaxLayers + rolled; col++) begin
      pra_cplx_l_t expected;
      expected = (col <= read.depth) ? group.fact.l[read.depth][col] : '0;
      if (rsp.row[col] != expected) begin
        fail(
            $sformatf(
            "requester %0d group %0d row %0d col %0d differs", requester, group.gid, read.depth, col
            ));
      end
    end
    read.owner.reads_left--;
    checks++;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_ready     <= '0;
      rob_free      <= '0;
      release_valid <= '0;
      req_valid     <= '0;
    end else begin
      int releases;
      int slot_releases[Slots];

      // Round-robin choices
      if (vec_valid != '0) begin
        int expected;
        expected = next_choice(vec_ready & rob_free, last_engine, NumEngines);
        if (!vec_valid[expected])
          fail($sformatf("vector went to an engine other than %0d", expected));
        last_engine = expected;
        checks++;
      end
      if (req_ready != '0) begin
        int expected;
        expected = next_choice(req_valid, last_requester, NumReq);
        if (!req_ready[expected])
          fail($sformatf("grant went to a requester other than %0d", expected));
        last_requester = expected;
        checks++;
      end

      // Vector handshakes
      for (int engine = 0; engine < NumEngines + rolled; engine++) begin
        if (rob_alloc[engine] != vec_valid[engine])
          fail($sformatf("engine %0d alloc without vector", engine));
        if (vec_valid[engine]) begin
          if (!vec_ready[engine] || !rob_free[engine])
            fail($sformatf("engine %0d offered a vector it cannot take", engine));
          check_vector(engine, vec[engine]);
          tag_count[engine] <= tag_count[engine] + 1'b1;
        end
      end

      // Context reads
      for (int r = 0; r < NumReq + rolled; r++) begin
        if (req_ready[r]) begin
          ctx_read read;
          if (!req_valid[r]) fail($sformatf("requester %0d granted without request", r));
          read = read_q[r].pop_front();
          read.due = cycle + 2;
          pending_q[r].push_back(read);
        end
        if (rsp_valid[r]) begin
          if (pending_q[r].size() == 0)
            fail($sformatf("requester %0d response without request", r));
          check_response(r, pending_q[r].pop_front());
        end
        if (pending_q[r].size() > 0 && pending_q[r][0].due < cycle)
          fail($sformatf("requester %0d response missing", r));
        if (!(req_valid[r] && !req_ready[r])) begin
          req_valid[r] <= 1'b0;
          if (read_q[r].size() > 0 && ($urandom % 4) != 0) begin
            req_valid[r] <= 1'b1;
            req[r].slot  <= SlotW'(read_q[r][0].owner.slot);
            req[r].depth <= LayerIdxW'(read_q[r][0].depth);
          end
        end
      end

      // Releases
      releases = 0;
      for (int slot = 0; slot < Slots + rolled; slot++) slot_releases[slot] = 0;
      release_valid <= '0;
      for (int engine = 0; engine < NumEngines + rolled; engine++) begin
        if (!hold_releases && (!sync_releases || (cycle % 32) == 0)) begin
          for (int index = 0; index < held[engine].size(); index++) begin
            held_vector entry;
            entry = held[engine][index];
            if (entry.reads_left == 0 && cycle >= entry.release_time) begin
              release_valid[engine] <= 1'b1;
              release_slot[engine]  <= SlotW'(entry.slot);
              slot_remaining[entry.slot]--;
              if (slot_remaining[entry.slot] < 0) fail("model released too often");
              if (slot_remaining[entry.slot] == 0) slot_owner[entry.slot] = -1;
              entry.group.released++;
              slot_releases[entry.slot]++;
              releases++;
              held[engine].delete(index);
              break;
            end
          end
        end
      end
      if (releases > 1) multi_release_cycles++;
      for (int slot = 0; slot < Slots + rolled; slot++) begin
        if (slot_releases[slot] > 1) same_slot_release_cycles++;
      end

      for (int engine = 0; engine < NumEngines + rolled; engine++) begin
        vec_ready[engine] <= int'($urandom % 100) < ready_rate;
        rob_free[engine]  <= int'($urandom % 100) < rob_rate;
      end
    end
  end

  // CYCLE COUNT AND RESET RULE
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      since_reset <= 0;
      if (beat_ready || fact_ready || req_ready != '0 || vec_valid != '0) fail("transfer in reset");
    end else begin
      since_reset <= since_reset + 1;
      if (since_reset == 0) begin
        if (beat_ready || fact_ready || req_ready != '0)
          fail("transfer accepted in the first cycle after reset");
        if (beat_valid) first_cycle_beats++;
      end
    end
  end

  // PHASES
  function automatic bit idle();
    if (beat_q.size() != 0 || fact_group_q.size() != 0 || expect_group_q.size() != 0) return 1'b0;
    for (int engine = 0; engine < NumEngines + rolled; engine++) begin
      if (held[engine].size() != 0) return 1'b0;
    end
    for (int r = 0; r < NumReq + rolled; r++) begin
      if (read_q[r].size() != 0 || pending_q[r].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic drain();
    longint start;
    start = cycle;
    while (!idle()) begin
      @(posedge clk);
      if (cycle - start > Watchdog) begin
        fail($sformatf(
             "watchdog: %0d beats, %0d factorizations, %0d vectors outstanding",
             beat_q.size(),
             fact_group_q.size(),
             expect_group_q.size()
             ));
      end
    end
    repeat (4) @(posedge clk);
    for (int slot = 0; slot < Slots + rolled; slot++) begin
      if (dut.u_ctx_store.count_q[slot] != '0)
        fail($sformatf("slot %0d not free after the phase", slot));
      checks++;
    end
  endtask

  task automatic reset_dut(bit beat_first);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    clear_state();
    beat_in_reset = beat_first;
    if (beat_first) begin
      whiten_group group;
      group = make_group(64, 4, 16, 16, 10.0);
      send_group(group);
    end
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic whiten_group random_group();
    whiten_group group;
    int n_layers;
    int n_rx;
    int size;
    int count;
    int kind;
    n_layers = 1 + int'($urandom % 8);
    n_rx = n_layers + int'($urandom % (65 - n_layers));
    size = 1 + int'($urandom % 16);
    kind = int'($urandom % 20);
    count = size;
    if (kind < 3) count = 1 + int'($urandom % size) - 1;
    if (kind == 3) count = 0;
    group = make_group(n_rx, n_layers, size, count, 1.0 + 99.0 * uniform());
    group.partial_re = 1'($urandom);
    group.fact_delay = int'($urandom % 200);
    if (kind == 4 || kind == 5) begin
      group.drop = 1'b1;
      group.drop_beats = int'($urandom % (n_layers * group.n_blocks));
    end
    return group;
  endfunction

  function automatic void traffic(int full, int ready, int rob, int rel_min, int rel_span);
    beat_rate = full;
    ready_rate = ready;
    rob_rate = rob;
    release_min = rel_min;
    release_span = rel_span;
  endfunction

  real worst_a_err;

  initial begin
    int seed;
    int stall_before;
    int multi_before;
    int same_before;
    whiten_group slow;
    whiten_group dr[5];
    longint first_load;
    longint period_start;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_pra_whiten: seed %0d", seed);
    rolled = 0;
    checks = 0;
    first_cycle_beats = 0;
    cycle = 0;
    next_gid = 0;
    worst_a_err = 0.0;
    hold_releases = 1'b0;
    sync_releases = 1'b0;
    multi_release_cycles = 0;
    same_slot_release_cycles = 0;
    beat_valid = 1'b0;
    fact_valid = 1'b0;
    traffic(100, 70, 70, 20, 300);

    // Beat in the first cycle after reset
    phase = "first cycle after reset";
    reset_dut(1'b1);
    drain();

    // Full-rate groups with backpressure
    phase = "full rate with backpressure";
    traffic(100, 60, 60, 20, 400);
    for (int index = 0; index < 10 + rolled; index++) begin
      whiten_group group;
      group = make_group(64, 4, 16, 16, 1.0 + 99.0 * uniform());
      group.fact_delay = int'($urandom % 200);
      if (group.a_rel_err > worst_a_err) worst_a_err = group.a_rel_err;
      send_group(group);
    end
    drain();

    // Random shapes, cut, empty and dropped groups
    phase = "random groups";
    traffic(80, 70, 80, 10, 300);
    for (int index = 0; index < 40 + rolled; index++) begin
      whiten_group group;
      group = random_group();
      if (group.a_rel_err > worst_a_err) worst_a_err = group.a_rel_err;
      send_group(group);
    end
    begin
      whiten_group group;
      group = make_group(64, 4, 16, 0, 10.0);
      group.partial_re = 1'b1;
      send_group(group);
      group = make_group(64, 4, 16, 9, 10.0);
      group.partial_re = 1'b1;
      send_group(group);
      group = make_group(64, 4, 16, 0, 10.0);
      group.drop = 1'b1;
      group.drop_beats = 5;
      send_group(group);
      group = make_group(64, 8, 16, 16, 100.0);
      send_group(group);
      for (int index = 0; index < 6 + rolled; index++) begin
        group = make_group(1 + int'($urandom % 64), 1, 16, 16, 1.0);
        if (index >= 2)
          group = make_group(8 + int'($urandom % 57), 1 + int'($urandom % 8), 16, 16, 1.0);
        group.override_factor(1 + index % 2);
        send_group(group);
      end
    end
    drain();

    // Five groups against four slots
    phase = "new group while older groups hold slots";
    traffic(100, 100, 100, 0, 1);
    hold_releases = 1'b1;
    stall_before  = stall_cycles;
    for (int index = 0; index < 5 + rolled; index++) begin
      dr[index] = make_group(64, 4, 16, 16, 20.0);
      send_group(dr[index]);
    end
    while (!(vector_cycle.exists(
        dr[3].gid
    ) && vector_cycle[dr[3].gid].size() == 16)) begin
      @(posedge clk);
      if (cycle > Watchdog * 4) fail("fourth group never dispatched");
    end
    repeat (300) @(posedge clk);
    if (vector_cycle.exists(dr[4].gid)) fail("fifth group dispatched while every slot was held");
    if (fact_ack.exists(dr[4].gid)) fail("fifth group loaded while every slot was held");
    if (int'(stall_cycles) - stall_before < 250)
      fail($sformatf("stall counter moved by %0d only", int'(stall_cycles) - stall_before));
    checks += 3;
    hold_releases = 1'b0;
    drain();
    if (vector_cycle[dr[4].gid].size() != 16) fail("fifth group incomplete");

    // Releases from several engines in one cycle
    phase = "simultaneous releases";
    traffic(100, 90, 90, 0, 64);
    sync_releases = 1'b1;
    multi_before  = multi_release_cycles;
    same_before   = same_slot_release_cycles;
    for (int index = 0; index < 8 + rolled; index++) begin
      send_group(make_group(64, 4, 16, 16, 5.0));
    end
    drain();
    sync_releases = 1'b0;
    if (multi_release_cycles == multi_before || same_slot_release_cycles == same_before) begin
      fail("no cycle with several releases of one slot");
    end
    checks++;

    // Slow group closed after a long pause
    phase = "slow group";
    traffic(100, 70, 70, 20, 200);
    slow = make_group(64, 4, 16, 5, 30.0);
    slow.pause_before_close = 600;
    slow.fact_delay = 100;
    send_group(slow);
    while (slow.released < 4) @(posedge clk);
    repeat (2) @(posedge clk);
    if (dut.u_ctx_store.count_q[slow.slot] != ReCntW'(1))
      fail("slow group count is not 1 after 4 releases");
    while (slow.released < 5) @(posedge clk);
    repeat (2) @(posedge clk);
    if (dut.u_ctx_store.count_q[slow.slot] != '0) fail("slow group slot not freed");
    if (vector_cycle[slow.gid].size() != 5) fail("slow group did not give exactly 5 vectors");
    checks += 3;
    send_group(make_group(64, 4, 16, 16, 30.0));
    drain();

    // Reset under traffic
    phase = "reset under traffic";
    traffic(90, 70, 70, 20, 300);
    for (int index = 0; index < 6 + rolled; index++) begin
      send_group(random_group());
    end
    repeat (300 + $urandom % 500) @(posedge clk);
    #3;
    reset_dut(1'b1);
    drain();
    for (int index = 0; index < 6 + rolled; index++) begin
      send_group(random_group());
    end
    drain();

    // Rate at four layers and 64 antennas
    phase = "throughput";
    traffic(100, 100, 100, 200, 1);
    stall_before = stall_cycles;
    first_load   = next_gid;
    for (int index = 0; index < 24 + rolled; index++) begin
      whiten_group group;
      group = make_group(64, 4, 16, 16, 10.0);
      group.fact_delay = 0;
      send_group(group);
    end
    drain();
    begin
      longint group_span;
      longint re_span;
      group_span = vector_cycle[first_load+20][0] - vector_cycle[first_load+4][0];
      re_span = vector_cycle[first_load+20][15] - vector_cycle[first_load+4][0];
      $display(
          "tb_pra_whiten: 4 layers, 64 antennas, 16 REs: %0.2f cycles per group, %0.3f cycles per RE, %0d slot stall cycles",
          real'(group_span) / 16.0, real'(re_span) / real'(16 * 16 + 15),
          int'(stall_cycles) - stall_before);
    end

    // Same rate with the factorization 150 cycles after the channel part
    phase = "throughput with factorization latency";
    period_start = next_gid;
    for (int index = 0; index < 24 + rolled; index++) begin
      whiten_group group;
      group = make_group(64, 4, 16, 16, 10.0);
      group.fact_delay = 150;
      send_group(group);
    end
    drain();
    $display(
        "tb_pra_whiten: with factorization 150 cycles after the channel part: %0.2f cycles per group",
        real'(vector_cycle[period_start+20][0] - vector_cycle[period_start+4][0]) / 16.0);

    $display(
        "tb_pra_whiten: worst relative Frobenius error of A against double precision %0.3e (2^%0.2f)",
        worst_a_err, $ln(worst_a_err) / $ln(2.0));
    if (worst_a_err > 2.0 ** -10) fail("A precision above 2^-10");
    $display("tb_pra_whiten: %0d cycles with several releases, %0d with several of one slot",
             multi_release_cycles, same_slot_release_cycles);
    $display("tb_pra_whiten: PASS (%0d checks)", checks);
    $finish;
  end

  // Global watchdog
  initial begin
    #(64'd200000000);
    $display("tb_pra_whiten: FAIL global watchdog");
    $fatal(1, "tb_pra_whiten: FAIL");
  end

endmodule
