Interface specification
=======================

Praia-MIMO runs on one clock (``clk_i``) with one active-low asynchronous
reset (``rst_ni``). Firmware programs one job per channel group through the
APB4 registers. In the inline build the channel columns and samples of a group
arrive on one 1024-bit AXI4-Stream and the LLRs leave on a 256-bit
AXI4-Stream. The lookaside build reads the same data from memory over an AXI4
master. Both builds come from ``pra_pkg::pra_cfg_t``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Build
     - Direction
     - Type
     - Use
   * - ``clk_i``
     - both
     - in
     - 1 bit
     - clock, 450 MHz target
   * - ``rst_ni``
     - both
     - in
     - 1 bit
     - asynchronous reset, active low
   * - ``apb_req_i`` / ``apb_rsp_o``
     - both
     - in / out
     - ``pra_apb_req_t`` / ``pra_apb_rsp_t``
     - APB4 slave, 12-bit address, 32-bit data, PSTRB, PSLVERR
   * - ``irq_o``
     - both
     - out
     - 1 bit
     - level interrupt, OR of status bits AND their enables
   * - ``rx_req_i`` / ``rx_rsp_o``
     - inline
     - in / out
     - ``pra_axis_rx_req_t`` / ``pra_axis_rsp_t``
     - ``s_axis_rx``: channel columns, uplink samples, downlink symbols
   * - ``llr_req_o`` / ``llr_rsp_i``
     - inline
     - out / in
     - ``pra_axis_llr_req_t`` / ``pra_axis_rsp_t``
     - ``m_axis_llr``: LLR records in RE order
   * - ``dl_req_o`` / ``dl_rsp_i``
     - inline
     - out / in
     - ``pra_axis_dl_req_t`` / ``pra_axis_rsp_t``
     - ``m_axis_dl``: precoded antenna samples
   * - ``axi_req_o`` / ``axi_rsp_i``
     - lookaside
     - out / in
     - ``pra_axi_req_t`` / ``pra_axi_rsp_t``
     - AXI4 master, 512-bit data

Struct fields follow the AMBA signal names (``tvalid``, ``tdata``, ``tuser``,
``tlast``, ``tkeep``, ``tready``, ``psel``, ``penable`` and so on). The
streams have no TSTRB, TID or TDEST, and ``m_axis_dl`` has no TKEEP. The AXI4
structs carry only the ID, address, length, size, burst, data, strobe, last,
response and handshake fields. AxLOCK, AxCACHE, AxPROT, AxQOS, AxREGION and
the user signals are not ports of the block.

Receive stream
--------------

A beat carries 32 lanes. Lane i holds a complex sample in bits
32i + 31 to 32i, with I in the low 16 bits and Q in the high 16 bits, both
two's complement with 15 fraction bits (s0.15). H and y share one scale, and
the job gives N0 in that scale squared.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``tuser[0]``
     - 1
     - start marker, set on the first beat of a group only
   * - ``tuser[4:1]``
     - 4
     - group sequence number, valid with the start marker
   * - ``tlast``
     - 1
     - last beat of the group

An uplink group carries, in this order:

#. the channel column of each layer 0 to n_layers - 1, each in
   ceil(n_rx / 32) beats, antennas 0 to 31 in the first beat;
#. the samples y of each RE 0 to group_size - 1, each in ceil(n_rx / 32)
   beats in the same antenna order.

A downlink group carries the channel columns and then one beat per RE whose
lanes 0 to n_layers - 1 hold the layer symbols. Lanes at or above n_rx (or
n_layers for symbols) are ignored. A group of n_layers layers and g REs on
n_rx antennas is (n_layers + g) * ceil(n_rx / 32) beats long in the uplink.

Every beat is accepted at full rate while the framer's consumers have room.
``tready`` is driven from flops and never depends on ``tvalid`` or ``tuser``
in the same cycle. A two-beat buffer sits in front of the framer, so up to
two beats can be accepted before the framer decides on them. For example, a
start beat offered while the job queue is empty is taken together with the
beat after it, and ``tready`` then stays low until a job is pushed.

LLR stream
----------

Each RE produces one record of sum_j q_j LLRs, where q_j is the bit count of
layer j (2, 4, 6 or 8). LLRs are 8-bit two's complement in [-127, 127], and a
positive value means the bit is more likely 0. The record lists layer 0's
bits b0 to b(q-1), then layer 1's, and so on in original layer order, with the
bit numbering of 3GPP TS 38.211, section 5.1.

