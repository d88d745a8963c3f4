DMA microarchitecture
=====================

``pra_dma`` is the front and back end of the lookaside build. It walks the
descriptor ring, reads each job's channel and sample parts over the 512-bit
AXI4 master, hands them to the shared framer as the 1024-bit beats that
``pra_ingress`` would give it, and writes the LLR records and the status
word back to memory. It is split into five units that pass jobs along by
slot pointers:

* ``pra_dma_fetch`` walks the ring, reads descriptors and checks them,
* ``pra_dma_read`` issues the data bursts, reserves buffer space and routes
  the R channel,
* ``pra_dma_pair`` holds the read buffer and pairs memory beats into framer
  beats,
* ``pra_dma_write`` writes LLR records and status words, takes the B
  responses and retires descriptors,
* ``pra_dma_count`` counts the outstanding bursts for the CSR.

Job slots
---------

A descriptor takes one of 8 slots when its fetch is issued and frees it when
its status word has its B response, or, for a descriptor without a status
write, once every descriptor ahead of it has retired. The slot holds the
parsed descriptor and its check result in ``pra_dma_fetch``. Each stage
keeps a 4-bit pointer into the slots (the slot index plus a wrap bit), and a
stage works on a slot only while its pointer is behind the pointer of the
stage before it:

==================  ============  ==============================================
pointer             unit          advances when
==================  ============  ==============================================
alloc               fetch         the descriptor read enters the AR register
fill                fetch         the descriptor beat arrives and is checked
start               read          the job's first burst is due, or it is skipped
deliver             pair          the framer took the last beat, or the job ended
                                  on an abort
llr                 write         the job's last record was taken from the ROB
status              write         the status write is loaded, or it is skipped
retire              write         the status B response arrives, or it reaches a
                                  skipped job
==================  ============  ==============================================

Because every stage moves in ring order, status words and ``RING_HEAD``
follow ring order without a reorder step. With at most 8 descriptors in
flight their sequence numbers (the ring index modulo 16) are distinct, and a
slot is reused only after all R beats of its previous job have come back,
because the next descriptor read sits behind them on the one ARID.

Normal operation
----------------

The fetch unit issues a descriptor read while the ring is enabled, the fetch
index differs from ``RING_TAIL`` and a slot is free, so up to 8 descriptors
are read ahead of the running job. Each read is one 64-byte burst at
``RING_BASE`` + 64 i. When its beat arrives, the fields are parsed with the
layout of the staging registers, ``pra_job_check`` gives the field cause (1
to 9, with ``HasPrecoder`` = 0) and the alignment check gives cause 11.

The read unit takes jobs in slot order. A refused or skipped job passes at
once. For a runnable job it reads the channel part from ``H_ADDR`` and then
the sample part from ``Y_ADDR``, each (n_layers or group size) x
ceil(n_rx / 32) x 2 beats long. A burst is at most 4 beats and ends early at
the end of the part or at a 4 KB boundary. Before a burst enters the AR
register its beats are taken from the free count of the read buffer, and the
data burst count must be below ``Cfg.axi_max_bursts``. The buffer therefore
holds ``axi_max_bursts`` x 4 = 128 beats, which is 64 kbit in one
``pra_ram_1r1w``. Descriptor reads have priority on AR because a data read
can be waiting for buffer space that only the core frees.

R beats come back in AR order on the one ID, so a FIFO of 64 entries records
for each burst whether it is a descriptor read and its slot. RREADY is low
until edge E of the interface note (Reset) and high after it. A data beat is
written into the buffer with its slot tag, a descriptor beat goes to the fetch
unit.

The pair unit reads the buffer one 512-bit word per cycle. A low half goes
into a register and the high half completes a 1024-bit beat in the output
register (lanes 0 to 15 come from the lower address). The RAM read takes one
cycle, so a high half is read only when the output register will be free for
it. This gives one framer beat every two cycles, which is the rate of the
AXI data bus. The unit presents the framer with a queue of one job, marks
the first beat with the start marker and the job's sequence number, and sets
TLAST on the last one. The framer pops its view with the start beat, and the
pair unit clears the view at the same time. The pair unit counts complete
REs at each taken beat with the framer's own rule.

The write unit takes the ROB's records (``pra_llr_rec_t``) in job order. Each
record is one write of length 1 at ``LLR_ADDR`` + 64 r, with the record's LLR
bytes in place and WSTRB on bytes 0 to ``n_bits`` - 1. AW and W of one write
are loaded together and handed over independently. Each slot keeps its
pending LLR writes, its OKAY responses and an error flag. Once the job's last
record is taken and its pending count is zero, the status word is written at
``STATUS_ADDR`` with WSTRB 0xF. Status writes take AW before LLR writes. The
LLR writes of the next job can go out while the status write waits for the
previous job's responses. Every write starts at lane 0 of an aligned line,
and ``w_strb_in_lanes_a`` asserts that no WSTRB bit lies below the lane of
AWADDR. B responses pop a FIFO of 32 entries. A status response retires the
slot, advances ``RING_HEAD`` (wrapping at ``RING_SIZE``) and raises
``desc_done``.

