// APB4 register block with the job queue, status, counters and ring registers.
module pra_csr #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    parameter type apb_req_t = pra_pkg::pra_apb_req_t,
    parameter type apb_rsp_t = pra_pkg::pra_apb_rsp_t,
    parameter type job_t = pra_pkg::pra_job_t,
    parameter type jobq_view_t = pra_pkg::pra_jobq_view_t,
    parameter int unsigned NumEvents = 1,
    parameter bit HasPrecoder = 1'b0,
    parameter int unsigned RobHwmW = 8,
    parameter int unsigned RingPtrW = 16,
    parameter int unsigned DmaOutW = 8,
    localparam int unsigned PopW = $clog2(pra_pkg::JobQueueDepth + 1)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // PPROT has no meaning here and is ignored.
    input  apb_req_t                            apb_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_rsp_t                            apb_rsp_o,
    input  pra_pkg::pra_event_t [NumEvents-1:0] events_i,
    input  logic                                rob_late_i,
    input  logic                [  RobHwmW-1:0] rob_hwm_i,
    output jobq_view_t                          jobq_view_o,
    input  logic                [     PopW-1:0] jobq_pop_i,
    output logic                                irq_o,
    output logic                [         63:0] ring_base_o,
    output logic                [ RingPtrW-1:0] ring_size_o,
    output logic                [ RingPtrW-1:0] ring_tail_o,
    output logic                                ring_enable_o,
    output logic                                ring_restart_o,
    input  logic                [ RingPtrW-1:0] ring_head_i,
    input  logic                                ring_idle_i,
    input  logic                [  DmaOutW-1:0] dma_rd_out_i,
    input  logic                [  DmaOutW-1:0] dma_wr_out_i
);

  import pra_pkg::*;

  localparam int unsigned DataW = ApbDataW;
  localparam int unsigned StrbW = ApbDataW / 8;
  localparam int unsigned WordW = ApbAddrW - 2;
  localparam int unsigned CauseW = 4;
  localparam int unsigned QamCodeW = 3;
  localparam int unsigned NumStatus = 12;
  localparam int unsigned NumCounters = 11;
  localparam int unsigned CntIdxW = $clog2(NumCounters);
  localparam int unsigned SumW = $clog2(NumEvents * 15 + 1);

  // REGISTER MAP (word offsets)
  localparam logic [WordW-1:0] RegId = WordW'('h000 >> 2);
  localparam logic [WordW-1:0] RegBuild = WordW'('h004 >> 2);
  localparam logic [WordW-1:0] RegJobDim = WordW'('h010 >> 2);
  localparam logic [WordW-1:0] RegJobSearch = WordW'('h014 >> 2);
  localparam logic [WordW-1:0] RegJobQam = WordW'('h018 >> 2);
  localparam logic [WordW-1:0] RegJobAlpha = WordW'('h01C >> 2);
  localparam logic [WordW-1:0] RegJobN0 = WordW'('h020 >> 2);
  localparam logic [WordW-1:0] RegJobGain = WordW'('h024 >> 2);
  localparam logic [WordW-1:0] RegJobPush = WordW'('h028 >> 2);
  localparam logic [WordW-1:0] RegPushCause = WordW'('h02C >> 2);
  localparam logic [WordW-1:0] RegQueue = WordW'('h030 >> 2);
  localparam logic [WordW-1:0] RegStatus = WordW'('h040 >> 2);
  localparam logic [WordW-1:0] RegIrqEnable = WordW'('h044 >> 2);
  localparam logic [WordW-1:0] RegFramingSeq = WordW'('h048 >> 2);
  localparam logic [WordW-1:0] RegRobHwm = WordW'('h04C >> 2);
  localparam logic [WordW-1:0] RegCntBase = WordW'('h080 >> 2);
  localparam logic [WordW-1:0] RegRingBaseLo = WordW'('h0C0 >> 2);
  localparam logic [WordW-1:0] RegRingBaseHi = WordW'('h0C4 >> 2);
  localparam logic [WordW-1:0] RegRingSize = WordW'('h0C8 >> 2);
  localparam logic [WordW-1:0] RegRingTail = WordW'('h0CC >> 2);
  localparam logic [WordW-1:0] RegRingHead = WordW'('h0D0 >> 2);
  localparam logic [WordW-1:0] RegRingCtrl = WordW'('h0D4 >> 2);
  localparam logic [WordW-1:0] RegRingStatus = WordW'('h0D8 >> 2);
  localparam logic [WordW-1:0] RegDmaRdOut = WordW'('h0E0 >> 2);
  localparam logic [WordW-1:0] RegDmaRdHwm = WordW'('h0E4 >> 2);
  localparam logic [WordW-1:0] RegDmaWrOut = WordW'('h0E8 >> 2);

  localparam logic [DataW-1:0] IdValue = 32'h5052_0100;
  localparam logic [DataW-1:0] BuildValue = {
    7'd0, Cfg.variant, 8'(Cfg.max_k), 4'(Cfg.max_layers), 4'(Cfg.num_engines), 8'(Cfg.max_rx)
  };

  // Writable bits of each staging register
  localparam logic [DataW-1:0] DimMask = 32'h011F_0F7F;
  localparam logic [DataW-1:0] SearchMask = 32'h0003_1F7F;
  localparam logic [DataW-1:0] QamMask = 32'h00FF_FFFF;
  localparam logic [DataW-1:0] HalfMask = 32'h0000_FFFF;
  localparam logic [DataW-1:0] RingPtrMask = DataW'((64'd1 << RingPtrW) - 1);
  localparam logic [DataW-1:0] RingBaseMask = 32'hFFFF_FFC0;

  // Ring contract
  localparam int unsigned DescAlignW = 6;
  localparam logic [RingPtrW-1:0] RingMinSize = RingPtrW'(2);
  localparam logic [StrbW-1:0] RingIndexStrb = StrbW'((1 << ((RingPtrW + 7) / 8)) - 1);
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlRestart = 1;
  localparam logic [DataW-1:0] RingCtrlMask = DataW'(1 << CtrlEnable);  // RESTART is not stored

  localparam logic [CauseW-1:0] CauseQueueFull = 4'd10;
  localparam logic [CauseW-1:0] CauseNoQueue = 4'd12;
  localparam bit Lookaside = (Cfg.variant == VariantLookaside);

  // Status bits
  localparam int unsigned StFraming = 0;
  localparam int unsigned StRankDeficient = 1;
  localparam int unsigned StDropped = 2;
  localparam int unsigned StRetry = 3;
  localparam int unsigned StFallback = 4;
  localparam int unsigned StPushRefused = 5;
  localparam int unsigned StBusError = 6;
  localparam int unsigned StApbError = 7;
  localparam int unsigned StRobLatency = 8;
  localparam int unsigned StDescDone = 9;
  localparam int unsigned StDescError = 10;
  localparam int unsigned StRingRefused = 11;

  // Counter indices, in offset order
  localparam int unsigned CntVectors = 0;
  localparam int unsigned CntDropped = 1;
  localparam int unsigned CntRetry = 2;
  localparam int unsigned CntFallback = 3;
  localparam int unsigned CntRankDeficient = 4;
  localparam int unsigned CntFraming = 5;
  localparam int unsigned CntRefused = 6;
  localparam int unsigned CntBusError = 7;
  localparam int unsigned CntPrecoded = 8;
  localparam int unsigned CntDescDone = 9;
  localparam int unsigned CntDescError = 10;

  function automatic logic [DataW-1:0] strobed(logic [DataW-1:0] old_value,
                                               logic [DataW-1:0] new_value, logic [StrbW-1:0] strb,
                                               logic [DataW-1:0] mask);
    logic [DataW-1:0] result;
    for (int b = 0; b < StrbW; b++) begin
      result[8*b+:8] = strb[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return result & mask;
  endfunction

  // APB ACCESS
  // PREADY stays low in reset and for one cycle after it.
  logic alive_q;
  logic access;
  logic write_access;
  logic read_access;
  logic write_stored;
  logic ring_refused;
  logic restart_request;
  logic restart_accepted;
  logic [WordW-1:0] word;
  logic mapped;
  logic [DataW-1:0] read_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign access = alive_q && apb_req_i.psel && apb_req_i.penable;
  assign write_access = access && apb_req_i.pwrite;
  assign read_access = access && !apb_req_i.pwrite;
  assign write_stored = write_access && !ring_refused;
  assign word = apb_req_i.paddr[ApbAddrW-1:2];

  // STAGING REGISTERS
  logic [DataW-1:0] dim_q;
  logic [DataW-1:0] search_q;
  logic [DataW-1:0] qam_q;
  logic [DataW-1:0] alpha_q;
  logic [DataW-1:0] n0_q;
  logic [DataW-1:0] gain_q;
  logic [DataW-1:0] enable_q;
  logic [DataW-1:0] ring_base_lo_q;
  logic [DataW-1:0] ring_base_hi_q;
  logic [DataW-1:0] ring_size_q;
  logic [DataW-1:0] ring_tail_q;
  logic [DataW-1:0] ring_ctrl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dim_q <= '0;
      search_q <= '0;
      qam_q <= '0;
      alpha_q <= '0;
      n0_q <= '0;
      gain_q <= '0;
      enable_q <= '0;
      ring_base_lo_q <= '0;
      ring_base_hi_q <= '0;
      ring_size_q <= '0;
      ring_tail_q <= '0;
      ring_ctrl_q <= '0;
    end else if (write_stored) begin
      unique case (word)
        RegJobDim: dim_q <= strobed(dim_q, apb_req_i.pwdata, apb_req_i.pstrb, DimMask);
        RegJobSearch: search_q <= strobed(search_q, apb_req_i.pwdata, apb_req_i.pstrb, SearchMask);
        RegJobQam: qam_q <= strobed(qam_q, apb_req_i.pwdata, apb_req_i.pstrb, QamMask);
        RegJobAlpha: alpha_q <= strobed(alpha_q, apb_req_i.pwdata, apb_req_i.pstrb, HalfMask);
        RegJobN0: n0_q <= strobed(n0_q, apb_req_i.pwdata, apb_req_i.pstrb, '1);
        RegJobGain: gain_q <= strobed(gain_q, apb_req_i.pwdata, apb_req_i.pstrb, HalfMask);
        RegIrqEnable:
        enable_q <= strobed(enable_q, apb_req_i.pwdata, apb_req_i.pstrb, (1 << NumStatus) - 1);
        RegRingBaseLo:
        ring_base_lo_q <= strobed(ring_base_lo_q, apb_req_i.pwdata, apb_req_i.pstrb, RingBaseMask);
        RegRingBaseHi:
        ring_base_hi_q <= strobed(ring_base_hi_q, apb_req_i.pwdata, apb_req_i.pstrb, '1);
        RegRingSize:
        ring_size_q <= strobed(ring_size_q, apb_req_i.pwdata, apb_req_i.pstrb, RingPtrMask);
        RegRingTail:
        ring_tail_q <= strobed(ring_tail_q, apb_req_i.pwdata, apb_req_i.pstrb, RingPtrMask);
        RegRingCtrl:
        ring_ctrl_q <= strobed(ring_ctrl_q, apb_req_i.pwdata, apb_req_i.pstrb, RingCtrlMask);
        default: ;
      endcase
      if (restart_accepted) begin
        ring_tail_q <= '0;
      end
    end
  end

  // RING WRITE CHECKS
  // A ring write is judged on the registers and the RING_HEAD and IDLE
  // inputs of its access cycle. A retirement in that cycle only frees slots,
  // so the old head never lets a write through that the new one would refuse.
  logic [RingPtrW-1:0] ring_size;
  logic [RingPtrW-1:0] ring_tail;
  logic [RingPtrW-1:0] size_new;
  logic [RingPtrW-1:0] tail_new;
  logic ring_enabled;
  logic enable_new;
  logic index_strobes_full;
  logic ring_empty;
  logic tail_forward;

  assign ring_size = ring_size_q[RingPtrW-1:0];
  assign ring_tail = ring_tail_q[RingPtrW-1:0];
  assign size_new = RingPtrW'(strobed(ring_size_q, apb_req_i.pwdata, apb_req_i.pstrb, RingPtrMask));
  assign tail_new = RingPtrW'(strobed(ring_tail_q, apb_req_i.pwdata, apb_req_i.pstrb, RingPtrMask));
  assign ring_enabled = ring_ctrl_q[CtrlEnable];
  assign enable_new = apb_req_i.pstrb[0] ? apb_req_i.pwdata[CtrlEnable] : ring_enabled;
  assign restart_request = apb_req_i.pstrb[0] && apb_req_i.pwdata[CtrlRestart];
  assign index_strobes_full = ((apb_req_i.pstrb & RingIndexStrb) == RingIndexStrb);
  assign ring_empty = (ring_head_i == ring_tail);

  // The tail may only move forward over free slots, which keeps the fetch
  // index between RING_HEAD and RING_TAIL in ring order.
  always_comb begin
    if (ring_tail < ring_head_i) begin
      tail_forward = (tail_new >= ring_tail) && (tail_new < ring_head_i);
    end else begin
      tail_forward = (tail_new >= ring_tail) || (tail_new < ring_head_i);
    end
  end

  always_comb begin
    ring_refused = 1'b0;
    unique case (word)
      RegRingBaseLo, RegRingBaseHi: ring_refused = ring_enabled;
      RegRingSize: begin
        ring_refused = ring_enabled || !index_strobes_full || !ring_empty ||
            (size_new < RingMinSize) || (size_new <= ring_head_i);
      end
      RegRingTail: begin
        ring_refused = !index_strobes_full || (tail_new >= ring_size) || !tail_forward;
      end
      RegRingCtrl: begin
        ring_refused = (enable_new && (ring_size < RingMinSize)) ||
            (restart_request && (ring_enabled || enable_new || !ring_idle_i));
      end
      default: ;
    endcase
    ring_refused = ring_refused && write_access;
  end

  // STAGED JOB
  job_t staged_job;
  logic [MaxLayers-1:0][QamCodeW-1:0] qam_code;

  always_comb begin
    staged_job = '0;
    staged_job.n_rx = dim_q[6:0];
    staged_job.n_layers = dim_q[11:8];
    staged_job.group_size = dim_q[20:16];
    staged_job.downlink = dim_q[24];
    staged_job.k = search_q[6:0];
    staged_job.segments = search_q[12:8];
    staged_job.fill = pra_fill_e'(search_q[16]);
    staged_job.mmse = search_q[17];
    staged_job.alpha = alpha_q[AlphaW-1:0];
    staged_job.n0 = n0_q[N0W-1:0];
    staged_job.gain = gain_q[GainW-1:0];
    for (int j = 0; j < MaxLayers; j++) begin
      qam_code[j] = qam_q[QamCodeW*j+:QamCodeW];
      staged_job.qam[j] = pra_qam_e'(qam_code[j][1:0]);
    end
  end

  // PUSH
  logic check_refused;
  logic [CauseW-1:0] check_cause;
  logic queue_full;
  logic [SeqW-1:0] next_seq;
  logic [PopW-1:0] queue_level;
  logic push_read;
  logic push_refused;
  logic push_accepted;
  logic [CauseW-1:0] push_cause;
  logic [CauseW-1:0] push_cause_q;

  pra_job_check #(
      .Cfg(Cfg),
      .HasPrecoder(HasPrecoder),
      .job_t(job_t)
  ) u_job_check (
      .job_i(staged_job),
      .qam_code_i(qam_code),
      .refused_o(check_refused),
      .cause_o(check_cause)
  );

  // The lookaside build has no queue, so its refusal wins over every field cause.
  always_comb begin
    if (Lookaside) begin
      push_cause = CauseNoQueue;
    end else if (check_refused) begin
      push_cause = check_cause;
    end else if (queue_full) begin
      push_cause = CauseQueueFull;
    end else begin
      push_cause = '0;
    end
  end

  assign push_read = read_access && (word == RegJobPush);
  assign push_refused = push_read && (push_cause != '0);
  assign push_accepted = push_read && (push_cause == '0);

  pra_jobq #(
      .Cfg(Cfg),
      .job_t(job_t),
      .jobq_view_t(jobq_view_t)
  ) u_jobq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(push_accepted),
      .push_job_i(staged_job),
      .full_o(queue_full),
      .next_seq_o(next_seq),
      .level_o(queue_level),
      .pop_i(jobq_pop_i),
      .view_o(jobq_view_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_cause_q <= '0;
    end else if (push_refused) begin
      push_cause_q <= push_cause;
    end
  end

  // EVENT SUMS
  // Events are summed into a register before they reach the counters to keep
  // the adder tree and the 32-bit increment in separate cycles.
  logic [NumCounters-1:0][SumW-1:0] sum_d;
  logic [NumCounters-1:0][SumW-1:0] sum_q;
  logic framing_hit_d;
  logic framing_hit_q;
  logic [SeqW-1:0] framing_seq_d;
  logic [SeqW-1:0] framing_seq_q;
  logic [SeqW-1:0] last_seq_q;
  logic rob_late_q;

  always_comb begin
    sum_d = '0;
    framing_hit_d = 1'b0;
    framing_seq_d = '0;
    for (int e = 0; e < NumEvents; e++) begin
      sum_d[CntVectors] += SumW'(events_i[e].vector_done);
      sum_d[CntDropped] += SumW'(events_i[e].paths_dropped);
      sum_d[CntRetry] += SumW'(events_i[e].retry);
      sum_d[CntFallback] += SumW'(events_i[e].fallback);
      sum_d[CntRankDeficient] += SumW'(events_i[e].rank_deficient);
      sum_d[CntFraming] += SumW'(events_i[e].framing_error);
      sum_d[CntBusError] += SumW'(events_i[e].bus_error);
      sum_d[CntPrecoded] += SumW'(events_i[e].re_precoded);
      sum_d[CntDescDone] += SumW'(events_i[e].desc_done);
      sum_d[CntDescError] += SumW'(events_i[e].desc_error);
      if (events_i[e].framing_error) begin
        framing_hit_d = 1'b1;
        framing_seq_d = events_i[e].framing_seq;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q <= '0;
      framing_hit_q <= 1'b0;
      framing_seq_q <= '0;
      last_seq_q <= '0;
      rob_late_q <= 1'b0;
    end else begin
      sum_q <= sum_d;
      framing_hit_q <= framing_hit_d;
      framing_seq_q <= framing_seq_d;
      rob_late_q <= rob_late_i;
      if (framing_hit_q) begin
        last_seq_q <= framing_seq_q;
      end
    end
  end

  // STATUS
  logic [NumStatus-1:0] status_q;
  logic [NumStatus-1:0] status_set;
  logic [NumStatus-1:0] status_clear;

  always_comb begin
    status_set = '0;
    status_set[StFraming] = (sum_q[CntFraming] != '0);
    status_set[StRankDeficient] = (sum_q[CntRankDeficient] != '0);
    status_set[StDropped] = (sum_q[CntDropped] != '0);
    status_set[StRetry] = (sum_q[CntRetry] != '0);
    status_set[StFallback] = (sum_q[CntFallback] != '0);
    status_set[StPushRefused] = push_refused;
    status_set[StBusError] = (sum_q[CntBusError] != '0);
    status_set[StApbError] = access && !mapped;
    status_set[StRobLatency] = rob_late_q;
    status_set[StDescDone] = (sum_q[CntDescDone] != '0);
    status_set[StDescError] = (sum_q[CntDescError] != '0);
    status_set[StRingRefused] = ring_refused;
  end

  always_comb begin
    for (int i = 0; i < NumStatus; i++) begin
      status_clear[i] = write_access && (word == RegStatus) && apb_req_i.pwdata[i] &&
          apb_req_i.pstrb[i/8];
    end
  end

  // A set in the same cycle as a clear wins, so no event is lost.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      status_q <= (status_q & ~status_clear) | status_set;
    end
  end

  assign irq_o = |(status_q & enable_q[NumStatus-1:0]);

  // COUNTERS
  logic [NumCounters-1:0][DataW-1:0] count_q;
  logic [NumCounters-1:0][DataW-1:0] increment;
  logic [NumCounters-1:0][DataW-1:0] count_d;
  logic [NumCounters-1:0][DataW:0] total;
  logic [NumCounters-1:0] count_clear;

  // A clear in the same cycle as an increment keeps that cycle's increment.
  always_comb begin
    for (int c = 0; c < NumCounters; c++) begin
      increment[c]   = DataW'(sum_q[c]);
      count_clear[c] = write_access && (word == RegCntBase + WordW'(c));
    end
    increment[CntRefused] = DataW'(push_refused);
    for (int c = 0; c < NumCounters; c++) begin
      total[c] = {1'b0, count_q[c]} + {1'b0, increment[c]};
      if (count_clear[c]) begin
        count_d[c] = increment[c];
      end else if (total[c][DataW]) begin
        count_d[c] = '1;
      end else begin
        count_d[c] = total[c][DataW-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  // DMA HIGH-WATER MARK
  // A clearing write restarts the mark from the outstanding count of the
  // same cycle, so a burst issued then is not lost.
  logic [DmaOutW-1:0] rd_hwm_q;
  logic rd_hwm_clear;

  assign rd_hwm_clear = write_access && (word == RegDmaRdHwm);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_hwm_q <= '0;
    end else if (rd_hwm_clear || (dma_rd_out_i > rd_hwm_q)) begin
      rd_hwm_q <= dma_rd_out_i;
    end
  end

  // READ MUX
  always_comb begin
    mapped = 1'b1;
    read_data = '0;
    unique case (word)
      RegId: read_data = IdValue;
      RegBuild: read_data = BuildValue;
      RegJobDim: read_data = dim_q;
      RegJobSearch: read_data = search_q;
      RegJobQam: read_data = qam_q;
      RegJobAlpha: read_data = alpha_q;
      RegJobN0: read_data = n0_q;
      RegJobGain: read_data = gain_q;
      RegJobPush: begin
        read_data[11:8] = push_cause;
        read_data[4] = (push_cause == '0);
        read_data[3:0] = (push_cause == '0) ? next_seq : '0;
      end
      RegPushCause: read_data[CauseW-1:0] = push_cause_q;
      RegQueue: begin
        read_data[11:8] = next_seq;
        read_data[PopW-1:0] = queue_level;
      end
      RegStatus: read_data[NumStatus-1:0] = status_q;
      RegIrqEnable: read_data = enable_q;
      RegFramingSeq: read_data[SeqW-1:0] = last_seq_q;
      RegRobHwm: read_data[RobHwmW-1:0] = rob_hwm_i;
      RegRingBaseLo: read_data = ring_base_lo_q;
      RegRingBaseHi: read_data = ring_base_hi_q;
      RegRingSize: read_data = ring_size_q;
      RegRingTail: read_data = ring_tail_q;
      RegRingHead: read_data[RingPtrW-1:0] = ring_head_i;
      RegRingCtrl: read_data = ring_ctrl_q;
      RegRingStatus: read_data[0] = ring_idle_i;
      RegDmaRdOut: read_data[DmaOutW-1:0] = dma_rd_out_i;
      RegDmaRdHwm: read_data[DmaOutW-1:0] = rd_hwm_q;
      RegDmaWrOut: read_data[DmaOutW-1:0] = dma_wr_out_i;
      default: begin
        if ((word >= RegCntBase) && (word < RegCntBase + WordW'(NumCounters))) begin
          read_data = count_q[CntIdxW'(word-RegCntBase)];
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  // RESPONSE
  always_comb begin
    apb_rsp_o = '0;
    apb_rsp_o.pready = alive_q;
    apb_rsp_o.prdata = read_access ? read_data : '0;
    apb_rsp_o.pslverr = access && (!mapped || push_refused || ring_refused);
  end

  // RING OUTPUTS
  assign ring_base_o   = {ring_base_hi_q, ring_base_lo_q};
  assign ring_size_o   = ring_size_q[RingPtrW-1:0];
  assign ring_tail_o   = ring_tail_q[RingPtrW-1:0];
  assign ring_enable_o = ring_ctrl_q[CtrlEnable];

  // RING RESTART
  // The accepted restart is registered before it leaves the block, so that
  // no path runs from the APB inputs into the DMA. The DMA clears RING_HEAD
  // and its fetch index one cycle after RING_TAIL.
  logic restart_q;

  assign restart_accepted = write_stored && (word == RegRingCtrl) && restart_request;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q <= 1'b0;
    end else begin
      restart_q <= restart_accepted;
    end
  end

  assign ring_restart_o = restart_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // A copy of the reset for disable iff, because Verilator reports rst_ni
  // there as a synchronous use of an asynchronous reset.
  logic sva_off;
  assign sva_off = !rst_ni;

  ready_after_reset_a :
  assert property (@(posedge clk_i) disable iff (sva_off) !alive_q |-> !apb_rsp_o.pready)
  else $error("pra_csr: PREADY high in the first cycle after reset");

  error_only_in_access_a :
  assert property (@(posedge clk_i) disable iff (sva_off) apb_rsp_o.pslverr |-> access)
  else $error("pra_csr: PSLVERR outside an access phase");

  status_set_wins_a :
  assert property (@(posedge clk_i) disable iff (sva_off) (status_set != '0) |=> ((status_q & $past(
      status_set
  )) == $past(
      status_set
  )))
  else $error("pra_csr: status set lost");

  status_falls_on_clear_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      (status_q & ~status_clear) != '0 |=> ($past(
      status_q & ~status_clear
  ) & ~status_q) == '0)
  else $error("pra_csr: status bit fell without a clear");

  push_never_into_full_a :
  assert property (@(posedge clk_i) disable iff (sva_off) push_accepted |-> !queue_full)
  else $error("pra_csr: push accepted into a full queue");

  if (Lookaside) begin : gen_no_queue_sva
    never_pushes_a :
    assert property (@(posedge clk_i) disable iff (sva_off) !push_accepted)
    else $error("pra_csr: push accepted in the lookaside build");
  end

  hwm_covers_outstanding_a :
  assert property (@(posedge clk_i) disable iff (sva_off) alive_q && !$past(
      rd_hwm_clear
  ) |-> (rd_hwm_q >= $past(
      dma_rd_out_i
  )))
  else $error("pra_csr: DMA read high-water mark below an outstanding count");

  ring_refused_keeps_registers_a :
  assert property (@(posedge clk_i) disable iff (sva_off) ring_refused |=> $stable(
      {ring_base_hi_q, ring_base_lo_q, ring_size_q, ring_tail_q, ring_ctrl_q}
  ))
  else $error("pra_csr: refused ring write changed a ring register");

  ring_tail_below_size_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      (ring_size_q == '0) ? (ring_tail_q == '0) : (ring_tail_q < ring_size_q))
  else $error("pra_csr: ring tail %0d not below the size %0d", ring_tail_q, ring_size_q);

  ring_enabled_sized_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      ring_enable_o |-> (ring_size_o >= RingMinSize) && (ring_base_o[DescAlignW-1:0] == '0))
  else $error("pra_csr: ring enabled with size %0d and base 0x%0h", ring_size_o, ring_base_o);

  restart_when_drained_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      restart_accepted |-> !ring_enabled && !enable_new && ring_idle_i)
  else $error("pra_csr: restart accepted with the ring enabled or busy");

  restart_clears_tail_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      restart_accepted |=> (ring_tail_q == '0) && !ring_enable_o && ring_restart_o)
  else $error("pra_csr: ring tail %0d after a restart", ring_tail_q);

  restart_out_disabled_a :
  assert property (@(posedge clk_i) disable iff (sva_off) ring_restart_o |-> !ring_enable_o)
  else $error("pra_csr: restart leaves the block with the ring enabled");

  pop_within_level_a :
  assert property (@(posedge clk_i) disable iff (sva_off) jobq_pop_i <= queue_level)
  else $error("pra_csr: pop of %0d jobs with %0d queued", jobq_pop_i, queue_level);
`endif

endmodule
