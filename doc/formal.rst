Formal proofs
=============

We prove the ordering, ownership and progress rules of four units with
SymbiYosys, each at the smallest size where requests collide. Every proof
runs the unit as it is in ``rtl/`` inside a harness (``dv/formal/pra_*_formal.sv``)
that drives free inputs, assumes the contract of the neighbouring units and
keeps ghost state for the checks. The harness reads internal signals by
hierarchical name where a property is about a unit's own state.

Yosys takes immediate assertions only, so each property is written twice in
the harness: as an immediate assertion for the proof and as a concurrent
assertion under ``ifndef SYNTHESIS`` for Verilator. Every run starts with
reset asserted in the first step, and reset can be asserted again in any
later step.

``make formal`` runs every proof with ``sby`` and writes to ``build/formal/``.
A proof passes only if sby reports PASS within 180 seconds, so a failed,
undecided or broken run fails the target.

Sizes
-----

=====================  ===========================================================
Unit                   Size
=====================  ===========================================================
``pra_rob``            2 engines, ``rob_depth`` 2, 3-bit dispatch serial in the record
``pra_jobq``           ``job_queue_depth`` 3, pop of 0 to 3 entries per cycle
``pra_ctx_store``      2 engines (10 read requesters), 2 slots, ``max_layers`` 2
``pra_whiten_rr_arb``  4 requesters
=====================  ===========================================================

Note that ``pra_rob`` rejects a ``rob_depth`` below
``engine_queue_depth + engine_max_vectors + 1``, so the harness sets those to
0 and 1.

Environment
-----------

The harnesses assume the following:

* ``pra_rob``: at most one allocation per cycle and only into a bank with
  ``rob_free_o`` high. An engine writes only a slot it was given and has not
  written yet, in any order within its bank.
* ``pra_jobq``: a pop never exceeds ``level_o``.
* ``pra_ctx_store``: releases of a slot in one cycle never exceed loads
  minus earlier releases of it, slot and depth numbers are in range,
  ``re_count`` and ``n_layers`` are not zero, and the load inputs are held
  while a load is in progress.
* ``pra_whiten_rr_arb``: none.

Properties
----------

``pra_rob``. The harness puts the dispatch serial of each allocation into
the record that the engine writes, and it tracks every slot as free,
reserved or written.

* An allocation takes a free slot, and a release takes a written one.
* For every slot, the unit's own view of reserved and unwritten (the window
  from ``release_ptr_q`` of length ``count_q``, less ``full_q``) equals the
  harness view, so the unit accepts a write exactly when it is legal.
* Records leave in dispatch order, once each. The serial of every popped
  record is the next one expected, its record was written, and a serial is
  never reused while in flight.
* ``out_rec_o`` is held while ``out_valid_o`` is high and ``out_ready_i`` is
  low.
* With ``out_ready_i`` high, the oldest record is popped no later than 3
  cycles after the cycle in which it is written. Inside the unit, a written
  head that cannot issue because the output buffer is full issues in the
  next cycle if ``out_ready_i`` stays high.

``pra_jobq``. The payload of each push is kept by sequence number.

* ``level_o`` equals pushes minus pops and never exceeds the depth, and
  ``full_o`` is high exactly at the depth.
* Entry i is valid exactly when i is below the level, holds sequence number
  pops + i (mod 16) and carries the payload pushed with that number.
* ``next_seq_o`` equals the number of accepted pushes mod 16.

``pra_ctx_store``. The harness counts loads minus releases per slot from the
ports alone.

* A row is written only into a slot whose count is zero.
* ``count_q`` of every slot equals loads minus releases.
* ``rsp_valid_o`` equals ``req_ready_o`` of two cycles earlier.

``pra_whiten_rr_arb``.

* A grant goes only to a requester, and there is a grant whenever any
  request is up.
* While a requester waits, at most 3 grants used by others pass it.

Results
-------

The table lists the run times of ``make formal -j8`` on one machine. The
``pra_rob`` ordering and progress properties did not close under k-induction
or PDR within a few minutes, so they are checked by BMC to the depth given.
A cover run at the same depth shows that this depth reaches both banks full,
a full output buffer, a pop after the 3-bit serial wraps and a record that
waits the whole progress bound.

=====================  ===========================  ====================  =====  ======  ========
Unit                   Properties                   Proof                 Depth  Result  Run time
=====================  ===========================  ====================  =====  ======  ========
``pra_rob``            slot ownership, write check  k-induction (yices)   8      PASS    3 s
``pra_rob``            order, once, stable, bound   BMC (bitwuzla)        14     PASS    53 s
``pra_rob``            reach of the bounded run     cover (bitwuzla)      14     PASS    8 s
``pra_jobq``           all                          k-induction (yices)   8      PASS    3 s
``pra_ctx_store``      all                          k-induction (yices)   8      PASS    3 s
``pra_whiten_rr_arb``  all                          k-induction (yices)   8      PASS    3 s
=====================  ===========================  ====================  =====  ======  ========

Every harness was also run once against a one-line fault in its unit (or,
for the arbiter, a bound one lower in the harness), and each was caught.

The concurrent forms in the harnesses are compiled by Verilator
(``--lint-only``) only. No simulation drives the harnesses.
