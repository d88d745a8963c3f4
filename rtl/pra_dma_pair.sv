// Read buffer and pairing of 512-bit memory beats into framer beats.
module pra_dma_pair #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullLookasideCfg,
    parameter type entry_t = pra_dma_pkg::pra_dma_entry_t,
    parameter type jobq_view_t = pra_pkg::pra_jobq_view_t,
    localparam int unsigned PtrW = pra_dma_pkg::PtrW,
    localparam int unsigned Slots = pra_dma_pkg::JobSlots,
    localparam int unsigned SlotIdxW = pra_dma_pkg::SlotIdxW
) (
    input  logic                                                                 clk_i,
    input  logic                                                                 rst_ni,
    // Read buffer
    input  logic                                                                 buffer_write_i,
    input  logic                 [   pra_pkg::AxiDataW-1:0]                      buffer_data_i,
    input  logic                 [            SlotIdxW-1:0]                      buffer_slot_i,
    output logic                                                                 buffer_release_o,
    // Jobs
    input  entry_t               [               Slots-1:0]                      table_i,
    input  logic                 [                PtrW-1:0]                      start_ptr_i,
    input  logic                 [               Slots-1:0]                      aborted_i,
    output logic                 [                PtrW-1:0]                      deliver_ptr_o,
    output logic                 [               Slots-1:0][pra_pkg::ReCntW-1:0] records_o,
    // Framer
    output logic                                                                 beat_valid_o,
    input  logic                                                                 beat_ready_i,
    output logic                                                                 beat_start_o,
    output logic                 [       pra_pkg::SeqW-1:0]                      beat_seq_o,
    output logic                                                                 beat_last_o,
    output pra_pkg::pra_cplx16_t [pra_pkg::StreamLanes-1:0]                      beat_data_o,
    output logic                                                                 abort_o,
    output jobq_view_t                                                           jobq_view_o
);

  import pra_pkg::*;
  import pra_dma_pkg::*;

  localparam int unsigned BufferDepth = Cfg.axi_max_bursts * MaxBurstBeats;
  localparam int unsigned BufferIdxW = $clog2(BufferDepth);
  localparam int unsigned CoreBeatW = $clog2((MaxLayers + MaxGroupSize) * MaxRx / StreamLanes + 1);
  localparam int unsigned HalfW = CoreBeatW + 1;

  // READ BUFFER
  // Beats are written in R order and read in the same order. Only the slot
  // tags sit in flops, so the head's job is known before the RAM read.
  logic [BufferIdxW:0] write_ptr_q;
  logic [BufferIdxW:0] read_ptr_q;
  logic [BufferDepth-1:0][SlotIdxW-1:0] slot_tag_q;
  logic [AxiDataW-1:0] read_data;
  logic pop;
  logic buffer_empty;
  logic [SlotIdxW-1:0] head_slot;

  assign buffer_empty = (write_ptr_q == read_ptr_q);
  assign head_slot = slot_tag_q[read_ptr_q[BufferIdxW-1:0]];

  pra_ram_1r1w #(
      .Depth (BufferDepth),
      .data_t(logic [AxiDataW-1:0])
  ) u_buffer (
      .clk_i(clk_i),
      .we_i(buffer_write_i),
      .waddr_i(write_ptr_q[BufferIdxW-1:0]),
      .wdata_i(buffer_data_i),
      .re_i(pop),
      .raddr_i(read_ptr_q[BufferIdxW-1:0]),
      .rdata_o(read_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else begin
      if (buffer_write_i) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (buffer_write_i) begin
      slot_tag_q[write_ptr_q[BufferIdxW-1:0]] <= buffer_slot_i;
    end
  end

  assign buffer_release_o = pop;

  // JOB
  logic [PtrW-1:0] deliver_ptr_q;
  entry_t next_entry;
  logic job_waiting;
  logic active_q;
  pra_job_t job_q;
  logic [SlotIdxW-1:0] slot_q;
  logic [AntBlockW:0] blocks_q;
  logic [CoreBeatW-1:0] channel_beats_q;
  logic [CoreBeatW-1:0] total_beats_q;
  logic [AntBlockW:0] next_blocks;

  assign next_entry  = table_i[slot_of(deliver_ptr_q)];
  assign job_waiting = (deliver_ptr_q != start_ptr_i) && !active_q;
  assign next_blocks = rx_blocks(next_entry.desc.job.n_rx);

  // HALF-BEAT PIPELINE
  // A RAM read returns one cycle later. A high half is read only when the
  // output register will be free for the pair it completes.
  logic [HalfW-1:0] halves_read_q;
  logic inflight_q;
  logic inflight_high_q;
  logic low_valid_q;
  logic [AxiDataW-1:0] low_data_q;
  logic out_valid_q;
  logic [RxDataW-1:0] out_data_q;
  logic out_first_q;
  logic out_last_q;
  logic [CoreBeatW-1:0] formed_q;
  logic next_high;
  logic take;
  logic more_halves;
  logic head_ours;

  assign take = out_valid_q && beat_ready_i;
  assign next_high = halves_read_q[0];
  assign more_halves = (32'(halves_read_q) < 32'(total_beats_q) * CoreHalves);
  assign head_ours = !buffer_empty && (head_slot == slot_q);
  assign pop = active_q && head_ours && more_halves && (!next_high || !out_valid_q || take);

  // DELIVERY COUNT
  // Complete REs are counted as the framer counts them, at each taken beat.
  logic [CoreBeatW-1:0] taken_q;
  logic [AntBlockW:0] block_q;
  logic [ReCntW-1:0] re_done_q;
  logic started_q;
  logic finish;
  logic abort_finish;
  logic abort_q;
  logic [Slots-1:0][ReCntW-1:0] records_q;

  assign finish = take && out_last_q;
  assign abort_finish = active_q && aborted_i[slot_q] && !head_ours && !inflight_q && !out_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deliver_ptr_q <= '0;
      active_q <= 1'b0;
      slot_q <= '0;
      blocks_q <= '0;
      channel_beats_q <= '0;
      total_beats_q <= '0;
      halves_read_q <= '0;
      inflight_q <= 1'b0;
      inflight_high_q <= 1'b0;
      low_valid_q <= 1'b0;
      out_valid_q <= 1'b0;
      out_first_q <= 1'b0;
      out_last_q <= 1'b0;
      formed_q <= '0;
      taken_q <= '0;
      block_q <= '0;
      re_done_q <= '0;
      started_q <= 1'b0;
      abort_q <= 1'b0;
      records_q <= '0;
    end else begin
      // Job start, or a descriptor that reads nothing
      if (job_waiting) begin
        if (runnable(next_entry)) begin
          active_q <= 1'b1;
          slot_q <= slot_of(deliver_ptr_q);
          blocks_q <= next_blocks;
          channel_beats_q <= CoreBeatW'(next_entry.desc.job.n_layers * next_blocks);
          total_beats_q <= CoreBeatW'((CoreBeatW'(next_entry.desc.job.n_layers) +
                                       CoreBeatW'(next_entry.desc.job.group_size)) * next_blocks);
          halves_read_q <= '0;
          formed_q <= '0;
          taken_q <= '0;
          block_q <= '0;
          re_done_q <= '0;
          started_q <= 1'b0;
        end else begin
          records_q[slot_of(deliver_ptr_q)] <= '0;
          deliver_ptr_q <= deliver_ptr_q + 1'b1;
        end
      end

      // Buffer reads
      inflight_q <= pop;
      inflight_high_q <= next_high;
      if (pop) begin
        halves_read_q <= halves_read_q + 1'b1;
      end

      // Pairing
      if (take) begin
        out_valid_q <= 1'b0;
      end
      if (inflight_q && !inflight_high_q) begin
        low_valid_q <= 1'b1;
      end
      if (inflight_q && inflight_high_q) begin
        low_valid_q <= 1'b0;
        out_valid_q <= 1'b1;
        out_first_q <= (formed_q == '0);
        out_last_q <= (formed_q == total_beats_q - 1'b1);
        formed_q <= formed_q + 1'b1;
      end

      // Beats taken by the framer
      if (take) begin
        taken_q <= taken_q + 1'b1;
        if (out_first_q) begin
          started_q <= 1'b1;
        end
        if (taken_q >= channel_beats_q) begin
          if (block_q == blocks_q - 1'b1) begin
            block_q   <= '0;
            re_done_q <= re_done_q + 1'b1;
          end else begin
            block_q <= block_q + 1'b1;
          end
        end
      end

      // Job end. The framer closes a started group on the abort, which is
      // held until the next group starts because the framer ignores it
      // between groups.
      if (finish) begin
        active_q <= 1'b0;
        records_q[slot_q] <= job_q.group_size;
        deliver_ptr_q <= deliver_ptr_q + 1'b1;
      end else if (abort_finish) begin
        active_q <= 1'b0;
        low_valid_q <= 1'b0;
        records_q[slot_q] <= re_done_q;
        deliver_ptr_q <= deliver_ptr_q + 1'b1;
        if (started_q) begin
          abort_q <= 1'b1;
        end
      end
      if (take && out_first_q) begin
        abort_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_waiting && runnable(next_entry)) begin
      job_q <= next_entry.desc.job;
    end
    if (inflight_q && !inflight_high_q) begin
      low_data_q <= read_data;
    end
    if (inflight_q && inflight_high_q) begin
      out_data_q <= {read_data, low_data_q};
    end
  end

  assign deliver_ptr_o = deliver_ptr_q;
  assign records_o = records_q;

  // FRAMER SIDE
  // The framer sees a queue of one job, which it pops with the start beat.
  assign beat_valid_o = out_valid_q;
  assign beat_start_o = out_first_q;
  assign beat_seq_o = job_q.seq;
  assign beat_last_o = out_last_q;
  assign beat_data_o = out_data_q;
  assign abort_o = abort_q;

  always_comb begin
    jobq_view_o = '0;
    jobq_view_o.valid[0] = active_q && !started_q;
    jobq_view_o.job[0] = job_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // A copy of the reset for disable iff, because Verilator reports rst_ni
  // there as a synchronous use of an asynchronous reset.
  logic sva_off;
  assign sva_off = !rst_ni;

  beat_held_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(
      beat_data_o
  ) && $stable(
      beat_start_o
  ) && $stable(
      beat_last_o
  ))
  else $error("pra_dma_pair: beat changed while stalled");

  buffer_no_overflow_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      buffer_write_i |-> 32'((BufferIdxW + 1)'(write_ptr_q - read_ptr_q)) < BufferDepth)
  else $error("pra_dma_pair: read buffer overflow");

  pair_has_room_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      inflight_q && inflight_high_q |-> !out_valid_q || take)
  else $error("pra_dma_pair: high half with the output register full");

  halves_in_order_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      inflight_q |-> (inflight_high_q == low_valid_q))
  else $error("pra_dma_pair: half beat out of order");

  foreign_head_only_after_abort_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      active_q && !buffer_empty && !head_ours |-> aborted_i[slot_q] || more_halves == 1'b0)
  else $error("pra_dma_pair: next job's beat ahead of the current job's");

  records_in_range_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      active_q |-> (re_done_q <= job_q.group_size))
  else $error("pra_dma_pair: %0d REs counted", re_done_q);

  abort_only_between_groups_a :
  assert property (@(posedge clk_i) disable iff (sva_off) abort_q |-> !(take && !out_first_q))
  else $error("pra_dma_pair: beat taken while the abort is held");

  // Half-beat pipeline
  halves_counted_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      active_q |-> (32'(halves_read_q) == 32'(formed_q) * CoreHalves + 32'(low_valid_q) +
      32'(inflight_q)) && (32'(halves_read_q) <= 32'(total_beats_q) * CoreHalves))
  else $error("pra_dma_pair: %0d halves read for %0d beats formed", halves_read_q, formed_q);

  idle_pipeline_empty_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      !active_q |-> !inflight_q && !low_valid_q && !out_valid_q)
  else $error("pra_dma_pair: half beat left between jobs");

  last_flag_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      out_valid_q |-> (formed_q != '0) && (out_last_q == (formed_q == total_beats_q)))
  else $error("pra_dma_pair: last flag wrong at beat %0d of %0d", formed_q, total_beats_q);

  entry_t sva_entry;
  logic [AntBlockW:0] sva_entry_blocks;
  logic [CoreBeatW-1:0] sva_entry_beats;
  logic sva_entry_runnable;
  logic [SlotIdxW-1:0] sva_deliver_slot;

  assign sva_entry = table_i[slot_q];
  assign sva_entry_blocks = rx_blocks(sva_entry.desc.job.n_rx);
  assign sva_entry_beats = CoreBeatW'((CoreBeatW'(sva_entry.desc.job.n_layers) +
                                       CoreBeatW'(sva_entry.desc.job.group_size)) *
                                      sva_entry_blocks);
  assign sva_entry_runnable = runnable(sva_entry);
  assign sva_deliver_slot = slot_of(deliver_ptr_q);

  job_from_table_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      active_q |-> (slot_q == sva_deliver_slot) && (deliver_ptr_q != start_ptr_i) &&
      sva_entry_runnable && (total_beats_q == sva_entry_beats))
  else $error("pra_dma_pair: job state does not match slot %0d", slot_q);

  // Beats written per slot since its job started, and the index within its
  // job of every buffered beat. The count of the slot that starts next is
  // held at zero while that slot is free, because its old job writes no more
  // beats. Once all eight jobs have started, the slot at the start pointer is
  // the one being delivered, so its count is kept.
  logic [Slots-1:0][HalfW-1:0] sva_written_q;
  logic [BufferDepth-1:0][HalfW-1:0] sva_index_q;
  logic [PtrW-1:0] sva_waiting;

  assign sva_waiting = start_ptr_i - deliver_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_written_q <= '0;
    end else begin
      if (32'(sva_waiting) < Slots) begin
        sva_written_q[slot_of(start_ptr_i)] <= '0;
      end
      if (buffer_write_i) begin
        sva_written_q[buffer_slot_i] <= sva_written_q[buffer_slot_i] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (buffer_write_i) begin
      sva_index_q[write_ptr_q[BufferIdxW-1:0]] <= sva_written_q[buffer_slot_i];
    end
  end

  // Buffered beats belong to the jobs from deliver to start and run from
  // older to newer jobs. A job's beats are consecutive with their indices in
  // order, and its last one is the last beat written for it. A job whose
  // beats are not all read has one of them in the buffer.
  function automatic logic [SlotIdxW-1:0] sva_place(logic [SlotIdxW-1:0] slot,
                                                    logic [PtrW-1:0] start_ptr);
    return slot_of(start_ptr) - slot - 1'b1;
  endfunction

  logic [BufferIdxW:0] sva_occupancy;
  logic [Slots-1:0][HalfW-1:0] sva_read;
  logic [Slots-1:0] sva_buffered;
  logic [SlotIdxW-1:0] sva_last_slot;  // slot of the newest buffered beat
  logic sva_order_ok;
  logic sva_runs_ok;

  assign sva_occupancy = write_ptr_q - read_ptr_q;

  always_comb begin
    logic [BufferIdxW-1:0] index;
    logic [BufferIdxW-1:0] next;
    logic [  SlotIdxW-1:0] slot;
    sva_order_ok  = 32'(sva_occupancy) <= BufferDepth;
    sva_runs_ok   = 1'b1;
    sva_buffered  = '0;
    sva_last_slot = '0;
    for (int s = 0; s < Slots; s++) begin
      sva_read[s] = (active_q && (slot_q == SlotIdxW'(s))) ? halves_read_q : '0;
    end
    for (int i = 0; i < BufferDepth; i++) begin
      index = read_ptr_q[BufferIdxW-1:0] + BufferIdxW'(i);
      next  = index + 1'b1;
      slot  = slot_tag_q[index];
      if (32'(i) < 32'(sva_occupancy)) begin
        sva_buffered[slot] = 1'b1;
        sva_last_slot = slot;
        sva_runs_ok &= (sva_index_q[index] < sva_written_q[slot]);
        if ((32'(sva_place(
                slot, start_ptr_i
            )) >= 32'(sva_waiting)) || (sva_place(
                slot, start_ptr_i
            ) > sva_place(
                head_slot, start_ptr_i
            ))) begin
          sva_order_ok = 1'b0;
        end
        if ((32'(i) + 1 < 32'(sva_occupancy)) && (slot_tag_q[next] == slot)) begin
          sva_runs_ok &= (sva_index_q[next] == sva_index_q[index] + 1'b1);
        end else begin
          sva_runs_ok &= (sva_index_q[index] + 1'b1 == sva_written_q[slot]);
        end
        if ((32'(i) + 1 < 32'(sva_occupancy)) && (slot_tag_q[next] != slot)) begin
          sva_order_ok &= (sva_place(slot_tag_q[next], start_ptr_i) < sva_place(slot, start_ptr_i));
          sva_runs_ok &= (sva_index_q[next] == '0);
        end
      end
    end
    if (!buffer_empty) begin
      sva_runs_ok &= (sva_index_q[read_ptr_q[BufferIdxW-1:0]] == sva_read[head_slot]);
    end
    for (int s = 0; s < Slots; s++) begin
      if (32'(SlotIdxW'(SlotIdxW'(s) - slot_of(deliver_ptr_q))) < 32'(sva_waiting)) begin
        sva_runs_ok &= (sva_read[s] <= sva_written_q[s]);
        sva_runs_ok &= (sva_written_q[s] == sva_read[s]) || sva_buffered[s];
      end
    end
  end

  buffer_in_job_order_a :
  assert property (@(posedge clk_i) disable iff (sva_off) sva_order_ok)
  else $error("pra_dma_pair: buffered beats out of job order");

  buffer_runs_a :
  assert property (@(posedge clk_i) disable iff (sva_off) sva_runs_ok)
  else $error("pra_dma_pair: buffered beats do not match the beats written");
`endif

endmodule
