// Checker of the DMA read path against its own record of the bursts in AR order.
module pra_dma_read_sva #(
    parameter int unsigned TagIdxW = 6,
    localparam int unsigned Slots = pra_dma_pkg::JobSlots,
    localparam int unsigned SlotIdxW = pra_dma_pkg::SlotIdxW,
    localparam int unsigned TagDepth = 1 << TagIdxW
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                ar_fire_i,
    input logic                ar_desc_i,
    input logic [SlotIdxW-1:0] ar_slot_i,
    input logic [         7:0] ar_len_i,
    input logic                r_fire_i,
    input logic                head_desc_i,
    input logic [SlotIdxW-1:0] head_slot_i,
    input logic [   TagIdxW:0] tag_level_i,
    input logic                issue_i,
    input logic [SlotIdxW-1:0] slot_i,
    input logic [   Slots-1:0] aborted_i
);

  typedef struct packed {
    logic                desc;
    logic [SlotIdxW-1:0] slot;
    logic [7:0]          len;
  } burst_t;

  logic sva_off;

  assign sva_off = !rst_ni;

  // BURSTS OWED
  // Every burst in AR order, answered with exactly ARLEN + 1 beats. The
  // record holds twice the tag FIFO, so an overrun of the FIFO shows as a
  // count mismatch and not as a wrapped record.
  localparam int unsigned RecordDepth = 2 * TagDepth;

  burst_t burst_q[RecordDepth];
  int unsigned burst_wr_q;
  int unsigned burst_rd_q;
  int unsigned beat_q;
  burst_t head;
  logic head_end;

  assign head = burst_q[burst_rd_q%RecordDepth];
  assign head_end = r_fire_i && (beat_q == 32'(head.len));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_wr_q <= 0;
      burst_rd_q <= 0;
      beat_q <= 0;
    end else begin
      if (ar_fire_i) begin
        burst_wr_q <= burst_wr_q + 1;
      end
      if (r_fire_i) begin
        beat_q <= head_end ? 0 : beat_q + 1;
      end
      if (head_end) begin
        burst_rd_q <= burst_rd_q + 1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_fire_i) begin
      burst_q[burst_wr_q%RecordDepth] <= '{desc: ar_desc_i, slot: ar_slot_i, len: ar_len_i};
    end
  end

  // ASSERTIONS
  tags_outstanding_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      32'(tag_level_i) == burst_wr_q - burst_rd_q)
  else $error("pra_dma_read: %0d tags held, %0d bursts owed", tag_level_i, burst_wr_q - burst_rd_q);

  beat_routed_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      r_fire_i |-> burst_wr_q != burst_rd_q && head_desc_i == head.desc &&
      (head.desc || head_slot_i == head.slot))
  else
    $error(
        "pra_dma_read: beat taken with descriptor flag %0b for slot %0d, its burst has %0b for slot %0d",
        head_desc_i,
        head_slot_i,
        head.desc,
        head.slot
    );

  no_issue_after_abort_a :
  assert property (@(posedge clk_i) disable iff (sva_off) issue_i |-> !aborted_i[slot_i])
  else $error("pra_dma_read: burst issued for aborted slot %0d", slot_i);

  mixed_bursts_c :
  cover property (@(posedge clk_i) disable iff (sva_off)
      r_fire_i && !head.desc ##1 r_fire_i && head.desc);

endmodule
