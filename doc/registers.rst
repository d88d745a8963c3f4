Registers
=========

The register block ``pra_csr`` is an APB4 slave with a 12-bit byte address
and 32-bit data. Every register is one aligned word, and address bits 1:0 are
ignored. It holds the job staging registers and the job queue, the sticky
status and interrupt logic, the event counters and the descriptor ring
pointers. The C header ``include/pra_regs.h`` carries the same offsets, fields
and codes.

Bus behaviour
-------------

An access completes in its access phase, with PREADY high, so every transfer
takes two cycles. PREADY is low until E, the first rising edge of ``clk_i``
at which ``rst_ni`` is high (interface note, Reset), so an access whose access
phase ends at E is extended by one cycle. After E, PREADY is high whatever
PSEL. PPROT is ignored, and so is PSTRB on a read.

* A write updates only the bytes whose PSTRB bit is set. The exceptions are
  the counters, which any write clears, ``DMA_RD_HWM``, which any write
  restarts, whatever PSTRB and PWDATA hold, and the status register, where a
  set bit of PWDATA in a strobed byte clears the bit.
* Unused bits read as zero and ignore writes.
* A write to a read-only register is ignored and completes without error.
  This includes ``JOB_PUSH``, which pushes only on a read.
* An access to an offset that is not in the map completes with PSLVERR, reads
  zero and sets ``STATUS.APB_ERROR``.
* A write to a ring register that breaks the ring rules of the interface note
  (Lookaside descriptors, Ring idle and restart) completes with PSLVERR,
  changes no register and sets ``STATUS.RING_REFUSED``.

Register map
------------

========  ===================  =======  =============  ============================================
offset    name                 access   reset          fields
========  ===================  =======  =============  ============================================
0x000     ``ID``               RO       0x5052_0100    ``ID`` [31:16], ``VERSION`` [15:0]
0x004     ``BUILD``            RO       see below      ``MAX_RX`` [7:0], ``ENGINES`` [11:8],
                                                       ``MAX_LAYERS`` [15:12], ``MAX_K`` [23:16],
                                                       ``VARIANT`` [24]
0x010     ``JOB_DIM``          RW       0              ``N_RX`` [6:0], ``N_LAYERS`` [11:8],
                                                       ``GROUP_SIZE`` [20:16], ``DOWNLINK`` [24]
0x014     ``JOB_SEARCH``       RW       0              ``K`` [6:0], ``SEGMENTS`` [12:8],
                                                       ``FILL`` [16], ``MMSE`` [17]
0x018     ``JOB_QAM``          RW       0              ``QAM0`` [2:0] to ``QAM7`` [23:21],
                                                       3 bits per layer
0x01C     ``JOB_ALPHA``        RW       0              ``ALPHA`` [15:0], u8.8
0x020     ``JOB_N0``           RW       0              ``N0`` [31:0], u0.32
0x024     ``JOB_GAIN``         RW       0              ``GAIN`` [15:0], u4.12
0x028     ``JOB_PUSH``         RC       0              ``SEQ`` [3:0], ``ACCEPTED`` [4],
                                                       ``CAUSE`` [11:8]
