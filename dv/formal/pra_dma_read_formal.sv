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
  localparam int unsigned DescReads = 2;  // descriptor reads in flight
  localparam int unsigned Bursts = MaxBursts + DescReads;
  localparam int unsigned BurstIdxW = $clog2(Bursts);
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
  // when the descriptor beat returns, in R order as the fetch unit does.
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
      (32'(PtrW'(alloc_ptr_q - fill_ptr_q)) < DescReads) && (!req_valid_q || desc_req_ready);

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
  // Bursts are answered in AR order with exactly ARLEN + 1 beats.
  typedef struct packed {
    logic                desc;
    logic [SlotIdxW-1:0] slot;
    logic [1:0]          len;
  } burst_t;

  burst_t [Bursts-1:0] burst_q;
  logic [BurstIdxW:0] burst_wr_q;
  logic [BurstIdxW:0] burst_rd_q;
  logic [BurstIdxW:0] bursts;
  logic [1:0] beat_q;
  burst_t head;

  assign bursts = burst_wr_q - burst_rd_q;
  assign head   = burst_q[burst_rd_q[BurstIdxW-1:0]];
  assign r_last = (beat_q == head.len);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_wr_q <= '0;
      burst_rd_q <= '0;
      beat_q <= '0;
    end else begin
      if (ar_fire) begin
        burst_wr_q <= burst_wr_q + 1'b1;
      end
      if (r_fire) begin
        beat_q <= r_last ? '0 : beat_q + 1'b1;
        if (r_last) begin
          burst_rd_q <= burst_rd_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_fire) begin
      burst_q[burst_wr_q[BurstIdxW-1:0]] <= '{
          desc: u_read.ar_desc_q,
          slot: u_read.ar_slot_q,
          len: ar_len[1:0]
      };
    end
  end

  // Beats still owed to data bursts, counting the one waiting for ARREADY
  logic [ BeatW-1:0] owed;
  logic [Bursts-1:0] burst_live;

  always_comb begin
    owed = '0;
    for (int i = 0; i < Bursts; i++) begin
      burst_live[i] = (32'(BurstIdxW'(32'(i) - 32'(burst_rd_q[BurstIdxW-1:0]))) < 32'(bursts));
      if (burst_live[i] && !burst_q[i].desc) begin
        owed = owed + BeatW'(burst_q[i].len) + 1'b1;
      end
    end
    if ((bursts != '0) && !head.desc) begin
      owed = owed - BeatW'(beat_q);
    end
    if (ar_valid && !u_read.ar_desc_q) begin
      owed = owed + BeatW'(ar_len) + 1'b1;
    end
  end

  // Data bursts issued and not complete, in all and by slot
  logic [ BurstIdxW:0] data_live;
  logic [JobSlots-1:0] slot_busy;

  always_comb begin
    data_live = '0;
    slot_busy = '0;
    for (int i = 0; i < Bursts; i++) begin
      if (burst_live[i] && !burst_q[i].desc) begin
        data_live = data_live + 1'b1;
        slot_busy[burst_q[i].slot] = 1'b1;
      end
    end
    if (ar_valid && !u_read.ar_desc_q) begin
      data_live = data_live + 1'b1;
      slot_busy[u_read.ar_slot_q] = 1'b1;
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
      assume (entry_i.desc.h_addr[BeatShift-1:0] == '0);
      assume (entry_i.desc.y_addr[BeatShift-1:0] == '0);
    end
  end

  // PROPERTIES
  logic data_beat;
  logic slot_start;
  logic [SlotIdxW-1:0] start_slot;

  assign data_beat  = r_fire && !head.desc;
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
      tags_outstanding : assert (u_read.tag_wr_q - u_read.tag_rd_q == 5'(bursts));
      data_outstanding : assert (32'(u_read.data_bursts_q) == 32'(data_live));

      // Beats reach the job of their burst
      route :
      assert (!r_fire || ((u_read.head_desc == head.desc) &&
          (head.desc || (u_read.head_slot == head.slot))));

      // After an error the rest of the job is taken and dropped, and its slot
      // starts a new job only once every burst of the old one is in
      abort_drop : assert (!(data_beat && aborted[head.slot]) || !buffer_write);
      abort_no_issue : assert (!u_read.issue || !aborted[u_read.slot_q]);
      restart_clean : assert (!slot_start || !slot_busy[start_slot]);

      // The next job's beats wait behind the current job's
      head_order :
      assert (!(u_pair.active_q && !u_pair.buffer_empty && !u_pair.head_ours) ||
          aborted[u_pair.slot_q] || !u_pair.more_halves);
    end
  end

  // States the bounded run must reach
  always_comb begin
    if (rst_ni) begin
      cover (32'(occupancy) == BufferDepth);
      cover (32'(u_read.data_bursts_q) == MaxBursts);
      cover (data_beat && aborted[head.slot] && (owed > 1));
      cover (u_pair.abort_finish);
      cover (u_pair.finish && (deliver_ptr != '0));
    end
  end

  // SIMULATION FORM
`ifndef SYNTHESIS
  logic sva_off;
  assign sva_off = !rst_ni;

  space_reserved_sva :
  assert property (@(posedge clk_i) disable iff (sva_off)
      32'(u_read.free_q) + 32'(occupancy) + 32'(owed) == BufferDepth);

  restart_clean_sva :
  assert property (@(posedge clk_i) disable iff (sva_off) slot_start |-> !slot_busy[start_slot]);
`endif

endmodule