A record starts on a beat boundary and takes ceil(bits / 32) beats. LLR n of
the record is byte n mod 32 of beat n / 32. ``tkeep`` has one bit per byte and
is all ones except on the last beat of a record, where it marks the bytes that
hold LLRs, starting at byte 0. Bytes without their ``tkeep`` bit are zero.
``tlast`` is set on the last beat of the record of the last complete RE of a
group. Records leave in the order of their REs, and groups in the order of
their jobs.

Jobs
----

A job holds the fields of ``pra_pkg::pra_job_t``. Firmware writes them into
the staging registers and pushes the job, and the push returns the job's
4-bit sequence number. Sequence numbers count from 0 after reset, modulo 16,
and only accepted pushes take one. The queue holds 8 jobs, so at most 8
numbers are outstanding and a number can always be matched unambiguously.

.. list-table::
   :header-rows: 1

   * - Field
     - Encoding
     - Valid range
   * - n_rx
     - unsigned
     - 1 to 64 (16 in the reduced build)
   * - n_layers
     - unsigned
     - 1 to 8, at most n_rx
   * - QAM per layer
     - 0 QPSK, 1 16-QAM, 2 64-QAM, 3 256-QAM
     - 4 to 7 are refused
   * - K
     - unsigned
     - 1 to 64
   * - segments l
     - unsigned
     - 1 to 16
   * - alpha
     - u8.8
     - above 0
   * - n0
     - u0.32, sample units squared
     - above 0
   * - gain
     - u4.12
     - any
   * - group size
     - unsigned
     - 1 to 16
   * - MMSE loading
     - 1 bit
     - adds N0 I to H^H H
   * - fill mode
     - 0 clamped, 1 worst metric
     -
   * - downlink
     - 1 bit
     - inline build only

A push with a field outside its range, or into a full queue, is refused with
PSLVERR and counted, and the queue is unchanged. The lookaside build has no
job queue and refuses every push. The queue holds a copy of the staged
fields, so a write to a staging register never changes a job that is queued
or running. A pushed job is visible to the framer from the cycle after the
access phase of its push. Every job leaves the queue when the framer meets
its start marker or skips it.

The registers and their fields are specified in the register note.

Framing and errors
------------------

The framer pops the job whose number matches a start marker. A start marker
is compared with every job in the queue at once, and beats that do not
belong to a group are discarded. Each case below that names a framing error
sets ``STATUS.FRAMING_ERROR``, adds one to ``CNT_FRAMING`` per error and
writes ``FRAMING_SEQ`` with the number given.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Case
     - Outcome
     - Framing errors
   * - start marker matches the head job
     - normal group
     - none
   * - start marker matches queued job i (i > 0)
     - jobs 0 to i are popped in one cycle, and the group runs with job i
     - one per skipped job, each with its own number, so ``FRAMING_SEQ``
       ends with job i - 1
   * - start marker matches no job, queue not empty
     - the beat and every beat after it up to the next start marker are
       discarded, and the queue is unchanged
     - one, with the number of the start marker
   * - start marker with an empty queue
     - the framer waits until a job is pushed, then matches, and ``tready``
       falls once the two-beat buffer is full
     - none while it waits
   * - no ``tlast`` on the last beat of a complete group
     - the group is complete and runs
     - one, the group's job
   * - early ``tlast`` in the channel part
     - the group is dropped whole, no context is loaded, and no LLR leaves
     - one, the group's job
   * - early ``tlast`` in the sample part
     - the complete REs run, and the last of them carries ``tlast`` on the
       LLR stream. A group with no complete RE produces nothing
     - one, the group's job
   * - early start marker
     - the group is closed as for an early ``tlast`` in the same part, and
       the start beat is then matched as a new group
     - one, the group's job
   * - beats without a start marker between groups
     - discarded up to the next start marker
     - one for the run, with the number of the last group that started (0
       after reset). A run after an unmatched start marker raises none

Because the end of every group starts a new run, a group cut by an early
``tlast`` and followed by the rest of its beats raises two framing errors,
one for the cut and one for the stray beats. The comparison uses the queue
as it stands in the cycle the start beat reaches the framer. A start beat
that arrives before the push of its job therefore waits when the queue is
empty and is discarded as unmatched when other jobs are queued, so firmware
pushes a job before its group is sent. In the lookaside build the DMA frames
every group from its descriptor, so none of these cases arises there.

A group's context is loaded, and its vectors are dispatched, only after the
framer has closed the group, so a group cut after a long pause releases its
context slot exactly as a complete group does.

Rank-deficient groups, dropped paths, retries and fallbacks are not errors.
They set status bits and count, and the group's LLRs are still produced.

Downlink precoding
------------------

