// LLR record and status word writes, B responses and descriptor retirement.
module pra_dma_write #(
    parameter type entry_t = pra_dma_pkg::pra_dma_entry_t,
    parameter type rec_t = pra_pkg::pra_llr_rec_t,
    parameter int unsigned RingPtrW = 16,
    parameter int unsigned MaxWrites = 32,  // without a B response, a power of two
    localparam int unsigned PtrW = pra_dma_pkg::PtrW,
    localparam int unsigned Slots = pra_dma_pkg::JobSlots
) (
    input  logic                                                               clk_i,
    input  logic                                                               rst_ni,
    // AW, W and B
    output logic                                                               aw_valid_o,
    output logic                [  pra_pkg::AxiAddrW-1:0]                      aw_addr_o,
    input  logic                                                               aw_ready_i,
    output logic                                                               w_valid_o,
    output logic                [  pra_pkg::AxiDataW-1:0]                      w_data_o,
    output logic                [pra_pkg::AxiDataW/8-1:0]                      w_strb_o,
    input  logic                                                               w_ready_i,
    output logic                                                               b_ready_o,
    input  logic                                                               b_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Bit 1 alone marks SLVERR and DECERR, and the record's ROB tag has no
    // use past the reorder buffer.
    input  logic                [                    1:0]                      b_resp_i,
    input  logic                                                               rec_valid_i,
    input  rec_t                                                               rec_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                               rec_ready_o,
    // Jobs
    input  entry_t              [              Slots-1:0]                      table_i,
    input  logic                [               PtrW-1:0]                      deliver_ptr_i,
    input  logic                [              Slots-1:0][pra_pkg::ReCntW-1:0] records_i,
    input  logic                [              Slots-1:0]                      aborted_i,
    input  logic                [           RingPtrW-1:0]                      ring_size_i,
    input  logic                                                               restart_i,
    output logic                [               PtrW-1:0]                      retire_ptr_o,
    output logic                [           RingPtrW-1:0]                      ring_head_o,
    output pra_pkg::pra_event_t                                                event_o
);

  import pra_pkg::*;
  import pra_dma_pkg::*;

  localparam int unsigned StrbW = AxiDataW / 8;
  localparam int unsigned WriteIdxW = $clog2(MaxWrites);
  localparam int unsigned PendingW = $clog2(MaxGroupSize + 1);
  localparam int unsigned StatusW = 32;

  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // WRITE REGISTER
  // AW and W of one write are loaded together and handed over
  // independently.
  logic aw_valid_q;
  logic w_valid_q;
  logic [AxiAddrW-1:0] aw_addr_q;
  logic [AxiDataW-1:0] w_data_q;
  logic [StrbW-1:0] w_strb_q;
  logic [WriteIdxW:0] b_wr_q;
  logic [WriteIdxW:0] b_rd_q;
  logic [WriteIdxW:0] writes_open;
  logic write_free;

  assign writes_open = b_wr_q - b_rd_q;
  assign write_free = alive_q && (!aw_valid_q || aw_ready_i) && (!w_valid_q || w_ready_i) &&
      (32'(writes_open) < MaxWrites);

  // LLR RECORDS
  logic [PtrW-1:0] llr_ptr_q;
  logic [ReIdxW-1:0] rec_index_q;
  logic [AxiAddrW-1:0] llr_addr;
  logic [SeqW-1:0] llr_seq;
  logic [SlotIdxW-1:0] llr_slot;
  logic [ReCntW-1:0] llr_expected;
  logic llr_job;
  logic llr_skip;
  logic rec_take;
  logic rec_write;
  logic rec_final;
  logic [Slots-1:0] llr_error_q;
  logic [Slots-1:0][PendingW-1:0] pending_q;
  logic [Slots-1:0][PendingW-1:0] ok_count_q;
  logic status_load;

  assign llr_slot = slot_of(llr_ptr_q);
  assign llr_addr = table_i[llr_slot].desc.llr_addr;
  assign llr_seq = table_i[llr_slot].desc.job.seq;
  assign llr_expected = records_i[llr_slot];
  assign llr_job = alive_q && (llr_ptr_q != deliver_ptr_i);
  assign llr_skip = llr_job && (llr_expected == '0);

  // The records of a job aborted on a read, and those left after an LLR
  // write error, are taken and dropped.
  logic rec_drop;

  assign rec_drop = aborted_i[llr_slot] || llr_error_q[llr_slot];
  assign rec_ready_o = llr_job && !llr_skip && (rec_drop || (write_free && !status_load));
  assign rec_take = rec_valid_i && rec_ready_o;
  assign rec_write = rec_take && !rec_drop;
  assign rec_final = rec_take && (ReCntW'(rec_index_q) == llr_expected - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      llr_ptr_q   <= '0;
      rec_index_q <= '0;
    end else begin
      if (llr_skip || rec_final) begin
        llr_ptr_q   <= llr_ptr_q + 1'b1;
        rec_index_q <= '0;
      end else if (rec_take) begin
        rec_index_q <= rec_index_q + 1'b1;
      end
    end
  end

  // STATUS WORDS
  // A descriptor whose own read failed has no status address, and one whose
  // STATUS_ADDR is not 64-byte aligned has no legal status write. Both are
  // skipped and retire once every descriptor ahead of them has retired, so
  // the head moves in ring order.
  logic [PtrW-1:0] status_ptr_q;
  logic [PtrW-1:0] retire_ptr_q;
  entry_t status_entry;
  logic [SlotIdxW-1:0] status_slot;
  logic status_job;
  logic status_none;
  logic status_skip;
  logic [StatusW-1:0] status_word;
  logic status_bus_error;

  assign status_slot = slot_of(status_ptr_q);
  assign status_entry = table_i[status_slot];
  assign status_job = alive_q && (status_ptr_q != llr_ptr_q) && (pending_q[status_slot] == '0);
  assign status_none = status_entry.read_error ||
      (status_entry.desc.status_addr[BeatShift-1:0] != '0);
  assign status_skip = status_job && status_none && (retire_ptr_q == status_ptr_q);
  assign status_load = status_job && !status_none && write_free;
  assign status_bus_error = aborted_i[status_slot] || llr_error_q[status_slot];

  always_comb begin
    status_word = '0;
    status_word[3:0] = status_entry.cause;
    status_word[4] = status_bus_error;
    status_word[8+:PendingW] = ok_count_q[status_slot];
    status_word[19:16] = status_entry.desc.job.seq;
    status_word[31] = 1'b1;
  end

  // LLR beat: LLR n in byte n, strobes on the record's bytes only
  logic [StrbW-1:0] rec_strb;

  always_comb begin
    for (int b = 0; b < StrbW; b++) begin
      rec_strb[b] = (32'(b) < 32'(rec_i.n_bits));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      w_valid_q  <= 1'b0;
      aw_addr_q  <= '0;
      w_strb_q   <= '0;
    end else begin
      if (aw_ready_i) begin
        aw_valid_q <= 1'b0;
      end
      if (w_ready_i) begin
        w_valid_q <= 1'b0;
      end
      if (status_load) begin
        aw_valid_q <= 1'b1;
        w_valid_q  <= 1'b1;
        aw_addr_q  <= status_entry.desc.status_addr;
        w_strb_q   <= StrbW'(4'hF);
      end else if (rec_write) begin
        aw_valid_q <= 1'b1;
        w_valid_q <= 1'b1;
        aw_addr_q <= llr_addr + {{(AxiAddrW - ReIdxW - BeatShift) {1'b0}},
                                                rec_index_q, {BeatShift{1'b0}}};
        w_strb_q <= rec_strb;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (status_load) begin
      w_data_q <= AxiDataW'(status_word);
    end else if (rec_write) begin
      w_data_q <= rec_i.llr;
    end
  end

  assign aw_valid_o = aw_valid_q;
  assign aw_addr_o  = aw_addr_q;
  assign w_valid_o  = w_valid_q;
  assign w_data_o   = w_data_q;
  assign w_strb_o   = w_strb_q;

  // B RESPONSES
  // B returns in AW order on the one ID.
  logic [MaxWrites-1:0] b_status_q;
  logic [MaxWrites-1:0][SlotIdxW-1:0] b_slot_q;
  logic write_load;
  logic b_fire;
  logic b_error;
  logic head_status;
  logic [SlotIdxW-1:0] head_slot;
  logic retire;

  assign write_load = status_load || rec_write;
  assign b_ready_o = alive_q;
  assign b_fire = b_valid_i && b_ready_o;
  assign b_error = b_resp_i[1];
  assign head_status = b_status_q[b_rd_q[WriteIdxW-1:0]];
  assign head_slot = b_slot_q[b_rd_q[WriteIdxW-1:0]];
  assign retire = (b_fire && head_status) || status_skip;

  always_ff @(posedge clk_i) begin
    if (write_load) begin
      b_status_q[b_wr_q[WriteIdxW-1:0]] <= status_load;
      b_slot_q[b_wr_q[WriteIdxW-1:0]]   <= status_load ? status_slot : llr_slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_wr_q <= '0;
      b_rd_q <= '0;
      status_ptr_q <= '0;
      retire_ptr_q <= '0;
      ring_head_o <= '0;
      llr_error_q <= '0;
      pending_q <= '0;
      ok_count_q <= '0;
    end else begin
      if (write_load) begin
        b_wr_q <= b_wr_q + 1'b1;
      end
      if (b_fire) begin
        b_rd_q <= b_rd_q + 1'b1;
      end
      if (status_load || status_skip) begin
        status_ptr_q <= status_ptr_q + 1'b1;
      end

      // Tallies of the LLR writes of each slot
      if (rec_write) begin
        pending_q[llr_slot] <= pending_q[llr_slot] + 1'b1;
      end
      if (b_fire && !head_status) begin
        if (rec_write && (llr_slot == head_slot)) begin
          pending_q[head_slot] <= pending_q[head_slot];
        end else begin
          pending_q[head_slot] <= pending_q[head_slot] - 1'b1;
        end
        if (b_error) begin
          llr_error_q[head_slot] <= 1'b1;
        end else begin
          ok_count_q[head_slot] <= ok_count_q[head_slot] + 1'b1;
        end
      end

      // Retirement frees the slot for the next fetch
      if (retire) begin
        retire_ptr_q <= retire_ptr_q + 1'b1;
        ring_head_o <= (ring_head_o + 1'b1 == ring_size_i) ? '0 : ring_head_o + 1'b1;
        llr_error_q[slot_of(retire_ptr_q)] <= 1'b0;
        ok_count_q[slot_of(retire_ptr_q)] <= '0;
      end
      if (restart_i) begin
        ring_head_o <= '0;
      end
    end
  end

  assign retire_ptr_o = retire_ptr_q;

  // EVENTS
  logic retire_error;
  logic [SlotIdxW-1:0] retire_slot;

  assign retire_slot = slot_of(retire_ptr_q);
  assign retire_error = (table_i[retire_slot].cause != '0) || table_i[retire_slot].read_error ||
      aborted_i[retire_slot] || llr_error_q[retire_slot];

  always_comb begin
    event_o = '0;
    event_o.desc_done = b_fire && head_status;
    event_o.desc_error = retire && retire_error;
    if (b_fire && b_error) begin
      event_o.bus_error = head_status || !(llr_error_q[head_slot] || aborted_i[head_slot]);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // A copy of the reset for disable iff, because Verilator reports rst_ni
  // there as a synchronous use of an asynchronous reset.
  logic sva_off;
  assign sva_off = !rst_ni;

  aw_held_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_addr_o
  ))
  else $error("pra_dma_write: AW changed while stalled");

  w_held_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_data_o
  ) && $stable(
      w_strb_o
  ))
  else $error("pra_dma_write: W changed while stalled");

  no_llr_write_after_read_error_a :
  assert property (@(posedge clk_i) disable iff (sva_off) rec_write |-> !aborted_i[llr_slot])
  else $error("pra_dma_write: LLR write of a job aborted on a read");

  status_after_llr_responses_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      status_load |-> (pending_q[status_slot] == '0) && (status_ptr_q != llr_ptr_q))
  else $error("pra_dma_write: status word before the LLR responses of its job");

  // The B queue itself shows which LLR writes of a slot still wait.
  logic sva_llr_open;

  always_comb begin
    sva_llr_open = 1'b0;
    for (int i = 0; i < MaxWrites; i++) begin
      if ((((WriteIdxW + 1)'(WriteIdxW'(WriteIdxW'(i) - b_rd_q[WriteIdxW-1:0])) < writes_open) ||
           (32'(writes_open) == MaxWrites)) && !b_status_q[i] && (b_slot_q[i] == status_slot)) begin
        sva_llr_open = 1'b1;
      end
    end
  end

  status_after_llr_b_a :
  assert property (@(posedge clk_i) disable iff (sva_off) status_load |-> !sva_llr_open)
  else $error("pra_dma_write: status word of slot %0d with LLR writes open", status_slot);

  // Strobes only on the lanes from the start address up
  logic [StrbW-1:0] sva_lanes_below;

  assign sva_lanes_below = (StrbW'(1) << aw_addr_o[BeatShift-1:0]) - 1'b1;

  w_strb_in_lanes_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      w_valid_o |-> ((w_strb_o & sva_lanes_below) == '0))
  else $error("pra_dma_write: WSTRB %h below the lane of address %h", w_strb_o, aw_addr_o);

  b_expected_a :
  assert property (@(posedge clk_i) disable iff (sva_off) b_valid_i |-> (b_wr_q != b_rd_q))
  else $error("pra_dma_write: B response without an outstanding write");

  writes_in_range_a :
  assert property (@(posedge clk_i) disable iff (sva_off) 32'(writes_open) <= MaxWrites)
  else $error("pra_dma_write: %0d writes outstanding", writes_open);

  b_never_stalled_a :
  assert property (@(posedge clk_i) disable iff (sva_off) alive_q |-> b_ready_o)
  else $error("pra_dma_write: BREADY low outside reset");

  record_in_order_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      rec_take |-> (rec_i.seq == llr_seq) && (rec_i.re == rec_index_q) &&
      (rec_i.last == rec_final))
  else $error("pra_dma_write: record seq %0d RE %0d out of order", rec_i.seq, rec_i.re);

  retire_in_order_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      b_fire && head_status |-> (head_slot == slot_of(
      retire_ptr_q
  )))
  else $error("pra_dma_write: status response out of ring order");

  one_retire_a :
  assert property (@(posedge clk_i) disable iff (sva_off) !(b_fire && head_status && status_skip))
  else $error("pra_dma_write: two retirements in one cycle");

  restart_without_retire_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      restart_i |-> !retire && !write_load && (writes_open == '0))
  else $error("pra_dma_write: restart met a retirement or a write");

  restart_clears_head_a :
  assert property (@(posedge clk_i) disable iff (sva_off) restart_i |=> (ring_head_o == '0))
  else $error("pra_dma_write: ring head %0d after a restart", ring_head_o);
`endif

endmodule