``pra_dma_count`` keeps ``DMA_RD_OUT`` (AR handshakes less last R beats) and
``DMA_WR_OUT`` (AW handshakes less B responses). It can read at most 32 data
bursts and 8 descriptor reads, and the limit of 32 writes comes from the B
FIFO.

Errors
------

* A refused descriptor (cause 1 to 9 or 11) issues no data read, passes the
  read and pair units at once and has only its status write.
* A descriptor whose ``STATUS_ADDR`` has a nonzero bit in 5:0 has no write
  at all. A status write there would need strobes below the start lane of
  the address (AMBA AXI protocol specification, A3.4.3). The write unit
  treats it as skipped (``status_none``), whether its cause is 11 or a field
  cause. It retires once every descriptor ahead of it has retired and raises
  ``desc_error`` but not ``desc_done``, so it counts in ``CNT_DESC_ERROR``
  and sets ``STATUS.DESC_ERROR``. The descriptors around it run as usual.
* A descriptor beat with SLVERR or DECERR marks the slot as skipped and
  counts a bus error. The slot issues no read and no write, and retires when
  every slot ahead of it has retired.
* A data beat with an error response sets the slot's abort flag and counts
  one bus error. That beat and every later beat of the slot are dropped at
  the R port, and their buffer space is returned at once. The read unit stops
  issuing bursts for the slot.
* The pair unit delivers the slot's beats that are already in the buffer.
  When no beat of the slot is left, it drops an unpaired low half and ends
  the job. If the framer had taken the start beat, ``abort_o`` is raised and
  the framer closes the group without a framing error. The framer ignores
  ``abort_i`` between groups, so the pair unit holds it until the next start
  beat is taken, which avoids a handshake for the abort.
* The records that the core still produces for an aborted job are taken and
  dropped, and its status word has ``BUS_ERROR`` set and ``RECORDS`` = 0.
* An error response on an LLR write sets the slot's error flag. Its later
  records are dropped, and writes already issued still count in ``RECORDS``
  when their response is OKAY. An error on a status write counts a bus error
  and the slot retires as usual.

Only the first error response of a job counts, so ``CNT_BUS_ERROR`` rises by
one for each aborted job.

Ring idle and restart
---------------------

``ring_idle_o`` drives ``RING_STATUS.IDLE``. It is 1 when these all hold:

* the alloc pointer of the fetch unit equals the retire pointer, so every
  fetched descriptor has retired and none waits in the fetch register,
* ARVALID, AWVALID and WVALID are low,
* ``DMA_RD_OUT`` and ``DMA_WR_OUT`` are 0.

Every term is a register output, so the bit gives the state at the start of
the cycle, as ``RING_HEAD`` does. The bus terms are needed besides the
pointers, because a data burst of an aborted job can still be on AR or
outstanding after its slot retires. When the pointers are equal every stage
pointer between them is equal too, so the read buffer, the pairing unit and
the B FIFO are empty.

While ``RING_CTRL.ENABLE`` is 0 the fetch unit loads no descriptor, so the
bit stays 1 once it is 1. A fetch that started before ``ENABLE`` fell can
still be in the fetch register and one more in the AR register of the read
unit, which bounds the descriptor reads after the fall at two.

``ring_restart_i`` is a register output of ``pra_csr``, high in the cycle
after an accepted restart. The fetch unit clears its fetch index and the
write unit clears ``RING_HEAD`` at the edge that ends that cycle, one cycle
after ``pra_csr`` has cleared ``RING_TAIL``. The slot pointers are left
alone, because they are all equal on an idle DMA. The sequence number of a
job is the fetch index modulo 16, so the first job after a restart gets 0.
The register block accepts a restart only on a disabled, idle ring, so the
restart never meets a fetch, a write or a retirement. Assertions in
``pra_dma``, ``pra_dma_fetch`` and ``pra_dma_write`` check this, the cleared
indices, the idle bit held while disabled and the bound of two descriptor
reads.

Reset
-----

Every pointer, count, valid bit and flag is reset, and the read buffer and
the slot table are not. ARVALID, AWVALID, WVALID, RREADY and BREADY are low
until edge E of the interface note (Reset). A request waiting in the AR or AW
register is dropped by reset, as AXI4 allows. A response to a request issued
before the reset cannot be matched after it, so the memory system must be
reset with the block.

Throughput
----------