0x02C     ``PUSH_CAUSE``       RO       0              ``CAUSE`` [3:0]
0x030     ``QUEUE``            RO       0              ``LEVEL`` [3:0], ``NEXT_SEQ`` [11:8]
0x040     ``STATUS``           W1C      0              one bit per event, see below
0x044     ``IRQ_ENABLE``       RW       0              same bit layout as ``STATUS``
0x048     ``FRAMING_SEQ``      RO       0              ``SEQ`` [3:0]
0x04C     ``ROB_HWM``          RO       input          ``HWM`` [7:0]
0x080     ``CNT_VECTORS``      RO/WC    0              [31:0]
0x084     ``CNT_DROPPED``      RO/WC    0              [31:0]
0x088     ``CNT_RETRY``        RO/WC    0              [31:0]
0x08C     ``CNT_FALLBACK``     RO/WC    0              [31:0]
0x090     ``CNT_RANK_DEF``     RO/WC    0              [31:0]
0x094     ``CNT_FRAMING``      RO/WC    0              [31:0]
0x098     ``CNT_REFUSED``      RO/WC    0              [31:0]
0x09C     ``CNT_BUS_ERROR``    RO/WC    0              [31:0]
0x0A0     ``CNT_PRECODED``     RO/WC    0              [31:0]
0x0A4     ``CNT_DESC_DONE``    RO/WC    0              [31:0]
0x0A8     ``CNT_DESC_ERROR``   RO/WC    0              [31:0]
0x0C0     ``RING_BASE_LO``     RW       0              [31:6]
0x0C4     ``RING_BASE_HI``     RW       0              [31:0]
0x0C8     ``RING_SIZE``        RW       0              ``SIZE`` [15:0], descriptors
0x0CC     ``RING_TAIL``        RW       0              ``TAIL`` [15:0]
0x0D0     ``RING_HEAD``        RO       input          ``HEAD`` [15:0]
0x0D4     ``RING_CTRL``        RW       0              ``ENABLE`` [0], ``RESTART`` [1]
0x0D8     ``RING_STATUS``      RO       0x0000_0001    ``IDLE`` [0]
0x0E0     ``DMA_RD_OUT``       RO       input          ``BURSTS`` [7:0]
0x0E4     ``DMA_RD_HWM``       RO/WC    0              ``BURSTS`` [7:0]
0x0E8     ``DMA_WR_OUT``       RO       input          ``BURSTS`` [7:0]
========  ===================  =======  =============  ============================================

RC means that a read has a side effect, and RO/WC that a write of any value
clears the register. ``JOB_PUSH`` holds no value of its own. Every read of it,
the first after reset included, makes a push and returns its outcome, so
with the staging registers at reset it returns ``CAUSE`` 1 (0x0000_0100)
with PSLVERR in the inline build and ``CAUSE`` 12 (0x0000_0C00) in the
lookaside build. A debugger that reads it pushes a job as well.

``BUILD`` reads the configuration of the build, so the full inline build reads
0x0040_8440 and the full lookaside build 0x0140_8440 (``VARIANT`` is 0 for
inline and 1 for lookaside). The reduced build of 16 antennas and two engines
reads 0x0040_8210. ``ROB_HWM``, ``RING_HEAD`` and ``RING_STATUS`` show their
input ports directly. The reorder buffer and the DMA reset the counts behind
``ROB_HWM``, ``RING_HEAD``, ``DMA_RD_OUT`` and ``DMA_WR_OUT``, so these
registers read 0 after reset. ``ROB_HWM`` holds the largest number of vectors
that the reorder buffer has held at once since reset, at most 64 in the full
build, and no write clears it. ``RING_HEAD`` reads the index of the DMA, which
only a reset or a restart clears. Bits 5:0 of ``RING_BASE_LO`` read as zero
and ignore writes, so the descriptor reads are always 64-byte aligned.

``RING_CTRL.RESTART`` has no storage and reads as 0. Writing it as 1 returns
``RING_TAIL``, ``RING_HEAD`` and the fetch index to 0, and it is accepted
only while ``ENABLE`` is 0 before and after the write and
``RING_STATUS.IDLE`` is 1. ``IDLE`` shows that the DMA holds no descriptor
in flight and no read or write on the bus. It reads 1 after reset. The
interface note (Ring idle and restart) gives both exactly.

The descriptor ring and DMA registers are present in both builds. The inline
build leaves the ring outputs unconnected, reads zero from the DMA inputs and
reads ``RING_STATUS.IDLE`` as 1. ``DMA_RD_OUT`` gives the read bursts issued
on AR whose last R beat has not arrived, and ``DMA_WR_OUT`` the write bursts
issued on AW whose B response has not arrived, at most 40 and 32 in the
lookaside build. Each counts from the handshake on AR or AW. ``DMA_RD_HWM``
keeps the largest ``DMA_RD_OUT`` seen since reset or since the last write to
it, and a write restarts it from the ``DMA_RD_OUT`` of the access cycle.
``DMA_RD_OUT`` counts descriptor reads as well as data reads. In the inline
build all three read 0.

