// Testbench of the Gram matrix unit against an integer model.
module tb_pra_gram;

  import pra_pkg::*;

  localparam int unsigned Groups = 400;
  localparam int unsigned Watchdog = 20000;
  localparam int unsigned Lanes = StreamLanes;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic beat_valid = 1'b0;
  logic beat_ready;
  pra_beat_t beat = '0;
  logic gram_valid;
  logic gram_ready = 1'b0;
  pra_gram_t gram;

  always #5 clk = !clk;

  pra_gram #(
      .Cfg(FullCfg)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .beat_valid_i(beat_valid),
      .beat_ready_o(beat_ready),
      .beat_i      (beat),
      .gram_valid_o(gram_valid),
      .gram_ready_i(gram_ready),
      .gram_o      (gram)
  );

  // MODEL
  // G = 2^e (H^H H + N0 I) at s1.30, from the integer rules of the note
  function automatic pra_gram_t model(pra_job_t job, pra_cplx16_t h[MaxLayers][MaxRx]);
    pra_gram_t result;
    longint acc_re[MaxLayers][MaxLayers];
    longint acc_im[MaxLayers][MaxLayers];
    longint diag_max;
    int lead;
    int e;
    int shift;
    result = '0;
    result.job = job;
    diag_max = 0;
    for (int row = 0; row < int'(job.n_layers); row++) begin
      for (int col = row; col < int'(job.n_layers); col++) begin
        longint re = 0;
        longint im = 0;
        for (int ant = 0; ant < int'(job.n_rx); ant++) begin
          longint ar = longint'(h[row][ant].re);
          longint ai = longint'(h[row][ant].im);
          longint br = longint'(h[col][ant].re);
          longint bi = longint'(h[col][ant].im);
          re += ar * br + ai * bi;
          im += ar * bi - ai * br;
        end
        acc_re[row][col] = re * 4;
        acc_im[row][col] = im * 4;
        if (row == col && job.mmse) acc_re[row][col] += longint'(job.n0);
        if (row == col && acc_re[row][col] > diag_max) diag_max = acc_re[row][col];
      end
    end
    lead = -1;
    for (int bit_index = 0; bit_index < 63; bit_index++) begin
      if (diag_max[bit_index]) lead = bit_index;
    end
    e = (lead < 0) ? 30 : 30 - 2 * (lead / 2);
    result.exp = ExpW'(e);
    shift = 2 - e;
    for (int row = 0; row < int'(job.n_layers); row++) begin
      for (int col = row; col < int'(job.n_layers); col++) begin
        longint re = acc_re[row][col];
        longint im = acc_im[row][col];
        if (shift > 0) begin
          re = (re + (64'sd1 <<< (shift - 1))) >>> shift;
          im = (im + (64'sd1 <<< (shift - 1))) >>> shift;
        end else begin
          re = re <<< -shift;
          im = im <<< -shift;
        end
        result.g[row][col].re = GramW'(re);
        result.g[row][col].im = GramW'(im);
      end
    end
    return result;
  endfunction

  // STIMULUS
  pra_beat_t beat_q[$];
  pra_gram_t expect_q[$];
  int unsigned groups_made = 0;
  int unsigned checks = 0;
  int unsigned dropped = 0;

  function automatic logic signed [15:0] draw_sample(int style);
    unique case (style)
      0: return 16'($urandom_range(0, 65535));
      1: return 16'(int'($urandom_range(0, 8191)) - 4096);
      default: return ($urandom_range(0, 1) == 1) ? -16'sd32768 : 16'sd32767;
    endcase
  endfunction

  task automatic make_group();
    pra_job_t job;
    pra_cplx16_t h[MaxLayers][MaxRx];
    pra_beat_t b;
    int blocks;
    int style;
    bit drop;
    int cut;
    int sent;
    job = '0;
    job.n_layers = LayerW'($urandom_range(1, MaxLayers));
    job.n_rx = RxW'($urandom_range(1, MaxRx));
    job.seq = SeqW'(groups_made);
    job.mmse = 1'($urandom_range(0, 1));
    job.n0 = ($urandom_range(0, 3) == 0) ? $urandom() : 32'($urandom_range(0, 1 << 20));
    style = $urandom_range(0, 5);
    if (groups_made % 50 == 7) begin
      job.n_layers = LayerW'(MaxLayers);
      job.n_rx = RxW'(MaxRx);
      style = 2;
    end
    if (groups_made % 50 == 8) begin
      job.mmse = 1'b0;
      style = 3;
    end
    blocks = (int'(job.n_rx) > Lanes) ? 2 : 1;
    for (int col = 0; col < MaxLayers; col++) begin
      for (int ant = 0; ant < MaxRx; ant++) begin
        h[col][ant].re = (style == 3) ? '0 : draw_sample(style % 3);
        h[col][ant].im = (style == 3) ? '0 : draw_sample(style % 3);
      end
    end
    if ($urandom_range(0, 3) == 0) begin
      int copy = $urandom_range(0, int'(job.n_layers) - 1);
      int dest = $urandom_range(0, int'(job.n_layers) - 1);
      h[dest] = h[copy];
    end
    drop = ($urandom_range(0, 9) == 0);
    cut  = $urandom_range(0, int'(job.n_layers) * blocks - 1);
    sent = 0;
    for (int col = 0; col < int'(job.n_layers); col++) begin
      for (int block = 0; block < blocks; block++) begin
        if (drop && sent == cut) break;
        b = '0;
        b.job = job;
        b.kind = BeatChannel;
        b.col = LayerIdxW'(col);
        b.block = AntBlockW'(block);
        // lanes above n_rx carry junk that must be ignored
        for (int lane = 0; lane < Lanes; lane++) b.data[lane] = h[col][block*Lanes+lane];
        beat_q.push_back(b);
        sent++;
      end
    end
    if (!drop && $urandom_range(0, 3) == 0) begin
      b = '0;
      b.job = job;
      b.kind = BeatSample;
      for (int lane = 0; lane < Lanes; lane++) b.data[lane] = pra_cplx16_t'($urandom());
      beat_q.push_back(b);
    end
    b = '0;
    b.job = job;
    b.kind = BeatClose;
    b.drop = drop;
    beat_q.push_back(b);
    for (int col = 0; col < MaxLayers; col++) begin
      for (int ant = int'(job.n_rx); ant < MaxRx; ant++) h[col][ant] = '0;
    end
    if (drop) dropped++;
    else expect_q.push_back(model(job, h));
    groups_made++;
  endtask

  // DRIVER, RESET AND MONITOR
  int unsigned cycle = 0;
  int unsigned idle_cycles = 0;
  int unsigned reset_at;
  int unsigned reset_left = 0;
  int unsigned resets = 0;
  int seed = 1;
  int valid_pct;
  int ready_pct;
  bit after_reset = 1'b0;  // next edge closes the first cycle after reset

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    valid_pct = $urandom_range(50, 100);
    ready_pct = $urandom_range(30, 100);
    reset_at  = $urandom_range(3000, 6000);
    repeat (3) @(posedge clk);
    // first beat is presented in the first cycle after reset
    make_group();
    beat <= beat_q[0];
    beat_valid <= 1'b1;
    rst_n <= 1'b1;
    after_reset = 1'b1;
  end

  always @(posedge clk) begin
    cycle++;
    idle_cycles++;
    if (idle_cycles > Watchdog) begin
      $display("tb_pra_gram: watchdog, %0d groups expected, %0d beats queued", expect_q.size(),
               beat_q.size());
      $fatal(1, "tb_pra_gram: FAIL");
    end

    if (after_reset && rst_n) begin
      after_reset = 1'b0;
      if (beat_ready !== 1'b0) begin
        $display("tb_pra_gram: beat taken in the first cycle after reset");
        $fatal(1, "tb_pra_gram: FAIL");
      end
      checks++;
    end

    if (rst_n && gram_valid && gram_ready) begin
      pra_gram_t want;
      idle_cycles = 0;
      if (expect_q.size() == 0) begin
        $display("tb_pra_gram: unexpected output seq %0d", gram.job.seq);
        $fatal(1, "tb_pra_gram: FAIL");
      end
      want = expect_q.pop_front();
      if (gram !== want) begin
        $display("tb_pra_gram: mismatch on seq %0d, layers %0d, rx %0d, mmse %0d, n0 %0d",
                 want.job.seq, want.job.n_layers, want.job.n_rx, want.job.mmse, want.job.n0);
        $display("  expected exp %0d, seen %0d", want.exp, gram.exp);
        for (int row = 0; row < MaxLayers; row++) begin
          for (int col = 0; col < MaxLayers; col++) begin
            if (gram.g[row][col] !== want.g[row][col]) begin
              $display("  g[%0d][%0d] expected (%0d, %0d), seen (%0d, %0d)", row, col,
                       want.g[row][col].re, want.g[row][col].im, gram.g[row][col].re,
                       gram.g[row][col].im);
            end
          end
        end
        $fatal(1, "tb_pra_gram: FAIL");
      end
      checks++;
    end
    gram_ready <= ($urandom_range(1, 100) <= ready_pct);

    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) begin
        make_group();
        beat <= beat_q[0];
        beat_valid <= 1'b1;
        rst_n <= 1'b1;
        after_reset = 1'b1;
      end
    end else if (rst_n && cycle == reset_at) begin
      // reset in mid-traffic drops every group in flight
      rst_n <= 1'b0;
      beat_valid <= 1'b0;
      beat_q.delete();
      expect_q.delete();
      reset_left = 3;
      resets++;
    end else if (rst_n) begin
      if (beat_valid && beat_ready) begin
        void'(beat_q.pop_front());
        idle_cycles = 0;
      end
      if (!(beat_valid && !beat_ready)) begin
        if (beat_q.size() < 40 && groups_made < Groups) make_group();
        if (beat_q.size() > 0 && $urandom_range(1, 100) <= valid_pct) begin
          beat <= beat_q[0];
          beat_valid <= 1'b1;
        end else begin
          beat_valid <= 1'b0;
        end
      end
      if (groups_made >= Groups && beat_q.size() == 0 && expect_q.size() == 0) begin
        $display("tb_pra_gram: %0d groups, %0d dropped, %0d resets, seed %0d", groups_made,
                 dropped, resets, seed);
        $display("tb_pra_gram: PASS (%0d checks)", checks);
        $finish;
      end
    end
  end

endmodule