A four-layer group of 16 REs on 64 antennas reads 40 framer beats, which is
80 memory beats and at least 80 cycles of R data, within the 180 cycles that
the core takes per group. With 128 beats of buffer and 32 bursts in flight,
reads run at the full bus rate for memory latencies up to about 128 cycles.
The descriptor reads of later jobs and the data reads of the next job
overlap with the LLR writes of earlier jobs, so we expect no gap between
groups while the ring holds work.

``make throughput-lookaside`` runs 4,096 vectors in 256 descriptors with a
memory latency of 100 cycles (seed 11) and fails above 45 cycles per vector
per engine or on any LLR mismatch. Its figure and that of ``make
throughput`` on the same case are in the README's measured results. The
lookaside figure is a little higher, because the group pipeline sets the
rate in both builds and the lookaside window also holds the first reads and
the last status write.

Ports
-----

=====================  =========  ================================================
port                   direction  use
=====================  =========  ================================================
``clk_i``              in         clock
``rst_ni``             in         asynchronous reset, active low
``axi_req_o``          out        AXI4 master request (``pra_axi_req_t``)
``axi_rsp_i``          in         AXI4 master response (``pra_axi_rsp_t``)
``ring_base_i``        in         ``RING_BASE``, 64 bits
``ring_size_i``        in         ``RING_SIZE``, 16 bits
``ring_tail_i``        in         ``RING_TAIL``, 16 bits
``ring_enable_i``      in         ``RING_CTRL.ENABLE``
``ring_restart_i``     in         accepted ``RING_CTRL.RESTART``, registered
``ring_head_o``        out        ``RING_HEAD``, 16 bits
``ring_idle_o``        out        ``RING_STATUS.IDLE``
``rd_out_o``           out        ``DMA_RD_OUT``, 8 bits
``wr_out_o``           out        ``DMA_WR_OUT``, 8 bits
``events_o``           out        3 event structs: ``bus_error``, ``desc_done``,
                                  ``desc_error``
``beat_valid_o``       out        framer beat valid
``beat_ready_i``       in         framer ready
``beat_start_o``       out        start marker
``beat_seq_o``         out        sequence number, with the start marker
``beat_last_o``        out        last beat of the group
``beat_data_o``        out        32 lanes of ``pra_cplx16_t``
``abort_o``            out        framer abort, held until the next start beat
``jobq_view_o``        out        one-job queue view for the framer
``rec_valid_i``        in         ROB record valid
``rec_i``              in         ROB record (``pra_llr_rec_t``)
``rec_ready_o``        out        ROB record ready
=====================  =========  ================================================

Verification
------------

The unit testbench (``make unit-pra_dma``) runs the DMA with the real
``pra_framer`` against a memory model with random AR, R, AW, W and B stalls
and random latency, and a core model that turns every close beat into
records. It writes 60 descriptors into a ring of 11 with the tail advanced
in random steps, so the ring wraps and refills while the DMA runs. It mixes
refused descriptors (K of 0, group size 0, downlink, misaligned sample
address), descriptor read errors, read errors at a random beat of the
channel or sample part, and LLR write errors. About one descriptor in ten
also gets a misaligned ``STATUS_ADDR``, alone or beside a field failure, and
one of each kind is placed after the last restart with descriptors on both
sides. Every framer beat is compared with memory, every status word, record
byte and strobe with the rules of the interface specification, and the
done, error and bus error events are counted. A reset is applied at a
random point after a third of the jobs, with AXI handshakes checked to stay
off until edge E, and no access of an abandoned job is allowed after it.

The memory model applies a write to the 64-byte line that holds its address
and fails any write with a strobe below the lane of that address. It also
fails any write into the line of a misaligned ``STATUS_ADDR``. Each move of
``RING_HEAD`` is checked against the job it passes, in ring order. A job
with a status write must have had its B response, and a skipped one must
have had no write, so a job that retires early is caught on the job ahead
of it.

Two restarts follow the reset. The first hands over a full ring while
``ENABLE`` is 0, enables it for 1 to 8 cycles, clears ``ENABLE`` and waits
for ``ring_idle_o``, so that descriptors are dropped unread. The second
drains a ring that holds one job of 64 antennas, 8 layers and 16 REs, which
fails on its first channel beat. It retires with data bursts still open, so
IDLE must wait for them, and the bench fails if no drain meets that case.
After each drain the bench checks that ``RING_HEAD`` gives the index after
the last descriptor read, that the ring stays idle while disabled, that
``RING_HEAD`` is 0 in the cycle after the restart, and that later
descriptors are read from index 0 with sequence numbers from 0. Whenever
``ring_idle_o`` is 1 it checks that every descriptor read has retired and
that no burst is open on the bus, and it counts at most two descriptor
reads after ``ENABLE`` falls. The run prints the abandoned and dropped
jobs, the read high-water mark, the largest number of late descriptor reads
and the cycles that open reads held the drained DMA busy.