``CNT_PRECODED`` counts the REs whose last ``m_axis_dl`` beat has been taken.
``CNT_DESC_DONE`` counts descriptors whose status write has had its B
response, whatever the response, and ``CNT_DESC_ERROR`` those among them with
a nonzero ``CAUSE`` or with ``BUS_ERROR`` set, as well as descriptors skipped
after a read error and descriptors refused for their ``STATUS_ADDR``. Both
count when the descriptor retires, as given in the interface note (Lookaside
bus errors).

Jobs
----

Firmware writes the staging registers and then reads ``JOB_PUSH``. The staging
registers keep their values after a push, so a series of similar jobs needs
only the fields that change. The fields are the raw job encodings:

========================  =========================================================
field                     encoding
========================  =========================================================
``N_RX``                  antennas, 1 to ``BUILD.MAX_RX``
``N_LAYERS``              layers, 1 to ``BUILD.MAX_LAYERS`` and at most ``N_RX``
``GROUP_SIZE``            REs in the group, 1 to 16
``DOWNLINK``              1 for a precoder job
``K``                     survivors, 1 to ``BUILD.MAX_K``
``SEGMENTS``              sorter segments, 1 to 16
``FILL``                  0 clamped counter-hypothesis, 1 worst metric
``MMSE``                  1 adds MMSE loading
``QAMj``                  0 QPSK, 1 16-QAM, 2 64-QAM, 3 256-QAM, 4 to 7 reserved
``ALPHA``                 radius constant, unsigned u8.8, nonzero
``N0``                    noise variance, unsigned u0.32, nonzero
``GAIN``                  LLR gain, unsigned u4.12
========================  =========================================================

The QAM code of a layer at or above ``N_LAYERS`` is not checked and not used.

A read of ``JOB_PUSH`` validates the staged job. When it is accepted, the job
enters the tail of the queue with the next sequence number, and the read
returns ``ACCEPTED`` = 1 and that number in ``SEQ``, with ``CAUSE`` = 0.
Sequence numbers start at 0 after reset and count modulo 16 over accepted
pushes only. When it is refused, the queue and the sequence number do not
change, the read returns ``ACCEPTED`` = 0, ``SEQ`` = 0 and the cause, and the
access ends with PSLVERR. A refusal also writes the cause into
``PUSH_CAUSE``, sets ``STATUS.PUSH_REFUSED`` and increments ``CNT_REFUSED``.
An accepted push leaves ``PUSH_CAUSE`` unchanged. When several field causes
apply, the lowest code is reported. A full queue is reported only for a job
that passes the field check, and the lookaside build reports code 12 before
any other.

=====  ==================  ====================================================
code   name                refused when
=====  ==================  ====================================================
0      ``NONE``            accepted
1      ``N_RX``            ``N_RX`` is 0 or above ``MAX_RX``
2      ``N_LAYERS``        ``N_LAYERS`` is 0, above ``MAX_LAYERS`` or above ``N_RX``
3      ``K``               ``K`` is 0 or above ``MAX_K``
4      ``SEGMENTS``        ``SEGMENTS`` is 0 or above 16
5      ``GROUP_SIZE``      ``GROUP_SIZE`` is 0 or above 16
6      ``ALPHA``           ``ALPHA`` is 0
7      ``N0``              ``N0`` is 0
8      ``QAM``             a layer below ``N_LAYERS`` has a reserved code
9      ``DOWNLINK``        ``DOWNLINK`` is 1 in a build without the precoder
10     ``QUEUE_FULL``      the queue holds 8 jobs
11     ``ALIGN``           a descriptor address is not 64-byte aligned
12     ``NO_QUEUE``        a push in the lookaside build
=====  ==================  ====================================================

