// Formal harness of the DMA read path with two data bursts in flight and an 8-beat buffer.
module pra_dma_read_formal (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              ar_ready_i,
    input logic                              r_valid_i,
    input logic                        [1:0] r_resp_i,
    input logic                              fetch_i,
    input pra_dma_pkg::pra_dma_entry_t       entry_i,
    input logic                              retire_i,
    input logic                              beat_ready_i
);

  import pra_pkg::*;
  import pra_dma_pkg::*;

  localparam int unsigned MaxBursts = 2;
  localparam int unsigned BufferDepth = MaxBursts * MaxBurstBeats;
  localparam int unsigned BufferIdxW = $clog2(BufferDepth);
  localparam int unsigned Bursts = MaxBursts + MaxDescReads;
  localparam int unsigned BurstIdxW = $clog2(Bursts);
  localparam int unsigned FifoDepth = 1 << BurstIdxW;  // as the tag FIFO
  localparam int unsigned DataIdxW = $clog2(MaxBursts);
  localparam int unsigned BeatW = 8;

  localparam pra_cfg_t Cfg = '{
      variant: VariantLookaside,
      max_rx: 64,
      num_engines: 1,
      max_layers: 8,
      max_k: 64,
      bank_depth: 64,
      max_segments: 16,
      ps_blocks: 8,
      psk_per_ps: 2,
      mac_lanes: 32,
      ctx_slots: 4,
      job_queue_depth: 8,
      engine_queue_depth: 4,
      engine_max_vectors: 11,
      engine_loop_vectors: 7,
      stage_contexts: 4,
      rob_depth: 16,
      axi_data_width: 512,
      axi_addr_width: 64,
      axi_id_width: 4,
      axi_max_bursts: MaxBursts
  };

  // DESCRIPTOR FETCH MODEL
  // A fetch takes a slot when its request is loaded, and the slot is filled
  // when the descriptor beat returns, in R order as the fetch unit does. As
  // there, every free slot can have its descriptor read in flight.
  logic [PtrW-1:0] alloc_ptr_q;
  logic [PtrW-1:0] fill_ptr_q;
  logic [PtrW-1:0] retire_ptr_q;
  logic req_valid_q;
  pra_dma_entry_t [JobSlots-1:0] table_q;
  logic desc_req_ready;
  logic desc_beat_valid;
  logic desc_beat_error;
  logic load;

  assign load = fetch_i && (32'(PtrW'(alloc_ptr_q - retire_ptr_q)) < JobSlots) &&
      (!req_valid_q || desc_req_ready);

  // DUT
  logic ar_valid;
  logic [AxiAddrW-1:0] ar_addr;
  logic [7:0] ar_len;
  logic r_ready;
  logic r_last;
  logic [PtrW-1:0] start_ptr;
  logic [PtrW-1:0] deliver_ptr;
  logic [JobSlots-1:0] aborted;
  logic buffer_write;
  logic [SlotIdxW-1:0] buffer_slot;
  logic buffer_release;
  logic [DmaOutW-1:0] rd_out;
  logic [3:0] occupancy;
  logic ar_fire;
  logic r_fire;

  assign ar_fire = ar_valid && ar_ready_i;
  assign r_fire  = r_valid_i && r_ready;

  pra_dma_read #(
      .Cfg(Cfg)
  ) u_read (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ar_valid_o       (ar_valid),
      .ar_addr_o        (ar_addr),
      .ar_len_o         (ar_len),
      .ar_ready_i       (ar_ready_i),
      .r_ready_o        (r_ready),
      .r_valid_i        (r_valid_i),
      .r_data_i         ('0),
      .r_resp_i         (r_resp_i),
      .r_last_i         (r_last),
      .desc_req_valid_i (req_valid_q),
      .desc_req_addr_i  ('0),
      .desc_req_ready_o (desc_req_ready),
      .desc_beat_valid_o(desc_beat_valid),
      .desc_beat_o      (),
      .desc_beat_error_o(desc_beat_error),
      .table_i          (table_q),
      .fill_ptr_i       (fill_ptr_q),
      .start_ptr_o      (start_ptr),
      .aborted_o        (aborted),
      .buffer_write_o   (buffer_write),
      .buffer_data_o    (),
      .buffer_slot_o    (buffer_slot),
      .buffer_release_i (buffer_release),
      .event_o          ()
  );

  pra_dma_pair #(
      .Cfg(Cfg)
  ) u_pair (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .buffer_write_i  (buffer_write),
      .buffer_data_i   ('0),
      .buffer_slot_i   (buffer_slot),
      .buffer_release_o(buffer_release),
      .table_i         (table_q),
      .start_ptr_i     (start_ptr),
      .aborted_i       (aborted),
      .deliver_ptr_o   (deliver_ptr),
      .records_o       (),
      .beat_valid_o    (),
      .beat_ready_i    (beat_ready_i),
      .beat_start_o    (),
      .beat_seq_o      (),
      .beat_last_o     (),
      .beat_data_o     (),
      .abort_o         (),
      .jobq_view_o     ()
  );

  assign occupancy = 4'(u_pair.write_ptr_q - u_pair.read_ptr_q);

  pra_dma_count #(
      .Cfg(Cfg)
  ) u_count (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .ar_fire_i(ar_fire),
      .r_end_i  (r_fire && r_last),
      .aw_fire_i(1'b0),
      .b_fire_i (1'b0),
      .rd_out_o (rd_out),
      .wr_out_o ()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q  <= '0;
      fill_ptr_q   <= '0;
      retire_ptr_q <= '0;
      req_valid_q  <= 1'b0;
    end else begin
      if (desc_req_ready) begin
        req_valid_q <= 1'b0;
      end
      if (load) begin
        req_valid_q <= 1'b1;
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
      if (desc_beat_valid) begin
        fill_ptr_q <= fill_ptr_q + 1'b1;
      end
      if (retire_i && (retire_ptr_q != deliver_ptr)) begin
        retire_ptr_q <= retire_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_beat_valid) begin
      table_q[slot_of(fill_ptr_q)] <= entry_i;
      table_q[slot_of(fill_ptr_q)].read_error <= desc_beat_error;
    end
  end

  // MEMORY MODEL
  // Bursts are answered in AR order with exactly ARLEN + 1 beats. The kind of
  // every burst is kept in AR order, and the data bursts, of which at most two
  // are out, also in a queue of their own with their place in that order.
  typedef struct packed {
    logic [SlotIdxW-1:0] slot;
    logic [1:0]          len;
    logic [BurstIdxW:0]  order;  // AR count at issue
  } data_burst_t;

  logic [FifoDepth-1:0] burst_desc_q;
  logic [BurstIdxW:0] burst_wr_q;
  logic [BurstIdxW:0] burst_rd_q;
  logic [BurstIdxW:0] bursts;
  data_burst_t [MaxBursts-1:0] data_q;
  logic [DataIdxW:0] data_wr_q;
  logic [DataIdxW:0] data_rd_q;
  logic [DataIdxW:0] data_queued;
  data_burst_t data_head;
  data_burst_t data_next;
  logic head_desc;
  logic [1:0] head_len;
  logic [1:0] beat_q;
  logic ar_data;

  assign bursts = burst_wr_q - burst_rd_q;
  assign data_queued = data_wr_q - data_rd_q;
  assign head_desc = burst_desc_q[burst_rd_q[BurstIdxW-1:0]];
  assign data_head = data_q[data_rd_q[DataIdxW-1:0]];
  assign data_next = data_q[DataIdxW'(data_rd_q[DataIdxW-1:0]+1'b1)];
  assign head_len = head_desc ? '0 : data_head.len;
  assign r_last = (beat_q == head_len);
  assign ar_data = ar_valid && !u_read.ar_desc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_wr_q <= '0;
      burst_rd_q <= '0;
      data_wr_q <= '0;
      data_rd_q <= '0;
      beat_q <= '0;
    end else begin
      if (ar_fire) begin
        burst_wr_q <= burst_wr_q + 1'b1;
        if (!u_read.ar_desc_q) begin
          data_wr_q <= data_wr_q + 1'b1;
        end
      end
      if (r_fire) begin
        beat_q <= r_last ? '0 : beat_q + 1'b1;
        if (r_last) begin
          burst_rd_q <= burst_rd_q + 1'b1;
          if (!head_desc) begin
            data_rd_q <= data_rd_q + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_fire) begin
      burst_desc_q[burst_wr_q[BurstIdxW-1:0]] <= u_read.ar_desc_q;
      if (!u_read.ar_desc_q) begin
        data_q[data_wr_q[DataIdxW-1:0]] <= '{
            slot: u_read.ar_slot_q,
            len: ar_len[1:0],
            order: burst_wr_q
        };
      end
    end
  end

  // Beats still owed to data bursts, counting the one waiting for ARREADY,
  // in all and by slot
  logic [MaxBursts-1:0] data_live;
  logic [BeatW-1:0] owed;
  logic [JobSlots-1:0][BeatW-1:0] slot_owed;
  logic [JobSlots-1:0] slot_busy;

  always_comb begin
    owed = '0;
    slot_owed = '0;
    slot_busy = '0;
    for (int i = 0; i < MaxBursts; i++) begin
      data_live[i] = 32'(DataIdxW'(DataIdxW'(i) - data_rd_q[DataIdxW-1:0])) < 32'(data_queued);
    end
    for (int s = 0; s < JobSlots; s++) begin
      for (int i = 0; i < MaxBursts; i++) begin
        if (data_live[i] && (data_q[i].slot == SlotIdxW'(s))) begin
          slot_owed[s] = slot_owed[s] + BeatW'(data_q[i].len) + 1'b1;
          slot_busy[s] = 1'b1;
        end
      end
      if ((bursts != '0) && !head_desc && (data_head.slot == SlotIdxW'(s))) begin
        slot_owed[s] = slot_owed[s] - BeatW'(beat_q);
      end
      if (ar_data && (u_read.ar_slot_q == SlotIdxW'(s))) begin
        slot_owed[s] = slot_owed[s] + BeatW'(ar_len) + 1'b1;
        slot_busy[s] = 1'b1;
      end
    end
    for (int i = 0; i < MaxBursts; i++) begin
      if (data_live[i]) begin
        owed = owed + BeatW'(data_q[i].len) + 1'b1;
      end
    end
    if ((bursts != '0) && !head_desc) begin
      owed = owed - BeatW'(beat_q);
    end
    if (ar_data) begin
      owed = owed + BeatW'(ar_len) + 1'b1;
    end
  end

  // GHOST STATE
  // Beats written to the buffer for each slot since its job started, and the
  // index within its job of every beat in the buffer
  logic [JobSlots-1:0][BeatW-1:0] written_q;
  logic [BufferDepth-1:0][BeatW-1:0] beat_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else begin
      if (u_read.start || u_read.skip) begin
        written_q[slot_of(start_ptr)] <= '0;
      end
      if (buffer_write) begin
        written_q[buffer_slot] <= written_q[buffer_slot] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (buffer_write) begin
      beat_index_q[u_pair.write_ptr_q[BufferIdxW-1:0]] <= written_q[buffer_slot];
    end
  end

  // ENVIRONMENT
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (!first_q || !rst_ni);
    if (rst_ni) begin
      assume (!r_valid_i || (bursts != '0));

      // Descriptors that passed the job and alignment checks
      assume (entry_i.desc.job.n_rx != '0);
      assume (32'(entry_i.desc.job.n_rx) <= MaxRx);
      assume (entry_i.desc.job.n_layers != '0);
      assume (32'(entry_i.desc.job.n_layers) <= MaxLayers);
      assume (entry_i.desc.job.group_size != '0);
      assume (32'(entry_i.desc.job.group_size) <= MaxGroupSize);
      assume (entry_i.desc.h_addr[BeatShift-1:0] == '0);
      assume (entry_i.desc.y_addr[BeatShift-1:0] == '0);
    end
  end

  // PROPERTIES
  logic data_beat;
  logic slot_start;
  logic [SlotIdxW-1:0] start_slot;

  assign data_beat  = r_fire && !head_desc;
  assign start_slot = slot_of(start_ptr);
  assign slot_start = u_read.start || u_read.skip;

  always_comb begin
    if (rst_ni) begin
      // R is taken in every cycle after reset, and each data beat finds room
      r_never_held : assert (!u_read.alive_q || r_ready);
      buffer_no_overflow : assert (!buffer_write || (32'(occupancy) < BufferDepth));
      space_reserved : assert (32'(u_read.free_q) + 32'(occupancy) + 32'(owed) == BufferDepth);

      // Outstanding reads
      reads_outstanding : assert (rd_out == DmaOutW'(bursts));
      tags_outstanding : assert (u_read.tag_level == bursts);
      data_outstanding : assert (32'(u_read.data_bursts_q) == 32'(data_queued) + 32'(ar_data));

      // Beats reach the job of their burst
      route :
      assert (!r_fire || ((u_read.head_desc == head_desc) &&
          (head_desc || (u_read.head_slot == data_head.slot))));

      // After an error the rest of the job is taken and dropped, and its slot
      // starts a new job only once every burst of the old one is in
      abort_drop : assert (!(data_beat && aborted[data_head.slot]) || !buffer_write);
      abort_no_issue : assert (!u_read.issue || !aborted[u_read.slot_q]);
      restart_clean : assert (!slot_start || !slot_busy[start_slot]);

      // The next job's beats wait behind the current job's
      head_order :
      assert (!(u_pair.active_q && !u_pair.buffer_empty && !u_pair.head_ours) ||
          aborted[u_pair.slot_q] || !u_pair.more_halves);
    end
  end

  // INDUCTION INVARIANTS
  // A data burst or a buffered beat belongs to the last job started in its
  // slot. Its place counts the jobs started after that one, from 7 for the
  // oldest of the eight down to 0 for the newest.
  function automatic logic [SlotIdxW-1:0] place(logic [SlotIdxW-1:0] slot,
                                                logic [PtrW-1:0] next_start);
    return slot_of(next_start) - slot - 1'b1;
  endfunction

  function automatic logic [BeatW-1:0] job_beats(pra_dma_entry_t entry);
    logic [BeatW-1:0] beats;
    beats = BeatW'(entry.desc.job.n_layers) + BeatW'(entry.desc.job.group_size);
    return (rx_blocks(entry.desc.job.n_rx) == 2'd2) ? (beats << 2) : (beats << 1);
  endfunction

  logic stages_ok;
  logic table_ok;
  logic issue_ok;
  logic pair_ok;
  logic [JobSlots-1:0] beats_ok;
  logic [BufferDepth-1:0] buffer_ok;
  logic order_ok;
  logic [BufferDepth-1:0][SlotIdxW-1:0] entry_slot;
  logic [BufferDepth-1:0][BeatW-1:0] entry_index;
  logic [BufferDepth-1:0] entry_live;
  logic [SlotIdxW-1:0] last_slot;
  logic [JobSlots-1:0] slot_buffered;
  logic [PtrW-1:0] delivered;  // retire to deliver
  logic [PtrW-1:0] waiting;  // deliver to start
  logic [PtrW-1:0] filled;  // start to fill
  logic [PtrW-1:0] fetching;  // fill to alloc

  assign delivered = deliver_ptr - retire_ptr_q;
  assign waiting = start_ptr - deliver_ptr;
  assign filled = fill_ptr_q - start_ptr;
  assign fetching = alloc_ptr_q - fill_ptr_q;

  // Job stages and the reads that carry them. Every burst that is not a
  // descriptor read sits in the data queue, in the same order.
  logic [BurstIdxW:0] head_order_at;
  logic [BurstIdxW:0] next_order_at;

  assign head_order_at = data_head.order - burst_rd_q;
  assign next_order_at = data_next.order - burst_rd_q;

  always_comb begin
    stages_ok = 1'b1;
    stages_ok &= (32'(delivered) + 32'(waiting) + 32'(filled) + 32'(fetching) <= JobSlots);
    stages_ok &= (u_read.u_tag_fifo.head_q == burst_rd_q[BurstIdxW-1:0]);
    stages_ok &= (u_read.u_tag_fifo.tail_q == burst_wr_q[BurstIdxW-1:0]);
    stages_ok &= (u_read.u_tag_fifo.level_q == bursts);
    stages_ok &= (32'(bursts) <= Bursts);
    stages_ok &= (32'(u_read.data_bursts_q) <= MaxBursts);
    stages_ok &= (32'(data_queued) <= MaxBursts);
    stages_ok &= (!ar_valid || !u_read.ar_desc_q || (ar_len == '0));
    stages_ok &= (!ar_data || (32'(ar_len) < MaxBurstBeats));
    stages_ok &= ((bursts != '0) || (beat_q == '0));
    stages_ok &= ((bursts == '0) || (beat_q <= head_len));
    stages_ok &= (32'(fetching) + 32'(data_queued) ==
        32'(bursts) + 32'(ar_valid && u_read.ar_desc_q) + 32'(req_valid_q));
    if (data_queued != '0) begin
      stages_ok &= (head_order_at < bursts);
      stages_ok &= (!burst_desc_q[data_head.order[BurstIdxW-1:0]]);
      stages_ok &= (u_read.u_tag_fifo.data_q[data_head.order[BurstIdxW-1:0]].slot == data_head.slot);
      stages_ok &= (head_desc || (head_order_at == '0));
    end
    if (32'(data_queued) == 2) begin
      stages_ok &= (next_order_at < bursts);
      stages_ok &= (head_order_at < next_order_at);
      stages_ok &= (!burst_desc_q[data_next.order[BurstIdxW-1:0]]);
      stages_ok &= (u_read.u_tag_fifo.data_q[data_next.order[BurstIdxW-1:0]].slot == data_next.slot);
    end
    for (int i = 0; i < FifoDepth; i++) begin
      if (32'(BurstIdxW'(BurstIdxW'(i) - burst_rd_q[BurstIdxW-1:0])) < 32'(bursts)) begin
        stages_ok &= (u_read.u_tag_fifo.data_q[i].desc == burst_desc_q[i]);
        stages_ok &= (burst_desc_q[i] ||
            ((data_queued != '0) && (data_head.order[BurstIdxW-1:0] == BurstIdxW'(i))) ||
            ((32'(data_queued) == 2) && (data_next.order[BurstIdxW-1:0] == BurstIdxW'(i))));
      end
    end
  end

  // Descriptors of the jobs from deliver to fill passed the checks
  always_comb begin
    table_ok = 1'b1;
    for (int s = 0; s < JobSlots; s++) begin
      if (32'(SlotIdxW'(SlotIdxW'(s) - slot_of(deliver_ptr))) < 32'(waiting) + 32'(filled)) begin
        table_ok &= (table_q[s].desc.job.n_rx != '0);
        table_ok &= (32'(table_q[s].desc.job.n_rx) <= MaxRx);
        table_ok &= (table_q[s].desc.job.n_layers != '0);
        table_ok &= (32'(table_q[s].desc.job.n_layers) <= MaxLayers);
        table_ok &= (table_q[s].desc.job.group_size != '0);
        table_ok &= (32'(table_q[s].desc.job.group_size) <= MaxGroupSize);
      end
    end
  end

  // Issue state of the read unit
  logic [SlotIdxW-1:0] read_slot;
  logic [BeatW-1:0] sample_beats;

  assign read_slot = u_read.slot_q;
  assign sample_beats = (rx_blocks(
      table_q[read_slot].desc.job.n_rx
  ) == 2'd2) ? (BeatW'(table_q[read_slot].desc.job.group_size) << 2) :
      (BeatW'(table_q[read_slot].desc.job.group_size) << 1);

  always_comb begin
    issue_ok = 1'b1;
    if (u_read.active_q) begin
      issue_ok &= (read_slot == slot_of(start_ptr - 1'b1));
      issue_ok &= (runnable(table_q[read_slot]));
      issue_ok &= (u_read.remaining_q != '0);
      issue_ok &= (u_read.second_region_q || (BeatW'(u_read.sample_beats_q) == sample_beats));
    end
  end

  // Pairing state
  logic [SlotIdxW-1:0] pair_slot;

  assign pair_slot = u_pair.slot_q;

  always_comb begin
    pair_ok = 1'b1;
    if (u_pair.active_q) begin
      pair_ok &= (pair_slot == slot_of(deliver_ptr));
      pair_ok &= (waiting != '0);
      pair_ok &= (runnable(table_q[pair_slot]));
      pair_ok &= ((BeatW'(u_pair.total_beats_q) << 1) == job_beats(table_q[pair_slot]));
      pair_ok &= (32'(u_pair.halves_read_q) == 32'(u_pair.formed_q) * CoreHalves +
          32'(u_pair.low_valid_q) + 32'(u_pair.inflight_q));
      pair_ok &= (32'(u_pair.halves_read_q) <= 32'(u_pair.total_beats_q) * CoreHalves);
      pair_ok &= (!u_pair.inflight_q || (u_pair.inflight_high_q == u_pair.low_valid_q));
      pair_ok &= (!u_pair.out_valid_q || (u_pair.formed_q != '0));
      pair_ok &= (!u_pair.out_valid_q ||
          (u_pair.out_last_q == (u_pair.formed_q == u_pair.total_beats_q)));
    end else begin
      pair_ok &= (!u_pair.inflight_q && !u_pair.low_valid_q && !u_pair.out_valid_q);
    end
  end

  // Beats of each job. Beats written, beats owed and beats not yet issued add
  // up to the job's length, or to less once the job is aborted, and the
  // pairing unit reads no more than were written. A slot outside deliver to
  // start has none of these, except beats owed to an aborted job, which are
  // dropped.
  logic [JobSlots-1:0][BeatW-1:0] unissued;
  logic [JobSlots-1:0][BeatW-1:0] halves;
  logic [JobSlots-1:0][BeatW-1:0] expected;
  logic [JobSlots-1:0] in_window;

  always_comb begin
    for (int s = 0; s < JobSlots; s++) begin
      unissued[s] = '0;
      if (u_read.active_q && !aborted[s] && (read_slot == SlotIdxW'(s))) begin
        unissued[s] = BeatW'(u_read.remaining_q);
        if (!u_read.second_region_q) begin
          unissued[s] = unissued[s] + BeatW'(u_read.sample_beats_q);
        end
      end
      halves[s] = (u_pair.active_q && (pair_slot == SlotIdxW'(s))) ?
          BeatW'(u_pair.halves_read_q) : '0;
      expected[s] = runnable(table_q[s]) ? job_beats(table_q[s]) : '0;
      in_window[s] = 32'(SlotIdxW'(SlotIdxW'(s) - slot_of(deliver_ptr))) < 32'(waiting);
    end
  end

  always_comb begin
    logic [BeatW+1:0] present;
    beats_ok = '1;
    for (int s = 0; s < JobSlots; s++) begin
      present = (BeatW + 2)'(written_q[s]) + (BeatW + 2)'(slot_owed[s]) + (BeatW + 2)'(unissued[s]);
      if (in_window[s]) begin
        beats_ok[s] &= (halves[s] <= written_q[s]);
        beats_ok[s] &= (written_q[s] == halves[s]) || slot_buffered[s];
        if (aborted[s]) begin
          beats_ok[s] &= (present <= (BeatW + 2)'(expected[s]));
        end else begin
          beats_ok[s] &= (present == (BeatW + 2)'(expected[s]));
        end
      end else begin
        beats_ok[s] &= ((unissued[s] == '0) && (halves[s] == '0));
        beats_ok[s] &= (aborted[s] || (slot_owed[s] == '0));
      end
    end
  end

  // Beats in the buffer. They run in job order from the head, a job's beats
  // are consecutive with their indices in order, and the last one of a job
  // is the last beat written for it. A job whose beats are not all read has
  // at least one of them in the buffer.
  always_comb begin
    logic [BufferIdxW-1:0] position;
    last_slot = '0;
    slot_buffered = '0;
    for (int i = 0; i < BufferDepth; i++) begin
      position = u_pair.read_ptr_q[BufferIdxW-1:0] + BufferIdxW'(i);
      entry_live[i] = 32'(i) < 32'(occupancy);
      entry_slot[i] = u_pair.slot_tag_q[position];
      entry_index[i] = beat_index_q[position];
      if (entry_live[i]) begin
        last_slot = entry_slot[i];
        slot_buffered[entry_slot[i]] = 1'b1;
      end
    end
  end

  always_comb begin
    buffer_ok = '1;
    buffer_ok[0] &= (32'(occupancy) <= BufferDepth);
    for (int i = 0; i < BufferDepth; i++) begin
      if (entry_live[i]) begin
        buffer_ok[i] &= (32'(place(entry_slot[i], start_ptr)) < 32'(waiting));
        buffer_ok[i] &= (entry_index[i] < written_q[entry_slot[i]]);
        buffer_ok[i] &= (place(entry_slot[i], start_ptr) <= place(entry_slot[0], start_ptr));
        if ((i + 1 < BufferDepth) && entry_live[(i+1)%BufferDepth] &&
            (entry_slot[(i+1)%BufferDepth] == entry_slot[i])) begin
          buffer_ok[i] &= (entry_index[(i+1)%BufferDepth] == entry_index[i] + 1'b1);
        end else begin
          buffer_ok[i] &= (entry_index[i] + 1'b1 == written_q[entry_slot[i]]);
        end
        if ((i + 1 < BufferDepth) && entry_live[(i+1)%BufferDepth] &&
            (entry_slot[(i+1)%BufferDepth] != entry_slot[i])) begin
          buffer_ok[i] &= (place(
              entry_slot[(i+1)%BufferDepth], start_ptr
          ) < place(
              entry_slot[i], start_ptr
          ));
          buffer_ok[i] &= (entry_index[(i+1)%BufferDepth] == '0);
        end
      end
    end
    if (entry_live[0]) begin
      buffer_ok[0] &= (entry_index[0] == halves[entry_slot[0]]);
    end
  end

  // Order of the beats and bursts in flight, from older to newer jobs. A
  // descriptor read ahead of a data burst is for a job that cannot take the
  // burst's slot before the burst is in.
  logic [SlotIdxW-1:0] head_place;
  logic [SlotIdxW-1:0] next_place;
  logic [SlotIdxW-1:0] ar_place;

  assign head_place = place(data_head.slot, start_ptr);
  assign next_place = place(data_next.slot, start_ptr);
  assign ar_place   = place(u_read.ar_slot_q, start_ptr);

  always_comb begin
    order_ok = 1'b1;
    if (data_queued != '0) begin
      order_ok &= (!entry_live[0] || (head_place <= place(last_slot, start_ptr)));
      order_ok &= (32'(head_place) + 32'(head_order_at) + 32'(filled) < JobSlots);
    end
    if (32'(data_queued) == 2) begin
      order_ok &= (next_place <= head_place);
      order_ok &= (32'(next_place) + 32'(next_order_at) - 1 + 32'(filled) < JobSlots);
    end
    if (ar_data) begin
      order_ok &= (!entry_live[0] || (ar_place <= place(last_slot, start_ptr)));
      order_ok &= ((data_queued == '0) || (ar_place <= head_place));
      order_ok &= ((32'(data_queued) < 2) || (ar_place <= next_place));
      order_ok &= (32'(ar_place) + 32'(bursts) - 32'(data_queued) + 32'(filled) < JobSlots);
    end
    order_ok &= (!u_read.active_q || aborted[read_slot] ||
        (32'(fetching) + 32'(filled) < JobSlots));
  end

  // Each group of invariants is one assertion, so that a proof task can
  // check one group against all of them in the cycle before.
  always_comb begin
    if (rst_ni) begin
      inv_stages : assert (stages_ok);
      inv_table : assert (table_ok);
      inv_issue : assert (issue_ok);
      inv_pair : assert (pair_ok);
      inv_order : assert (order_ok);
    end
  end

  for (genvar s = 0; s < JobSlots; s++) begin : gen_slot
    always_comb begin
      if (rst_ni) begin
        inv_job_beats : assert (beats_ok[s]);
      end
    end
  end

  for (genvar i = 0; i < BufferDepth; i++) begin : gen_entry
    always_comb begin
      if (rst_ni) begin
        inv_buffer : assert (buffer_ok[i]);
      end
    end
  end

  // States the environment must reach
  always_comb begin
    if (rst_ni) begin
      cover (32'(occupancy) == BufferDepth);
      cover (32'(u_read.data_bursts_q) == MaxBursts);
      cover (data_beat && aborted[data_head.slot] && (owed > 1));
      cover (u_pair.abort_finish);
      cover (u_pair.finish && (deliver_ptr != '0));
      cover (32'(fetching) == JobSlots);
    end
  end

endmodule
