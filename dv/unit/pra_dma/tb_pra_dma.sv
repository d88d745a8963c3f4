// Self-checking testbench of the lookaside DMA and the shared framer.
module tb_pra_dma;

  import pra_pkg::*;

  localparam int unsigned Watchdog = 400000;
  localparam int unsigned NumJobs = 60;
  localparam int unsigned RingSize = 11;
  localparam logic [63:0] RingBase = 64'h0000_0001_0000_0400;
  localparam logic [63:0] JobBase = 64'h0000_0002_0000_0000;
  localparam logic [63:0] JobStride = 64'h1_0000;
  localparam int unsigned BeatBytes = 64;
  // Jobs after the last restart, with STATUS_ADDR off its line
  localparam int unsigned UnalignedJob = NumJobs - 8;
  localparam int unsigned UnalignedFieldJob = NumJobs - 4;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  pra_axi_req_t axi_req;
  pra_axi_rsp_t axi_rsp;
  logic [15:0] ring_tail;
  logic ring_enable;
  logic ring_restart;
  logic [15:0] ring_head;
  logic ring_idle;
  logic [7:0] rd_out;
  logic [7:0] wr_out;
  pra_event_t [2:0] events;
  logic beat_valid;
  logic beat_ready;
  logic beat_start;
  logic [SeqW-1:0] beat_seq;
  logic beat_last;
  pra_cplx16_t [StreamLanes-1:0] beat_data;
  logic abort;
  pra_jobq_view_t view;
  logic rec_valid;
  pra_llr_rec_t rec;
  logic rec_ready;
  pra_event_t [JobQueueDepth-1:0] framer_events;
  logic framed_valid;
  logic framed_ready;
  pra_beat_t framed;

  always #5 clk = ~clk;

  pra_dma #(
      .Cfg(FullLookasideCfg)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp),
      .ring_base_i(RingBase),
      .ring_size_i(16'(RingSize)),
      .ring_tail_i(ring_tail),
      .ring_enable_i(ring_enable),
      .ring_restart_i(ring_restart),
      .ring_head_o(ring_head),
      .ring_idle_o(ring_idle),
      .rd_out_o(rd_out),
      .wr_out_o(wr_out),
      .events_o(events),
      .beat_valid_o(beat_valid),
      .beat_ready_i(beat_ready),
      .beat_start_o(beat_start),
      .beat_seq_o(beat_seq),
      .beat_last_o(beat_last),
      .beat_data_o(beat_data),
      .abort_o(abort),
      .jobq_view_o(view),
      .rec_valid_i(rec_valid),
      .rec_i(rec),
      .rec_ready_o(rec_ready)
  );

  pra_framer #(
      .Cfg(FullLookasideCfg)
  ) u_framer (
      .clk_i(clk),
      .rst_ni(rst_n),
      .in_valid_i(beat_valid),
      .in_ready_o(beat_ready),
      .in_start_i(beat_start),
      .in_seq_i(beat_seq),
      .in_last_i(beat_last),
      .in_data_i(beat_data),
      .abort_i(abort),
      .jobq_view_i(view),
      .jobq_pop_o(),
      .events_o(framer_events),
      .out_valid_o(framed_valid),
      .out_ready_i(framed_ready),
      .out_beat_o(framed)
  );

  // CHECKING
  int unsigned checks = 0;
  int unsigned cycle = 0;
  int unsigned seed = 1;

  task automatic fail(string what);
    $display("tb_pra_dma: FAIL at cycle %0d: %s", cycle, what);
    $fatal(1);
  endtask

  task automatic expect_eq(string what, logic [63:0] seen, logic [63:0] want);
    checks++;
    if (seen !== want) begin
      fail($sformatf("%s: expected 0x%0h, seen 0x%0h", what, want, seen));
    end
  endtask

  // MEMORY
  // Unwritten beats read as a hash of their address.
  logic [511:0] mem[longint unsigned];
  bit read_error_at[longint unsigned];
  bit write_error_at[longint unsigned];

  function automatic logic [511:0] pattern(longint unsigned addr);
    logic [511:0] value;
    for (int w = 0; w < 16; w++) begin
      value[32*w+:32] = 32'(addr * 32'h9E37_79B1) ^ 32'(w * 32'h85EB_CA6B) ^ 32'(addr >> 20);
    end
    return value;
  endfunction

  function automatic logic [511:0] read_beat(longint unsigned addr);
    return mem.exists(addr) ? mem[addr] : pattern(addr);
  endfunction

  function automatic longint unsigned line_of(longint unsigned addr);
    return addr & ~64'(BeatBytes - 1);
  endfunction

  // JOBS
  typedef struct {
    logic [31:0] dim;
    logic [31:0] search;
    logic [31:0] qam;
    logic [31:0] alpha;
    logic [31:0] n0;
    logic [31:0] gain;
    logic [63:0] h_addr;
    logic [63:0] y_addr;
    logic [63:0] llr_addr;
    logic [63:0] status_addr;
    int cause;
    int n_rx;
    int n_layers;
    int group_size;
    int blocks;
    int bits;
    int seq;
    bit desc_error;  // descriptor read fails
    bit status_unaligned;  // STATUS_ADDR off its 64-byte line, so no status write
    longint unsigned read_error_addr;  // 0 for none
    int llr_error_re;  // -1 for none
    int expected_res;
    int llr_ok;
    int llr_error;
    bit status_written;
    logic [31:0] status;
    bit abandoned;  // in flight at the reset
    bit dropped;  // handed over and not read before a restart
    longint unsigned ring_addr;
  } job_t;

  job_t jobs[NumJobs];
  int seq_owner[16];
  int reset_job = 0;  // first job written after the last reset
  int ring_job = 0;  // job at ring index 0 since the last reset or restart
  int retired = 0;
  logic [15:0] last_head = '0;

  function automatic int qam_bits(int code);
    return 2 * (code + 1);
  endfunction

  task automatic make_job(int i);
    job_t j;
    int pick;
    longint unsigned base;
    base = JobBase + longint'(i) * JobStride;
    j.n_rx = $urandom_range(1, 64);
    j.n_layers = $urandom_range(1, (j.n_rx < 8) ? j.n_rx : 8);
    j.group_size = $urandom_range(1, 16);
    j.blocks = (j.n_rx + 31) / 32;
    j.qam = '0;
    j.bits = 0;
    for (int l = 0; l < 8; l++) begin
      j.qam[3*l+:3] = (l < j.n_layers) ? 3'($urandom_range(3)) : 3'($urandom);
      if (l < j.n_layers) j.bits += qam_bits(int'(j.qam[3*l+:3]));
    end
    j.dim = {7'd0, 1'b0, 3'd0, 5'(j.group_size), 4'd0, 4'(j.n_layers), 1'b0, 7'(j.n_rx)};
    j.search = {
      14'd0, 2'($urandom), 3'd0, 5'($urandom_range(1, 16)), 1'b0, 7'($urandom_range(1, 64))
    };
    j.alpha = 32'($urandom_range(1, 65535));
    j.n0 = $urandom_range(1, 32'hFFFF_FFF0);
    j.gain = 32'($urandom);
    // Start the channel part a few beats before a 4 KB boundary now and then
    j.h_addr = base + 64
        '(($urandom_range(1) ? 32'h1000 - 64 * $urandom_range(1, 6) : 64 * $urandom_range(0, 40)));
    j.y_addr = base + 64'h4000 + 64'(64 * $urandom_range(0, 70));
    j.llr_addr = base + 64'h8000;
    j.status_addr = base + 64'hC000 + 64'(64 * $urandom_range(0, 3));
    j.cause = 0;
    j.desc_error = 1'b0;
    j.status_unaligned = 1'b0;
    j.read_error_addr = 0;
    j.llr_error_re = -1;
    j.llr_ok = 0;
    j.llr_error = 0;
    j.status_written = 1'b0;
    j.status = '0;
    j.abandoned = 1'b0;
    j.dropped = 1'b0;
    pick = $urandom_range(99);
    if (pick < 6) begin
      j.search[6:0] = 7'd0;
      j.cause = 3;
    end else if (pick < 10) begin
      j.dim[20:16] = 5'd0;
      j.cause = 5;
    end else if (pick < 13) begin
      j.dim[24] = 1'b1;
      j.cause   = 9;
    end else if (pick < 17) begin
      j.y_addr += 64'd32;
      j.cause = 11;
    end else if (pick < 21) begin
      j.desc_error = 1'b1;
    end else if (pick < 31) begin
      // First error on a channel or sample beat
      int total = (j.n_layers + j.group_size) * j.blocks * 2;
      int at = $urandom_range(0, total - 1);
      int h_beats = j.n_layers * j.blocks * 2;
      j.read_error_addr = (at < h_beats) ? j.h_addr + 64'(64 * at) :
          j.y_addr + 64'(64 * (at - h_beats));
    end else if (pick < 37) begin
      j.llr_error_re = $urandom_range(0, j.group_size - 1);
    end

    // STATUS_ADDR off its line, alone or beside a field failure
    if (!j.desc_error && $urandom_range(99) < 10) begin
      j.status_addr[5:0] = 6'($urandom_range(1, 63));
      j.status_unaligned = 1'b1;
      j.read_error_addr = 0;
      j.llr_error_re = -1;
      if (j.cause == 0) j.cause = 11;
    end
    jobs[i] = j;
  endtask

  // A job that passes the field checks, with STATUS_ADDR off its line and,
  // if asked, a K of 0 as well
  task automatic make_unaligned_status_job(int i, bit field_error);
    job_t j = jobs[i];
    j.dim[20:16] = 5'(j.group_size);
    j.dim[24] = 1'b0;
    j.search[6:0] = field_error ? 7'd0 : 7'($urandom_range(1, 64));
    j.y_addr[5:0] = '0;
    j.status_addr[5:0] = 6'($urandom_range(1, 63));
    j.status_unaligned = 1'b1;
    j.cause = field_error ? 3 : 11;
    j.desc_error = 1'b0;
    j.read_error_addr = 0;
    j.llr_error_re = -1;
    jobs[i] = j;
  endtask

  // The largest job, aborted on its first channel beat, so that its later
  // bursts are still open when it retires
  task automatic make_aborted_job(int i);
    job_t j = jobs[i];
    j.n_rx = 64;
    j.n_layers = 8;
    j.group_size = 16;
    j.blocks = 2;
    j.bits = 0;
    for (int l = 0; l < 8; l++) begin
      j.qam[3*l+:3] = 3'($urandom_range(3));
      j.bits += qam_bits(int'(j.qam[3*l+:3]));
    end
    j.dim = {7'd0, 1'b0, 3'd0, 5'(j.group_size), 4'd0, 4'(j.n_layers), 1'b0, 7'(j.n_rx)};
    j.search[6:0] = 7'd32;
    j.search[12:8] = 5'd16;
    j.alpha = 32'd1;
    j.n0 = 32'd1;
    // The job drawn first may carry a misaligned sample or status address
    // for a cause 11 refusal, so both are aligned again here.
    j.y_addr[5:0] = '0;
    j.status_addr[5:0] = '0;
    j.status_unaligned = 1'b0;
    j.cause = 0;
    j.desc_error = 1'b0;
    j.read_error_addr = j.h_addr;
    j.llr_error_re = -1;
    jobs[i] = j;
    jobs[i].expected_res = expected_res(jobs[i]);
  endtask

  // Complete REs before the first failing beat, from the interface rules
  function automatic int expected_res(job_t j);
    int h_beats = j.n_layers * j.blocks * 2;
    longint unsigned offset;
    if (j.read_error_addr == 0) return j.group_size;
    if (j.read_error_addr < j.y_addr || j.read_error_addr >= j.y_addr + 64'(4096 * 4)) return 0;
    offset = j.read_error_addr - j.y_addr;
    return int'(offset / 64) / (j.blocks * 2);
  endfunction

  task automatic write_descriptor(int i);
    logic [511:0] d;
    longint unsigned addr;
    job_t j = jobs[i];
    d = '0;
    d[31:0] = j.dim;
    d[63:32] = j.search;
    d[95:64] = j.qam;
    d[127:96] = j.alpha;
    d[159:128] = j.n0;
    d[191:160] = j.gain;
    d[255:192] = 64'($urandom) << 32 | 64'($urandom);
    d[319:256] = j.h_addr;
    d[383:320] = j.y_addr;
    d[447:384] = j.llr_addr;
    d[511:448] = j.status_addr;
    addr = RingBase + 64'(64 * ((i - ring_job) % RingSize));
    jobs[i].ring_addr = addr;
    mem[addr] = d;
    if (j.desc_error) read_error_at[addr] = 1'b1;
    if (j.read_error_addr != 0) read_error_at[j.read_error_addr] = 1'b1;
    if (j.llr_error_re >= 0) write_error_at[j.llr_addr+64'(64*j.llr_error_re)] = 1'b1;
    jobs[i].seq = ((i - ring_job) % RingSize) % 16;
    seq_owner[jobs[i].seq] = i;
  endtask

  // READ SLAVE
  typedef struct {
    longint unsigned addr;
    int beats;
    int ready_at;
  } burst_t;

  burst_t bursts[$];
  int unsigned rd_stall = 30;
  int unsigned max_rd_out = 0;
  int unsigned data_bursts = 0;
  int desc_index = 0;  // ring index of the next descriptor read
  int unsigned desc_reads = 0;  // since the last reset
  int unsigned late_desc_reads = 0;  // since ENABLE fell
  int unsigned max_late_desc_reads = 0;

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      if (axi_req.arvalid && axi_rsp.arready) begin
        burst_t b;
        b.addr = axi_req.araddr;
        b.beats = int'(axi_req.arlen) + 1;
        b.ready_at = cycle + $urandom_range(4, 40);
        expect_eq("ARSIZE", 64'(axi_req.arsize), 6);
        expect_eq("ARBURST", 64'(axi_req.arburst), 1);
        expect_eq("ARID", 64'(axi_req.arid), 0);
        if (b.beats > 4) fail("read burst over 256 bytes");
        if ((b.addr & 64'hFFF) + 64'(64 * b.beats) > 64'h1000) fail("read burst crosses 4 KB");
        if (b.addr < JobBase) begin
          expect_eq("descriptor read address", b.addr, RingBase + 64'(64 * desc_index));
          desc_index = (desc_index + 1) % RingSize;
          desc_reads++;
          if (!ring_enable) late_desc_reads++;
          if (late_desc_reads > max_late_desc_reads) max_late_desc_reads = late_desc_reads;
          if (late_desc_reads > 2) fail("more than two descriptor reads after ENABLE fell");
        end else begin
          automatic int i = int'((b.addr - JobBase) / JobStride);
          data_bursts++;
          if (jobs[i].cause != 0 || jobs[i].desc_error) begin
            fail($sformatf("data read for refused job %0d", i));
          end
          if (jobs[i].abandoned) fail($sformatf("read for job %0d after the reset", i));
          if (jobs[i].dropped) fail($sformatf("read for job %0d dropped by a restart", i));
        end
        bursts.push_back(b);
      end
      if (axi_rsp.rvalid) begin
        if (!axi_req.rready) fail("RREADY low");
        bursts[0].addr += 64;
        bursts[0].beats--;
        if (bursts[0].beats == 0) void'(bursts.pop_front());
      end
      if (32'(rd_out) > max_rd_out) max_rd_out = 32'(rd_out);
      if (ring_enable) late_desc_reads = 0;
      if (ring_restart) desc_index = 0;
    end else begin
      bursts.delete();
      desc_index = 0;
      desc_reads = 0;
      late_desc_reads = 0;
    end
  end

  always @(negedge clk) begin
    axi_rsp.arready <= rst_n && ($urandom_range(99) >= rd_stall);
    axi_rsp.rvalid <= 1'b0;
    axi_rsp.rlast <= 1'b0;
    axi_rsp.rresp <= 2'b00;
    axi_rsp.rid <= '0;
    if (rst_n && bursts.size() > 0 && cycle >= bursts[0].ready_at && ($urandom_range(
            99
        ) >= rd_stall / 2)) begin
      automatic longint unsigned a = bursts[0].addr;
      axi_rsp.rvalid <= 1'b1;
      axi_rsp.rdata  <= read_beat(a);
      axi_rsp.rlast  <= (bursts[0].beats == 1);
      if (read_error_at.exists(a)) begin
        axi_rsp.rresp <= $urandom_range(1) ? 2'b10 : 2'b11;
        read_error_at.delete(a);
      end
    end
  end

  // WRITE SLAVE
  typedef struct {
    longint unsigned addr;
    logic [511:0] data;
    logic [63:0] strb;
    int ready_at;
  } write_t;

  longint unsigned aw_queue[$];
  logic [575:0] w_queue[$];
  write_t b_queue[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (axi_req.awvalid && axi_rsp.awready) begin
        expect_eq("AWLEN", 64'(axi_req.awlen), 0);
        expect_eq("AWSIZE", 64'(axi_req.awsize), 6);
        aw_queue.push_back(axi_req.awaddr);
      end
      if (axi_req.wvalid && axi_rsp.wready) begin
        expect_eq("WLAST", 64'(axi_req.wlast), 1);
        w_queue.push_back({axi_req.wstrb, axi_req.wdata});
      end
      while (aw_queue.size() > 0 && w_queue.size() > 0) begin
        write_t w;
        w.addr = aw_queue.pop_front();
        {w.strb, w.data} = w_queue.pop_front();
        w.ready_at = cycle + $urandom_range(3, 30);

        // No strobe below the start lane of the address (AMBA AXI protocol
        // specification, A3.4.3)
        if ((w.strb & ((64'd1 << w.addr[5:0]) - 64'd1)) != '0) begin
          fail($sformatf("WSTRB 0x%0h below the lane of address 0x%0h", w.strb, w.addr));
        end
        b_queue.push_back(w);
      end
      if (axi_rsp.bvalid) begin
        if (!axi_req.bready) fail("BREADY low");
        void'(b_queue.pop_front());
      end
    end else begin
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
    end
  end

  // A write takes effect on its 64-byte line when its B response is given.
  always @(negedge clk) begin
    axi_rsp.awready <= rst_n && ($urandom_range(99) >= 25);
    axi_rsp.wready <= rst_n && ($urandom_range(99) >= 25);
    axi_rsp.bvalid <= 1'b0;
    axi_rsp.bresp <= 2'b00;
    axi_rsp.bid <= '0;
    if (rst_n && b_queue.size() > 0 && cycle >= b_queue[0].ready_at && $urandom_range(3) != 0) begin
      automatic write_t w = b_queue[0];
      automatic longint unsigned line = line_of(w.addr);
      automatic logic [511:0] old = read_beat(line);
      automatic bit error = write_error_at.exists(w.addr);
      axi_rsp.bvalid <= 1'b1;
      if (error) begin
        axi_rsp.bresp <= 2'b10;
        write_error_at.delete(w.addr);
      end else begin
        for (int b = 0; b < 64; b++) begin
          if (w.strb[b]) old[8*b+:8] = w.data[8*b+:8];
        end
        mem[line] = old;
      end
      if (w.addr >= JobBase) begin
        automatic int i = int'((w.addr - JobBase) / JobStride);
        if (jobs[i].abandoned) fail($sformatf("write for job %0d after the reset", i));
        if (jobs[i].dropped) fail($sformatf("write for job %0d dropped by a restart", i));
        if (jobs[i].status_unaligned && line == line_of(jobs[i].status_addr)) begin
          fail($sformatf(
               "job %0d write at 0x%0h, in the line of its unaligned STATUS_ADDR", i, w.addr));
        end
        if (w.addr >= jobs[i].llr_addr && w.addr < jobs[i].llr_addr + 64'h1000) begin
          automatic int re = int'((w.addr - jobs[i].llr_addr) / 64);
          automatic logic [63:0] want = '0;
          for (int b = 0; b < 64; b++) want[b] = (b < jobs[i].bits);
          expect_eq($sformatf("job %0d RE %0d WSTRB", i, re), w.strb, want);
          if (jobs[i].status_written) fail($sformatf("job %0d LLR write after its status", i));
          if (jobs[i].read_error_addr != 0)
            fail($sformatf("job %0d LLR write after a read error", i));
          if (error) jobs[i].llr_error++;
          else jobs[i].llr_ok++;
        end else begin
          if (jobs[i].status_written) fail($sformatf("job %0d status written twice", i));
          expect_eq($sformatf("job %0d status address", i), w.addr, jobs[i].status_addr);
          expect_eq($sformatf("job %0d status WSTRB", i), w.strb, 64'hF);
          jobs[i].status_written = 1'b1;
          jobs[i].status = w.data[31:0];
        end
      end
    end
  end

  // CORE MODEL
  // Each close beat turns the complete REs of its group into records with
  // bytes derived from the job and RE.
  pra_llr_rec_t records[$];
  logic rec_taken = 1'b0;
  int unsigned core_stall = 20;
  int expect_beat[NumJobs];

  function automatic logic [7:0] llr_byte(int i, int re, int n);
    return 8'(i * 37 + re * 11 + n * 3 + 5);
  endfunction

  always @(posedge clk) begin
    if (rst_n && framed_valid && framed_ready) begin
      automatic int i = seq_owner[framed.job.seq];
      automatic job_t j = jobs[i];
      longint unsigned a;
      int index;
      for (int e = 0; e < JobQueueDepth; e++) begin
        if (framer_events[e].framing_error) fail("framing error");
      end
      if (j.cause != 0 || j.desc_error) fail($sformatf("refused job %0d reached the framer", i));
      case (framed.kind)
        BeatChannel, BeatSample: begin
          if (framed.kind == BeatChannel) begin
            index = int'(framed.col) * j.blocks + int'(framed.block);
            a = j.h_addr + 64'(128 * index);
          end else begin
            index = j.n_layers * j.blocks + int'(framed.re) * j.blocks + int'(framed.block);
            a = j.y_addr + 64'(128 * (int'(framed.re) * j.blocks + int'(framed.block)));
          end
          expect_eq($sformatf("job %0d beat %0d position", i, index), 64'(index),
                    64'(expect_beat[i]));
          expect_beat[i]++;
          if (framed.data !== {read_beat(a + 64), read_beat(a)}) begin
            fail($sformatf("job %0d beat %0d data", i, index));
          end
        end
        BeatClose: begin
          automatic int res = framed.drop ? 0 : int'(framed.re_count);
          expect_eq($sformatf("job %0d REs delivered", i), 64'(res), 64'(expected_res(j)));
          for (int re = 0; re < res; re++) begin
            pra_llr_rec_t r;
            r = '0;
            for (int n = 0; n < MaxBits; n++) r.llr[n] = llr_byte(i, re, n);
            r.n_bits = BitCntW'(j.bits);
            r.seq = SeqW'(j.seq);
            r.re = ReIdxW'(re);
            r.last = (re == res - 1);
            records.push_back(r);
          end
        end
        default: fail("symbol beat");
      endcase
    end
  end

  always @(negedge clk) begin
    framed_ready <= ($urandom_range(99) >= core_stall);
    if (!rst_n) begin
      records.delete();
      rec_valid <= 1'b0;
    end else if (!rec_valid || rec_taken) begin
      rec_valid <= 1'b0;
      if (records.size() > 0 && $urandom_range(99) >= core_stall) begin
        rec_valid <= 1'b1;
        rec <= records.pop_front();
      end
    end
  end

  always @(posedge clk) begin
    rec_taken <= rec_valid && rec_ready;
  end

  // EVENTS
  // RING_HEAD passes a job after its status response, or at once for a job
  // with no status write. Head moves are counted against the jobs in ring
  // order, so a job that retires early is charged to the one ahead of it.
  task automatic check_retirement(int i);
    if (jobs[i].desc_error || jobs[i].status_unaligned) begin
      if (jobs[i].status_written) fail($sformatf("job %0d retired with a status write", i));
    end else if (!jobs[i].status_written) begin
      fail($sformatf("job %0d retired before its status response", i));
    end
  endtask

  int unsigned done_events = 0;
  int unsigned error_events = 0;
  int unsigned bus_events = 0;
  logic reset_seen = 1'b0;
  logic restart_seen = 1'b0;
  int unsigned retirements = 0;  // since the last reset
  int unsigned busy_cycles = 0;

  always @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      expect_eq("AXI valid and ready in or just after reset", 64'({
                axi_req.arvalid, axi_req.awvalid, axi_req.wvalid, axi_req.rready, axi_req.bready}),
                0);
      expect_eq("idle in or just after reset", 64'(ring_idle), 1);
      last_head   = '0;
      retirements = 0;
    end else if (restart_seen) begin
      expect_eq("head after a restart", 64'(ring_head), 0);
      last_head = ring_head;
    end else if (ring_head != last_head) begin
      check_retirement(retired);
      retired++;
      retirements++;
      last_head = ring_head;
    end

    // Idle: every descriptor read has retired and the bus is quiet
    if (rst_n && ring_idle) begin
      expect_eq("idle: descriptor reads against retirements", 64'(desc_reads), 64'(retirements));
      expect_eq("idle: requests on AR, AW or W", 64'({
                axi_req.arvalid, axi_req.awvalid, axi_req.wvalid}), 0);
      expect_eq("idle: bursts outstanding",
                64'(bursts.size() + b_queue.size() + aw_queue.size() + w_queue.size()), 0);
      expect_eq("idle: counts", 64'({rd_out, wr_out}), 0);
    end else if (rst_n) begin
      busy_cycles++;
    end
    if (ring_restart) begin
      expect_eq("restart: idle and disabled", 64'({ring_idle, ring_enable}), 64'(2'b10));
    end
    reset_seen   <= rst_n;
    restart_seen <= rst_n && ring_restart;
    if (rst_n) begin
      for (int e = 0; e < 3; e++) begin
        done_events += 32'(events[e].desc_done);
        error_events += 32'(events[e].desc_error);
        bus_events += 32'(events[e].bus_error);
      end
    end
  end

  // FIRMWARE
  // Descriptors are written just ahead of the tail, so the ring wraps
  // many times and the tail moves while the DMA runs.
  int next_job = 0;
  int unsigned dropped_jobs = 0;
  int unsigned restarts = 0;
  int unsigned idle_held_cycles = 0;  // every descriptor retired, reads still open
  int unsigned drain_cycles = 0;

  // Ring restart as firmware and the register block give it. The tail is
  // already 0 in the cycle in which the registered restart arrives.
  task automatic drain_and_restart();
    ring_enable = 1'b0;
    @(negedge clk);
    while (!ring_idle) begin
      if (ring_head == ring_tail && rd_out != 0) idle_held_cycles++;
      @(negedge clk);
      drain_cycles++;
    end
    repeat ($urandom_range(
        0, 20
    )) begin
      @(negedge clk);
      expect_eq("disabled ring stays idle", 64'(ring_idle), 1);
    end
    expect_eq("head after a drain", 64'(ring_head), 64'(desc_index));
    for (int i = retired; i < next_job; i++) begin
      jobs[i].dropped = 1'b1;
      read_error_at.delete(jobs[i].ring_addr);
      dropped_jobs++;
    end
    ring_job = next_job;
    retired  = next_job;
    @(negedge clk);
    ring_tail = '0;
    ring_restart = 1'b1;
    @(negedge clk);
    ring_restart = 1'b0;
    expect_eq("head in the cycle after a restart", 64'(ring_head), 0);
    repeat ($urandom_range(
        0, 10
    )) begin
      @(negedge clk);
      expect_eq("restarted ring stays idle", 64'(ring_idle), 1);
    end
    ring_enable = 1'b1;
  endtask

  task automatic advance_tail(int count);
    for (int n = 0; n < count && next_job < NumJobs; n++) begin
      if ((int'(ring_tail) + 1) % RingSize == int'(ring_head)) break;
      write_descriptor(next_job);
      next_job++;
      ring_tail = 16'((int'(ring_tail) + 1) % RingSize);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    axi_rsp = '0;
    rec_valid = 1'b0;
    rec = '0;
    framed_ready = 1'b0;
    ring_tail = '0;
    ring_enable = 1'b0;
    ring_restart = 1'b0;
    for (int i = 0; i < NumJobs; i++) begin
      make_job(i);
      expect_beat[i] = 0;
    end
    make_unaligned_status_job(UnalignedJob, 1'b0);
    make_unaligned_status_job(UnalignedFieldJob, 1'b1);
    for (int i = 0; i < NumJobs; i++) jobs[i].expected_res = expected_res(jobs[i]);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    #1;
    if (axi_req.arvalid || axi_req.rready || axi_req.bready) fail("AXI active after reset");
    @(negedge clk);
    ring_enable = 1'b1;
    repeat (20) @(negedge clk);
    expect_eq("empty ring stays idle", 64'(rd_out), 0);

    // Jobs with the tail advanced in random steps and a reset in mid-job
    while (next_job < NumJobs) begin
      if (reset_job == 0 && next_job >= NumJobs / 3) begin
        advance_tail(RingSize);
        repeat ($urandom_range(10, 150)) @(negedge clk);
        rst_n = 1'b0;
        ring_tail = '0;
        ring_enable = 1'b0;
        for (int i = retired; i < next_job; i++) begin
          jobs[i].abandoned = 1'b1;
          read_error_at.delete(jobs[i].ring_addr);
        end
        repeat (3) @(negedge clk);
        done_events = 0;
        error_events = 0;
        bus_events = 0;
        reset_job = next_job;
        ring_job = next_job;
        retired = next_job;
        rst_n = 1'b1;
        #1;
        if (axi_req.arvalid || axi_req.rready || axi_req.bready) fail("AXI active after reset");
        @(negedge clk);
        ring_enable = 1'b1;
      end
      // Restarts, first with descriptors still to fetch, then after the
      // ring has emptied
      if (restarts == 0 && next_job >= NumJobs / 2) begin
        // Hand over a full ring while disabled and enable it for a few cycles
        while (ring_head != ring_tail) @(negedge clk);
        ring_enable = 1'b0;
        advance_tail(RingSize);
        @(negedge clk);
        ring_enable = 1'b1;
        repeat ($urandom_range(1, 8)) @(negedge clk);
        drain_and_restart();
        restarts++;
      end else if (restarts == 1 && next_job >= 3 * NumJobs / 4) begin
        // One aborted job alone on an empty ring
        while (ring_head != ring_tail) @(negedge clk);
        make_aborted_job(next_job);
        advance_tail(1);
        while (ring_head != ring_tail) @(negedge clk);
        drain_and_restart();
        restarts++;
      end
      advance_tail($urandom_range(1, 4));
      repeat ($urandom_range(1, 300)) @(negedge clk);
      if (next_job == NumJobs / 2) begin
        rd_stall   = 0;
        core_stall = 0;
      end
    end
    while (ring_head != ring_tail) @(negedge clk);
    repeat (200) @(negedge clk);
    expect_eq("idle after the ring empties", 64'(ring_idle), 1);

    // Results against the interface rules
    for (int i = 0; i < NumJobs; i++) begin
      automatic job_t j = jobs[i];
      int records_ok;
      logic [31:0] want;
      if (j.abandoned || j.dropped) continue;
      if (j.desc_error) begin
        if (j.status_written) fail($sformatf("job %0d status written after a descriptor error", i));
        continue;
      end
      if (j.status_unaligned) begin
        if (j.status_written || mem.exists(line_of(j.status_addr))) begin
          fail($sformatf("job %0d status line written", i));
        end
        continue;
      end
      if (!j.status_written) fail($sformatf("job %0d has no status", i));
      records_ok = (j.cause != 0) ? 0 : j.llr_ok;
      if (j.cause == 0 && j.llr_error_re < 0 && j.read_error_addr == 0) begin
        expect_eq($sformatf("job %0d LLR writes", i), 64'(j.llr_ok), 64'(j.expected_res));
      end
      if (j.llr_error_re >= 0 && j.cause == 0) begin
        if (j.llr_ok < j.llr_error_re) fail($sformatf("job %0d lost records before its error", i));
      end
      want = {
        1'b1,
        11'd0,
        4'(j.seq),
        3'd0,
        5'(records_ok),
        3'd0,
        1'((j.cause == 0) && (j.read_error_addr != 0 || j.llr_error_re >= 0)),
        4'(j.cause)
      };
      expect_eq($sformatf("job %0d status word", i), 64'(j.status), 64'(want));
      for (int re = 0; re < j.expected_res && j.cause == 0 && j.read_error_addr == 0; re++) begin
        automatic logic [511:0] beat = read_beat(j.llr_addr + 64'(64 * re));
        automatic logic [511:0] blank = pattern(j.llr_addr + 64'(64 * re));
        if (j.llr_error_re >= 0 && re >= j.llr_error_re) continue;
        for (int n = 0; n < 64; n++) begin
          expect_eq($sformatf("job %0d RE %0d byte %0d", i, re, n), 64'(beat[8*n+:8]),
                    (n < j.bits) ? 64'(llr_byte(i, re, n)) : 64'(blank[8*n+:8]));
        end
      end
    end
    begin
      automatic int want_done = 0;
      automatic int want_error = 0;
      automatic int want_bus = 0;
      for (int i = reset_job; i < NumJobs; i++) begin
        if (jobs[i].dropped) continue;
        if (!jobs[i].desc_error && !jobs[i].status_unaligned) want_done++;
        if (jobs[i].cause != 0 || jobs[i].desc_error || jobs[i].read_error_addr != 0 ||
            (jobs[i].llr_error_re >= 0)) begin
          want_error++;
        end
        if (jobs[i].cause == 0 && (jobs[i].desc_error || jobs[i].read_error_addr != 0 ||
                                   jobs[i].llr_error_re >= 0)) begin
          want_bus++;
        end
        if (jobs[i].cause != 0 && jobs[i].desc_error) want_bus++;
      end
      expect_eq("descriptors done", 64'(done_events), 64'(want_done));
      expect_eq("descriptors in error", 64'(error_events), 64'(want_error));
      expect_eq("bus errors", 64'(bus_events), 64'(want_bus));
    end
    expect_eq("reads outstanding at the end", 64'(rd_out), 0);
    expect_eq("writes outstanding at the end", 64'(wr_out), 0);
    expect_eq("jobs abandoned at the reset", 64'(reset_job > 0), 1);
    expect_eq("restarts", 64'(restarts), 2);
    if (jobs[UnalignedJob].abandoned || jobs[UnalignedJob].dropped ||
        jobs[UnalignedFieldJob].abandoned || jobs[UnalignedFieldJob].dropped) begin
      fail("a job with an unaligned STATUS_ADDR was not run after the last restart");
    end
    if (idle_held_cycles == 0) fail("no drain with reads open after the last retirement");
    if (busy_cycles == 0) fail("IDLE never low");
    begin
      int abandoned = 0;
      int unaligned = 0;
      int unaligned_field = 0;
      for (int i = 0; i < NumJobs; i++) begin
        abandoned += int'(jobs[i].abandoned);
        if (jobs[i].status_unaligned && !jobs[i].abandoned && !jobs[i].dropped) begin
          if (jobs[i].cause == 11) unaligned++;
          else unaligned_field++;
        end
      end
      $display(
          "tb_pra_dma: %0d jobs, %0d abandoned at the reset, %0d data bursts, %s %0d, %0d cycles",
          NumJobs, abandoned, data_bursts, "read high-water", max_rd_out, cycle);
      $display("tb_pra_dma: %0d restarts, %0d descriptors dropped, %0d cycles to drain", restarts,
               dropped_jobs, drain_cycles);
      $display("tb_pra_dma: at most %0d descriptor reads after ENABLE fell, %0d %s",
               max_late_desc_reads, idle_held_cycles, "cycles held busy by open reads");
      $display("tb_pra_dma: %0d jobs run with an unaligned STATUS_ADDR, %0d of them %s",
               unaligned + unaligned_field, unaligned_field, "with a field cause as well");
    end
    $display("tb_pra_dma: PASS (%0d checks)", checks);
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    fail($sformatf(
         "watchdog expired, head %0d tail %0d, job %0d written", ring_head, ring_tail, next_job));
  end

endmodule