The channel columns of a downlink job are the uplink estimates H (n_rx by
n_layers). By reciprocity the downlink channel is H^T, so antenna samples
t = W x reach the users as r = H^T W x. The precoder uses

  W = conj(H D G^-1 D), with G = D (H^H H + N0 I) D,

scaled so that ||W||_F^2 = n_layers. Then H^T W is close to a scaled identity
for a well-conditioned channel with small N0, and firmware supplies the
estimates unconjugated. A one-layer case with h = [1, j] gives W proportional
to [1, -j] and a received amplitude of 2, where the unconjugated weights would
cancel the signal. A downlink job always adds the N0 loading, whatever its
MMSE bit, and its layers are not reordered. The pivot floor applies to
the loaded matrix, and a floored downlink group sets the rank-deficient
status bit and counter as an uplink group does. The job's K, segment count,
alpha, gain and fill mode are checked as for an uplink job and otherwise
unused. The number formats and the rounding of every step are given in the
precoder note.

Each RE of a downlink group leaves on ``m_axis_dl`` as ceil(n_rx / 32)
beats in the lane format of the receive stream (antennas 0 to 31 in the
first beat, I in the low half of a lane, s0.15 with rounding to nearest and
saturation). Lanes at or above n_rx are zero. ``tlast`` is set on the last
beat of the group's last complete RE. REs leave in order, and downlink groups
in the order of their jobs. Uplink and downlink groups share the framer, the
Gram unit and the factorization in stream order, and after that each goes to
its own consumer, so the LLRs of an uplink group and the samples of a later
downlink group can leave in either order. A downlink group cut in its channel
part produces nothing, and one cut in its symbols produces its complete REs.

Lookaside descriptors
---------------------

The lookaside build takes its jobs from a descriptor ring in memory instead
of the job queue. Firmware writes descriptors at ``RING_BASE`` + 64 i for
i = 0 to ``RING_SIZE`` - 1, then writes ``RING_TAIL`` with the index after
the last new descriptor and sets ``RING_CTRL.ENABLE``. The DMA fetches the
descriptor at its fetch index while that index differs from the tail, the
ring is enabled and fewer than 8 descriptors are in flight. It publishes in
``RING_HEAD`` the index after the last descriptor that has retired. Indices
wrap from ``RING_SIZE`` - 1 to 0. The ring is empty when ``RING_HEAD``
equals ``RING_TAIL``, so firmware keeps at most ``RING_SIZE`` - 1
descriptors outstanding. A descriptor's job gets the sequence number of its
ring index modulo 16.

The DMA fetches descriptors ahead of the job that is running. A descriptor is
in flight from the cycle its fetch starts until it retires, which is when its
status write has its B response, or for a descriptor skipped after a read
error or refused for its ``STATUS_ADDR``, when every descriptor ahead of it
has retired. At most 8 are in flight, so their sequence numbers are distinct.
Descriptors retire, and ``RING_HEAD`` advances, in ring order. The LLR writes
of a descriptor can be issued before the status write of the one ahead of it.

The ring registers are read by the DMA in every cycle, and a write takes
effect in the cycle after its access phase. After reset, firmware writes
``RING_BASE_LO``, ``RING_BASE_HI``, ``RING_SIZE`` and ``RING_TAIL`` in this
order and then sets ``RING_CTRL.ENABLE``. The rules are these:

* Firmware can advance the tail over free slots at any time, whether the
  ring is enabled or not. The DMA compares its fetch index with the tail
  for equality only.
* Clearing ``ENABLE`` stops further fetches. Descriptors whose fetch started
  in or before the access phase of that write still run to their
  retirement, and ``RING_HEAD`` follows them. Setting ``ENABLE`` again
  resumes at the fetch index. ``RING_STATUS.IDLE`` shows when the DMA has
  drained, and ``RING_CTRL.RESTART`` then returns the ring to index 0 (see
  Ring idle and restart).
* ``RING_BASE`` can be changed while ``ENABLE`` is 0, also with descriptors
  in flight, because the DMA takes the address of a descriptor when its
  fetch starts. The new base applies from the next fetch.
* ``RING_SIZE`` can be changed only while the ring is disabled and empty.
  The fetch index and ``RING_HEAD`` are kept (only a restart or a reset
  clears them), so the new size must be above ``RING_HEAD``.
* ``RING_SIZE`` and ``RING_TAIL`` must be written in one access with
  PSTRB[1:0] set, so that the DMA never acts on half of a new index.