The same field check (codes 1 to 9) is applied by the lookaside DMA to every
descriptor it fetches, together with the alignment check (code 11). The
inline build has the precoder and accepts downlink jobs. The lookaside build
has none, so it refuses downlink descriptors with code 9. It takes jobs from
the descriptor ring only, and refuses every push with code 12 whatever the
staged fields hold.

The queue holds 8 jobs. ``QUEUE.LEVEL`` gives the jobs waiting at the start
of the access cycle, and ``QUEUE.NEXT_SEQ`` the number that the next accepted
push will get. The ingress framer pops jobs as their groups start (see the
ingress note). In the lookaside build both fields read 0.

Status and interrupt
--------------------

=====  ===================  ==============================================
bit    name                 set by
=====  ===================  ==============================================
0      ``FRAMING_ERROR``    a framing error reported by the ingress
1      ``RANK_DEFICIENT``   a group whose pivot was floored
2      ``PATHS_DROPPED``    a sorter dropping a path
3      ``RETRY``            an engine retrying with a doubled radius
4      ``FALLBACK``         an engine falling back to the nearest point
5      ``PUSH_REFUSED``     a refused push
6      ``BUS_ERROR``        an AXI error response seen by the DMA
7      ``APB_ERROR``        an access to an unmapped offset
8      ``ROB_LATENCY``      a vector exceeding its ROB latency bound
9      ``DESC_DONE``        a status write that had its B response
10     ``DESC_ERROR``       a descriptor refused, aborted or skipped
11     ``RING_REFUSED``     a refused write to a ring register
=====  ===================  ==============================================

Status bits are sticky and cleared by writing one. ``irq_o`` is a level,
high while any bit is set in both ``STATUS`` and ``IRQ_ENABLE``. Enabling an
already set bit raises ``irq_o`` in the cycle after the access phase, and
clearing the bit or its enable drops it in the same way. ``ROB_LATENCY`` has
no counter, and several late vectors in one cycle set it once.

``FRAMING_SEQ`` holds the job sequence number of the most recent framing
error. When the ingress reports several framing errors in one cycle, the one
on the highest event index is kept.

Counters
--------

Each counter is 32 bits wide and saturates at 0xFFFF_FFFF. The events of all
``events_i`` entries are summed every cycle, so ``CNT_DROPPED`` adds the
``paths_dropped`` values and the other counters add the number of entries
with their flag set. ``CNT_REFUSED`` counts refused pushes.
``CNT_VECTORS`` counts the LLR records that the engines produce, one per RE,
also those of an aborted lookaside job that are never written.

Event timing
------------

We register the event inputs (``events_i`` and ``rob_late_i``) once, to keep
the adder tree over the events and the 32-bit counter increment in separate
cycles. An event presented in cycle t is summed at the clock edge that ends
cycle t and reaches its status bit, counter and ``FRAMING_SEQ`` at the edge
that ends cycle t + 1. A read whose access phase is in cycle t + 1 still
returns the old value, and ``irq_o`` can rise in cycle t + 2. APB-side events
(refused push, unmapped access, refused ring write) update ``STATUS``,
``CNT_REFUSED`` and ``PUSH_CAUSE`` at the edge that ends their access phase,
so ``irq_o`` can rise in the next cycle and the next access sees them.

Registers that show an input (``ROB_HWM``, ``RING_HEAD``, ``RING_STATUS``,
``DMA_RD_OUT`` and ``DMA_WR_OUT``) have no such delay and read the value of
the access cycle. A descriptor retirement therefore shows in ``RING_HEAD``
one cycle before it shows in ``CNT_DESC_DONE``.

Requests that meet
------------------

* A hardware set and a write-one-to-clear of the same status bit in one cycle
  leave the bit set, so no event is lost.
* A counter increment and a clearing write in one cycle leave the counter at
  that cycle's increment, so no event is lost. The increment of the access
  cycle is that of the events presented in the cycle before it. Events
  between a read of a counter and its clearing write are cleared with it,
  so firmware that needs an exact total reads and never clears.
