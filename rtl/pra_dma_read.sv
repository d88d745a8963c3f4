// Read issue with buffer reservation, and routing of the R channel.
module pra_dma_read #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullLookasideCfg,
    parameter type entry_t = pra_dma_pkg::pra_dma_entry_t,
    localparam int unsigned PtrW = pra_dma_pkg::PtrW,
    localparam int unsigned Slots = pra_dma_pkg::JobSlots,
    localparam int unsigned BufferDepth = Cfg.axi_max_bursts * pra_dma_pkg::MaxBurstBeats,
    localparam int unsigned FreeW = $clog2(BufferDepth + 1)
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // AR and R
    output logic                                            ar_valid_o,
    output logic                [    pra_pkg::AxiAddrW-1:0] ar_addr_o,
    output logic                [                      7:0] ar_len_o,
    input  logic                                            ar_ready_i,
    output logic                                            r_ready_o,
    input  logic                                            r_valid_i,
    input  logic                [    pra_pkg::AxiDataW-1:0] r_data_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Bit 1 alone marks SLVERR and DECERR.
    input  logic                [                      1:0] r_resp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                            r_last_i,
    // Descriptor fetch
    input  logic                                            desc_req_valid_i,
    input  logic                [    pra_pkg::AxiAddrW-1:0] desc_req_addr_i,
    output logic                                            desc_req_ready_o,
    output logic                                            desc_beat_valid_o,
    output logic                [    pra_pkg::AxiDataW-1:0] desc_beat_o,
    output logic                                            desc_beat_error_o,
    // Jobs
    input  entry_t              [                Slots-1:0] table_i,
    input  logic                [                 PtrW-1:0] fill_ptr_i,
    output logic                [                 PtrW-1:0] start_ptr_o,
    output logic                [                Slots-1:0] aborted_o,
    // Read buffer
    output logic                                            buffer_write_o,
    output logic                [    pra_pkg::AxiDataW-1:0] buffer_data_o,
    output logic                [pra_dma_pkg::SlotIdxW-1:0] buffer_slot_o,
    input  logic                                            buffer_release_i,
    output pra_pkg::pra_event_t                             event_o
);

  import pra_pkg::*;
  import pra_dma_pkg::*;

  localparam int unsigned MaxBursts = Cfg.axi_max_bursts;
  localparam int unsigned BurstCountW = $clog2(MaxBursts + 1);
  localparam int unsigned TagIdxW = $clog2(MaxBursts + MaxDescReads);
  localparam int unsigned TagDepth = 1 << TagIdxW;  // 64 in the full build
  localparam int unsigned RegionBeatW = $clog2(MaxGroupSize * CoreHalves * MaxRx / StreamLanes + 1);

  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // JOB START
  // A refused or skipped descriptor passes the start pointer without a read.
  logic [PtrW-1:0] start_ptr_q;
  entry_t next_entry;
  logic next_ready;
  logic active_q;
  logic [SlotIdxW-1:0] slot_q;
  logic second_region_q;  // reading the samples
  logic [AxiAddrW-1:0] addr_q;
  logic [RegionBeatW-1:0] remaining_q;
  logic [RegionBeatW-1:0] sample_beats_q;
  logic [AxiAddrW-1:0] sample_addr_q;
  logic start;
  logic skip;
  logic [AntBlockW:0] blocks;
  logic [RegionBeatW-1:0] channel_beats;
  logic [RegionBeatW-1:0] sample_beats;
  logic [Slots-1:0] aborted_q;

  assign next_entry = table_i[slot_of(start_ptr_q)];
  assign next_ready = alive_q && (start_ptr_q != fill_ptr_i) && !active_q;
  assign skip = next_ready && !runnable(next_entry);
  assign start = next_ready && runnable(next_entry);
  assign blocks = rx_blocks(next_entry.desc.job.n_rx);

  // Two 512-bit beats per antenna block
  assign channel_beats = RegionBeatW'(next_entry.desc.job.n_layers * blocks * CoreHalves);
  assign sample_beats = RegionBeatW'(next_entry.desc.job.group_size * blocks * CoreHalves);

  // BURST SIZE
  // A burst ends at four beats, at the end of the region or at a 4 KB
  // boundary, whichever comes first.
  logic [PageBeatW:0] to_page_end;
  logic [BurstLenW-1:0] burst_len;
  logic [BurstCountW-1:0] data_bursts_q;
  logic [FreeW-1:0] free_q;
  logic issue;
  logic ar_free;
  logic desc_grant;
  logic region_done;

  assign to_page_end = (PageBeatW + 1)'(PageBeats) - (PageBeatW + 1)'(addr_q[BeatShift+:PageBeatW]);

  always_comb begin
    burst_len = BurstLenW'(MaxBurstBeats);
    if (32'(remaining_q) < 32'(burst_len)) begin
      burst_len = BurstLenW'(remaining_q);
    end
    if (32'(to_page_end) < 32'(burst_len)) begin
      burst_len = BurstLenW'(to_page_end);
    end
  end

  // Descriptor fetches go first. They are few, and a data read may be
  // waiting on buffer space that only the core can free.
  assign ar_free = alive_q && (!ar_valid_o || ar_ready_i);
  assign desc_grant = ar_free && desc_req_valid_i;
  assign issue = ar_free && !desc_req_valid_i && active_q && !aborted_q[slot_q] &&
      (32'(data_bursts_q) < MaxBursts) && (32'(free_q) >= 32'(burst_len));
  assign region_done = (32'(remaining_q) == 32'(burst_len));
  assign desc_req_ready_o = desc_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_ptr_q <= '0;
      active_q <= 1'b0;
      slot_q <= '0;
      second_region_q <= 1'b0;
      addr_q <= '0;
      remaining_q <= '0;
      sample_beats_q <= '0;
      sample_addr_q <= '0;
    end else begin
      if (skip || start) begin
        start_ptr_q <= start_ptr_q + 1'b1;
      end
      if (start) begin
        active_q <= 1'b1;
        slot_q <= slot_of(start_ptr_q);
        second_region_q <= 1'b0;
        addr_q <= next_entry.desc.h_addr;
        remaining_q <= channel_beats;
        sample_beats_q <= sample_beats;
        sample_addr_q <= next_entry.desc.y_addr;
      end else if (active_q && aborted_q[slot_q]) begin
        active_q <= 1'b0;
      end else if (issue) begin
        addr_q <= addr_q + {{(AxiAddrW - BurstLenW - BeatShift) {1'b0}}, burst_len,
                            {BeatShift{1'b0}}};
        remaining_q <= remaining_q - RegionBeatW'(burst_len);
        if (region_done) begin
          if (second_region_q) begin
            active_q <= 1'b0;
          end else begin
            second_region_q <= 1'b1;
            addr_q <= sample_addr_q;
            remaining_q <= sample_beats_q;
          end
        end
      end
    end
  end

  assign start_ptr_o = start_ptr_q;

  // AR REGISTER
  logic [AxiAddrW-1:0] ar_addr_q;
  logic [7:0] ar_len_q;
  logic ar_valid_q;
  logic ar_desc_q;
  logic [SlotIdxW-1:0] ar_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_addr_q  <= '0;
      ar_len_q   <= '0;
      ar_desc_q  <= 1'b0;
      ar_slot_q  <= '0;
    end else begin
      if (ar_ready_i) begin
        ar_valid_q <= 1'b0;
      end
      if (desc_grant) begin
        ar_valid_q <= 1'b1;
        ar_addr_q  <= desc_req_addr_i;
        ar_len_q   <= '0;
        ar_desc_q  <= 1'b1;
      end else if (issue) begin
        ar_valid_q <= 1'b1;
        ar_addr_q  <= addr_q;
        ar_len_q   <= 8'(burst_len - 1'b1);
        ar_desc_q  <= 1'b0;
        ar_slot_q  <= slot_q;
      end
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_addr_o  = ar_addr_q;
  assign ar_len_o   = ar_len_q;

  // TAG FIFO
  // R returns in AR order on the one ID, so a FIFO of the issued bursts
  // tells each beat where it goes.
  typedef struct packed {
    logic                desc;  // descriptor read
    logic [SlotIdxW-1:0] slot;
  } tag_t;

  tag_t ar_tag;
  tag_t head_tag;
  logic [TagIdxW:0] tag_level;
  logic ar_fire;
  logic r_fire;
  logic r_end;
  logic head_desc;
  logic [SlotIdxW-1:0] head_slot;

  assign ar_fire = ar_valid_q && ar_ready_i;
  assign r_fire  = r_valid_i && r_ready_o;
  assign r_end   = r_fire && r_last_i;
  assign ar_tag  = '{desc: ar_desc_q, slot: ar_slot_q};

  pra_fifo #(
      .data_t(tag_t),
      .Depth (TagDepth)
  ) u_tag_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (ar_fire),
      .data_i (ar_tag),
      .pop_i  (r_end),
      .data_o (head_tag),
      .empty_o(),
      .full_o (),
      .level_o(tag_level)
  );

  assign head_desc = head_tag.desc;
  assign head_slot = head_tag.slot;

  assign r_ready_o = alive_q;

  // R ROUTING
  // An error response aborts the job of its burst. Its later beats are
  // dropped here, and their space is returned at once.
  logic r_error;
  logic data_beat;
  logic drop;

  assign r_error = r_resp_i[1];
  assign data_beat = r_fire && !head_desc;
  assign drop = data_beat && (r_error || aborted_q[head_slot]);

  assign desc_beat_valid_o = r_fire && head_desc;
  assign desc_beat_o = r_data_i;
  assign desc_beat_error_o = r_error;

  assign buffer_write_o = data_beat && !drop;
  assign buffer_data_o = r_data_i;
  assign buffer_slot_o = head_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborted_q <= '0;
    end else begin
      if (start || skip) begin
        aborted_q[slot_of(start_ptr_q)] <= 1'b0;
      end
      if (data_beat && r_error) begin
        aborted_q[head_slot] <= 1'b1;
      end
    end
  end

  assign aborted_o = aborted_q;

  always_comb begin
    event_o = '0;
    event_o.bus_error = data_beat && r_error && !aborted_q[head_slot];
  end

  // RESERVATION
  // Space and the burst count are taken when a burst enters the AR
  // register, so a burst waiting for ARREADY is already covered.
  logic [FreeW-1:0] returned;
  logic [FreeW-1:0] reserved;

  assign returned = FreeW'(buffer_release_i) + FreeW'(drop);
  assign reserved = issue ? FreeW'(burst_len) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= FreeW'(BufferDepth);
      data_bursts_q <= '0;
    end else begin
      free_q <= free_q - reserved + returned;
      data_bursts_q <= data_bursts_q + BurstCountW'(issue) - BurstCountW'(r_end && !head_desc);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // A copy of the reset for disable iff, because Verilator reports rst_ni
  // there as a synchronous use of an asynchronous reset.
  logic sva_off;
  assign sva_off = !rst_ni;

  ar_held_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_addr_o
  ) && $stable(
      ar_len_o
  ))
  else $error("pra_dma_read: AR changed while stalled");

  burst_in_page_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      issue |-> (burst_len != '0) && (32'(burst_len) <= 32'(to_page_end)))
  else $error("pra_dma_read: burst of %0d beats crosses 4 KB", burst_len);

  space_in_range_a :
  assert property (@(posedge clk_i) disable iff (sva_off) 32'(free_q) <= BufferDepth)
  else $error("pra_dma_read: %0d free buffer entries", free_q);

  bursts_in_range_a :
  assert property (@(posedge clk_i) disable iff (sva_off) 32'(data_bursts_q) <= MaxBursts)
  else $error("pra_dma_read: %0d data bursts outstanding", data_bursts_q);

  r_expected_a :
  assert property (@(posedge clk_i) disable iff (sva_off) r_valid_i |-> (tag_level != '0))
  else $error("pra_dma_read: R beat without an outstanding burst");

  tags_in_range_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      32'(tag_level) <= MaxBursts + MaxDescReads)
  else $error("pra_dma_read: tag FIFO overrun");

  r_never_stalled_a :
  assert property (@(posedge clk_i) disable iff (sva_off) alive_q |-> r_ready_o)
  else $error("pra_dma_read: RREADY low outside reset");

  // Entries of the tag FIFO, read from inside the instance
  logic [ TagIdxW-1:0] sva_tag_head;
  logic [ TagIdxW-1:0] sva_tag_tail;
  tag_t [TagDepth-1:0] sva_tag_entries;

  assign sva_tag_head = u_tag_fifo.head_q;
  assign sva_tag_tail = u_tag_fifo.tail_q;
  assign sva_tag_entries = u_tag_fifo.data_q;

  // Beats owed to the data bursts issued, including one waiting for ARREADY.
  // Their space is reserved, so free space and owed beats never exceed the
  // buffer.
  logic [FreeW-1:0] sva_owed_q;
  logic [BurstCountW:0] sva_data_tags;
  logic sva_slot_in_flight;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_owed_q <= '0;
    end else begin
      sva_owed_q <= sva_owed_q + reserved - FreeW'(data_beat);
    end
  end

  always_comb begin
    sva_data_tags = '0;
    sva_slot_in_flight = ar_valid_q && !ar_desc_q && (ar_slot_q == slot_of(start_ptr_q));
    for (int i = 0; i < int'(TagDepth); i++) begin
      if (((TagIdxW + 1)'(TagIdxW'(TagIdxW'(i) - sva_tag_head)) < tag_level) ||
          (tag_level == (TagIdxW + 1)'(TagDepth))) begin
        if (!sva_tag_entries[i].desc) begin
          sva_data_tags = sva_data_tags + 1'b1;
          if (sva_tag_entries[i].slot == slot_of(start_ptr_q)) begin
            sva_slot_in_flight = 1'b1;
          end
        end
      end
    end
  end

  space_reserved_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      32'(free_q) + 32'(sva_owed_q) <= BufferDepth)
  else $error("pra_dma_read: %0d beats owed with %0d entries free", sva_owed_q, free_q);

  beat_owed_a :
  assert property (@(posedge clk_i) disable iff (sva_off) data_beat |-> sva_owed_q != '0)
  else $error("pra_dma_read: data beat beyond the bursts issued");

  bursts_counted_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      32'(data_bursts_q) == 32'(sva_data_tags) + 32'(ar_valid_q && !ar_desc_q))
  else $error("pra_dma_read: %0d data bursts counted, %0d in flight", data_bursts_q, sva_data_tags);

  aborted_dropped_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      data_beat && aborted_q[head_slot] |-> !buffer_write_o)
  else $error("pra_dma_read: beat of an aborted job written");

  restart_after_bursts_a :
  assert property (@(posedge clk_i) disable iff (sva_off) start || skip |-> !sva_slot_in_flight)
  else $error("pra_dma_read: slot %0d restarted with bursts in flight", slot_of(start_ptr_q));

  desc_single_beat_a :
  assert property (@(posedge clk_i) disable iff (sva_off) r_fire && head_desc |-> r_last_i)
  else $error("pra_dma_read: descriptor read longer than one beat");

  ar_len_in_range_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      ar_valid_q |-> (ar_desc_q ? (ar_len_q == '0) : (32'(ar_len_q) < MaxBurstBeats)))
  else $error("pra_dma_read: AR length %0d", ar_len_q);

  entry_t sva_entry;
  logic [AntBlockW:0] sva_entry_blocks;
  logic [RegionBeatW-1:0] sva_entry_samples;
  logic sva_entry_runnable;
  logic [SlotIdxW-1:0] sva_issue_slot;

  assign sva_entry = table_i[slot_q];
  assign sva_entry_blocks = rx_blocks(sva_entry.desc.job.n_rx);
  assign sva_entry_samples = RegionBeatW'(sva_entry.desc.job.group_size * sva_entry_blocks *
                                          CoreHalves);
  assign sva_entry_runnable = runnable(sva_entry);
  assign sva_issue_slot = slot_of(start_ptr_q - 1'b1);

  issue_state_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      active_q |-> (slot_q == sva_issue_slot) && sva_entry_runnable && (remaining_q != '0) &&
      (second_region_q || (sample_beats_q == sva_entry_samples)))
  else $error("pra_dma_read: issue state does not match slot %0d", slot_q);

  // Lengths of the bursts in the tag FIFO and the beats of the head burst
  // taken so far, to give the beats owed to each slot
  logic [TagDepth-1:0][BurstLenW-1:0] sva_tag_len_q;
  logic [BurstLenW-1:0] sva_beat_q;

  always_ff @(posedge clk_i) begin
    if (ar_fire) begin
      sva_tag_len_q[sva_tag_tail] <= BurstLenW'(ar_len_q) + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_beat_q <= '0;
    end else if (r_fire) begin
      sva_beat_q <= r_last_i ? '0 : sva_beat_q + 1'b1;
    end
  end

  // Data bursts go from older to newer jobs. A descriptor read ahead of a
  // data burst is for a job that cannot take the burst's slot before the
  // burst is in, which is what keeps a slot from restarting under its own
  // beats.
  function automatic logic [SlotIdxW-1:0] sva_place(logic [SlotIdxW-1:0] slot,
                                                    logic [PtrW-1:0] start_ptr);
    return slot_of(start_ptr) - slot - 1'b1;
  endfunction

  logic [Slots-1:0][FreeW-1:0] sva_slot_owed;
  logic [TagIdxW:0] sva_desc_tags;
  logic sva_data_out;  // a data burst is in flight
  logic [SlotIdxW-1:0] sva_oldest_slot;  // slot of the oldest one
  logic [RegionBeatW:0] sva_unissued;
  logic sva_tag_order_ok;

  always_comb begin
    logic [TagIdxW-1:0] index;
    logic [SlotIdxW-1:0] newest;
    logic [SlotIdxW-1:0] place;
    logic [PtrW-1:0] filled;
    filled = fill_ptr_i - start_ptr_q;
    newest = SlotIdxW'(Slots - 1);
    index = '0;
    place = '0;
    sva_unissued = '0;
    sva_desc_tags = '0;
    sva_data_out = 1'b0;
    sva_oldest_slot = '0;
    sva_tag_order_ok = 1'b1;
    sva_slot_owed = '0;
    for (int p = 0; p < int'(TagDepth); p++) begin
      index = sva_tag_head + TagIdxW'(p);
      if (32'(p) < 32'(tag_level)) begin
        if (sva_tag_entries[index].desc) begin
          sva_desc_tags = sva_desc_tags + 1'b1;
        end else begin
          if (!sva_data_out) begin
            sva_oldest_slot = sva_tag_entries[index].slot;
          end
          sva_data_out = 1'b1;
          place = sva_place(sva_tag_entries[index].slot, start_ptr_q);
          sva_tag_order_ok &= (place <= newest);
          sva_tag_order_ok &= (32'(place) + 32'(sva_desc_tags) + 32'(filled) < Slots);
          newest = place;
          sva_slot_owed[sva_tag_entries[index].slot] = sva_slot_owed[sva_tag_entries[index].slot] +
              FreeW'(sva_tag_len_q[index]) - ((p == 0) ? FreeW'(sva_beat_q) : '0);
        end
      end
    end
    if (ar_valid_q && !ar_desc_q) begin
      if (!sva_data_out) begin
        sva_oldest_slot = ar_slot_q;
      end
      sva_data_out = 1'b1;
      place = sva_place(ar_slot_q, start_ptr_q);
      sva_tag_order_ok &= (place <= newest);
      sva_tag_order_ok &= (32'(place) + 32'(sva_desc_tags) + 32'(filled) < Slots);
      sva_slot_owed[ar_slot_q] = sva_slot_owed[ar_slot_q] + FreeW'(ar_len_q) + 1'b1;
    end
    if (active_q && !aborted_q[slot_q]) begin
      sva_unissued = (RegionBeatW + 1)'(remaining_q) +
          (second_region_q ? '0 : (RegionBeatW + 1)'(sample_beats_q));
    end
  end

  tags_in_job_order_a :
  assert property (@(posedge clk_i) disable iff (sva_off) sva_tag_order_ok)
  else $error("pra_dma_read: data burst out of job order or behind a descriptor of its slot");
`endif

endmodule