The block refuses every ring write that would break these rules. A refused
write completes with PSLVERR, changes no register and sets
``STATUS.RING_REFUSED`` at the edge that ends its access phase, as an
unmapped access sets ``APB_ERROR``. The write is judged on the registers,
``RING_HEAD`` and ``RING_STATUS.IDLE`` of its access cycle, with PSTRB
applied to the register being written. With T the tail, H the head and T'
the new tail, a write is refused in these cases:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Register
     - Refused when
   * - ``RING_BASE_LO``, ``RING_BASE_HI``
     - ``ENABLE`` is 1, whatever PSTRB holds
   * - ``RING_SIZE``
     - ``ENABLE`` is 1, PSTRB[1:0] is not 2'b11, H differs from T, or the
       new size is below 2 or not above H
   * - ``RING_TAIL``
     - PSTRB[1:0] is not 2'b11, T' is not below ``RING_SIZE``, or T' does
       not move the tail forward over free slots. With T below H, T' must
       lie from T up to H - 1. With T at or above H, T' must be at least T
       or below H, so with T equal to H every index below the size is
       accepted
   * - ``RING_CTRL``
     - the new ``ENABLE`` bit (PWDATA bit 0 when PSTRB[0] is set, else the
       old bit) is 1 while ``RING_SIZE`` is below 2, or ``RESTART``
       (PWDATA bit 1 with PSTRB[0] set) is 1 while the old or the new
       ``ENABLE`` bit is 1 or ``IDLE`` is 0

A write that clears ``ENABLE`` with ``RESTART`` at 0 is always accepted, and
so is a ``RING_CTRL`` write with PSTRB[0] clear, which keeps ``ENABLE`` and
requests no restart. Bits 5:0 of ``RING_BASE_LO`` read as zero and ignore
writes, so the descriptor reads are always 64-byte aligned. From reset the
size is 0, so a ``RING_TAIL`` write (a write of 0 included) and the setting of
``ENABLE`` are refused until ``RING_SIZE`` has been written. Every accepted
size is at least 2 and every accepted tail is below the size. The rules and
their outcomes are the same in both builds. In the inline build ``RING_HEAD``
reads 0, ``RING_STATUS.IDLE`` reads 1 and the ring outputs are unused.

Because the tail never moves back behind the fetch index, the fetch index
stays between ``RING_HEAD`` and ``RING_TAIL`` in ring order, and the ring is
empty (``RING_HEAD`` equal to ``RING_TAIL``) only when no descriptor is in
flight. The DMA runs whatever a handed-over slot holds, so firmware writes a
descriptor before the tail passes its slot.

A ring that was disabled with descriptors still to fetch is resized after a
restart, or after it has been enabled again until ``RING_HEAD`` equals
``RING_TAIL`` and then disabled.

A descriptor is 64 bytes and little-endian. Reserved bits of the job words
are ignored, as in the staging registers:

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Encoding
   * - 0 to 3
     - job dimensions
     - as ``JOB_DIM``, with ``DOWNLINK`` at 0
   * - 4 to 7
     - search
     - as ``JOB_SEARCH``
   * - 8 to 11
     - QAM orders
     - as ``JOB_QAM``
   * - 12 to 15
     - alpha
     - as ``JOB_ALPHA``
   * - 16 to 19
     - N0
     - as ``JOB_N0``
   * - 20 to 23
     - gain
     - as ``JOB_GAIN``
   * - 24 to 31
     - reserved
     - ignored
   * - 32 to 39
     - ``H_ADDR``
     - channel part of the group
   * - 40 to 47
     - ``Y_ADDR``
     - sample part of the group
   * - 48 to 55
     - ``LLR_ADDR``
     - LLR records
   * - 56 to 63
     - ``STATUS_ADDR``
     - status word

The four addresses must be 64-byte aligned. The channel part is laid out as
the channel beats of the receive stream, one 1024-bit beat every 128 bytes
from ``H_ADDR``, each beat as two 512-bit words with lanes 0 to 15 at the
lower address. The sample part is laid out in the same way from ``Y_ADDR``.
A group of n_layers layers and g REs on n_rx antennas therefore reads
n_layers * ceil(n_rx / 32) * 128 bytes from ``H_ADDR`` and
g * ceil(n_rx / 32) * 128 bytes from ``Y_ADDR``.

Every fetched descriptor passes the field check of a pushed job (causes 1 to 9
of the register note, so a downlink descriptor is refused with cause 9) and an
alignment check of its four addresses (cause 11). A descriptor that fails is
not run: no data read is issued and only its status word is written. A
descriptor whose ``STATUS_ADDR`` is not aligned gets no write at all. It
retires as a skipped descriptor does and counts in ``CNT_DESC_ERROR`` only.
When a field and an address both fail, the field cause is reported. A K of 0
or a group size of 0 can therefore never reach an engine or a context.