* A push and a pop of the queue in one cycle are both done. The push is
  judged against the level at the start of the cycle, so a push into a full
  queue is refused even when the framer pops in the same cycle. We chose this
  to avoid a combinational path from the stream's TUSER to PRDATA and
  PSLVERR.
* A write to ``DMA_RD_HWM`` restarts the mark from the ``DMA_RD_OUT`` of the
  same cycle, and a read returns the largest value of the cycles before the
  access.
* APB accesses are one at a time, so a refused push, an unmapped access or a
  refused ring write never meets a write of the same status bit or counter,
  and two ring writes never meet.
* A counter at 0xFFFF_FFFF stays there until a write clears it.
* A write to a staging register changes only later pushes, because the
  queue holds a copy of each pushed job.

Ports
-----

===================  =========  ========================================================
port                 direction  use
===================  =========  ========================================================
``clk_i``            in         clock
``rst_ni``           in         asynchronous reset, active low
``apb_req_i``        in         APB4 request (``pra_apb_req_t``)
``apb_rsp_o``        out        APB4 response (``pra_apb_rsp_t``)
``events_i``         in         ``NumEvents`` event structs (``pra_event_t``)
``rob_late_i``       in         ROB latency bound exceeded by a vector this cycle
``rob_hwm_i``        in         ROB high-water mark, 8 bits
``jobq_view_o``      out        job queue, head at index 0 (``pra_jobq_view_t``)
``jobq_pop_i``       in         jobs popped from the head this cycle, 0 to 8
``irq_o``            out        level interrupt
``ring_base_o``      out        descriptor ring base, 64 bits
``ring_size_o``      out        ring size in descriptors, 16 bits
``ring_tail_o``      out        tail written by firmware, 16 bits
``ring_enable_o``    out        ring enable
``ring_restart_o``   out        accepted ring restart, one cycle after its access
``ring_head_i``      in         head published by the DMA, 16 bits
``ring_idle_i``      in         ``RING_STATUS.IDLE`` from the DMA, 1 in the inline build
``dma_rd_out_i``     in         read bursts outstanding, 8 bits
``dma_wr_out_i``     in         write bursts outstanding, 8 bits
===================  =========  ========================================================

The parameter ``HasPrecoder`` (default 0) selects whether downlink jobs are
accepted. ``NumEvents`` sets the length of ``events_i``, and ``RobHwmW``,
``RingPtrW`` and ``DmaOutW`` (8, 16 and 8 by default) the widths of the ROB,
ring and DMA ports.

Job check and queue
-------------------

The field check and the queue are separate modules, so the lookaside DMA can
apply the same check to its descriptors.

``pra_job_check`` is combinational. It takes the job and the raw 3-bit QAM
codes, because the job struct holds only the 2-bit order.

===================  =========  ===================================================
port                 direction  use
===================  =========  ===================================================
``job_i``            in         job fields (``pra_job_t``)
``qam_code_i``       in         8 raw QAM codes of 3 bits, layer 0 in bits 2:0
``refused_o``        out        the job breaks a rule
``cause_o``          out        lowest failing cause code (1 to 9), 0 when accepted
===================  =========  ===================================================

``pra_jobq`` keeps ``Cfg.job_queue_depth`` jobs in flops with the head at
entry 0. A push writes the entry at the level left after the pop of the same
cycle and replaces the job's ``seq`` with the next sequence number.

===================  =========  ===================================================
port                 direction  use
===================  =========  ===================================================
``clk_i``            in         clock
``rst_ni``           in         asynchronous reset, active low
``push_i``           in         push request, ignored while full
``push_job_i``       in         job to push (``pra_job_t``)
``full_o``           out        level equals the depth, before this cycle's pop
``next_seq_o``       out        number of the next accepted push
``level_o``          out        jobs queued, 0 to 8
``pop_i``            in         jobs popped from the head, at most the level
``view_o``           out        valid bits and jobs, head at index 0
===================  =========  ===================================================
