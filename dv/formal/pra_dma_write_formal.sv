// Formal harness of the DMA LLR and status writes over eight job slots.
module pra_dma_write_formal (
    input logic                                              clk_i,
    input logic                                              rst_ni,
    input logic                                              aw_ready_i,
    input logic                                              w_ready_i,
    input logic                                              b_valid_i,
    input logic                        [                1:0] b_resp_i,
    input logic                                              rec_valid_i,
    input logic                                              deliver_i,
    input pra_dma_pkg::pra_dma_entry_t                       entry_i,
    input logic                        [pra_pkg::ReCntW-1:0] records_i,
    input logic                                              aborted_i
);

  import pra_pkg::*;
  import pra_dma_pkg::*;

  localparam int unsigned MaxWrites = 4;
  localparam int unsigned WriteIdxW = $clog2(MaxWrites);
  localparam int unsigned PendingW = $clog2(MaxGroupSize + 1);
  localparam int unsigned StrbW = AxiDataW / 8;

  // JOB MODEL
  // A job is delivered with its record count and abort flag, which hold
  // until it retires.
  logic [PtrW-1:0] deliver_ptr_q;
  pra_dma_entry_t [JobSlots-1:0] table_q;
  logic [JobSlots-1:0][ReCntW-1:0] records_q;
  logic [JobSlots-1:0] aborted_q;
  logic [PtrW-1:0] retire_ptr;
  logic deliver;

  assign deliver = deliver_i && (32'(PtrW'(deliver_ptr_q - retire_ptr)) < JobSlots);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deliver_ptr_q <= '0;
    end else if (deliver) begin
      deliver_ptr_q <= deliver_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (deliver) begin
      table_q[slot_of(deliver_ptr_q)]   <= entry_i;
      records_q[slot_of(deliver_ptr_q)] <= records_i;
      aborted_q[slot_of(deliver_ptr_q)] <= aborted_i;
    end
  end

  // DUT
  pra_llr_rec_t record;
  logic aw_valid;
  logic [AxiAddrW-1:0] aw_addr;
  logic w_valid;
  logic [StrbW-1:0] w_strb;
  logic b_ready;
  logic rec_ready;

  always_comb begin
    record = '0;
    record.seq = table_q[u_write.llr_slot].desc.job.seq;
    record.re = u_write.rec_index_q;
    record.last = u_write.rec_final;
  end

  pra_dma_write #(
      .MaxWrites(MaxWrites)
  ) u_write (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .aw_valid_o   (aw_valid),
      .aw_addr_o    (aw_addr),
      .aw_ready_i   (aw_ready_i),
      .w_valid_o    (w_valid),
      .w_data_o     (),
      .w_strb_o     (w_strb),
      .w_ready_i    (w_ready_i),
      .b_ready_o    (b_ready),
      .b_valid_i    (b_valid_i),
      .b_resp_i     (b_resp_i),
      .rec_valid_i  (rec_valid_i),
      .rec_i        (record),
      .rec_ready_o  (rec_ready),
      .table_i      (table_q),
      .deliver_ptr_i(deliver_ptr_q),
      .records_i    (records_q),
      .aborted_i    (aborted_q),
      .ring_size_i  ('0),
      .restart_i    (1'b0),
      .retire_ptr_o (retire_ptr),
      .ring_head_o  (),
      .event_o      ()
  );

  // MEMORY MODEL
  // B returns in order, once both AW and W of a write are taken.
  logic [WriteIdxW:0] aw_count_q;
  logic [WriteIdxW:0] w_count_q;
  logic [WriteIdxW:0] b_count_q;
  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign aw_fire = aw_valid && aw_ready_i;
  assign w_fire  = w_valid && w_ready_i;
  assign b_fire  = b_valid_i && b_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count_q <= '0;
      w_count_q  <= '0;
      b_count_q  <= '0;
    end else begin
      aw_count_q <= aw_count_q + (WriteIdxW + 1)'(aw_fire);
      w_count_q  <= w_count_q + (WriteIdxW + 1)'(w_fire);
      b_count_q  <= b_count_q + (WriteIdxW + 1)'(b_fire);
    end
  end

  // GHOST STATE
  // Writes in flight by kind and slot, LLR writes of each slot still without
  // a response, and the slots whose status write has been issued
  logic [MaxWrites-1:0] kind_status_q;
  logic [MaxWrites-1:0][SlotIdxW-1:0] kind_slot_q;
  logic [WriteIdxW:0] issued_q;
  logic [JobSlots-1:0][PendingW-1:0] llr_open_q;
  logic [JobSlots-1:0] status_sent_q;
  logic head_status;
  logic [SlotIdxW-1:0] head_slot;

  assign head_status = kind_status_q[b_count_q[WriteIdxW-1:0]];
  assign head_slot   = kind_slot_q[b_count_q[WriteIdxW-1:0]];

  always_ff @(posedge clk_i) begin
    if (u_write.write_load) begin
      kind_status_q[issued_q[WriteIdxW-1:0]] <= u_write.status_load;
      kind_slot_q[issued_q[WriteIdxW-1:0]] <=
          u_write.status_load ? u_write.status_slot : u_write.llr_slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      llr_open_q <= '0;
      status_sent_q <= '0;
    end else begin
      issued_q <= issued_q + (WriteIdxW + 1)'(u_write.write_load);
      for (int s = 0; s < JobSlots; s++) begin
        llr_open_q[s] <= llr_open_q[s]
            + PendingW'(u_write.rec_write && (u_write.llr_slot == SlotIdxW'(s)))
            - PendingW'(b_fire && !head_status && (head_slot == SlotIdxW'(s)));
      end
      if (u_write.status_load) begin
        status_sent_q[u_write.status_slot] <= 1'b1;
      end
      if (u_write.retire) begin
        status_sent_q[slot_of(retire_ptr)] <= 1'b0;
      end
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
      assume (!b_valid_i || ((aw_count_q != b_count_q) && (w_count_q != b_count_q)));

      // A job that read nothing has no records and no abort, and one whose
      // descriptor read failed has no status word either.
      assume (runnable(entry_i) || ((records_i == '0) && !aborted_i));
      assume (32'(records_i) <= MaxGroupSize);

      // The fetch refuses a misaligned LLR_ADDR with cause 11. STATUS_ADDR
      // stays free, so runnable and refused jobs both reach the skip of a
      // misaligned one.
      assume (!runnable(entry_i) || (entry_i.desc.llr_addr[BeatShift-1:0] == '0));
    end
  end

  // PROPERTIES
  logic [StrbW-1:0] lanes_below;

  assign lanes_below = (StrbW'(1) << aw_addr[BeatShift-1:0]) - 1'b1;

  always_comb begin
    if (rst_ni) begin
      // No write strobe below the lane of its address
      w_strb_in_lanes : assert (!w_valid || ((w_strb & lanes_below) == '0));

      // The status word of a job follows every response of its LLR writes
      status_after_llr : assert (!u_write.status_load || (llr_open_q[u_write.status_slot] == '0));
      no_llr_after_status : assert (!u_write.rec_write || !status_sent_q[u_write.llr_slot]);
      pending_exact : assert (u_write.pending_q == llr_open_q);

      // Responses match the writes in flight
      b_in_order :
      assert (!b_fire || ((u_write.head_status == head_status) &&
          (u_write.head_slot == head_slot)));
      writes_in_flight : assert (u_write.b_wr_q - u_write.b_rd_q == issued_q - b_count_q);
      b_ready_always : assert (!u_write.alive_q || b_ready);
    end
  end

  // INDUCTION INVARIANTS
  // Place of a slot's job behind the retire pointer
  function automatic logic [PtrW-1:0] offset(logic [SlotIdxW-1:0] slot);
    logic [SlotIdxW-1:0] distance;
    distance = slot - slot_of(retire_ptr);
    return PtrW'(distance);
  endfunction

  logic [PtrW-1:0] status_ptr;
  logic [PtrW-1:0] llr_ptr;
  logic [MaxWrites-1:0] live;

  assign status_ptr = u_write.status_ptr_q;
  assign llr_ptr = u_write.llr_ptr_q;

  always_comb begin
    for (int i = 0; i < MaxWrites; i++) begin
      live[i] = ((WriteIdxW + 1)'(WriteIdxW'(WriteIdxW'(i) - b_count_q[WriteIdxW-1:0])) <
                 (WriteIdxW + 1)'(issued_q - b_count_q)) ||
          ((WriteIdxW + 1)'(issued_q - b_count_q) == (WriteIdxW + 1)'(MaxWrites));
    end
  end

  always_comb begin
    if (rst_ni) begin
      // The unit's B queue is the harness queue
      assert (u_write.b_wr_q == issued_q);
      assert (u_write.b_rd_q == b_count_q);
      assert (32'((WriteIdxW + 1)'(issued_q - b_count_q)) <= MaxWrites);
      assert ((WriteIdxW + 1)'(issued_q - aw_count_q) == (WriteIdxW + 1)'(aw_valid));
      assert ((WriteIdxW + 1)'(issued_q - w_count_q) == (WriteIdxW + 1)'(w_valid));
      assert ((WriteIdxW + 1)'(aw_count_q - b_count_q) <= (WriteIdxW + 1)'(issued_q - b_count_q));
      assert ((WriteIdxW + 1)'(w_count_q - b_count_q) <= (WriteIdxW + 1)'(issued_q - b_count_q));
      for (int i = 0; i < MaxWrites; i++) begin
        if (live[i]) begin
          assert (u_write.b_status_q[i] == kind_status_q[i]);
          assert (u_write.b_slot_q[i] == kind_slot_q[i]);
        end
      end

      // One status write in flight for each job between retire and status
      assert ($countones(live & kind_status_q) == 32'(PtrW'(status_ptr - retire_ptr)));

      // Stage pointers in order, retire <= status <= LLR <= deliver
      assert (32'(PtrW'(deliver_ptr_q - retire_ptr)) <= JobSlots);
      assert (PtrW'(llr_ptr - retire_ptr) <= PtrW'(deliver_ptr_q - retire_ptr));
      assert (PtrW'(status_ptr - retire_ptr) <= PtrW'(llr_ptr - retire_ptr));
      for (int s = 0; s < JobSlots; s++) begin
        assert (!status_sent_q[s] || (offset(SlotIdxW'(s)) < PtrW'(status_ptr - retire_ptr)));
      end

      // Every job in flight with records has an aligned LLR_ADDR
      for (int s = 0; s < JobSlots; s++) begin
        if (offset(SlotIdxW'(s)) < PtrW'(deliver_ptr_q - retire_ptr)) begin
          assert ((records_q[s] == '0) || (table_q[s].desc.llr_addr[BeatShift-1:0] == '0));
        end
      end
    end
  end

endmodule