The DMA reads with INCR bursts of at most 256 bytes (AWSIZE and ARSIZE of 64
bytes) that never cross a 4 KB boundary, all on ARID 0 and AWID 0. It
reserves buffer space for every read burst before it issues it and holds
RREADY and BREADY high outside reset, so R and B are never stalled. A
descriptor is read as one burst of length 1 on the same channel. A job's
channel part is read before its sample part, each in increasing address
order, and the data reads of a job are issued after those of the job ahead
of it. A descriptor read that is due goes out on AR ahead of a data read. At
most ``Cfg.axi_max_bursts`` (32) data bursts and 8 descriptor reads are
outstanding at once, so ``DMA_RD_OUT`` never exceeds 40.

Every write is a single beat with AWLEN 0 and WLAST 1. AWVALID and WVALID of
a write rise in the same cycle and are handed over independently, so W can
be taken before AW. A status write that is due goes out ahead of an LLR
write. At most 32 writes wait for their B response, so ``DMA_WR_OUT`` never
exceeds 32. RID and BID are ignored, and RLAST alone ends a read burst, so
the memory must return R and B in request order with RLAST on beat
ARLEN + 1. Bit 1 of RRESP and BRESP marks an error, and EXOKAY is taken as
OKAY.

The LLR record of RE r is written as one 64-byte beat (a burst of length 1) at
``LLR_ADDR`` + 64 r, with LLR n of the record in byte n and WSTRB set on bytes
0 to bits - 1 only. Records are written in RE order. After the last record of
a job has its B response, the DMA writes the 32-bit status word at an aligned
``STATUS_ADDR`` with WSTRB 0xF, waits for its B response and then advances
``RING_HEAD``.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - ``CAUSE``
     - 0 when the descriptor passed its checks, else the refusal cause
   * - 4
     - ``BUS_ERROR``
     - the job was aborted by an error response
   * - 12:8
     - ``RECORDS``
     - LLR writes of the job with an OKAY or EXOKAY response, 0 to 16
   * - 19:16
     - ``SEQ``
     - the job's sequence number
   * - 31
     - ``DONE``
     - always 1

The other bits of the word, and bytes 4 to 63 of the beat, are zero.

A reset abandons every descriptor in flight and clears ``RING_HEAD`` with the
ring registers, so firmware rebuilds the ring after it. The memory system
must be reset with the block, because a response to a request issued before
the reset cannot be matched after it.

Lookaside bus errors
--------------------

A SLVERR or DECERR response on R or B aborts the job it belongs to. The DMA
issues no further read or LLR write for it, takes and drops the rest of its
outstanding read data, and the framer closes the group as for an early
``tlast``. REs already delivered to the core finish without their LLRs being
written. The DMA then writes the status word with ``BUS_ERROR`` set, counts
the error and raises the interrupt, and goes on with the next descriptor. An
error on a descriptor read skips that descriptor without a status write
(its status address is not known), and an error on the B response of a
status write is counted only. Both still advance ``RING_HEAD``.

Cycles below are counted from cycle t, in which the error response is taken
(RVALID and RREADY, or BVALID and BREADY, high with RRESP or BRESP of 2 or 3).

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Error response on
     - Outcome
     - Requests of the job after cycle t
   * - R of a descriptor read
     - The descriptor is skipped. It has no data read, LLR write or status
       write, and ``RING_HEAD`` passes it once every descriptor ahead of it
       has retired. It counts in ``CNT_BUS_ERROR`` and ``CNT_DESC_ERROR``.
     - none, because no data read can start before the descriptor arrives
   * - R of a channel or sample read
     - The job is aborted. Its remaining R beats are taken and dropped, the
       core gets the complete REs that precede the error, no LLR write is
       issued, and the status word has ``BUS_ERROR`` and ``RECORDS`` = 0. It
       counts in ``CNT_BUS_ERROR`` and ``CNT_DESC_ERROR``.
     - no ARVALID of the job rises in cycle t + 2 or later
   * - B of an LLR write
     - The job is aborted. Its later records are dropped, and the status word
       has ``BUS_ERROR`` and ``RECORDS`` equal to the OKAY responses. It
       counts in ``CNT_BUS_ERROR`` and ``CNT_DESC_ERROR``.
     - no AWVALID of an LLR write of the job rises in cycle t + 2 or later
   * - B of a status write
     - Counted in ``CNT_BUS_ERROR`` only. ``RING_HEAD`` advances and
       ``CNT_DESC_DONE`` counts as after an OKAY response.
     - none, the job has no request left

