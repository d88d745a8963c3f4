// Lookaside DMA: descriptor ring walk, data reads, LLR and status writes.
module pra_dma #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullLookasideCfg,
    parameter type axi_req_t = pra_pkg::pra_axi_req_t,
    parameter type axi_rsp_t = pra_pkg::pra_axi_rsp_t,
    parameter type rec_t = pra_pkg::pra_llr_rec_t,
    parameter type jobq_view_t = pra_pkg::pra_jobq_view_t,
    parameter int unsigned RingPtrW = 16,
    localparam int unsigned NumEvents = 3,
    localparam int unsigned OutW = pra_dma_pkg::DmaOutW
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    output axi_req_t                                        axi_req_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // IDs are all zero, and RLAST alone closes a burst.
    input  axi_rsp_t                                        axi_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Ring registers
    input  logic                 [   pra_pkg::AxiAddrW-1:0] ring_base_i,
    input  logic                 [            RingPtrW-1:0] ring_size_i,
    input  logic                 [            RingPtrW-1:0] ring_tail_i,
    input  logic                                            ring_enable_i,
    input  logic                                            ring_restart_i,
    output logic                 [            RingPtrW-1:0] ring_head_o,
    output logic                                            ring_idle_o,
    output logic                 [                OutW-1:0] rd_out_o,
    output logic                 [                OutW-1:0] wr_out_o,
    output pra_pkg::pra_event_t  [           NumEvents-1:0] events_o,
    // Framer
    output logic                                            beat_valid_o,
    input  logic                                            beat_ready_i,
    output logic                                            beat_start_o,
    output logic                 [       pra_pkg::SeqW-1:0] beat_seq_o,
    output logic                                            beat_last_o,
    output pra_pkg::pra_cplx16_t [pra_pkg::StreamLanes-1:0] beat_data_o,
    output logic                                            abort_o,
    output jobq_view_t                                      jobq_view_o,
    // LLR records
    input  logic                                            rec_valid_i,
    input  rec_t                                            rec_i,
    output logic                                            rec_ready_o
);

  import pra_pkg::*;
  import pra_dma_pkg::*;

  typedef pra_dma_entry_t entry_t;

  // DESCRIPTOR FETCH
  logic desc_req_valid;
  logic [AxiAddrW-1:0] desc_req_addr;
  logic desc_req_ready;
  logic desc_beat_valid;
  logic [AxiDataW-1:0] desc_beat;
  logic desc_beat_error;
  logic [PtrW-1:0] fill_ptr;
  logic [PtrW-1:0] start_ptr;
  logic [PtrW-1:0] deliver_ptr;
  logic [PtrW-1:0] retire_ptr;
  logic fetch_drained;
  entry_t [JobSlots-1:0] table_entries;

  pra_dma_fetch #(
      .Cfg(Cfg),
      .entry_t(entry_t),
      .RingPtrW(RingPtrW)
  ) u_fetch (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ring_base_i(ring_base_i),
      .ring_size_i(ring_size_i),
      .ring_tail_i(ring_tail_i),
      .ring_enable_i(ring_enable_i),
      .restart_i(ring_restart_i),
      .desc_req_valid_o(desc_req_valid),
      .desc_req_addr_o(desc_req_addr),
      .desc_req_ready_i(desc_req_ready),
      .desc_beat_valid_i(desc_beat_valid),
      .desc_beat_i(desc_beat),
      .desc_beat_error_i(desc_beat_error),
      .retire_ptr_i(retire_ptr),
      .fill_ptr_o(fill_ptr),
      .drained_o(fetch_drained),
      .table_o(table_entries),
      .event_o(events_o[0])
  );

  // READS
  logic ar_valid;
  logic [AxiAddrW-1:0] ar_addr;
  logic [7:0] ar_len;
  logic r_ready;
  logic [JobSlots-1:0] aborted;
  logic buffer_write;
  logic [AxiDataW-1:0] buffer_data;
  logic [SlotIdxW-1:0] buffer_slot;
  logic buffer_release;

  pra_dma_read #(
      .Cfg(Cfg),
      .entry_t(entry_t)
  ) u_read (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ar_valid_o(ar_valid),
      .ar_addr_o(ar_addr),
      .ar_len_o(ar_len),
      .ar_ready_i(axi_rsp_i.arready),
      .r_ready_o(r_ready),
      .r_valid_i(axi_rsp_i.rvalid),
      .r_data_i(axi_rsp_i.rdata),
      .r_resp_i(axi_rsp_i.rresp),
      .r_last_i(axi_rsp_i.rlast),
      .desc_req_valid_i(desc_req_valid),
      .desc_req_addr_i(desc_req_addr),
      .desc_req_ready_o(desc_req_ready),
      .desc_beat_valid_o(desc_beat_valid),
      .desc_beat_o(desc_beat),
      .desc_beat_error_o(desc_beat_error),
      .table_i(table_entries),
      .fill_ptr_i(fill_ptr),
      .start_ptr_o(start_ptr),
      .aborted_o(aborted),
      .buffer_write_o(buffer_write),
      .buffer_data_o(buffer_data),
      .buffer_slot_o(buffer_slot),
      .buffer_release_i(buffer_release),
      .event_o(events_o[1])
  );

  // PAIRING
  logic [JobSlots-1:0][ReCntW-1:0] records;

  pra_dma_pair #(
      .Cfg(Cfg),
      .entry_t(entry_t),
      .jobq_view_t(jobq_view_t)
  ) u_pair (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .buffer_write_i(buffer_write),
      .buffer_data_i(buffer_data),
      .buffer_slot_i(buffer_slot),
      .buffer_release_o(buffer_release),
      .table_i(table_entries),
      .start_ptr_i(start_ptr),
      .aborted_i(aborted),
      .deliver_ptr_o(deliver_ptr),
      .records_o(records),
      .beat_valid_o(beat_valid_o),
      .beat_ready_i(beat_ready_i),
      .beat_start_o(beat_start_o),
      .beat_seq_o(beat_seq_o),
      .beat_last_o(beat_last_o),
      .beat_data_o(beat_data_o),
      .abort_o(abort_o),
      .jobq_view_o(jobq_view_o)
  );

  // WRITES
  logic aw_valid;
  logic [AxiAddrW-1:0] aw_addr;
  logic w_valid;
  logic [AxiDataW-1:0] w_data;
  logic [AxiDataW/8-1:0] w_strb;
  logic b_ready;

  pra_dma_write #(
      .entry_t(entry_t),
      .rec_t(rec_t),
      .RingPtrW(RingPtrW)
  ) u_write (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .aw_valid_o(aw_valid),
      .aw_addr_o(aw_addr),
      .aw_ready_i(axi_rsp_i.awready),
      .w_valid_o(w_valid),
      .w_data_o(w_data),
      .w_strb_o(w_strb),
      .w_ready_i(axi_rsp_i.wready),
      .b_ready_o(b_ready),
      .b_valid_i(axi_rsp_i.bvalid),
      .b_resp_i(axi_rsp_i.bresp),
      .rec_valid_i(rec_valid_i),
      .rec_i(rec_i),
      .rec_ready_o(rec_ready_o),
      .table_i(table_entries),
      .deliver_ptr_i(deliver_ptr),
      .records_i(records),
      .aborted_i(aborted),
      .ring_size_i(ring_size_i),
      .restart_i(ring_restart_i),
      .retire_ptr_o(retire_ptr),
      .ring_head_o(ring_head_o),
      .event_o(events_o[2])
  );

  // AXI REQUEST
  always_comb begin
    axi_req_o = '0;
    axi_req_o.arid = '0;
    axi_req_o.araddr = ar_addr;
    axi_req_o.arlen = ar_len;
    axi_req_o.arsize = AxiSize64;
    axi_req_o.arburst = AxiBurstIncr;
    axi_req_o.arvalid = ar_valid;
    axi_req_o.rready = r_ready;
    axi_req_o.awid = '0;
    axi_req_o.awaddr = aw_addr;
    axi_req_o.awlen = '0;
    axi_req_o.awsize = AxiSize64;
    axi_req_o.awburst = AxiBurstIncr;
    axi_req_o.awvalid = aw_valid;
    axi_req_o.wdata = w_data;
    axi_req_o.wstrb = w_strb;
    axi_req_o.wlast = 1'b1;
    axi_req_o.wvalid = w_valid;
    axi_req_o.bready = b_ready;
  end

  // OUTSTANDING BURSTS
  pra_dma_count #(
      .Cfg(Cfg)
  ) u_count (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ar_fire_i(axi_req_o.arvalid && axi_rsp_i.arready),
      .r_end_i(axi_rsp_i.rvalid && axi_req_o.rready && axi_rsp_i.rlast),
      .aw_fire_i(axi_req_o.awvalid && axi_rsp_i.awready),
      .b_fire_i(axi_rsp_i.bvalid && axi_req_o.bready),
      .rd_out_o(rd_out_o),
      .wr_out_o(wr_out_o)
  );

  // RING IDLE
  // Read bursts of an aborted job can outlive its retirement, so the bus
  // terms are needed besides the slots.
  assign ring_idle_o = fetch_drained && !axi_req_o.arvalid && (rd_out_o == '0) &&
      !axi_req_o.awvalid && !axi_req_o.wvalid && (wr_out_o == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  // A copy of the reset for disable iff, because Verilator reports rst_ni
  // there as a synchronous use of an asynchronous reset.
  logic sva_off;
  logic alive_q;
  assign sva_off = !rst_ni;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  quiet_after_reset_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      !alive_q |-> !axi_req_o.arvalid && !axi_req_o.awvalid && !axi_req_o.wvalid &&
      !axi_req_o.rready && !axi_req_o.bready)
  else $error("pra_dma: AXI handshake in the first cycle after reset");

  ar_stable_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      axi_req_o.arvalid && !axi_rsp_i.arready |=> axi_req_o.arvalid && $stable(
      axi_req_o.araddr
  ) && $stable(
      axi_req_o.arlen
  ) && $stable(
      axi_req_o.arsize
  ) && $stable(
      axi_req_o.arburst
  ))
  else $error("pra_dma: AR changed before ARREADY");

  aw_stable_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      axi_req_o.awvalid && !axi_rsp_i.awready |=> axi_req_o.awvalid && $stable(
      axi_req_o.awaddr
  ) && $stable(
      axi_req_o.awlen
  ))
  else $error("pra_dma: AW changed before AWREADY");

  w_stable_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      axi_req_o.wvalid && !axi_rsp_i.wready |=> axi_req_o.wvalid && $stable(
      axi_req_o.wdata
  ) && $stable(
      axi_req_o.wstrb
  ) && $stable(
      axi_req_o.wlast
  ))
  else $error("pra_dma: W changed before WREADY");

  ar_burst_limits_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      axi_req_o.arvalid |-> (32'(axi_req_o.arlen) < MaxBurstBeats) &&
      (axi_req_o.araddr[BeatShift-1:0] == '0) &&
      (32'(axi_req_o.araddr[11:0]) + (32'(axi_req_o.arlen) + 1) * BeatBytes <= 4096))
  else
    $error(
        "pra_dma: read burst at 0x%0h of %0d beats breaks the limits",
        axi_req_o.araddr,
        axi_req_o.arlen + 1
    );

  aw_single_beat_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      axi_req_o.awvalid |-> (axi_req_o.awlen == '0) && (axi_req_o.awaddr[BeatShift-1:0] == '0))
  else $error("pra_dma: write burst at 0x%0h breaks the limits", axi_req_o.awaddr);

  r_b_never_stalled_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      alive_q |-> axi_req_o.rready && axi_req_o.bready)
  else $error("pra_dma: R or B held back outside reset");

  outstanding_in_range_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      (32'(rd_out_o) <= Cfg.axi_max_bursts + MaxDescReads) && (32'(wr_out_o) <= 32))
  else $error("pra_dma: %0d reads or %0d writes outstanding", rd_out_o, wr_out_o);

  // A restart reaches the DMA one cycle after its access, with the ring
  // still disabled and drained.
  restart_when_idle_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      ring_restart_i |-> ring_idle_o && !ring_enable_i)
  else $error("pra_dma: restart with the ring enabled or busy");

  idle_held_while_disabled_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      ring_idle_o && !ring_enable_i |=> ring_idle_o)
  else $error("pra_dma: disabled ring left idle");

  idle_quiet_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      ring_idle_o |-> !axi_req_o.arvalid && !axi_req_o.awvalid && !axi_req_o.wvalid &&
      (ring_head_o == u_fetch.fetch_index_q))
  else $error("pra_dma: idle with a request on the bus or a descriptor in flight");

  // At most two descriptor reads, one in the AR register and one in the
  // fetch register, have their AR handshake after ENABLE falls.
  logic [1:0] sva_late_desc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_late_desc_q <= '0;
    end else if (ring_enable_i) begin
      sva_late_desc_q <= '0;
    end else if (axi_req_o.arvalid && axi_rsp_i.arready && u_read.ar_desc_q &&
                 (sva_late_desc_q != '1)) begin
      sva_late_desc_q <= sva_late_desc_q + 1'b1;
    end
  end

  late_descriptor_reads_a :
  assert property (@(posedge clk_i) disable iff (sva_off) sva_late_desc_q <= 2'd2)
  else $error("pra_dma: more than two descriptor reads after ENABLE fell");

  stage_order_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      (32'(PtrW'(fill_ptr - start_ptr)) <= JobSlots) &&
      (32'(PtrW'(start_ptr - deliver_ptr)) <= JobSlots) &&
      (32'(PtrW'(deliver_ptr - retire_ptr)) <= JobSlots))
  else $error("pra_dma: job stage pointers out of order");

  // READ PATH ACCOUNTING
  // These tie the read unit, the pairing unit and the outstanding count
  // together. They are the invariants of the read path proof.
  localparam int unsigned BufferDepth = Cfg.axi_max_bursts * MaxBurstBeats;
  localparam int unsigned TagPtrW = $clog2(Cfg.axi_max_bursts + MaxDescReads) + 1;

  logic [TagPtrW-1:0] sva_tags;

  assign sva_tags = u_read.tag_level;

  reads_match_tags_a :
  assert property (@(posedge clk_i) disable iff (sva_off) 32'(rd_out_o) == 32'(sva_tags))
  else $error("pra_dma: %0d reads outstanding, %0d tags", rd_out_o, sva_tags);

  buffer_space_exact_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      32'(u_read.free_q) + 32'(u_pair.sva_occupancy) + 32'(u_read.sva_owed_q) == BufferDepth)
  else $error("pra_dma: read buffer space does not add up");

  descriptor_reads_counted_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      32'(PtrW'(u_fetch.alloc_ptr_q - fill_ptr)) == 32'(u_read.sva_desc_tags) +
      32'(u_read.ar_valid_q && u_read.ar_desc_q) + 32'(desc_req_valid))
  else $error("pra_dma: descriptor reads in flight do not match the fetches");

  issue_ahead_of_fetch_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      u_read.active_q && !aborted[u_read.slot_q] |->
      32'(PtrW'(u_fetch.alloc_ptr_q - start_ptr)) < JobSlots)
  else $error("pra_dma: descriptor fetch ahead of the slot being read");

  // The oldest data burst in flight is for the job of the newest buffered
  // beat or a later one, as R returns in AR order. A place counts the jobs
  // started after the one of its slot.
  logic [SlotIdxW-1:0] sva_burst_place;
  logic [SlotIdxW-1:0] sva_buffered_place;

  assign sva_burst_place = slot_of(start_ptr) - u_read.sva_oldest_slot - 1'b1;
  assign sva_buffered_place = slot_of(start_ptr) - u_pair.sva_last_slot - 1'b1;

  data_behind_buffer_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      u_read.sva_data_out && (u_pair.sva_occupancy != '0) |->
      sva_burst_place <= sva_buffered_place)
  else $error("pra_dma: data burst of slot %0d behind a later job", u_read.sva_oldest_slot);

  // Beats written, beats owed and beats not yet issued make up every job from
  // deliver to start, or less once it is aborted. Another slot has none,
  // except beats owed to an aborted job, which are dropped.
  logic [PtrW-1:0] sva_waiting;
  logic sva_job_beats_ok;

  assign sva_waiting = start_ptr - deliver_ptr;

  always_comb begin
    logic [7:0] expected;
    logic [7:0] unissued;
    logic [9:0] present;
    sva_job_beats_ok = 1'b1;
    for (int s = 0; s < JobSlots; s++) begin
      expected = '0;
      if (runnable(table_entries[s])) begin
        expected = (8'(table_entries[s].desc.job.n_layers) +
                    8'(table_entries[s].desc.job.group_size)) *
            8'(rx_blocks(table_entries[s].desc.job.n_rx)) * 8'(CoreHalves);
      end
      unissued = '0;
      if (u_read.active_q && (u_read.slot_q == SlotIdxW'(s))) begin
        unissued = 8'(u_read.sva_unissued);
      end
      present = 10'(u_pair.sva_written_q[s]) + 10'(u_read.sva_slot_owed[s]) + 10'(unissued);
      if (32'(SlotIdxW'(SlotIdxW'(s) - slot_of(deliver_ptr))) < 32'(sva_waiting)) begin
        sva_job_beats_ok &= aborted[s] ? (present <= 10'(expected)) : (present == 10'(expected));
      end else begin
        sva_job_beats_ok &= (unissued == '0) && (aborted[s] || (u_read.sva_slot_owed[s] == '0));
      end
    end
  end

  job_beats_a :
  assert property (@(posedge clk_i) disable iff (sva_off) sva_job_beats_ok)
  else $error("pra_dma: beats of a job lost or doubled");
`endif

endmodule
