// Self-checking testbench of the flop FIFO at four depths against a queue model.
module tb_pra_fifo;

  localparam int unsigned Watchdog = 100000;
  localparam int unsigned Lanes = 4;
  localparam int unsigned LaneDepth[Lanes] = '{1, 3, 4, 64};

  typedef logic [11:0] data_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;  // asserted from time 0
  int unsigned cycle = 0;
  int unsigned seed = 1;
  int unsigned push_pct = 50;
  int unsigned pop_pct = 50;
  int unsigned checks[Lanes];
  int unsigned full_seen[Lanes];
  int unsigned both_seen[Lanes];
  int unsigned first_pushes[Lanes];

  always #5 clk = ~clk;

  task automatic fail(string what);
    $display("tb_pra_fifo: FAIL at cycle %0d: %s", cycle, what);
    $fatal(1);
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) begin
      fail("watchdog");
    end
  end

  // LANES
  // Each lane decides its push and pop one step after the clock edge from
  // the model alone, so a wrong flag of the FIFO cannot steer the stimulus.
  for (genvar l = 0; l < Lanes; l++) begin : gen_lane
    localparam int unsigned Depth = LaneDepth[l];
    localparam int unsigned LevelW = $clog2(Depth + 1);

    logic push = 1'b0;
    logic pop = 1'b0;
    data_t data_in = '0;
    data_t data_out;
    logic empty;
    logic full;
    logic [LevelW-1:0] level;
    data_t model[$];

    pra_fifo #(
        .data_t(data_t),
        .Depth (Depth)
    ) u_dut (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .push_i (push),
        .data_i (data_in),
        .pop_i  (pop),
        .data_o (data_out),
        .empty_o(empty),
        .full_o (full),
        .level_o(level)
    );

    always @(negedge rst_n) begin
      model.delete();
    end

    always @(posedge clk) begin
      if (rst_n) begin
        if (push && pop) begin
          both_seen[l]++;
        end
        if (pop) begin
          void'(model.pop_front());
        end
        if (push) begin
          model.push_back(data_in);
        end
      end

      #1;
      if (32'(level) != model.size() || empty != (model.size() == 0)
          || full != (model.size() == Depth)) begin
        fail($sformatf(
             "depth %0d: level %0d empty %0d full %0d for %0d entries",
             Depth,
             level,
             empty,
             full,
             model.size()
             ));
      end
      if (model.size() != 0 && data_out !== model[0]) begin
        fail($sformatf("depth %0d: head %h, expected %h", Depth, data_out, model[0]));
      end
      checks[l]++;
      if (model.size() == Depth) begin
        full_seen[l]++;
      end

      // While in reset every lane offers a push, which must be ignored and
      // then taken in the first cycle after reset.
      data_in = data_t'($urandom);
      if (!rst_n) begin
        push = 1'b1;
        pop  = 1'b0;
      end else begin
        push = (model.size() < Depth) && ($urandom_range(0, 99) < push_pct);
        pop  = (model.size() != 0) && ($urandom_range(0, 99) < pop_pct);
      end
    end

    // First cycle after reset
    always @(posedge rst_n) begin
      @(posedge clk);
      #2;
      if (model.size() != 1 || level != LevelW'(1)) begin
        fail($sformatf("depth %0d: push in the first cycle after reset not taken", Depth));
      end
      first_pushes[l]++;
    end
  end

  // RESET
  // Reset is asserted between clock edges, as an asynchronous reset arrives.
  task automatic apply_reset(int unsigned cycles);
    @(posedge clk);
    #3;
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #3;
    rst_n = 1'b1;
  endtask

  task automatic run(int unsigned cycles, int unsigned push_percent, int unsigned pop_percent);
    push_pct = push_percent;
    pop_pct  = pop_percent;
    repeat (cycles) @(posedge clk);
  endtask

  // TEST SEQUENCE
  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    repeat (3) @(posedge clk);
    #3;
    rst_n = 1'b1;

    // Balanced, filling, draining and saturated traffic
    run(2000, 50, 50);
    run(1000, 90, 20);
    run(1000, 20, 90);
    run(500, 100, 100);
    run(1000, 95, 5);
    run(500, 100, 100);

    // Reset in mid-traffic, several times at random points
    for (int i = 0; i < 8; i++) begin
      run($urandom_range(1, 300), $urandom_range(30, 100), $urandom_range(10, 100));
      apply_reset($urandom_range(1, 3));
    end

    // Random rates
    for (int i = 0; i < 40; i++) begin
      run(100, $urandom_range(0, 100), $urandom_range(0, 100));
    end

    // Drain
    run(200, 0, 100);

    for (int l = 0; l < Lanes; l++) begin
      // A FIFO of one entry never takes a push and a pop in one cycle
      if (full_seen[l] == 0 || (LaneDepth[l] > 1 && both_seen[l] == 0) || first_pushes[l] != 9) begin
        fail($sformatf(
             "lane %0d: full %0d times, push with pop %0d times, %0d pushes after reset",
             l,
             full_seen[l],
             both_seen[l],
             first_pushes[l]
             ));
      end
    end
    $display("tb_pra_fifo: PASS (%0d %0d %0d %0d checks)", checks[0], checks[1], checks[2],
             checks[3]);
    $finish;
  end

endmodule