A burst of the job whose valid rises in cycle t + 1, or one already waiting
for its ready, can still be issued, and it completes as usual, including the W beat of an LLR write. Its read data is
dropped, and such an LLR write counts in ``RECORDS`` when its response is
OKAY. Every error response that counts sets ``STATUS.BUS_ERROR`` and
increments ``CNT_BUS_ERROR`` at the clock edge that ends cycle t + 1. With
``IRQ_ENABLE.BUS_ERROR`` set and the status bit clear before, ``irq_o``
therefore rises in cycle t + 2, for each of the four cases.

The outcome of an error depends only on where it falls in the job's data:

* After a read error the core gets exactly the complete REs whose beats all
  come before the first beat with an error response, in address order. A
  first error in the channel part therefore gives no RE. The records of
  these REs are dropped, so the job has no LLR write and ``RECORDS`` is 0.
* After an error on an LLR write, no further LLR write of that job is
  issued, and the records that the core still produces for it are dropped.
  ``RECORDS`` counts the job's LLR writes that had an OKAY response, including
  writes issued before the error response arrived.
* Each aborted job, each descriptor skipped after a read error and each status
  write with an error response counts one in ``CNT_BUS_ERROR``. Further error
  responses on the reads and LLR writes of a job that is already aborted are
  not counted.
* The status write of an aborted job is treated as any other status write.
  An error response on it counts one more in ``CNT_BUS_ERROR`` and sets
  ``STATUS.BUS_ERROR`` with the timing given above, so when firmware has
  cleared the bit after the abort, ``irq_o`` rises again in cycle t + 2. The
  job still counts once in ``CNT_DESC_ERROR`` and once in ``CNT_DESC_DONE``.
* An abort never counts as a framing error.

A descriptor is counted when it retires. For a status write this is the
cycle r in which its B response is taken, whatever the response. ``RING_HEAD``
reads the new index from cycle r + 1. ``CNT_DESC_DONE`` and
``STATUS.DESC_DONE``, and for a refused or aborted job ``CNT_DESC_ERROR`` and
``STATUS.DESC_ERROR``, are updated at the clock edge that ends cycle r + 1,
one cycle after ``RING_HEAD``. A descriptor skipped after an error response
in cycle t retires in cycle t + 4, or in the cycle after the descriptor ahead
of it retires if that is later, with the same timing, and counts in
``CNT_DESC_ERROR`` but not in ``CNT_DESC_DONE``. Its ``CNT_BUS_ERROR`` count
has the timing of its error response. A descriptor refused for its
``STATUS_ADDR`` retires once every descriptor ahead of it has retired, with
the same timing, and counts in ``CNT_DESC_ERROR`` only.

Ring idle and restart
---------------------

``RING_STATUS.IDLE`` is 1 in a cycle when, at the start of that cycle, the
DMA has no work left:

* every descriptor whose fetch has started has retired, so ``RING_HEAD``
  equals the fetch index,
* no read waits on AR and none is outstanding (ARVALID low and
  ``DMA_RD_OUT`` at 0),
* no write waits on AW or W and none waits for its B response (AWVALID and
  WVALID low and ``DMA_WR_OUT`` at 0).

The bus terms are needed besides the retirement, because a read of an
aborted job can still be on AR or outstanding when the job retires. IDLE
reads the state of the access cycle without delay, as ``RING_HEAD`` does, so
a retirement in cycle r shows in both from cycle r + 1. IDLE is 1 after
reset.

While ``ENABLE`` is 1 the bit is a snapshot only, because a fetch can start
in the cycle in which it is read. While ``ENABLE`` is 0 no fetch starts, so
IDLE stays 1 once it is 1, and ARVALID, AWVALID and WVALID stay low until
``ENABLE`` is set again. A read of IDLE = 1 whose access phase comes after
the write that cleared ``ENABLE`` therefore means that the DMA has drained.
``RING_HEAD`` then gives the index after the last descriptor read, and the
descriptors from there up to ``RING_TAIL`` have not been read.

Let cycle a be the access phase of the write that clears ``ENABLE``. No
fetch starts after cycle a, but a fetch that started in cycle a or before
can still wait for AR at the edge that ends cycle a. At most two wait there,
one presented on AR and one behind it, so at most two descriptor reads have
their AR handshake in cycle a + 1 or later. Both occur, for example, when a
descriptor read waits for ARREADY through cycle a while the fetch after it
has started. Each of them belongs to a descriptor in flight and runs to its
retirement. No other descriptor read follows until ``ENABLE`` is set
again.

