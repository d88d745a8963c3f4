// Job slots and table entries shared by the lookaside DMA units.
package pra_dma_pkg;

  import pra_pkg::*;

  // JOB SLOTS
  // A descriptor holds a slot from its fetch until its status word is
  // written. Stage pointers carry one bit above the slot index, so a full
  // table and an empty one differ.
  localparam int unsigned JobSlots = 8;
  localparam int unsigned SlotIdxW = $clog2(JobSlots);
  localparam int unsigned PtrW = SlotIdxW + 1;

  // AXI SIZES
  localparam int unsigned BeatBytes = AxiDataW / 8;  // 64
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned MaxBurstBeats = 4;  // 256 bytes
  localparam int unsigned BurstLenW = $clog2(MaxBurstBeats + 1);
  localparam int unsigned PageBeats = 4096 / BeatBytes;
  localparam int unsigned PageBeatW = $clog2(PageBeats);
  localparam int unsigned CoreHalves = RxDataW / AxiDataW;  // 2
  localparam int unsigned CauseW = 4;
  localparam int unsigned DmaOutW = 8;
  localparam int unsigned MaxDescReads = JobSlots;

  localparam logic [2:0] AxiSize64 = 3'd6;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [CauseW-1:0] CauseAlign = 4'd11;

  // A descriptor after its fetch. Refused and skipped descriptors issue no
  // data read.
  typedef struct packed {
    pra_desc_t         desc;
    logic [CauseW-1:0] cause;
    logic              read_error;  // descriptor read failed, no status write
  } pra_dma_entry_t;

  function automatic logic [SlotIdxW-1:0] slot_of(logic [PtrW-1:0] ptr);
    return ptr[SlotIdxW-1:0];
  endfunction

  function automatic logic runnable(pra_dma_entry_t entry);
    return (entry.cause == '0) && !entry.read_error;
  endfunction

  // Antenna blocks per vector, ceil(n_rx / 32)
  function automatic logic [AntBlockW:0] rx_blocks(logic [RxW-1:0] n_rx);
    logic [RxW-1:0] minus_one;
    minus_one = n_rx - 1'b1;
    return (AntBlockW + 1)'(minus_one >> $clog2(StreamLanes)) + 1'b1;
  endfunction

endpackage
