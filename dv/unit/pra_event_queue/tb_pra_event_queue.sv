// Self-checking testbench of the engine's event queue under the bursts its sizing allows.
module tb_pra_event_queue;

  import pra_engine_pkg::*;

  localparam int unsigned Watchdog = 100000;
  localparam int unsigned Sources = 4;  // depth stages
  localparam int unsigned Vectors = pra_pkg::FullCfg.engine_max_vectors;
  localparam int unsigned Gap = pra_extend_pkg::PcStages;
  localparam int unsigned Backlog = event_backlog(Sources, Vectors, Gap);
  localparam int unsigned PendingW = $clog2(Backlog + 1);
  localparam int unsigned History = Sources * Gap;

  logic clk = 1'b0;
  logic rst_n = 1'b0;  // asserted from time 0
  logic [Sources-1:0] events = '0;
  logic event_out;
  logic [PendingW-1:0] pending;

  int unsigned cycle = 0;
  int unsigned seed = 1;
  int unsigned sent = 0;
  int unsigned received = 0;
  int unsigned model_pending = 0;
  int unsigned most_pending = 0;
  int unsigned lost = 0;
  int unsigned after_reset = 0;
  int unsigned arrivals[$];  // newest first

  always #5 clk = ~clk;

  pra_event_queue #(
      .Sources(Sources),
      .Backlog(Backlog)
  ) u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .event_i  (events),
      .event_o  (event_out),
      .pending_o(pending)
  );

  task automatic fail(string what);
    $display("tb_pra_event_queue: FAIL at cycle %0d: %s", cycle, what);
    $fatal(1);
  endtask

  // MODEL
  // Over any n cycles at most min(Sources * n, Vectors * (n + Gap - 1) / Gap)
  // events arrive. This gives the most that may arrive in the next cycle.
  function automatic int unsigned allowed();
    int unsigned most = Sources;
    int unsigned seen = 0;
    for (int unsigned n = 1; n <= History; n++) begin
      int unsigned limit = Vectors * (n + Gap - 1) / Gap;
      if (Sources * n < limit) begin
        limit = Sources * n;
      end
      if (limit < seen) begin
        return 0;
      end
      if (limit - seen < most) begin
        most = limit - seen;
      end
      if (n <= arrivals.size()) begin
        seen += arrivals[n-1];
      end
    end
    return most;
  endfunction

  function automatic logic [Sources-1:0] spread(int unsigned count);
    logic [Sources-1:0] bits = '0;
    while ($countones(
        bits
    ) < count) begin
      bits[$urandom_range(0, Sources-1)] = 1'b1;
    end
    return bits;
  endfunction

  // One cycle: check the outputs against the model, then offer the events
  task automatic step(int unsigned count);
    #1;
    if (event_out != (model_pending != 0) || 32'(pending) != model_pending) begin
      fail($sformatf("pending %0d out %0d, model %0d", pending, event_out, model_pending));
    end
    if (count > allowed()) begin
      fail($sformatf("stimulus of %0d events above the %0d allowed", count, allowed()));
    end
    events = spread(count);
    @(posedge clk);
    cycle++;
    if (cycle > Watchdog) begin
      fail("watchdog");
    end
    if (rst_n) begin
      received += (model_pending != 0);
      model_pending = model_pending + count - (model_pending != 0);
      sent += count;
      arrivals.push_front(count);
      if (arrivals.size() > History) begin
        void'(arrivals.pop_back());
      end
      if (model_pending > most_pending) begin
        most_pending = model_pending;
      end
    end
  endtask

  task automatic greedy(int unsigned cycles);
    repeat (cycles) step(allowed());
  endtask

  task automatic random_traffic(int unsigned cycles, int unsigned busy_pct);
    repeat (cycles) begin
      int unsigned most = allowed();
      step(($urandom_range(0, 99) < busy_pct) ? $urandom_range(0, most) : 0);
    end
  endtask

  task automatic drain();
    while (model_pending != 0) step(0);
    step(0);
    arrivals.delete();
  endtask

  // Reset between clock edges, with events offered during reset and in the
  // first cycle after it. Events pending at the reset are lost.
  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    lost += model_pending;
    model_pending = 0;
    arrivals.delete();
    step(Sources);
    step(Sources);
    @(negedge clk);
    rst_n = 1'b1;
    step(Sources);
    after_reset++;
  endtask

  // TEST SEQUENCE
  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    // Worst burst: every stage raises an event for as long as the vectors allow
    greedy(3 * Gap);
    if (most_pending != Backlog) begin
      fail($sformatf("worst burst reached %0d pending, the bound is %0d", most_pending, Backlog));
    end
    drain();

    // Random bursts within the same limit
    for (int i = 0; i < 40; i++) begin
      random_traffic(200, $urandom_range(10, 100));
      greedy($urandom_range(1, 2 * Gap));
    end
    drain();

    // Reset in mid-traffic
    for (int i = 0; i < 4; i++) begin
      greedy($urandom_range(1, 5));
      apply_reset();
      random_traffic(100, 80);
    end
    drain();

    if (sent != received + lost) begin
      fail($sformatf("%0d events in, %0d out and %0d lost in resets", sent, received, lost));
    end
    if (most_pending > Backlog) begin
      fail($sformatf("%0d events pending above the bound of %0d", most_pending, Backlog));
    end
    $display("tb_pra_event_queue: PASS (%0d events, at most %0d pending, bound %0d, %0d resets)",
             sent, most_pending, Backlog, after_reset);
    $finish;
  end

endmodule
