// Self-checking testbench of the LLR stream egress against a beat model.
module tb_pra_egress;

  import pra_pkg::*;

  localparam int unsigned Watchdog = 200000;
  localparam int unsigned KeepW = LlrDataW / 8;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic rec_valid;
  pra_llr_rec_t rec;
  logic rec_ready;
  pra_axis_llr_req_t axis_req;
  pra_axis_rsp_t axis_rsp;

  always #5 clk = ~clk;

  pra_egress u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rec_valid_i(rec_valid),
      .rec_i      (rec),
      .rec_ready_o(rec_ready),
      .axis_req_o (axis_req),
      .axis_rsp_i (axis_rsp)
  );

  // MODEL
  typedef struct {
    logic [LlrDataW-1:0] data;
    logic [KeepW-1:0]    keep;
    logic                last;
  } beat_t;

  beat_t beats[$];
  int unsigned checks = 0;
  int unsigned cycle = 0;
  int unsigned seed = 1;
  int unsigned records = 0;
  bit stalled = 1'b0;
  pra_axis_llr_req_t stalled_req;

  task automatic fail(string what);
    $display("tb_pra_egress: FAIL at cycle %0d: %s", cycle, what);
    $fatal(1);
  endtask

  // LLR i is byte i mod 32 of beat i / 32, and unkept bytes are zero.
  function automatic void expect_record(pra_llr_rec_t r);
    int unsigned n = int'(r.n_bits);
    int unsigned count = (n + 31) / 32;
    for (int b = 0; b < count; b++) begin
      beat_t beat;
      beat.data = '0;
      beat.keep = '0;
      for (int i = 0; i < 32; i++) begin
        if (32 * b + i < n) begin
          beat.data[8*i+:8] = r.llr[32*b+i];
          beat.keep[i] = 1'b1;
        end
      end
      beat.last = (b == count - 1) && r.last;
      beats.push_back(beat);
    end
  endfunction

  function automatic pra_llr_rec_t random_record();
    pra_llr_rec_t r;
    int unsigned  pick = $urandom_range(0, 9);
    for (int i = 0; i < MaxBits; i++) begin
      r.llr[i] = 8'($urandom);
    end
    // Edges of the beat boundary come up often.
    case (pick)
      0: r.n_bits = BitCntW'(32);
      1: r.n_bits = BitCntW'(33);
      2: r.n_bits = BitCntW'(64);
      3: r.n_bits = BitCntW'(2);
      default: r.n_bits = BitCntW'($urandom_range(1, 32) * 2);
    endcase
    r.tag  = RobIdxW'($urandom);
    r.seq  = SeqW'($urandom);
    r.re   = ReIdxW'($urandom);
    r.last = 1'($urandom);
    return r;
  endfunction

  task automatic tick();
    @(posedge clk);
    #1;
    cycle++;
    if (cycle > Watchdog) begin
      fail("watchdog");
    end
  endtask

  // One cycle of traffic: source and sink decisions, then checks
  task automatic step(int unsigned valid_pct, int unsigned ready_pct);
    bit last_taken;
    bit expect_ready;
    bit taken;
    if (!rec_valid && ($urandom_range(0, 99) < valid_pct)) begin
      rec_valid = 1'b1;
      rec = random_record();
    end
    axis_rsp.tready = ($urandom_range(0, 99) < ready_pct);
    #1;

    if (stalled && (axis_req !== stalled_req)) begin
      fail("beat changed while stalled");
    end

    last_taken   = axis_req.tvalid && axis_rsp.tready && (beats.size() == 1);
    expect_ready = (beats.size() == 0) || last_taken;
    if (rec_ready != expect_ready) begin
      fail($sformatf(
           "rec_ready %0d with %0d beats left, tready %0d", rec_ready, beats.size(), axis_rsp.tready
           ));
    end
    if (axis_req.tvalid != (beats.size() != 0)) begin
      fail($sformatf("tvalid %0d with %0d beats left", axis_req.tvalid, beats.size()));
    end
    checks += 2;

    if (axis_req.tvalid && axis_rsp.tready) begin
      beat_t beat = beats.pop_front();
      if (axis_req.tdata !== beat.data || axis_req.tkeep !== beat.keep
          || axis_req.tlast !== beat.last) begin
        fail($sformatf(
             "beat: expected keep %h last %0d data %h, seen keep %h last %0d data %h",
             beat.keep,
             beat.last,
             beat.data,
             axis_req.tkeep,
             axis_req.tlast,
             axis_req.tdata
             ));
      end
      checks++;
    end
    stalled = axis_req.tvalid && !axis_rsp.tready;
    stalled_req = axis_req;

    taken = rec_valid && rec_ready;
    if (taken) begin
      expect_record(rec);
      records++;
    end
    tick();
    if (taken) begin
      rec_valid = 1'b0;
    end
  endtask

  task automatic apply_reset(int unsigned cycles);
    rst_n = 1'b0;
    rec_valid = 1'b0;
    axis_rsp.tready = 1'b0;
    beats.delete();
    stalled = 1'b0;
    repeat (cycles) tick();
    rst_n = 1'b1;
    // First cycle after reset: a record on offer must not be taken.
    rec_valid = 1'b1;
    rec = random_record();
    #1;
    if (rec_ready || axis_req.tvalid) begin
      fail("port open in the first cycle after reset");
    end
    checks++;
    tick();
  endtask

  task automatic run(int unsigned cycles, int unsigned valid_pct, int unsigned ready_pct);
    repeat (cycles) step(valid_pct, ready_pct);
  endtask

  // TEST SEQUENCE
  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    rec_valid = 1'b0;
    rec = '0;
    axis_rsp.tready = 1'b0;

    // Record offered from the first cycle after reset
    apply_reset(3);
    run(200, 100, 100);

    // Back-to-back records leave without a gap
    begin
      int unsigned start_records = records;
      int unsigned beats_seen = 0;
      int unsigned cycles = 0;
      while (records < start_records + 50) begin
        if (axis_req.tvalid) begin
          beats_seen++;
        end
        run(1, 100, 100);
        cycles++;
      end
      if (beats_seen + 2 < cycles) begin
        fail($sformatf("gaps between records: %0d beats in %0d cycles", beats_seen, cycles));
      end
      checks++;
    end

    // Backpressure and sparse input
    run(5000, 50, 40);
    run(5000, 20, 90);
    run(3000, 100, 10);

    // Reset under traffic
    run(300, 80, 50);
    apply_reset(2);
    run(3000, 70, 60);

    // Drain
    run(200, 0, 100);
    if (beats.size() != 0) begin
      fail("beats left after the drain");
    end
    $display("tb_pra_egress: PASS (%0d checks)", checks);
    $finish;
  end

endmodule
