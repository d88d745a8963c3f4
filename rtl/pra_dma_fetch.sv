// Descriptor ring walk, descriptor fetch and descriptor check.
module pra_dma_fetch #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullLookasideCfg,
    parameter type entry_t = pra_dma_pkg::pra_dma_entry_t,
    parameter int unsigned RingPtrW = 16,
    localparam int unsigned PtrW = pra_dma_pkg::PtrW,
    localparam int unsigned Slots = pra_dma_pkg::JobSlots
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                [pra_pkg::AxiAddrW-1:0] ring_base_i,
    input  logic                [         RingPtrW-1:0] ring_size_i,
    input  logic                [         RingPtrW-1:0] ring_tail_i,
    input  logic                                        ring_enable_i,
    input  logic                                        restart_i,
    output logic                                        desc_req_valid_o,
    output logic                [pra_pkg::AxiAddrW-1:0] desc_req_addr_o,
    input  logic                                        desc_req_ready_i,
    input  logic                                        desc_beat_valid_i,
    input  logic                [pra_pkg::AxiDataW-1:0] desc_beat_i,
    input  logic                                        desc_beat_error_i,
    input  logic                [             PtrW-1:0] retire_ptr_i,
    output logic                [             PtrW-1:0] fill_ptr_o,
    output logic                                        drained_o,
    output entry_t              [            Slots-1:0] table_o,
    output pra_pkg::pra_event_t                         event_o
);

  import pra_pkg::*;
  import pra_dma_pkg::*;

  localparam int unsigned QamCodeW = 3;

  // RING WALK
  // Each fetch takes a slot at once, so a descriptor beat always finds its
  // slot and R is never held.
  logic alive_q;
  logic [RingPtrW-1:0] fetch_index_q;
  logic [RingPtrW-1:0] next_index;
  logic [PtrW-1:0] alloc_ptr_q;
  logic [PtrW-1:0] fill_ptr_q;
  logic [PtrW-1:0] slots_used;
  logic [Slots-1:0][SeqW-1:0] seq_q;
  logic req_valid_q;
  logic [AxiAddrW-1:0] req_addr_q;
  logic load;

  assign slots_used = alloc_ptr_q - retire_ptr_i;
  assign next_index = (fetch_index_q + 1'b1 == ring_size_i) ? '0 : fetch_index_q + 1'b1;
  assign load = alive_q && ring_enable_i && (fetch_index_q != ring_tail_i) &&
      (32'(slots_used) < Slots) && (!req_valid_q || desc_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
      fetch_index_q <= '0;
      alloc_ptr_q <= '0;
      req_valid_q <= 1'b0;
      req_addr_q <= '0;
      seq_q <= '0;
    end else begin
      alive_q <= 1'b1;
      if (desc_req_ready_i) begin
        req_valid_q <= 1'b0;
      end
      if (load) begin
        req_valid_q <= 1'b1;
        req_addr_q <= ring_base_i + {{(AxiAddrW - RingPtrW - BeatShift) {1'b0}}, fetch_index_q,
                                     {BeatShift{1'b0}}};
        seq_q[slot_of(alloc_ptr_q)] <= fetch_index_q[SeqW-1:0];
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
        fetch_index_q <= next_index;
      end
      if (restart_i) begin
        fetch_index_q <= '0;
      end
    end
  end

  assign desc_req_valid_o = req_valid_q;
  assign desc_req_addr_o = req_addr_q;

  // Every fetched descriptor has retired, and none waits for AR.
  assign drained_o = (alloc_ptr_q == retire_ptr_i);

  // DESCRIPTOR FIELDS
  // Byte n of the descriptor is bits 8n+7:8n of the beat.
  function automatic logic [31:0] word32(logic [AxiDataW-1:0] beat, int unsigned byte_offset);
    return beat[8*byte_offset+:32];
  endfunction

  function automatic logic [63:0] word64(logic [AxiDataW-1:0] beat, int unsigned byte_offset);
    return beat[8*byte_offset+:64];
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // Reserved bits of the job words are ignored, as in the staging registers.
  logic [31:0] dim;
  logic [31:0] search;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0] qam;
  pra_desc_t desc;
  logic [MaxLayers-1:0][QamCodeW-1:0] qam_code;

  assign dim = word32(desc_beat_i, 0);
  assign search = word32(desc_beat_i, 4);
  assign qam = word32(desc_beat_i, 8);

  always_comb begin
    desc = '0;
    desc.job.seq = seq_q[slot_of(fill_ptr_q)];
    desc.job.n_rx = dim[6:0];
    desc.job.n_layers = dim[11:8];
    desc.job.group_size = dim[20:16];
    desc.job.downlink = dim[24];
    desc.job.k = search[6:0];
    desc.job.segments = search[12:8];
    desc.job.fill = pra_fill_e'(search[16]);
    desc.job.mmse = search[17];
    desc.job.alpha = AlphaW'(word32(desc_beat_i, 12));
    desc.job.n0 = word32(desc_beat_i, 16);
    desc.job.gain = GainW'(word32(desc_beat_i, 20));
    desc.h_addr = word64(desc_beat_i, 32);
    desc.y_addr = word64(desc_beat_i, 40);
    desc.llr_addr = word64(desc_beat_i, 48);
    desc.status_addr = word64(desc_beat_i, 56);
    for (int j = 0; j < MaxLayers; j++) begin
      qam_code[j] = qam[QamCodeW*j+:QamCodeW];
      desc.job.qam[j] = pra_qam_e'(qam_code[j][1:0]);
    end
  end

  // CHECK
  logic field_refused;
  logic [CauseW-1:0] field_cause;
  logic misaligned;
  logic [CauseW-1:0] cause;

  pra_job_check #(
      .Cfg(Cfg),
      .HasPrecoder(1'b0)
  ) u_job_check (
      .job_i(desc.job),
      .qam_code_i(qam_code),
      .refused_o(field_refused),
      .cause_o(field_cause)
  );

  assign misaligned = (desc.h_addr[BeatShift-1:0] != '0) || (desc.y_addr[BeatShift-1:0] != '0) ||
      (desc.llr_addr[BeatShift-1:0] != '0) || (desc.status_addr[BeatShift-1:0] != '0);
  assign cause = field_refused ? field_cause : (misaligned ? CauseAlign : '0);

  // TABLE FILL
  entry_t [Slots-1:0] table_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_ptr_q <= '0;
    end else if (desc_beat_valid_i) begin
      fill_ptr_q <= fill_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_beat_valid_i) begin
      table_q[slot_of(fill_ptr_q)].desc <= desc;
      table_q[slot_of(fill_ptr_q)].cause <= desc_beat_error_i ? '0 : cause;
      table_q[slot_of(fill_ptr_q)].read_error <= desc_beat_error_i;
    end
  end

  assign fill_ptr_o = fill_ptr_q;
  assign table_o = table_q;

  always_comb begin
    event_o = '0;
    event_o.bus_error = desc_beat_valid_i && desc_beat_error_i;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // A copy of the reset for disable iff, because Verilator reports rst_ni
  // there as a synchronous use of an asynchronous reset.
  logic sva_off;
  assign sva_off = !rst_ni;

  request_held_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      desc_req_valid_o && !desc_req_ready_i |=> desc_req_valid_o && $stable(
      desc_req_addr_o
  ))
  else $error("pra_dma_fetch: descriptor request changed while stalled");

  slots_in_range_a :
  assert property (@(posedge clk_i) disable iff (sva_off) 32'(slots_used) <= Slots)
  else $error("pra_dma_fetch: %0d slots in use", slots_used);

  beat_has_slot_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      desc_beat_valid_i |-> (fill_ptr_q != alloc_ptr_q))
  else $error("pra_dma_fetch: descriptor beat without a fetch");

  fill_behind_alloc_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      32'(PtrW'(alloc_ptr_q - fill_ptr_q)) <= 32'(slots_used))
  else $error("pra_dma_fetch: fill pointer passed the fetches");

  no_request_after_reset_a :
  assert property (@(posedge clk_i) disable iff (sva_off) !alive_q |-> !desc_req_valid_o)
  else $error("pra_dma_fetch: request in the first cycle after reset");

  drained_without_request_a :
  assert property (@(posedge clk_i) disable iff (sva_off) drained_o |-> !desc_req_valid_o)
  else $error("pra_dma_fetch: descriptor request with every slot retired");

  restart_drained_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      restart_i |-> drained_o && !ring_enable_i && !load)
  else $error("pra_dma_fetch: restart with the ring enabled or descriptors in flight");

  restart_clears_index_a :
  assert property (@(posedge clk_i) disable iff (sva_off) restart_i |=> (fetch_index_q == '0))
  else $error("pra_dma_fetch: fetch index %0d after a restart", fetch_index_q);
`endif

endmodule