Firmware returns a drained ring to index 0 with a ``RING_CTRL`` write that
sets ``RESTART`` (bit 1) with PSTRB[0] set. It is judged on the
``RING_CTRL`` value and IDLE of its access cycle:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Access cycle
     - Outcome
   * - ``ENABLE`` is 1
     - refused, also when the write clears ``ENABLE``, so ``ENABLE`` stays 1
       and the DMA runs on
   * - ``ENABLE`` is 0 and IDLE is 0
     - refused, and firmware reads IDLE again before it retries
   * - ``ENABLE`` is 0, IDLE is 1 and the write keeps ``ENABLE`` at 0
     - accepted
   * - ``ENABLE`` is 0 and the write sets ``ENABLE``
     - refused, whatever IDLE reads
   * - PSTRB[0] is clear
     - accepted as a write that keeps ``ENABLE``, with no restart

A refused restart completes with PSLVERR, sets ``STATUS.RING_REFUSED`` and
changes nothing, as every refused ring write. After an accepted restart in
cycle a, ``RING_TAIL`` is 0 from cycle a + 1, and ``RING_HEAD`` and the fetch
index are 0 from cycle a + 2, so the next access finds the ring disabled and
empty. The restart is registered before it reaches the DMA, so that no path
runs from the APB inputs into the DMA. Descriptors that were handed over
and not read are dropped without a status word. ``RING_BASE``,
``RING_SIZE``, ``STATUS``, the counters and ``DMA_RD_HWM`` keep their
values, and ``DMA_RD_OUT`` and ``DMA_WR_OUT`` stay at 0. The next
descriptor is read at ``RING_BASE`` and its job gets sequence number 0.
``RESTART`` has no storage and reads as 0. A restart is accepted with any
size, 0 included, and on a ring that is already at index 0 it changes
nothing.

A ring driver takes a queue down in this order:

#. clear ``ENABLE``,
#. read ``RING_STATUS`` until IDLE is 1, then collect the status words of
   the descriptors before ``RING_HEAD``,
#. write ``RESTART``,
#. write ``RING_BASE`` and ``RING_SIZE`` if the ring moves or changes size,
#. write descriptors from index 0, then ``RING_TAIL``, and set ``ENABLE``.

Setting ``ENABLE`` instead of writing ``RESTART`` resumes at ``RING_HEAD``
with the descriptors that were not read.

Reset
-----

There is one clock domain, so reset is one event. ``rst_ni`` can be
asserted at any time and must be released synchronously to ``clk_i``,
shortly after a rising edge, for example from a reset synchronizer on
``clk_i``. Reset clears every control state and valid bit but not RAM
contents.

Let E be the first rising edge of ``clk_i`` at which ``rst_ni`` is high.
Until E, ``tready`` of ``s_axis_rx``, ``pready`` and the AXI4 master's
``rready`` and ``bready`` are low, and ``tvalid`` of the output streams,
every AXI4 ``valid`` output and ``irq_o`` are low. The first transfer on any
port completes at edge E + 1 at the earliest, and an APB access whose access
phase ends at E is extended by one cycle. Jobs, contexts, vectors in flight
and counters are lost, every register takes the reset value of the register
map, and the sequence numbers start again at 0. A reset cuts a record or a
group on ``m_axis_llr`` and ``m_axis_dl`` without ``tlast``, so their
consumers are reset with the block, as the memory system is.

Payload outputs that carry no control are not reset. ``tdata`` and ``tkeep``
of ``m_axis_llr``, ``tdata`` of ``m_axis_dl`` and WDATA are undefined while
their valid is low, until the first transfer after reset. ``tlast`` of both
output streams and the AXI4 address, length, size, burst and strobe fields
are known from reset.

Combinational paths
-------------------

Every output of ``pra_inline`` and ``pra_lookaside`` is driven from flops
except the APB response fields below. Nothing else depends on an input in
the same cycle, and ``pready`` is high in every cycle after edge E (see
Reset), whatever ``psel``.

.. list-table::
   :header-rows: 1

   * - Output
     - Inputs
     - Reason
   * - ``prdata``
     - ``psel``, ``penable``, ``pwrite``, ``paddr``
     - APB4 returns read data in the access phase, with ``pready`` high
   * - ``pslverr``
     - ``psel``, ``penable``, ``pwrite``, ``paddr``, ``pwdata``, ``pstrb``
     - an unmapped address, a refused job push or a refused ring write is
       reported in the same access phase. A ring write is judged on its
       merged data, so PWDATA and PSTRB reach PSLVERR through the ring
       compares, together with ``RING_HEAD`` and ``RING_STATUS.IDLE`` from
       the DMA inside the block

