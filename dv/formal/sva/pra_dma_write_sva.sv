// Checker of the DMA write path against its own record of the writes in flight.
module pra_dma_write_sva #(
    parameter int unsigned MaxWrites = 32,
    localparam int unsigned Slots = pra_dma_pkg::JobSlots,
    localparam int unsigned SlotIdxW = pra_dma_pkg::SlotIdxW,
    localparam int unsigned PtrW = pra_dma_pkg::PtrW,
    localparam int unsigned WriteIdxW = $clog2(MaxWrites),
    localparam int unsigned PendingW = $clog2(pra_pkg::MaxGroupSize + 1)
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              write_load_i,
    input logic                              status_load_i,
    input logic [SlotIdxW-1:0]               status_slot_i,
    input logic                              status_skip_i,
    input logic                              status_unaligned_i,
    input logic                              rec_write_i,
    input logic [SlotIdxW-1:0]               llr_slot_i,
    input logic                              b_fire_i,
    input logic                              head_status_i,
    input logic [SlotIdxW-1:0]               head_slot_i,
    input logic [ WriteIdxW:0]               b_wr_i,
    input logic [ WriteIdxW:0]               b_rd_i,
    input logic [   Slots-1:0][PendingW-1:0] pending_i,
    input logic                              retire_i,
    input logic [    PtrW-1:0]               retire_ptr_i
);

  typedef struct packed {
    logic                status;
    logic [SlotIdxW-1:0] slot;
  } write_t;

  logic sva_off;

  assign sva_off = !rst_ni;

  // WRITES IN FLIGHT
  // Every write by kind and slot in AW order, the LLR writes of each slot
  // still without a response, and the slots whose status word is issued.
  // The record holds twice the B queue, so an overrun shows as a count
  // mismatch.
  localparam int unsigned RecordDepth = 2 * MaxWrites;

  write_t write_q[RecordDepth];
  int unsigned issued_q;
  int unsigned answered_q;
  int llr_open_q[Slots];
  logic [Slots-1:0] status_sent_q;
  write_t head;

  assign head = write_q[answered_q%RecordDepth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= 0;
      answered_q <= 0;
      status_sent_q <= '0;
      for (int s = 0; s < Slots; s++) begin
        llr_open_q[s] <= 0;
      end
    end else begin
      issued_q   <= issued_q + 32'(write_load_i);
      answered_q <= answered_q + 32'(b_fire_i);
      for (int s = 0; s < Slots; s++) begin
        llr_open_q[s] <= llr_open_q[s]
            + 32'(rec_write_i && (32'(llr_slot_i) == s))
            - 32'(b_fire_i && !head.status && (32'(head.slot) == s));
      end
      if (status_load_i) begin
        status_sent_q[status_slot_i] <= 1'b1;
      end
      if (retire_i) begin
        status_sent_q[pra_dma_pkg::slot_of(retire_ptr_i)] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_load_i) begin
      write_q[issued_q%RecordDepth] <= '{
          status: status_load_i,
          slot: status_load_i ? status_slot_i : llr_slot_i
      };
    end
  end

  // ASSERTIONS
  status_after_llr_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      status_load_i |-> llr_open_q[status_slot_i] == 0)
  else
    $error(
        "pra_dma_write: status word of slot %0d with %0d LLR writes open",
        status_slot_i,
        llr_open_q[status_slot_i]
    );

  no_llr_after_status_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      rec_write_i |-> !status_sent_q[llr_slot_i])
  else $error("pra_dma_write: LLR write of slot %0d after its status word", llr_slot_i);

  for (genvar s = 0; s < Slots; s++) begin : gen_slot
    pending_exact_a :
    assert property (@(posedge clk_i) disable iff (sva_off) 32'(pending_i[s]) == llr_open_q[s])
    else
      $error(
          "pra_dma_write: slot %0d counts %0d LLR writes open, %0d in flight",
          s,
          pending_i[s],
          llr_open_q[s]
      );
  end

  b_in_order_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      b_fire_i |-> issued_q != answered_q && head_status_i == head.status &&
      head_slot_i == head.slot)
  else
    $error(
        "pra_dma_write: B taken for slot %0d, its write is for slot %0d", head_slot_i, head.slot
    );

  writes_in_flight_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      32'((WriteIdxW + 1)'(b_wr_i - b_rd_i)) == issued_q - answered_q)
  else
    $error(
        "pra_dma_write: B queue holds %0d, %0d writes in flight",
        (WriteIdxW + 1)'(b_wr_i - b_rd_i),
        issued_q - answered_q
    );

  status_waits_c :
  cover property (@(posedge clk_i) disable iff (sva_off)
      llr_open_q[status_slot_i] != 0 ##1 status_load_i);

  status_unaligned_skip_c :
  cover property (@(posedge clk_i) disable iff (sva_off) status_skip_i && status_unaligned_i);

endmodule
