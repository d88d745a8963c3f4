// Self-checking testbench of the reorder buffer against a queue model.
module tb_pra_rob;

  import pra_pkg::*;
  import pra_engine_pkg::*;

  localparam pra_cfg_t Cfg = FullCfg;
  localparam int unsigned Engines = Cfg.num_engines;
  localparam int unsigned Depth = Cfg.rob_depth;
  localparam int unsigned ListCountW = $clog2(Engines * Depth + 1);
  localparam int unsigned Watchdog = 200000;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [Engines-1:0] rob_free;
  logic [Engines-1:0][RobIdxW-1:0] rob_tag;
  logic [Engines-1:0] rob_alloc;
  logic [Engines-1:0] wr_valid;
  pra_llr_rec_t [Engines-1:0] wr_rec;
  pra_rob_info_t [Engines-1:0] wr_info;
  logic out_valid;
  pra_llr_rec_t out_rec;
  logic out_ready;
  logic [ListCountW-1:0] high_water;
  logic [31:0] max_latency;
  logic late;

  always #5 clk = ~clk;

  pra_rob #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .rob_free_o   (rob_free),
      .rob_tag_o    (rob_tag),
      .rob_alloc_i  (rob_alloc),
      .wr_valid_i   (wr_valid),
      .wr_rec_i     (wr_rec),
      .wr_info_i    (wr_info),
      .out_valid_o  (out_valid),
      .out_rec_o    (out_rec),
      .out_ready_i  (out_ready),
      .high_water_o (high_water),
      .max_latency_o(max_latency),
      .late_o       (late)
  );

  // MODEL
  // Each engine's bank is a ring, so the model keeps one allocation pointer
  // per engine, the records by slot and the dispatch order.
  // The first entries of the order are in the output buffer, then at most
  // one being read, then the ones still in their banks.
  typedef struct {
    int unsigned  engine;
    int unsigned  slot;
    bit           written;
    pra_llr_rec_t rec;
  } entry_t;

  localparam int unsigned OutDepth = 3;
  int unsigned in_buffer = 0;
  int unsigned in_read = 0;

  entry_t order[$];
  int unsigned alloc_ptr[Engines];
  int unsigned in_bank[Engines];
  int unsigned pending[Engines][$];  // slots not yet written
  pra_llr_rec_t expected[Engines][Depth];
  int unsigned alloc_cycle[Engines][Depth];
  int unsigned checks = 0;
  int unsigned cycle = 0;
  int unsigned seed = 1;
  int unsigned received = 0;
  int unsigned worst_latency = 0;

  task automatic fail(string what);
    $display("tb_pra_rob: FAIL at cycle %0d: %s", cycle, what);
    $fatal(1);
  endtask

  function automatic pra_llr_rec_t random_record(int unsigned slot);
    pra_llr_rec_t rec;
    for (int i = 0; i < MaxBits; i++) begin
      rec.llr[i] = 8'($urandom);
    end
    rec.n_bits = BitCntW'(2 + $urandom_range(0, 62));
    rec.tag = RobIdxW'(slot);
    rec.seq = SeqW'($urandom);
    rec.re = ReIdxW'($urandom);
    rec.last = 1'($urandom);
    return rec;
  endfunction

  function automatic pra_rob_info_t random_info();
    pra_rob_info_t info;
    info.k = KW'($urandom_range(1, 64));
    info.segments = SegW'($urandom_range(1, 16));
    info.n_layers = LayerW'($urandom_range(1, 8));
    info.attempts = AttemptW'($urandom_range(0, 3));
    return info;
  endfunction

  function automatic void model_reset();
    order.delete();
    in_buffer = 0;
    in_read   = 0;
    for (int e = 0; e < Engines; e++) begin
      alloc_ptr[e] = 0;
      in_bank[e]   = 0;
      pending[e].delete();
    end
  endfunction

  task automatic idle_inputs();
    rob_alloc = '0;
    wr_valid  = '0;
    out_ready = 1'b0;
    for (int e = 0; e < Engines; e++) begin
      wr_rec[e]  = '0;
      wr_info[e] = '0;
    end
  endtask

  // One cycle: inputs are set after a clock edge and take effect at the next.
  task automatic tick();
    @(posedge clk);
    #1;
    cycle++;
    if (cycle > Watchdog) begin
      fail("watchdog");
    end
  endtask

  // Checks and model updates for the inputs set this cycle
  task automatic commit();
    bit issue;
    bit pop;
    int unsigned head;

    for (int e = 0; e < Engines; e++) begin
      if (rob_free[e] != (in_bank[e] < Depth)) begin
        fail($sformatf("rob_free[%0d] = %0d with %0d reserved", e, rob_free[e], in_bank[e]));
      end
      if (rob_free[e] && (rob_tag[e] != RobIdxW'(alloc_ptr[e]))) begin
        fail($sformatf("rob_tag[%0d] = %0d, expected %0d", e, rob_tag[e], alloc_ptr[e]));
      end
      checks += 2;
    end
    if (out_valid != (in_buffer != 0)) begin
      fail($sformatf("out_valid = %0d with %0d records buffered", out_valid, in_buffer));
    end
    checks++;

    // Release rule on the state at the start of the cycle
    head  = in_buffer + in_read;
    issue = (head < order.size()) && order[head].written && (in_buffer + in_read < OutDepth);
    pop   = out_valid && out_ready;
    if (pop) begin
      entry_t first = order.pop_front();
      if (out_rec !== first.rec) begin
        fail($sformatf(
             "record out of order: engine %0d slot %0d expected tag %0d seq %0d re %0d, seen tag %0d seq %0d re %0d",
             first.engine,
             first.slot,
             first.rec.tag,
             first.rec.seq,
             first.rec.re,
             out_rec.tag,
             out_rec.seq,
             out_rec.re
             ));
      end
      received++;
      checks++;
    end
    in_buffer = in_buffer + in_read - (pop ? 1 : 0);
    in_read   = 0;
    if (issue) begin
      in_bank[order[in_buffer].engine]--;
      in_read = 1;
    end

    for (int e = 0; e < Engines; e++) begin
      if (wr_valid[e]) begin
        int unsigned latency = cycle - alloc_cycle[e][wr_rec[e].tag];
        if (latency > worst_latency) begin
          worst_latency = latency;
        end
        foreach (order[i]) begin
          if (order[i].engine == e && order[i].slot == wr_rec[e].tag) begin
            order[i].written = 1'b1;
          end
        end
      end
      if (rob_alloc[e]) begin
        entry_t entry;
        entry.engine = e;
        entry.slot = alloc_ptr[e];
        entry.written = 1'b0;
        entry.rec = random_record(alloc_ptr[e]);
        expected[e][alloc_ptr[e]] = entry.rec;
        alloc_cycle[e][alloc_ptr[e]] = cycle;
        order.push_back(entry);
        pending[e].push_back(alloc_ptr[e]);
        alloc_ptr[e] = (alloc_ptr[e] + 1) % Depth;
        in_bank[e]++;
      end
    end
    if (late) begin
      fail("late_o raised");
    end
  endtask

  // Write one pending slot of engine e, chosen at random or the oldest
  task automatic plan_write(int unsigned e, bit oldest);
    int unsigned pick = oldest ? 0 : $urandom_range(0, pending[e].size() - 1);
    int unsigned slot = pending[e][pick];
    pending[e].delete(pick);
    wr_valid[e] = 1'b1;
    wr_rec[e]   = expected[e][slot];
    wr_info[e]  = random_info();
  endtask

  task automatic apply_reset(int unsigned cycles);
    rst_n = 1'b0;
    idle_inputs();
    model_reset();
    repeat (cycles) tick();
    // Release between edges, then check the first cycle after reset.
    rst_n = 1'b1;
    #1;
    if (rob_free !== '0 || out_valid !== 1'b0) begin
      fail("port open in the first cycle after reset");
    end
    checks++;
    tick();
  endtask

  // Random traffic with a given allocation, write and output-ready rate
  task automatic traffic(int unsigned cycles, int unsigned alloc_pct, int unsigned write_pct,
                         int unsigned ready_pct, bit in_order);
    for (int c = 0; c < cycles; c++) begin
      idle_inputs();
      begin
        int unsigned e = $urandom_range(0, Engines - 1);
        if (rob_free[e] && ($urandom_range(0, 99) < alloc_pct)) begin
          rob_alloc[e] = 1'b1;
        end
      end
      for (int e = 0; e < Engines; e++) begin
        if ((pending[e].size() != 0) && ($urandom_range(0, 99) < write_pct)) begin
          plan_write(e, in_order);
        end
      end
      out_ready = ($urandom_range(0, 99) < ready_pct);
      commit();
      tick();
    end
  endtask

  task automatic drain();
    int unsigned guard = 0;
    while (order.size() != 0) begin
      idle_inputs();
      for (int e = 0; e < Engines; e++) begin
        if (pending[e].size() != 0) begin
          plan_write(e, 1'b0);
        end
      end
      out_ready = 1'b1;
      commit();
      tick();
      guard++;
      if (guard > 2000) begin
        fail("ROB does not drain");
      end
    end
  endtask

  // TEST SEQUENCE
  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    idle_inputs();
    model_reset();

    // Allocation in the first cycle the port opens after reset
    apply_reset(3);
    idle_inputs();
    rob_alloc[2] = 1'b1;
    if (!rob_free[2]) begin
      fail("rob_free low in the second cycle after reset");
    end
    commit();
    tick();
    drain();

    // Four engines finish in one cycle (DR-11)
    for (int round = 0; round < 8; round++) begin
      int unsigned t0;
      for (int e = 0; e < Engines; e++) begin
        idle_inputs();
        rob_alloc[(e+round)%Engines] = 1'b1;
        commit();
        tick();
      end
      idle_inputs();
      repeat (3) tick();
      for (int e = 0; e < Engines; e++) begin
        plan_write(e, 1'b1);
      end
      out_ready = 1'b1;
      commit();
      t0 = cycle;
      tick();
      idle_inputs();
      out_ready = 1'b1;
      for (int i = 0; i < 2; i++) begin
        if (out_valid) begin
          fail("head record offered before the third cycle after its write");
        end
        commit();
        tick();
      end
      if (!out_valid) begin
        fail("head record not offered in the third cycle after its write");
      end
      checks++;
      drain();
      if (max_latency != 32'(worst_latency)) begin
        fail($sformatf("max_latency %0d, expected %0d", max_latency, worst_latency));
      end
      checks++;
      if (cycle < t0) begin
        fail("time");
      end
    end

    // Head records written in consecutive cycles, by one engine and by two
    for (int pattern = 0; pattern < 2; pattern++) begin
      for (int i = 0; i < 8; i++) begin
        int unsigned engine;
        engine = (pattern == 0) ? 1 : 3 * (i % 2);
        idle_inputs();
        rob_alloc[engine] = 1'b1;
        commit();
        tick();
      end
      idle_inputs();
      repeat (3) tick();
      for (int i = 0; i < 12; i++) begin
        idle_inputs();
        out_ready = 1'b1;
        if (i < 8) begin
          plan_write((pattern == 0) ? 1 : 3 * (i % 2), 1'b1);
        end
        if (out_valid != ((i >= 3) && (i < 11))) begin
          fail($sformatf("out_valid = %0d in cycle %0d of a back-to-back stream", out_valid, i));
        end
        checks++;
        commit();
        tick();
      end
      if (order.size() != 0) begin
        fail("back-to-back stream not drained");
      end
    end

    // High-water mark with unwritten slots
    apply_reset(2);
    for (int i = 0; i < 10; i++) begin
      idle_inputs();
      rob_alloc[0] = 1'b1;
      commit();
      tick();
    end
    idle_inputs();
    tick();
    if (high_water != ListCountW'(10)) begin
      fail($sformatf("high_water %0d, expected 10", high_water));
    end
    checks++;
    drain();

    // Fill every bank with the output stalled
    traffic(400, 100, 30, 0, 1'b0);
    for (int e = 0; e < Engines; e++) begin
      if (in_bank[e] != Depth) begin
        fail($sformatf("bank %0d holds %0d, expected full", e, in_bank[e]));
      end
    end
    if (high_water != ListCountW'(Engines * Depth)) begin
      fail($sformatf("high_water %0d, expected %0d", high_water, Engines * Depth));
    end
    checks += Engines + 1;
    drain();

    // Random finish order with backpressure
    traffic(6000, 60, 20, 70, 1'b0);
    traffic(3000, 90, 50, 30, 1'b0);
    traffic(3000, 30, 60, 100, 1'b1);

    // Reset under traffic, then more traffic
    traffic(500, 80, 30, 50, 1'b0);
    apply_reset(4);
    idle_inputs();
    rob_alloc[1] = 1'b1;
    commit();
    tick();
    traffic(3000, 70, 30, 60, 1'b0);
    drain();

    if (received == 0) begin
      fail("no record received");
    end
    $display("tb_pra_rob: PASS (%0d checks)", checks);
    $finish;
  end

endmodule