Concurrent requests
-------------------

Requests that meet on one register, queue or bus have the outcomes below.
Register timing is given in the register note (Event timing).

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests that meet
     - Outcome
   * - APB write-one-to-clear and a hardware set of one status bit
     - the bit stays set
   * - APB counter clear and an increment
     - the counter holds the increment of the access cycle after the clear
   * - APB write to ``DMA_RD_HWM`` and a change of ``DMA_RD_OUT``
     - the mark restarts from the ``DMA_RD_OUT`` of the access cycle
   * - APB write to ``IRQ_ENABLE`` and a status set in one cycle
     - both take effect, and ``irq_o`` follows from the next cycle
   * - push and a framer pop in one cycle
     - both take effect, and the push is judged against the queue level
       before the pop, so a push into a full queue is refused with cause 10
       even when a pop happens in the same cycle. A ``QUEUE`` read in that
       cycle returns the level before the pop
   * - push and the start beat of its group
     - the framer sees the job from the cycle after the push, as given in
       the framing section
   * - staging register write while jobs are queued or running
     - the queued and running jobs are unchanged
   * - ``RING_TAIL`` or ``RING_CTRL`` write while the DMA runs
     - the new value is used from the cycle after the access phase, with
       the outcomes of the lookaside descriptor section
   * - ``RING_SIZE`` write and the retirement of the last descriptor in one
       cycle
     - the write is judged on the ``RING_HEAD`` before the retirement,
       which still differs from the tail, so the write is refused and
       firmware writes again
   * - ``RING_TAIL`` write and a retirement in one cycle
     - the write is judged on the ``RING_HEAD`` before the retirement, so
       the slot that retires is not yet free for that write
   * - ``RING_CTRL`` write that clears ``ENABLE`` and the start of a fetch
       in one cycle
     - that fetch runs to its retirement, and no later fetch starts
   * - refused ring write and a fetch in one cycle
     - the fetch uses the register values from before the write, which the
       write leaves unchanged
   * - restart and the last R beat or B response of the DMA in one cycle,
       the B response of the last status write included
     - the restart is judged on IDLE at the start of the cycle, which is
       still 0, so it is refused and firmware writes again
   * - restart and a bus error response in one cycle
     - a response arrives only while IDLE is 0, so the restart is refused.
       The error has the outcome of the bus error section, and ``STATUS``
       gets ``BUS_ERROR`` and ``RING_REFUSED``, each with its own timing
   * - restart and the start of a fetch
     - never meet, because a fetch starts only while ``ENABLE`` is 1, when
       a restart is refused
   * - restart and a ``RING_TAIL`` or ``RING_SIZE`` write
     - never meet, because APB accesses are one at a time. A later tail or
       size write is judged on a head and tail of 0
   * - restart and reset
     - a reset in the access phase ends the access without a response and
       clears the ring registers, ``RING_HEAD`` and the fetch index. A
       restart whose access phase ends at edge E (see Reset) is extended
       by one cycle and then accepted, with no effect
   * - ring write whose PSTRB does not cover the field, while the ring is
       enabled
     - a ``RING_BASE`` or ``RING_SIZE`` write is refused even with PSTRB 0,
       and a ``RING_CTRL`` write with PSTRB[0] clear keeps ``ENABLE`` and is
       accepted
   * - events of several units (engines, the factorization, the DMA units)
       in one cycle
     - every event counts, the counters add them in one cycle and the status
       bit is set once
   * - several skipped jobs at one start marker
     - each counts a framing error, and ``FRAMING_SEQ`` keeps the number of
       the last job skipped
   * - several vectors past their latency bound in one cycle
     - ``STATUS.ROB_LATENCY`` is set once, and nothing is counted
   * - error responses of two jobs in one cycle (an R and a B response)
     - each counts one in ``CNT_BUS_ERROR``
   * - an error response on a job already aborted
     - no count and no status set, except on its status write
   * - descriptor read and data read due in one cycle
     - the descriptor read goes out on AR first
   * - status write and LLR write due in one cycle
     - the status write goes out on AW first
   * - bus error while bursts of the job are in flight
     - the bursts complete on the bus and their data is dropped, as given in
       the bus error section
   * - reset while bursts or writes are in flight
     - they are abandoned, and the memory system must be reset with the block
   * - several LLR units writing the reorder buffer
     - each writes its own bank, none waits
   * - several LLR units releasing context references
     - every release counts
   * - context load and the last release of another slot
     - both take effect
