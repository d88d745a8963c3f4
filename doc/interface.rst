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
     - ``m_axis_dl``: precoded antenna samples (idle in this release)
   * - ``axi_req_o`` / ``axi_rsp_i``
     - lookaside
     - out / in
     - ``pra_axi_req_t`` / ``pra_axi_rsp_t``
     - AXI4 master, 512-bit data (not built yet)

Struct fields follow the AMBA signal names (``tvalid``, ``tdata``, ``tuser``,
``tlast``, ``tkeep``, ``tready``, ``psel``, ``penable`` and so on).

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
hold LLRs. ``tlast`` is set on the last beat of the record of the last
complete RE of a group. Records leave in the order of their REs, and groups in
the order of their jobs.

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
     - refused until the precoder is built

A push with a field outside its range, or into a full queue, is refused with
PSLVERR and counted, and the queue is unchanged. Every job leaves the queue
when the framer meets its start marker or skips it.

The registers and their fields are specified in :doc:`registers`.

Framing and errors
------------------

The framer pops the job whose number matches a start marker. The cases below
each set the framing error status bit, count one framing error and record the
job's sequence number.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - start marker matches the head job
     - normal group
   * - start marker matches a later queued job
     - the jobs ahead of it are popped, flagged and counted, and the group
       runs with the matching job
   * - start marker matches no queued job
     - the group is discarded up to the next start marker and the queue is
       unchanged
   * - start marker with an empty queue
     - the framer holds ``tready`` low until a job is pushed, then matches
   * - no ``tlast`` on the last beat of a complete group
     - error flagged, the group is complete and runs
   * - early ``tlast`` or early start marker in the channel part
     - the group is dropped whole, no context is loaded, and no LLR leaves
   * - early ``tlast`` or early start marker in the sample part
     - the complete REs run, and the last of them carries ``tlast`` on the
       LLR stream; a group with no complete RE produces nothing
   * - beats without a start marker after a group has ended
     - discarded up to the next start marker, one error

A group's context is loaded, and its vectors are dispatched, only after the
framer has closed the group, so a group cut after a long pause releases its
context slot exactly as a complete group does.

Rank-deficient groups, dropped paths, retries and fallbacks are not errors.
They set status bits and count, and the group's LLRs are still produced.

Downlink precoding
------------------

The precoder is not built in this release, and the rules below fix what it
will do. The channel columns of a downlink job are the uplink estimates H
(n_rx by n_layers). By reciprocity the downlink channel is H^T, so antenna
samples t = W x reach the users as r = H^T W x. The precoder uses

  W = conj(H D G^-1 D), with G = D (H^H H + N0 I) D,

scaled so that ||W||_F^2 = n_layers. Then H^T W is close to a scaled identity
for a well-conditioned channel with small N0, and firmware supplies the
estimates unconjugated. A one-layer case with h = [1, j] gives W proportional
to [1, -j] and a received amplitude of 2, where the unconjugated weights would
cancel the signal.

Lookaside descriptors
---------------------

The lookaside build is not built in this release. Every descriptor it fetches
will pass the same field checks as a pushed job (``pra_job_check``). A
descriptor that fails is not run: no data read is issued, an error status with
the refusal cause is written back for it, the interrupt is raised and the DMA
goes on with the next descriptor. A K of 0 or a group size of 0 can therefore
never reach an engine or a context.

Reset
-----

There is one clock domain, so reset is one event. Reset clears every control
state and valid bit but not RAM contents. While ``rst_ni`` is low and in the
first cycle after it rises, ``tready`` of ``s_axis_rx`` and ``pready`` of the
APB port are low and ``tvalid`` of the output streams is low. The first
transfer on any port is taken in the second cycle after reset ends. Jobs,
contexts, vectors in flight and counters are lost, and the sequence numbers
start again at 0.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - APB write-one-to-clear and a hardware set of one status bit
     - the bit stays set
   * - APB counter clear and an increment
     - the counter reads the increment after the clear
   * - push and a framer pop in one cycle
     - both take effect, and the push is judged against the queue level
       before the pop, so a push into a full queue is refused even when a
       pop happens in the same cycle
   * - several LLR units writing the reorder buffer
     - each writes its own bank, none waits
   * - several LLR units releasing context references
     - every release counts
   * - context load and the last release of another slot
     - both take effect
