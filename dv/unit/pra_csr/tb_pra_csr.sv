module tb_pra_csr;

  import pra_pkg::*;

  localparam int unsigned NumEvents = 3;
  localparam int unsigned NumStatus = 12;
  localparam int unsigned NumCounters = 11;
  localparam int unsigned PopW = $clog2(JobQueueDepth + 1);
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned WatchdogCycles = 200000;

  // Offsets and codes of the register map
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrBuild = 12'h004;
  localparam logic [11:0] AddrDim = 12'h010;
  localparam logic [11:0] AddrSearch = 12'h014;
  localparam logic [11:0] AddrQam = 12'h018;
  localparam logic [11:0] AddrAlpha = 12'h01C;
  localparam logic [11:0] AddrN0 = 12'h020;
  localparam logic [11:0] AddrGain = 12'h024;
  localparam logic [11:0] AddrPush = 12'h028;
  localparam logic [11:0] AddrPushCause = 12'h02C;
  localparam logic [11:0] AddrQueue = 12'h030;
  localparam logic [11:0] AddrStatus = 12'h040;
  localparam logic [11:0] AddrEnable = 12'h044;
  localparam logic [11:0] AddrFramingSeq = 12'h048;
  localparam logic [11:0] AddrRobHwm = 12'h04C;
  localparam logic [11:0] AddrCnt = 12'h080;
  localparam logic [11:0] AddrRingBaseLo = 12'h0C0;
  localparam logic [11:0] AddrRingBaseHi = 12'h0C4;
  localparam logic [11:0] AddrRingSize = 12'h0C8;
  localparam logic [11:0] AddrRingTail = 12'h0CC;
  localparam logic [11:0] AddrRingHead = 12'h0D0;
  localparam logic [11:0] AddrRingCtrl = 12'h0D4;
  localparam logic [11:0] AddrRingStatus = 12'h0D8;
  localparam logic [11:0] AddrDmaRdOut = 12'h0E0;
  localparam logic [11:0] AddrDmaRdHwm = 12'h0E4;
  localparam logic [11:0] AddrDmaWrOut = 12'h0E8;
  localparam logic [11:0] CntSpan = 12'(4 * NumCounters);

  localparam int unsigned CntVectors = 0;
  localparam int unsigned CntDropped = 1;
  localparam int unsigned CntRetry = 2;
  localparam int unsigned CntFallback = 3;
  localparam int unsigned CntRankDef = 4;
  localparam int unsigned CntFraming = 5;
  localparam int unsigned CntRefused = 6;
  localparam int unsigned CntBusError = 7;
  localparam int unsigned CntPrecoded = 8;
  localparam int unsigned CntDescDone = 9;
  localparam int unsigned CntDescError = 10;
  localparam logic [31:0] NoQueueResponse = 32'h0000_0C00;
  localparam int unsigned StRingRefused = 11;

  // Ring write outcomes counted for the end check
  localparam int unsigned RingBaseEnabled = 0;
  localparam int unsigned RingSizeEnabled = 1;
  localparam int unsigned RingSizeStrobe = 2;
  localparam int unsigned RingSizeBusy = 3;
  localparam int unsigned RingSizeSmall = 4;
  localparam int unsigned RingSizeHead = 5;
  localparam int unsigned RingTailStrobe = 6;
  localparam int unsigned RingTailSize = 7;
  localparam int unsigned RingTailBack = 8;
  localparam int unsigned RingEnableSmall = 9;
  localparam int unsigned RingTailAhead = 10;  // accepted with the tail behind the head
  localparam int unsigned RingTailWrap = 11;  // accepted past index 0
  localparam int unsigned RingSizeTaken = 12;
  localparam int unsigned RingEnableTaken = 13;
  localparam int unsigned RingRestartEnabled = 14;
  localparam int unsigned RingRestartBusy = 15;
  localparam int unsigned RingRestartEnabling = 16;
  localparam int unsigned RingRestartTaken = 17;
  localparam int unsigned NumRingCases = 18;

  // CLOCK, RESET, DUT
  logic clk = 1'b0;
  logic rst_ni = 1'b1;
  pra_apb_req_t apb_req;
  pra_apb_rsp_t apb_rsp;
  pra_event_t [NumEvents-1:0] events;
  logic rob_late;
  logic [7:0] rob_hwm;
  pra_jobq_view_t view;
  logic [PopW-1:0] pop;
  logic irq;
  logic [63:0] ring_base;
  logic [15:0] ring_size;
  logic [15:0] ring_tail;
  logic ring_enable;
  logic [15:0] ring_head;
  logic ring_restart;
  logic ring_idle;
  logic [7:0] dma_rd_out;
  logic [7:0] dma_wr_out;

  // Lookaside variant on the same bus, checked for its push refusal only
  pra_apb_rsp_t la_rsp;
  pra_jobq_view_t la_view;
  logic la_irq;

  always #5 clk = ~clk;

  pra_csr #(
      .Cfg(FullCfg),
      .NumEvents(NumEvents)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_ni),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .events_i(events),
      .rob_late_i(rob_late),
      .rob_hwm_i(rob_hwm),
      .jobq_view_o(view),
      .jobq_pop_i(pop),
      .irq_o(irq),
      .ring_base_o(ring_base),
      .ring_size_o(ring_size),
      .ring_tail_o(ring_tail),
      .ring_enable_o(ring_enable),
      .ring_restart_o(ring_restart),
      .ring_head_i(ring_head),
      .ring_idle_i(ring_idle),
      .dma_rd_out_i(dma_rd_out),
      .dma_wr_out_i(dma_wr_out)
  );

  pra_csr #(
      .Cfg(FullLookasideCfg),
      .NumEvents(1)
  ) dut_lookaside (
      .clk_i(clk),
      .rst_ni(rst_ni),
      .apb_req_i(apb_req),
      .apb_rsp_o(la_rsp),
      .events_i('0),
      .rob_late_i(1'b0),
      .rob_hwm_i('0),
      .jobq_view_o(la_view),
      .jobq_pop_i('0),
      .irq_o(la_irq),
      .ring_base_o(),
      .ring_size_o(),
      .ring_tail_o(),
      .ring_enable_o(),
      .ring_restart_o(),
      .ring_head_i('0),
      .ring_idle_i(1'b1),
      .dma_rd_out_i('0),
      .dma_wr_out_i('0)
  );

  // CHECKING
  int unsigned checks = 0;
  int unsigned cycle = 0;
  int unsigned set_clear_hits = 0;
  int unsigned clear_increment_hits = 0;
  int unsigned cause_seen[13];
  int unsigned hwm_clear_hits = 0;
  int unsigned ring_seen[NumRingCases];

  task automatic fail(input string what);
    $display("tb_pra_csr: FAIL at cycle %0d: %s", cycle, what);
    $fatal(1, "tb_pra_csr: FAIL");
  endtask

  task automatic expect_eq(input string what, input logic [63:0] seen, input logic [63:0] want);
    checks++;
    if (seen !== want) begin
      fail($sformatf("%s: expected 0x%0h, seen 0x%0h", what, want, seen));
    end
  endtask

  // MODEL
  typedef struct {
    logic [3:0]  seq;
    logic [31:0] dim;
    logic [31:0] search;
    logic [31:0] qam;
    logic [31:0] alpha;
    logic [31:0] n0;
    logic [31:0] gain;
  } model_job_t;

  logic m_alive;
  logic [31:0] m_dim, m_search, m_qam, m_alpha, m_n0, m_gain, m_enable;
  logic [31:0] m_ring_lo, m_ring_hi, m_ring_size, m_ring_tail, m_ring_ctrl;
  logic m_restart;  // accepted restart on its way to the DMA
  logic [NumStatus-1:0] m_status;
  logic [31:0] m_count[NumCounters];
  logic [3:0] m_push_cause;
  logic [3:0] m_framing_seq;
  logic [3:0] m_next_seq;
  model_job_t m_queue[$];
  logic [7:0] m_rd_hwm;
  logic [31:0] m_la_refused;
  logic m_la_refused_any;
  logic m_la_status;

  // Events latched one cycle before they count
  logic [31:0] p_sum[NumCounters];
  logic p_framing;
  logic [3:0] p_framing_seq;
  logic p_rob_late;

  task automatic model_reset();
    m_alive = 1'b0;
    {m_dim, m_search, m_qam, m_alpha, m_n0, m_gain, m_enable} = '0;
    {m_ring_lo, m_ring_hi, m_ring_size, m_ring_tail, m_ring_ctrl} = '0;
    m_restart = 1'b0;
    m_status = '0;
    m_push_cause = '0;
    m_framing_seq = '0;
    m_next_seq = '0;
    m_queue.delete();
    m_rd_hwm = '0;
    m_la_refused = '0;
    m_la_refused_any = 1'b0;
    m_la_status = 1'b0;
    for (int c = 0; c < NumCounters; c++) begin
      m_count[c] = '0;
      p_sum[c]   = '0;
    end
    p_framing = 1'b0;
    p_framing_seq = '0;
    p_rob_late = 1'b0;
  endtask

  function automatic logic [31:0] strobe_merge(logic [31:0] old_value, logic [31:0] new_value,
                                               logic [3:0] strb, logic [31:0] mask);
    logic [31:0] result = old_value;
    for (int b = 0; b < 4; b++) begin
      if (strb[b]) result[8*b+:8] = new_value[8*b+:8];
    end
    return result & mask;
  endfunction

  // Ring write outcome by the ring rules, judged on the registers, the head
  // and IDLE of the access cycle. Returns 1 for a refusal.
  function automatic bit ring_refusal(logic [11:0] a, logic [31:0] wdata, logic [3:0] strb,
                                      logic [15:0] head, logic idle, output int kind);
    logic [15:0] size = m_ring_size[15:0];
    logic [15:0] tail = m_ring_tail[15:0];
    logic [15:0] new_size = 16'(strobe_merge(m_ring_size, wdata, strb, 32'hFFFF));
    logic [15:0] new_tail = 16'(strobe_merge(m_ring_tail, wdata, strb, 32'hFFFF));
    logic enabled = m_ring_ctrl[0];
    logic new_enable = strb[0] ? wdata[0] : enabled;
    bit restart = strb[0] && wdata[1];
    bit whole = (strb[1:0] == 2'b11);
    bit forward;
    kind = -1;
    case (a)
      AddrRingBaseLo, AddrRingBaseHi: begin
        if (enabled) kind = RingBaseEnabled;
      end
      AddrRingSize: begin
        if (enabled) kind = RingSizeEnabled;
        else if (!whole) kind = RingSizeStrobe;
        else if (head != tail) kind = RingSizeBusy;
        else if (new_size < 2) kind = RingSizeSmall;
        else if (new_size <= head) kind = RingSizeHead;
        else kind = RingSizeTaken;
      end
      AddrRingTail: begin
        if (tail == head) forward = 1'b1;
        else if (tail < head) forward = (new_tail >= tail) && (new_tail < head);
        else forward = !((new_tail < tail) && (new_tail >= head));
        if (!whole) kind = RingTailStrobe;
        else if (new_tail >= size) kind = RingTailSize;
        else if (!forward) kind = RingTailBack;
        else if (tail < head && new_tail != tail) kind = RingTailAhead;
        else if (tail > head && new_tail < tail) kind = RingTailWrap;
      end
      AddrRingCtrl: begin
        if (restart && enabled) kind = RingRestartEnabled;
        else if (restart && new_enable) kind = RingRestartEnabling;
        else if (restart && !idle) kind = RingRestartBusy;
        else if (new_enable && size < 2) kind = RingEnableSmall;
        else if (restart) kind = RingRestartTaken;
        else if (new_enable && !enabled) kind = RingEnableTaken;
      end
      default: ;
    endcase
    return kind inside {[RingBaseEnabled : RingEnableSmall], [RingRestartEnabled :
                                                               RingRestartEnabling]};
  endfunction

  // Refusal cause of the staged job from the field rules
  function automatic logic [3:0] model_cause();
    int n_rx = m_dim[6:0];
    int n_layers = m_dim[11:8];
    int group_size = m_dim[20:16];
    int k = m_search[6:0];
    int segments = m_search[12:8];
    if (n_rx == 0 || n_rx > 64) return 4'd1;
    if (n_layers == 0 || n_layers > 8 || n_layers > n_rx) return 4'd2;
    if (k == 0 || k > 64) return 4'd3;
    if (segments == 0 || segments > 16) return 4'd4;
    if (group_size == 0 || group_size > 16) return 4'd5;
    if (m_alpha[15:0] == 0) return 4'd6;
    if (m_n0 == 0) return 4'd7;
    for (int j = 0; j < n_layers && j < 8; j++) begin
      if (m_qam[3*j+:3] > 3) return 4'd8;
    end
    if (m_dim[24]) return 4'd9;
    if (m_queue.size() == QueueDepth) return 4'd10;
    return 4'd0;
  endfunction

  function automatic bit mapped(logic [11:0] addr);
    logic [11:0] a = {addr[11:2], 2'b00};
    if (a inside {AddrId, AddrBuild, AddrDim, AddrSearch, AddrQam, AddrAlpha, AddrN0, AddrGain})
      return 1;
    if (a inside {AddrPush, AddrPushCause, AddrQueue, AddrStatus, AddrEnable, AddrFramingSeq})
      return 1;
    if (a inside {AddrRobHwm, AddrRingBaseLo, AddrRingBaseHi, AddrRingSize, AddrRingTail}) return 1;
    if (a inside {AddrRingHead, AddrRingCtrl, AddrRingStatus, AddrDmaRdOut, AddrDmaRdHwm}) return 1;
    if (a == AddrDmaWrOut) return 1;
    if (a >= AddrCnt && a < AddrCnt + CntSpan) return 1;
    return 0;
  endfunction

  // Expected read data before the edge of the access
  function automatic logic [31:0] model_read(logic [11:0] addr);
    logic [11:0] a = {addr[11:2], 2'b00};
    logic [ 3:0] cause;
    if (a >= AddrCnt && a < AddrCnt + CntSpan) return m_count[(a-AddrCnt)>>2];
    case (a)
      AddrId: return 32'h5052_0100;
      AddrBuild: return 32'h0040_8440;
      AddrDim: return m_dim;
      AddrSearch: return m_search;
      AddrQam: return m_qam;
      AddrAlpha: return m_alpha;
      AddrN0: return m_n0;
      AddrGain: return m_gain;
      AddrPush: begin
        cause = model_cause();
        return (cause == 0) ? {27'd0, 1'b1, m_next_seq} : {20'd0, cause, 8'd0};
      end
      AddrPushCause: return {28'd0, m_push_cause};
      AddrQueue: return {20'd0, m_next_seq, 4'd0, 4'(m_queue.size())};
      AddrStatus: return 32'(m_status);
      AddrEnable: return m_enable;
      AddrFramingSeq: return {28'd0, m_framing_seq};
      AddrRobHwm: return {24'd0, rob_hwm};
      AddrRingBaseLo: return m_ring_lo;
      AddrRingBaseHi: return m_ring_hi;
      AddrRingSize: return m_ring_size;
      AddrRingTail: return m_ring_tail;
      AddrRingHead: return {16'd0, ring_head};
      AddrRingCtrl: return m_ring_ctrl;
      AddrRingStatus: return {31'd0, ring_idle};
      AddrDmaRdOut: return {24'd0, dma_rd_out};
      AddrDmaRdHwm: return {24'd0, m_rd_hwm};
      AddrDmaWrOut: return {24'd0, dma_wr_out};
      default: return 32'd0;
    endcase
  endfunction

  // Captured response of the last access
  logic [31:0] cap_rdata;
  logic cap_err;
  int unsigned done_count = 0;

  always @(posedge clk) begin
    logic access;
    logic [11:0] a;
    logic [NumStatus-1:0] clear;
    logic [NumStatus-1:0] set;
    logic [31:0] increment[NumCounters];
    logic [NumCounters-1:0] count_clear;
    logic push_ok;
    logic push_refused;
    logic [3:0] cause;
    model_job_t job;
    logic [32:0] total;
    logic hwm_clear;
    logic ring_refused;
    int ring_kind;

    cycle++;
    if (!rst_ni) begin
      expect_eq("PREADY in reset", 64'(apb_rsp.pready), 0);
      expect_eq("irq in reset", 64'(irq), 0);
      expect_eq("ring restart in reset", 64'(ring_restart), 0);
      model_reset();
    end else begin
      // Outputs before the edge
      expect_eq("PREADY", 64'(apb_rsp.pready), 64'(m_alive));
      expect_eq("irq", 64'(irq), 64'(|(m_status & m_enable[NumStatus-1:0])));
      expect_eq("queue valid bits", 64'(view.valid), 64'((1 << m_queue.size()) - 1));
      for (int i = 0; i < m_queue.size(); i++) begin
        job = m_queue[i];
        expect_eq($sformatf("view %0d seq", i), 64'(view.job[i].seq), 64'(job.seq));
        expect_eq($sformatf("view %0d n_rx", i), 64'(view.job[i].n_rx), 64'(job.dim[6:0]));
        expect_eq($sformatf("view %0d n_layers", i), 64'(view.job[i].n_layers), 64'(job.dim[11:8]));
        expect_eq($sformatf("view %0d group_size", i), 64'(view.job[i].group_size),
                  64'(job.dim[20:16]));
        expect_eq($sformatf("view %0d downlink", i), 64'(view.job[i].downlink), 64'(job.dim[24]));
        expect_eq($sformatf("view %0d k", i), 64'(view.job[i].k), 64'(job.search[6:0]));
        expect_eq($sformatf("view %0d segments", i), 64'(view.job[i].segments),
                  64'(job.search[12:8]));
        expect_eq($sformatf("view %0d fill", i), 64'(view.job[i].fill), 64'(job.search[16]));
        expect_eq($sformatf("view %0d mmse", i), 64'(view.job[i].mmse), 64'(job.search[17]));
        expect_eq($sformatf("view %0d alpha", i), 64'(view.job[i].alpha), 64'(job.alpha));
        expect_eq($sformatf("view %0d n0", i), 64'(view.job[i].n0), 64'(job.n0));
        expect_eq($sformatf("view %0d gain", i), 64'(view.job[i].gain), 64'(job.gain));
        for (int j = 0; j < int'(job.dim[11:8]) && j < 8; j++) begin
          expect_eq($sformatf("view %0d qam %0d", i, j), 64'(view.job[i].qam[j]),
                    64'(job.qam[3*j+:2]));
        end
      end
      expect_eq("ring base", ring_base, {m_ring_hi, m_ring_lo});
      expect_eq("ring size", 64'(ring_size), 64'(m_ring_size));
      expect_eq("ring tail", 64'(ring_tail), 64'(m_ring_tail));
      expect_eq("ring enable", 64'(ring_enable), 64'(m_ring_ctrl[0]));
      expect_eq("ring restart", 64'(ring_restart), 64'(m_restart));
      expect_eq("lookaside queue empty", 64'(la_view.valid), 0);
      expect_eq("lookaside PREADY", 64'(la_rsp.pready), 64'(m_alive));

      // Access at this edge
      access = m_alive && apb_req.psel && apb_req.penable;
      a = {apb_req.paddr[11:2], 2'b00};
      clear = '0;
      count_clear = '0;
      push_ok = 1'b0;
      push_refused = 1'b0;
      set = '0;
      hwm_clear = 1'b0;
      ring_refused = 1'b0;
      m_restart = 1'b0;
      if (access) begin
        if (!mapped(apb_req.paddr)) begin
          expect_eq($sformatf("PSLVERR at 0x%0h", apb_req.paddr), 64'(apb_rsp.pslverr), 1);
          if (!apb_req.pwrite) begin
            expect_eq($sformatf("PRDATA at 0x%0h", apb_req.paddr), 64'(apb_rsp.prdata), 0);
          end
          set[7] = 1'b1;
        end else if (!apb_req.pwrite) begin
          expect_eq($sformatf("PRDATA at 0x%0h", apb_req.paddr), 64'(apb_rsp.prdata),
                    64'(model_read(apb_req.paddr)));
          if (a == AddrPush) begin
            expect_eq("lookaside push data", 64'(la_rsp.prdata), 64'(NoQueueResponse));
            expect_eq("lookaside push PSLVERR", 64'(la_rsp.pslverr), 1);
            m_la_refused_any = 1'b1;
            m_la_status = 1'b1;
            if (m_la_refused != '1) m_la_refused++;
          end else if (a == AddrBuild) begin
            expect_eq("lookaside BUILD", 64'(la_rsp.prdata), 64'h0140_8440);
          end else if (a == AddrPushCause) begin
            expect_eq("lookaside PUSH_CAUSE", 64'(la_rsp.prdata), m_la_refused_any ? 12 : 0);
          end else if (a == AddrCnt + 12'h018) begin
            expect_eq("lookaside CNT_REFUSED", 64'(la_rsp.prdata), 64'(m_la_refused));
          end else if (a == AddrQueue) begin
            expect_eq("lookaside QUEUE", 64'(la_rsp.prdata), 0);
          end else if (a == AddrStatus) begin
            expect_eq("lookaside STATUS.PUSH_REFUSED", 64'(la_rsp.prdata[5]), 64'(m_la_status));
          end
          if (a == AddrPush) begin
            cause = model_cause();
            cause_seen[cause]++;
            push_ok = (cause == 0);
            push_refused = !push_ok;
            expect_eq("PSLVERR of push", 64'(apb_rsp.pslverr), 64'(push_refused));
          end else begin
            expect_eq($sformatf("PSLVERR at 0x%0h", apb_req.paddr), 64'(apb_rsp.pslverr), 0);
          end
        end else begin
          ring_refused =
              ring_refusal(a, apb_req.pwdata, apb_req.pstrb, ring_head, ring_idle, ring_kind);
          if (ring_kind >= 0) ring_seen[ring_kind]++;
          expect_eq($sformatf("PSLVERR of a write at 0x%0h", apb_req.paddr), 64'(apb_rsp.pslverr),
                    64'(ring_refused));
          set[StRingRefused] = ring_refused;
          if (!ring_refused)
            case (a)
              AddrDim: m_dim = strobe_merge(m_dim, apb_req.pwdata, apb_req.pstrb, 32'h011F_0F7F);
              AddrSearch:
              m_search = strobe_merge(m_search, apb_req.pwdata, apb_req.pstrb, 32'h0003_1F7F);
              AddrQam: m_qam = strobe_merge(m_qam, apb_req.pwdata, apb_req.pstrb, 32'h00FF_FFFF);
              AddrAlpha:
              m_alpha = strobe_merge(m_alpha, apb_req.pwdata, apb_req.pstrb, 32'h0000_FFFF);
              AddrN0: m_n0 = strobe_merge(m_n0, apb_req.pwdata, apb_req.pstrb, 32'hFFFF_FFFF);
              AddrGain: m_gain = strobe_merge(m_gain, apb_req.pwdata, apb_req.pstrb, 32'h0000_FFFF);
              AddrEnable:
              m_enable = strobe_merge(m_enable, apb_req.pwdata, apb_req.pstrb, 32'h0000_0FFF);
              AddrRingBaseLo:
              m_ring_lo = strobe_merge(m_ring_lo, apb_req.pwdata, apb_req.pstrb, 32'hFFFF_FFC0);
              AddrRingBaseHi:
              m_ring_hi = strobe_merge(m_ring_hi, apb_req.pwdata, apb_req.pstrb, '1);
              AddrRingSize:
              m_ring_size = strobe_merge(m_ring_size, apb_req.pwdata, apb_req.pstrb, 32'hFFFF);
              AddrRingTail:
              m_ring_tail = strobe_merge(m_ring_tail, apb_req.pwdata, apb_req.pstrb, 32'hFFFF);
              AddrRingCtrl: begin
                m_ring_ctrl = strobe_merge(m_ring_ctrl, apb_req.pwdata, apb_req.pstrb, 1);
                if (apb_req.pstrb[0] && apb_req.pwdata[1]) begin
                  m_ring_tail = '0;
                  m_restart   = 1'b1;
                end
              end
              AddrStatus: begin
                clear = strobe_merge('0, apb_req.pwdata, apb_req.pstrb, '1);
                if (apb_req.pwdata[5] && apb_req.pstrb[0]) m_la_status = 1'b0;
              end
              AddrDmaRdHwm: hwm_clear = 1'b1;
              default: begin
                if (a >= AddrCnt && a < AddrCnt + CntSpan) count_clear[(a-AddrCnt)>>2] = 1'b1;
                if (a == AddrCnt + 12'h018) m_la_refused = '0;
              end
            endcase
        end
        cap_rdata = apb_rsp.prdata;
        cap_err   = apb_rsp.pslverr;
        done_count++;
      end

      // Status and counters at this edge
      for (int c = 0; c < NumCounters; c++) increment[c] = p_sum[c];
      increment[CntRefused] = 32'(push_refused);
      set[0] = p_framing;
      set[1] = p_sum[CntRankDef] != 0;
      set[2] = p_sum[CntDropped] != 0;
      set[3] = p_sum[CntRetry] != 0;
      set[4] = p_sum[CntFallback] != 0;
      set[5] = push_refused;
      set[6] = p_sum[CntBusError] != 0;
      set[8] = p_rob_late;
      set[9] = p_sum[CntDescDone] != 0;
      set[10] = p_sum[CntDescError] != 0;
      if ((set & clear) != 0) set_clear_hits++;
      m_status = (m_status & ~clear) | set;
      for (int c = 0; c < NumCounters; c++) begin
        total = {1'b0, m_count[c]} + {1'b0, increment[c]};
        if (count_clear[c] && increment[c] != 0) clear_increment_hits++;
        if (count_clear[c]) m_count[c] = increment[c];
        else if (total[32]) m_count[c] = '1;
        else m_count[c] = total[31:0];
      end
      if (p_framing) m_framing_seq = p_framing_seq;
      if (push_refused) m_push_cause = cause;
      if (hwm_clear) begin
        if (dma_rd_out < m_rd_hwm) hwm_clear_hits++;
        m_rd_hwm = dma_rd_out;
      end else if (dma_rd_out > m_rd_hwm) begin
        m_rd_hwm = dma_rd_out;
      end

      // Queue pop, then a push judged before the edge
      for (int i = 0; i < int'(pop); i++) void'(m_queue.pop_front());
      if (push_ok) begin
        job.seq = m_next_seq;
        job.dim = m_dim;
        job.search = m_search;
        job.qam = m_qam;
        job.alpha = m_alpha;
        job.n0 = m_n0;
        job.gain = m_gain;
        m_queue.push_back(job);
        m_next_seq = m_next_seq + 1'b1;
      end

      // Latch this cycle's events
      for (int c = 0; c < NumCounters; c++) p_sum[c] = 0;
      p_framing = 1'b0;
      for (int e = 0; e < NumEvents; e++) begin
        p_sum[CntVectors] += 32'(events[e].vector_done);
        p_sum[CntDropped] += 32'(events[e].paths_dropped);
        p_sum[CntRetry] += 32'(events[e].retry);
        p_sum[CntFallback] += 32'(events[e].fallback);
        p_sum[CntRankDef] += 32'(events[e].rank_deficient);
        p_sum[CntFraming] += 32'(events[e].framing_error);
        p_sum[CntBusError] += 32'(events[e].bus_error);
        p_sum[CntPrecoded] += 32'(events[e].re_precoded);
        p_sum[CntDescDone] += 32'(events[e].desc_done);
        p_sum[CntDescError] += 32'(events[e].desc_error);
        if (events[e].framing_error) begin
          p_framing = 1'b1;
          p_framing_seq = events[e].framing_seq;
        end
      end
      p_rob_late = rob_late;
      m_alive = 1'b1;
    end
  end

  // STIMULUS
  int unsigned seed = 1;
  bit events_on = 1'b0;
  int unsigned event_rate = 20;  // percent of cycles
  bit pops_on = 1'b0;
  bit events_manual = 1'b0;  // the test sequence drives events itself
  bit ring_head_manual = 1'b0;  // the test sequence drives ring_head itself
  bit ring_idle_manual = 1'b0;  // the test sequence drives ring_idle itself

  always @(negedge clk) begin
    if (!events_manual) begin
      events   <= '0;
      rob_late <= 1'b0;
    end
    pop <= '0;
    if (!events_manual && events_on && ($urandom_range(99) < event_rate)) begin
      for (int e = 0; e < NumEvents; e++) begin
        events[e].vector_done <= 1'($urandom);
        events[e].paths_dropped <= ($urandom_range(3) == 0) ? 4'($urandom) : 4'd0;
        events[e].retry <= 1'($urandom_range(3) == 0);
        events[e].fallback <= 1'($urandom_range(3) == 0);
        events[e].rank_deficient <= 1'($urandom_range(3) == 0);
        events[e].framing_error <= 1'($urandom_range(3) == 0);
        events[e].framing_seq <= 4'($urandom);
        events[e].bus_error <= 1'($urandom_range(3) == 0);
        events[e].re_precoded <= 1'($urandom_range(3) == 0);
        events[e].desc_done <= 1'($urandom_range(3) == 0);
        events[e].desc_error <= 1'($urandom_range(3) == 0);
      end
      rob_late <= 1'($urandom_range(3) == 0);
    end
    if (pops_on && rst_ni && (m_queue.size() > 0) && ($urandom_range(3) == 0)) begin
      pop <= PopW'($urandom_range(m_queue.size()));
    end
    rob_hwm <= 8'($urandom);
    if (!ring_head_manual) ring_head <= 16'($urandom);
    if (!ring_idle_manual) ring_idle <= !rst_ni || ($urandom_range(3) != 0);
    dma_wr_out <= 8'($urandom_range(32));
    if ($urandom_range(3) == 0) begin
      dma_rd_out <= 8'($urandom_range(40));
    end
  end

  // APB DRIVER
  // Called at a negedge. The bus is left idle at the end, so a following
  // call makes the accesses back to back.
  task automatic apb(input logic [11:0] addr, input bit write, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int unsigned start;
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.paddr = addr;
    apb_req.pwrite = write;
    apb_req.pwdata = write ? wdata : 32'($urandom);
    apb_req.pstrb = write ? strb : 4'd0;
    apb_req.pprot = 3'($urandom);
    @(negedge clk);
    apb_req.penable = 1'b1;
    start = done_count;
    while (done_count == start) @(negedge clk);
    rdata = cap_rdata;
    err = cap_err;
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
  endtask

  task automatic write32(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    apb(addr, 1'b1, data, 4'hF, rdata, err);
  endtask

  // Ring write with its expected PSLVERR and the register value after it
  task automatic ring_write(input string what, input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, input bit refused, input logic [31:0] after);
    logic [31:0] rdata;
    bit err;
    apb(addr, 1'b1, wdata, strb, rdata, err);
    expect_eq({what, ": PSLVERR"}, 64'(err), 64'(refused));
    read32(addr, rdata, err);
    expect_eq({what, ": value after"}, 64'(rdata), 64'(after));
  endtask

  task automatic set_head(input logic [15:0] head);
    ring_head <= head;
    @(negedge clk);
  endtask

  task automatic set_idle(input logic idle);
    ring_idle <= idle;
    @(negedge clk);
  endtask

  task automatic read32(input logic [11:0] addr, output logic [31:0] data, output bit err);
    apb(addr, 1'b0, '0, 4'h0, data, err);
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Stage a valid job with random fields
  task automatic stage_good_job();
    int n_rx = $urandom_range(1, 64);
    int n_layers = $urandom_range(1, (n_rx < 8) ? n_rx : 8);
    logic [31:0] qam = '0;
    for (int j = 0; j < 8; j++) begin
      qam[3*j+:3] = (j < n_layers) ? 3'($urandom_range(3)) : 3'($urandom);
    end
    write32(AddrDim, {
            7'd0, 1'b0, 3'd0, 5'($urandom_range(1, 16)), 4'd0, 4'(n_layers), 1'b0, 7'(n_rx)});
    write32(AddrSearch, {
            14'd0, 2'($urandom), 3'd0, 5'($urandom_range(1, 16)), 1'b0, 7'($urandom_range(1, 64))});
    write32(AddrQam, qam);
    write32(AddrAlpha, 32'($urandom_range(1, 65535)));
    write32(AddrN0, $urandom_range(1, 32'hFFFF_FFFF));
    write32(AddrGain, 32'($urandom));
  endtask

  task automatic push(output logic [31:0] data, output bit err);
    read32(AddrPush, data, err);
  endtask

  // Directed refusal that breaks one field of a good job
  task automatic refuse_case(input int code);
    logic [31:0] data;
    bit err;
    stage_good_job();
    case (code)
      1:
      write32(AddrDim, {m_dim[31:7], ($urandom_range(1) == 0) ? 7'd0 : 7'($urandom_range(65, 127))
              });
      2: begin
        case ($urandom_range(
            2
        ))
          0: write32(AddrDim, {m_dim[31:12], 4'd0, m_dim[7:0]});
          1: write32(AddrDim, {m_dim[31:12], 4'($urandom_range(9, 15)), 1'b0, 7'd64});
          default: write32(AddrDim, {m_dim[31:12], 4'd5, 1'b0, 7'd4});
        endcase
      end
      3: write32(AddrSearch, {m_search[31:7], ($urandom_range(1) == 0) ? 7'd0 : 7'd65});
      4:
      write32(AddrSearch, {m_search[31:13], ($urandom_range(1) == 0) ? 5'd0 : 5'd17, m_search[7:0]
              });
      5: write32(AddrDim, {m_dim[31:21], ($urandom_range(1) == 0) ? 5'd0 : 5'd17, m_dim[15:0]});
      6: write32(AddrAlpha, 32'hFFFF_0000);
      7: write32(AddrN0, 32'd0);
      8: begin
        int layer = $urandom_range(int'(m_dim[11:8]) - 1);
        logic [31:0] qam = m_qam;
        qam[3*layer+:3] = 3'($urandom_range(4, 7));
        write32(AddrQam, qam);
      end
      default: write32(AddrDim, m_dim | 32'h0100_0000);
    endcase
    push(data, err);
    expect_eq($sformatf("refusal %0d error", code), 64'(err), 1);
    expect_eq($sformatf("refusal %0d data", code), 64'(data), 64'({20'd0, 4'(code), 8'd0}));
  endtask

  // TEST SEQUENCE
  logic [31:0] data;
  bit err;
  logic [NumCounters-1:0][31:0] preset;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    apb_req = '0;
    events = '0;
    rob_late = 1'b0;
    pop = '0;
    rob_hwm = '0;
    ring_head = '0;
    ring_idle = 1'b1;
    dma_rd_out = '0;
    dma_wr_out = '0;
    #1 rst_ni = 1'b0;

    // Access phase in the first cycle after reset
    repeat (3) @(negedge clk);
    apb_req.psel  = 1'b1;
    apb_req.paddr = AddrId;
    @(negedge clk);
    rst_ni = 1'b1;
    apb_req.penable = 1'b1;
    #1 expect_eq("PREADY in the first cycle after reset", 64'(apb_rsp.pready), 0);
    @(negedge clk);
    expect_eq("access waits in the first cycle after reset", 64'(done_count), 0);
    @(negedge clk);
    expect_eq("access after reset done", 64'(done_count), 1);
    expect_eq("ID after reset", 64'(cap_rdata), 64'h5052_0100);
    apb_req = '0;

    // Identification
    read32(AddrId, data, err);
    read32(AddrBuild, data, err);

    // Ring rules from reset, with the head driven here
    ring_head_manual = 1'b1;
    ring_idle_manual = 1'b1;
    set_head(16'd0);
    ring_write("enable with size 0", AddrRingCtrl, 32'd1, 4'hF, 1'b1, 32'd0);
    ring_write("tail with size 0", AddrRingTail, 32'd0, 4'hF, 1'b1, 32'd0);
    ring_write("size 1", AddrRingSize, 32'd1, 4'hF, 1'b1, 32'd0);
    ring_write("size 8 by byte", AddrRingSize, 32'd8, 4'h1, 1'b1, 32'd0);
    set_head(16'd3);
    ring_write("size with head 3 and tail 0", AddrRingSize, 32'd8, 4'hF, 1'b1, 32'd0);
    set_head(16'd0);
    ring_write("size 8", AddrRingSize, 32'd8, 4'h3, 1'b0, 32'd8);
    ring_write("base bits 5:0", AddrRingBaseLo, 32'hFFFF_FFFF, 4'hF, 1'b0, 32'hFFFF_FFC0);
    ring_write("base high", AddrRingBaseHi, 32'h0000_0001, 4'h1, 1'b0, 32'h0000_0001);
    ring_write("tail at the size", AddrRingTail, 32'd8, 4'hF, 1'b1, 32'd0);
    ring_write("tail by byte", AddrRingTail, 32'd5, 4'h1, 1'b1, 32'd0);
    ring_write("tail 5", AddrRingTail, 32'hFFFF_0005, 4'h3, 1'b0, 32'd5);
    read32(AddrStatus, data, err);
    expect_eq("RING_REFUSED after refusals", 64'(data[StRingRefused]), 1);
    write32(AddrStatus, 32'(1 << StRingRefused));
    ring_write("enable", AddrRingCtrl, 32'd1, 4'h1, 1'b0, 32'd1);
    ring_write("base while enabled", AddrRingBaseLo, 32'h0, 4'hF, 1'b1, 32'hFFFF_FFC0);
    ring_write("base high while enabled", AddrRingBaseHi, 32'h0, 4'h0, 1'b1, 32'h0000_0001);
    ring_write("size while enabled", AddrRingSize, 32'd8, 4'hF, 1'b1, 32'd8);
    ring_write("restart while enabled", AddrRingCtrl, 32'd3, 4'h1, 1'b1, 32'd1);
    ring_write("restart clearing ENABLE", AddrRingCtrl, 32'd2, 4'hF, 1'b1, 32'd1);
    read32(AddrRingTail, data, err);
    expect_eq("tail after a refused restart", 64'(data), 5);
    read32(AddrStatus, data, err);
    expect_eq("RING_REFUSED after a refusal while enabled", 64'(data[StRingRefused]), 1);
    set_head(16'd2);
    ring_write("tail past index 0", AddrRingTail, 32'd1, 4'hF, 1'b0, 32'd1);
    ring_write("tail onto the head", AddrRingTail, 32'd2, 4'hF, 1'b1, 32'd1);
    ring_write("tail pulled back", AddrRingTail, 32'd0, 4'hF, 1'b1, 32'd1);
    set_head(16'd1);
    ring_write("tail on an empty ring", AddrRingTail, 32'd7, 4'hF, 1'b0, 32'd7);
    set_head(16'd3);
    ring_write("tail pulled back into flight", AddrRingTail, 32'd4, 4'hF, 1'b1, 32'd7);
    ring_write("tail past index 0 again", AddrRingTail, 32'd2, 4'hF, 1'b0, 32'd2);
    set_head(16'd5);
    ring_write("tail towards the head", AddrRingTail, 32'd4, 4'hF, 1'b0, 32'd4);
    set_head(16'd0);
    ring_write("tail forward", AddrRingTail, 32'd6, 4'hF, 1'b0, 32'd6);
    ring_write("enable kept by strobe", AddrRingCtrl, 32'd0, 4'h0, 1'b0, 32'd1);
    ring_write("disable", AddrRingCtrl, 32'd0, 4'hF, 1'b0, 32'd0);
    ring_write("size while not empty", AddrRingSize, 32'd16, 4'hF, 1'b1, 32'd8);
    set_head(16'd6);
    ring_write("size at the head", AddrRingSize, 32'd6, 4'hF, 1'b1, 32'd8);
    ring_write("size above the head", AddrRingSize, 32'd7, 4'hF, 1'b0, 32'd7);
    ring_write("base while disabled", AddrRingBaseLo, 32'h0000_1040, 4'hF, 1'b0, 32'h0000_1040);

    // Restart of a disabled ring, judged on IDLE
    set_idle(1'b0);
    read32(AddrRingStatus, data, err);
    expect_eq("RING_STATUS busy", 64'(data), 0);
    ring_write("restart while busy", AddrRingCtrl, 32'd2, 4'hF, 1'b1, 32'd0);
    set_idle(1'b1);
    read32(AddrRingStatus, data, err);
    expect_eq("RING_STATUS idle", 64'(data), 1);
    ring_write("restart setting ENABLE", AddrRingCtrl, 32'd3, 4'hF, 1'b1, 32'd0);
    ring_write("restart without strobe 0", AddrRingCtrl, 32'd2, 4'hE, 1'b0, 32'd0);
    read32(AddrRingTail, data, err);
    expect_eq("tail after refused restarts", 64'(data), 6);
    ring_write("restart", AddrRingCtrl, 32'hFFFF_FFFE, 4'hF, 1'b0, 32'd0);
    read32(AddrRingTail, data, err);
    expect_eq("tail after a restart", 64'(data), 0);
    set_head(16'd0);
    ring_write("tail after a restart", AddrRingTail, 32'd3, 4'hF, 1'b0, 32'd3);
    ring_write("size after a restart", AddrRingSize, 32'd4, 4'hF, 1'b1, 32'd7);
    ring_write("restart on a ring with work", AddrRingCtrl, 32'd2, 4'hF, 1'b0, 32'd0);
    ring_write("size on a restarted ring", AddrRingSize, 32'd4, 4'hF, 1'b0, 32'd4);
    write32(AddrEnable, 32'(1 << StRingRefused));
    @(negedge clk);
    expect_eq("irq from RING_REFUSED", 64'(irq), 1);
    write32(AddrStatus, 32'(1 << StRingRefused));
    @(negedge clk);
    expect_eq("irq after clearing RING_REFUSED", 64'(irq), 0);
    write32(AddrEnable, 32'd0);
    ring_head_manual = 1'b0;
    ring_idle_manual = 1'b0;

    // Every writable register with random data and strobes
    for (int n = 0; n < 200; n++) begin
      logic [11:0] a;
      a = 12'($urandom_range(0, 16'h0EC) & 12'hFFC);
      if (a == AddrStatus) continue;
      if ($urandom_range(1)) begin
        apb(a | 12'($urandom_range(3)), 1'b1, $urandom, 4'($urandom), data, err);
      end else begin
        read32(a, data, err);
      end
    end
    read32(AddrPushCause, data, err);

    // Pushes until full, with the queue view checked every cycle
    for (int n = 0; n < 9; n++) begin
      stage_good_job();
      push(data, err);
      expect_eq("push accepted", 64'(err), (n < 8) ? 0 : 1);
    end
    read32(AddrQueue, data, err);
    expect_eq("queue level", 64'(data[3:0]), 8);
    read32(AddrPushCause, data, err);
    expect_eq("push cause full", 64'(data), 10);

    // Each refusal cause, with the queue drained by the framer side
    pops_on = 1'b1;
    idle(40);
    pops_on = 1'b0;
    for (int code = 1; code <= 9; code++) begin
      refuse_case(code);
      read32(AddrPushCause, data, err);
    end
    read32(AddrCnt + 12'h018, data, err);
    read32(AddrStatus, data, err);

    // Same-cycle set and clear of a status bit
    events_manual = 1'b1;
    for (int n = 0; n < 8; n++) begin
      @(negedge clk);
      fork
        write32(AddrStatus, 32'h7FF);
        begin
          events[0].framing_error = 1'b1;
          events[0].framing_seq = 4'(n);
          events[1].retry = 1'b1;
          events[2].desc_error = 1'b1;
          @(negedge clk);
          events = '0;
        end
      join
      read32(AddrStatus, data, err);
      expect_eq("status kept after set and clear", 64'(data[3]), 1);
      expect_eq("descriptor error kept after set and clear", 64'(data[10]), 1);
      read32(AddrFramingSeq, data, err);
    end
    events_manual = 1'b0;

    // Counter increment meeting a clear
    events_on = 1'b1;
    event_rate = 90;
    for (int n = 0; n < 40; n++) begin
      apb(AddrCnt + 12'(4 * $urandom_range(NumCounters - 1)), 1'b1, $urandom, 4'($urandom), data,
          err);
      read32(AddrCnt + 12'(4 * $urandom_range(NumCounters - 1)), data, err);
      apb(AddrDmaRdHwm, 1'b1, $urandom, 4'($urandom), data, err);
      read32(AddrDmaRdHwm, data, err);
    end

    // Saturation, with the counter preset just below the top
    events_on = 1'b0;
    idle(3);
    preset = dut.count_q;
    preset[CntDropped] = 32'hFFFF_FFF0;
    force dut.count_q = preset;
    #1 release dut.count_q;
    m_count[CntDropped] = 32'hFFFF_FFF0;
    events_on = 1'b1;
    idle(30);
    read32(AddrCnt + 12'h004, data, err);
    expect_eq("saturated counter", 64'(data), 64'hFFFF_FFFF);
    events_on = 1'b0;

    // Random traffic, with reset in the middle
    events_on = 1'b1;
    event_rate = 20;
    pops_on = 1'b1;
    for (int round = 0; round < 3; round++) begin
      for (int n = 0; n < 600; n++) begin
        int pick;
        logic [11:0] a;
        pick = $urandom_range(9);
        if (pick < 3) begin
          stage_good_job();
          if ($urandom_range(3) == 0) refuse_case($urandom_range(1, 9));
          push(data, err);
        end else if (pick < 5) begin
          a = 12'($urandom_range(0, 16'h0FFF) & 12'hFFF);
          apb(a, 1'($urandom), $urandom, 4'($urandom), data, err);
        end else if (pick < 6) begin
          apb(AddrEnable, 1'b1, $urandom, 4'($urandom), data, err);
        end else if (pick < 7) begin
          apb(AddrStatus, 1'b1, $urandom, 4'($urandom), data, err);
        end else begin
          a = 12'($urandom_range(0, 16'h0EC) & 12'hFFC);
          read32(a, data, err);
        end
      end

      // Reset under traffic, then an access in the first cycle after it. The
      // later rounds make it a restart, which waits one cycle and is then
      // accepted on the idle DMA that the reset leaves.
      @(negedge clk);
      rst_ni = 1'b0;
      apb_req = '0;
      ring_idle_manual = 1'b1;
      ring_idle = 1'b1;
      idle(2);
      apb_req.psel = 1'b1;
      if (round == 0) begin
        apb_req.paddr = AddrQueue;
      end else begin
        apb_req.paddr  = AddrRingCtrl;
        apb_req.pwrite = 1'b1;
        apb_req.pwdata = 32'h0000_0002;
        apb_req.pstrb  = 4'h1;
      end
      @(negedge clk);
      rst_ni = 1'b1;
      apb_req.penable = 1'b1;
      #1 expect_eq("PREADY after reset", 64'(apb_rsp.pready), 0);
      @(negedge clk);
      @(negedge clk);
      apb_req = '0;
      if (round != 0) begin
        expect_eq("restart after reset: PSLVERR", 64'(cap_err), 0);
        read32(AddrRingTail, data, err);
        expect_eq("restart after reset: tail", 64'(data), 0);
        read32(AddrRingCtrl, data, err);
        expect_eq("restart after reset: control", 64'(data), 0);
      end
      ring_idle_manual = 1'b0;
    end

    if (set_clear_hits == 0) fail("no same-cycle set and clear of a status bit");
    if (clear_increment_hits == 0) fail("no counter clear met an increment");
    if (hwm_clear_hits == 0) fail("no clear of DMA_RD_HWM below its mark");
    for (int c = 1; c <= 10; c++) begin
      if (cause_seen[c] == 0) fail($sformatf("refusal cause %0d never seen", c));
    end
    for (int k = 0; k < NumRingCases; k++) begin
      if (ring_seen[k] == 0) fail($sformatf("ring write case %0d never seen", k));
    end
    $display("tb_pra_csr: %0d cycles, %0d status set-and-clear, %0d counter clear-and-increment",
             cycle, set_clear_hits, clear_increment_hits);
    $display("tb_pra_csr: PASS (%0d checks)", checks);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    fail("watchdog expired");
  end

endmodule
