# Praia-MIMO

Praia-MIMO is a massive-MIMO uplink detector and downlink precoder IP in
SystemVerilog. It turns frequency-domain samples and channel estimates from
up to 64 antennas into 8-bit max-log LLRs for up to 8 layers of QPSK to
256-QAM, with a relaxed K-best tree search (K up to 64) on four engines at
one 450 MHz clock, and it precodes up to 8 downlink layers onto 64 antenna
streams. Jobs are programmed over APB4. Two builds come from one
configuration struct:

- The inline build (`pra_inline`) takes samples on a 1024-bit AXI4-Stream,
  emits LLRs on a 256-bit AXI4-Stream and precoded samples on a 1024-bit
  AXI4-Stream.
- The lookaside build (`pra_lookaside`) does detection only and reads its
  jobs from a descriptor ring over a 512-bit AXI4 master (`pra_dma`).

Both tops place the same detection core (`pra_core`) behind their own front
end.

```
             APB4 <--> pra_csr (registers, job queue, descriptor ring, status, counters, irq_o)
                          |
 pra_inline               v jobs
 s_axis_rx --------> pra_ingress (skid buffer, pra_framer, pra_beat_route)
 (1024 bit)            | channel      | channel, samples         | downlink channel, symbols
        +--------------|--------------|-------------+            |
        | pra_core     v              |             |            v
        |          pra_gram           |             |       pra_precode --> m_axis_dl (1024 bit)
        |          (H^H H)            |             |            ^
        |              v              v             |            |
        |          pra_chol ---> pra_whiten         |            |
        |          (L, M)  |     (A, z, contexts,   |            |
        |                  |      dispatch)         |            |
        |                  +------------------------|------------+ downlink factor
        |                             v             |
        |                   pra_engine x4           |
        |                   (4 x pra_stage, pra_llr)|
        |                             v             |
        |                          pra_rob          |
        +-----------------------------|-------------+
                                      v
                                 pra_egress --> m_axis_llr (256 bit)

 pra_lookaside (detection only, the same pra_core without the downlink factor)
 AXI4 (512 bit) <--> pra_dma --> pra_framer --> pra_beat_route --> pra_gram, pra_whiten
                        ^   ring registers from pra_csr
                        +--- LLR records from pra_rob, written with the job status

 pra_stage: pra_stage_ctrl, pra_fetch, pra_extend (PC block, 8 PS blocks), 8 x pra_asort
```

## Features

- One configuration struct (`pra_pkg::pra_cfg_t`) for the inline and
  lookaside builds (64 antennas, 4 engines). A reduced configuration (16
  antennas, 2 engines) is synthesized through wrappers in `syn/wrappers`
  (see the known issues).
- AXI4-Stream framer with start markers and 4-bit group sequence numbers,
  recovery from missing or early TLAST and from sequence gaps, a registered
  TREADY, and one job per channel group.
- Gram matrix with 32 complex MACs and a block exponent per group, optional
  MMSE loading.
- Pivoted fixed-point Cholesky in V-BLAST order with a table-and-Newton
  reciprocal square root, a pivot floor and a rank-deficient flag.
- Whitening with 32 complex MACs, three group banks, four
  reference-counted context slots and dispatch to the engines in RE order.
- Relaxed K-best engines: PSK enumeration with a 19-stage PC block and
  pipelined CORDIC, 8 PS blocks of 2 PSK units per depth, distributed
  approximate sorting in up to 16 segments with hand-over, retry with a
  doubled radius and a nearest-point fallback, recirculation for 5 to 8
  layers. Each depth stage keeps four vector contexts, so the next vector
  fetches and extends while older ones still hold the output banks.
- LLR units with a metric table, MMSE bias removal, clamped or worst-metric
  fill, and a reorder buffer banked per engine.
- Downlink precoder with regularized zero-forcing weights from the shared
  Gram and Cholesky units, power normalization per group through the
  reciprocal square root, double-buffered weights and 64 complex MACs,
  sized by `Cfg.max_rx` (16 antennas in the reduced build).
- Lookaside DMA: descriptor ring with head and tail, whose register writes
  are refused with PSLVERR and `STATUS.RING_REFUSED` when they would break
  the ring (a tail that does not move forward over free slots, a resize of
  a busy or enabled ring, an unaligned base), the shared job check
  plus an alignment check on every descriptor, INCR bursts of up to 256
  bytes that never cross 4 KB, 32 read bursts in flight with buffer space
  reserved before each, LLR and status writes after every B response, abort
  and recovery on SLVERR or DECERR.
- RAMs above 4,096 bits map to ASAP7 fakeram and fakeregfile macros in
  synthesis (`syn/asap7/`), behind `pra_ram_1p` and `pra_ram_1r1w`.

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL, one module per file, with `pra_inline.f` and `pra_lookaside.f` |
| `dv/` | unit testbenches (`dv/unit`), Python checks (`dv/py`), inline harness and tests (`dv/top`), lookaside harness and tests (`dv/lookaside`), the register map table generated from the registers note (`dv/tests/cases`), proofs, mutants |
| `model/` | bit-exact C++ models of detection and precoding, double-precision references, `pra_ber` |
| `doc/` | interface, registers, algorithm, microarchitecture notes, design review, verification, synthesis, layout |
| `include/` | C register header `pra_regs.h` |
| `syn/` | lint waivers, synthesis scripts and macro tiles, table generators |

## Use

Tools: Verilator 5, slang, Yosys with the slang frontend, SymbiYosys, g++
and Python 3 with NumPy and SciPy. `.ci/run` installs NumPy and SciPy with
pip and g++, make and ccache with apt when they are missing, and builds
without ccache if it cannot be installed. The test commands are:

```
make test VARIANT=inline SEED=3
make test VARIANT=lookaside SEED=3
```

Each runs every unit testbench (`dv/unit`), the Python checks (`dv/py`), a
short accuracy sweep and every top-level test of its build (`dv/top/tests`
or `dv/lookaside/tests`) through `build/pra_sim`, and ends with a line
`N passed, N failed`. Tests listed in `dv/known_failures.txt` are reported
separately and do not fail the run (the list is empty now).

| target | what it does |
|---|---|
| `make lint` | Verilator -Wall and slang on both builds and the reduced top (`syn/wrappers/pra_inline_reduced.sv`), waivers with reasons in `syn/lint/verilator.vlt` |
| `make elab VARIANT=...` | Yosys elaboration with checks for latches, loops, undriven and multiply driven nets |
| `make test VARIANT=...` | all tests above |
| `make formal` | SymbiYosys proofs of the ROB, job queue, context store, arbiter, sorter, sorter walker and the DMA read and write paths (`doc/formal.rst`) |
| `make mutants` | the drawn RTL mutants of `dv/mutants/mutants.tsv` against their unit tests |
| `make coverage` | line, branch and cover point coverage of the tests of both builds (`build/cov`) |
| `make test-build` | every build that the two test lists use, in one parallel make |
| `make sim`, `make sim-lookaside` | build the harnesses `build/pra_sim` and `build/pra_sim_lookaside` |
| `make throughput` | the 4,096-vector throughput run of the inline build |
| `make throughput-lookaside` | the same case through the DMA, memory latency 100 cycles |
| `make precode-sqnr` | the precoder SQNR run, 2,048 REs at condition number 100 |
| `make ber` | the full accuracy sweep of `model/pra_ber` |
| `make ber-quick` | the short accuracy sweep that `make test` runs |
| `make synth UNIT=...` | ASAP7 synthesis and timing of one unit, against the timing models of its black boxes, and the unit's own timing models |
| `make synth-timing UNIT=... [SYNTH_PARTIAL=1]` | the timing of a finished run again, or of a partial run that leaves black boxes without a model open |
| `make gls UNIT=...` | gate-level simulation of a unit's netlist in Icarus from an all-X start |
| `make gls-top UNIT=...` | one top-level test with every instance of a unit taken from its netlist, in Verilator |
| `make pnr UNIT=...` | place and route of a flat unit with the stock flow, and the routed checks (`doc/layout.rst`) |

`make elab` checks each top flat with its engines emptied, and the engine
and one stage by runs of their own, because the engines and stages are
identical instances (`doc/verification.rst`, "Elaboration"). The harnesses
link `pra_stage` as a library verilated once (`dv/stage_lib.mk`).

CI runs `.ci/run` on a clean clone: `make lint`, `make elab` for both
builds, both `make test` commands above, `make formal`, `make mutants` and
`make coverage`, and it fails if any of them fails. The last timed run, on
commit a6b4d2b, passed in 48.5 minutes on a loaded machine, with the mutants
(26.6 minutes) and the inline elaboration (26.2 minutes) as the longest
checks. The run of commit 3e0c39c took 21.2 minutes (`doc/verification.rst`,
"CI runs").

The harness takes the options of the requirements, for example:

```
build/pra_sim --variant inline --rx 64 --layers 4 --qam 64,64,64,64 --k 32 \
  --segments 16 --esn0 20 --vectors 4096 --seed 11
build/pra_sim --variant inline --dl --tx 64 --layers 8 --cond 100 --vectors 2048
build/pra_sim --variant lookaside --ring 256 --jobs 40 --backpressure 30
model/pra_ber --k 32 --qam 64 --esn0 14:24:0.5 --vectors 200000
```

`build/pra_sim` hands a lookaside run to `build/pra_sim_lookaside`, which
`make sim-lookaside` builds. `model/pra_ber` is built by `make model-tools`.

## Measured results

Uplink: four 64-QAM layers, 64 antennas, K = 32, 16 segments, alpha 0.25,
group size 16, i.i.d. Rayleigh channels. Downlink: eight layers, 64
antennas, condition number 100. The figures were measured on commit
be5194c (`doc/verification.rst`, "Results" and "Accuracy results"). The
full accuracy sweep ran on commit 1dbd5b8 with the same model, and the
mutant and coverage rows are of the CI run of commit a6b4d2b
(`doc/verification.rst`, "CI runs").

| figure | target | measured | make target |
|---|---|---|---|
| LLR mismatches against the model, 4,096 vectors at 20 dB | 0 | 0 | `make throughput` |
| cycles per vector per engine, average | at most 45 | 39.02 | `make throughput` |
| LLR mismatches through the DMA, same case | 0 | 0 | `make throughput-lookaside` |
| cycles per vector per engine through the DMA | at most 45 | 39.26 | `make throughput-lookaside` |
| data read bursts of 256 bytes in flight, high-water mark | at least 32 | 32 | `make throughput-lookaside` |
| read bursts in flight with descriptor reads (`DMA_RD_HWM`) | reported | 33 | `make throughput-lookaside` |
| gap to double-precision strict-sort K-best at BER 1e-3, 14 to 24 dB, 200,000 vectors a point | at most 0.3 dB | 0.000 dB (22.728 against 22.727 dB) | `make ber` |
| the same gap, short sweep of CI (20 to 24 dB, 20,000 vectors a point) | at most 0.3 dB | 0.000 dB | `make ber-quick` |
| L, and A formed from M, against NumPy, condition 1 to 100, RTL of the group pipeline | 2^-10 | L 6.23e-6, A 3.19e-6 | `make test` (`test_factor_rtl`) |
| L and whitened samples A y against NumPy, contexts of the top, i.i.d. | 2^-10 | L 2.86e-6, A y 1.9e-5 | `make test` (`test_top_factor`) |
| L and M against a double-precision factor of the same Gram matrix, condition 1 to 100 | 2^-10 | L 4.11e-6, M 3.01e-6 | `make unit-pra_chol` |
| precoder SQNR against double precision, 2,048 REs | at least 45 dB | 75.26 dB | `make precode-sqnr` |
| precoder sample mismatches against the model, same run | 0 | 0 | `make precode-sqnr` |
| precoder weights against NumPy, eight runs from i.i.d. to condition 100, worst | 2^-10 | 6.9e-4 | `make test` (`test_precode_weights`) |
| factorization cycles, four layers | at most 150 | 147 | `make unit-pra_chol` |
| factorization cycles, eight layers | stated | 291 | `make unit-pra_chol` |
| whitening cycles per four-layer 64-antenna group | 180 | 148 | `make unit-pra_whiten` |
| ROB high-water mark | reported | 53 | `make throughput` |
| largest latency over its bound B(v) | at most 1 | 0.213 | `make throughput` |
| largest latency over the stage bound E(v), from admission | at most 1 | 0.301 | `make throughput` |
| bank-pair occupancy per vector, stages 0 to 3 | at most 90 cycles each | 74.13, 72.83, 72.83, 56.40 | `make throughput` |
| requests of an aborted job after the error response in cycle t, seeds 1 to 5 | none after t + 1 | none after t + 1 | `make test VARIANT=lookaside` (`abort_reaction_reads`, `abort_reaction_writes`) |
| `irq_o` after an error response in cycle t, seeds 1 to 5 | in cycle t + 2 | t + 2 in every case | `make test VARIANT=lookaside` (`bus_errors_interrupt`) |
| mutant rows killed, proved equivalent, waived, open (53 rows, 26 control, 27 data) | all killed or proved, at most 2 waived | 46, 5, 2, 0 | `make mutants` |
| RTL line coverage, both builds, seed 3 | 90 % | 98.7 % | `make coverage` |
| RTL branch coverage, same run | 90 % | 97.7 % | `make coverage` |
| cover points of the test plan hit | all | 66 of 66 | `make coverage` |

Uplink rate by group size, 256 vectors at seed 11, from `build/pra_sim
--variant inline --rx 64 --layers 4 --qam 64,64,64,64 --k 32 --segments 16
--esn0 20 --vectors 256 --seed 11 --group N` on commit be5194c:

| group size | cycles per vector | cycles per vector per engine |
|---|---|---|
| 1 | 148.54 | 594.17 |
| 4 | 38.52 | 154.08 |
| 16 | 11.66 | 46.64 |

The factorization sets the rate at the small sizes. At group size 16 the
short run includes the fill of the first group, which the 4,096 vectors of
`make throughput` spread out. The downlink rate of the `make precode-sqnr`
run is 304.2 cycles per group of 16 REs (19.0 per RE), and
`doc/verification.rst` tables it by layers and group size.

## Implementation results

Synthesis before placement at 2.22 ns on ASAP7 (`make synth UNIT=<unit>`),
with setup at the slow corner and hold at the fast corner on data pins.
RAMs above 4,096 bits are macros. Large units are synthesized block by
block, and a parent is timed against the timing models of its blocks. Each
row is one run of its unit without the blocks that have runs of their own.
Several rows are of commits whose RTL has changed since, among them
`pra_rob` (bank-write registers of b0cf8c8) and `pra_extend` (resets of
f0df057). Hold at the macro pins (a flat 50 ps hold time) is repaired
only in the layouts.

| unit | cells | area (µm²) | setup slack (register to register) | hold slack | commit | make target |
|---|---|---|---|---|---|---|
| `pra_extend` | 278,321 | 36,751 | +160.8 ps (+160.8 ps) | +30.8 ps | 1dbd5b8 | `synth UNIT=pra_extend SYNTH_CORES=2` |
| `pra_asort` (8 macros) | 6,397 | 1,279 | +534.5 ps (+972.0 ps) | +14.4 ps, +1.1 ps at the macros | 1dbd5b8 | `synth UNIT=pra_asort SYNTH_CORES=2` |
| `pra_llr`, against its table and scaling models | 40,983 | 4,977 | +172.1 ps (+332.1 ps) | +21.0 ps | 53cac4c | `synth UNIT=pra_llr` |
| `pra_engine`, own logic | 163,860 | 20,256 | +967.8 ps (+967.8 ps) | +36.2 ps | f681b1d | `synth UNIT=pra_engine` |
| `pra_chol`, own logic | 83,386 | 11,211 | +793.7 ps (+793.7 ps) | +24.9 ps | 02f5db0 | `synth UNIT=pra_chol` |
| `pra_gram`, against its lane model (48 macros) | 104,907 | 18,287 | +527.2 ps (+527.2 ps) | +1.1 ps at the macros | 53cac4c | `synth UNIT=pra_gram` |
| `pra_whiten`, own logic | 20,413 | 14,477 | +359.8 ps (+1,010.2 ps) | -11.8 ps into the context store model, -30.0 ps at the macros | 1dbd5b8 | `synth UNIT=pra_whiten SYNTH_CORES=2` |
| `pra_precode`, with former and apply, without lanes | 170,204 | 41,017 | +282.3 ps (+282.3 ps) | -30.0 ps at the macros | 86b33bb | `synth UNIT=pra_precode CONFIG=boundary` (`doc/synthesis.rst`) |
| `pra_ingress` | 22,767 | 3,566 | +159.1 ps (+1,258.2 ps) | +26.7 ps | f681b1d | `synth UNIT=pra_ingress` |
| `pra_rob` (48 macros) | 35,897 | 9,172 | +127.7 ps (+471.8 ps) | +10.0 ps, -1.9 ps at the macros | 1dbd5b8 | `synth UNIT=pra_rob SYNTH_CORES=2` |
| `pra_dma` (8 macros) | 33,315 | 6,978 | +699.0 ps (+976.4 ps) | +15.7 ps, -30.0 ps at the macros | 1dbd5b8 | `synth UNIT=pra_dma SYNTH_CORES=2` |

Each top is timed whole against the models of its units, and the engine,
factorization and precoder are also timed with their blocks in place on
commit 0bc39f6 ("Whole-top timing" and "Whole-unit timing" in
`doc/synthesis.rst`). The unconstrained
endpoints are fed by unit outputs that the netlists tie low, and each kind
was traced to its tie cell.

| top | cells of own logic | setup slack | hold slack | hold at macro pins | unconstrained endpoints | commit | make target |
|---|---|---|---|---|---|---|---|
| `pra_inline` | 90,452 | +296.4 ps | +1.4 ps | -1.6 ps | 22 (tied outputs) | cd6a6ac | `synth-timing UNIT=pra_inline` |
| `pra_lookaside` | 73,616 | +423.1 ps | +1.4 ps | -30.0 ps | 16 (tied outputs) | cd6a6ac | `synth-timing UNIT=pra_lookaside` |
| `pra_inline` reduced | 78,293 | +307.2 ps | +1.4 ps | -1.6 ps | 13 (tied outputs) | cd6a6ac | `synth-timing UNIT=pra_inline CONFIG=reduced` |

The tops have not been timed on the current RTL. The units were run again
on commit 1dbd5b8, but `pra_llr`, `pra_engine`, `pra_gram`, `pra_precode`
and the reduced units had no finished run when we stopped ("Whole-top
timing" in `doc/synthesis.rst`).

The units timed whole with their blocks in place:

| unit | setup slack | hold slack | make target |
|---|---|---|---|
| `pra_engine` | +332.1 ps | +21.0 ps | `synth-timing UNIT=pra_engine` |
| `pra_chol` | +140.8 ps | +24.9 ps | `synth UNIT=pra_chol` |
| `pra_precode` | +296.4 ps | +25.3 ps, -30.0 ps at the macros | `synth-timing UNIT=pra_precode` |

Two blocks fail setup at their own 666 ps port budgets and pass in their
parent, `pra_chol_column` (-395.2 ps alone at 1b930f9 and 1dbd5b8, +140.8 ps in
`pra_chol` with its earlier netlist) and `pra_chol_subst` (-228.1 ps alone,
+171.8 ps in `pra_chol`). Summed over the runs of all their parts ("Top
totals" in `doc/synthesis.rst`), the inline top comes to 10.4 million cells
and 1,424,509 µm², the lookaside top to 8.8 million cells and 1,216,739 µm²,
and the reduced top to 7.1 million cells and 959,422 µm² with the full-size
precoder. With the 16-antenna precoder runs of "Reduced configuration" in
place of the full-size ones, the reduced top comes to about 6.2 million
cells and 845,308 µm².

Gate-level simulation (`doc/verification.rst`, "Gate-level simulation"):

| check | netlists that passed | failed |
|---|---|---|
| `make gls UNIT=...`, Icarus from an all-X start, every control output known after reset | `pra_ingress`, `pra_rob` (before b0cf8c8), `pra_asort`, `pra_dma`, `pra_llr`, `pra_llr_table`, `pra_llr_scale`, `pra_engine`, `pra_egress`, `pra_csr`, `pra_gram`, `pra_ctx_store`, `pra_chol`, `pra_chol_scalars`, `pra_chol_rows`, `pra_chol_subst`, `pra_chol_pivot`, `pra_chol_column`, `pra_whiten`, `pra_whiten_mac`, `pra_precode`, `pra_precode_form`, `pra_precode_apply`, `pra_extend`, `pra_psk`, six product lanes, and the own logic of the three tops | `pra_chol_matrix` (known issues) |
| `make gls-top UNIT=...`, `top-dl_reset_mid` with every instance of the unit from its netlist, output equal to the RTL run | `pra_rob` (before b0cf8c8), `pra_ingress`, `pra_asort` (128 instances), `pra_egress`, `pra_csr`, `pra_ctx_store`, six product lanes, `pra_llr_table`, `pra_llr_scale`, `pra_llr`, `pra_chol_scalars`, `pra_chol_pivot`, `pra_chol_matrix`, `pra_chol_rows`, `pra_chol_subst`, `pra_chol_column` (1b930f9), `pra_chol`, `pra_gram`, `pra_whiten_mac`, `pra_whiten`, `pra_precode`, `pra_precode_form` (f2046b7), `pra_precode_apply`, `pra_extend` (16 instances, f0df057), `pra_engine` (4 instances, f0df057), and the own logic of `pra_inline` (f0df057, all but the ROB latency, which the netlist does not keep). `pra_dma` and the own logic of `pra_lookaside` passed `bus_errors_reset_mid` in the lookaside harness | none |

Place and route at 2.22 ns (`make pnr UNIT=<unit>`, `doc/layout.rst`). The
blocks below pass with every net routed, no DRC violation and no negative
slack at either corner, on the extracted parasitics. The other blocks and
units are listed under the known issues.

| block | cells after placement | setup, slow corner | hold, fast corner | hold, slow corner | commit |
|---|---|---|---|---|---|
| `pra_egress` | 3,553 | +749.7 ps | +27.1 ps | +36.1 ps | 0a0985c |
| `pra_asort` | 7,210 | +448.7 ps | +9.8 ps | +46.0 ps | 0a0985c |
| `pra_gram_lane` | 7,573 | +52.6 ps | +36.7 ps | +66.2 ps | cebadf3 |
| `pra_precode_lane` | 9,555 | +45.9 ps | +47.6 ps | +81.4 ps | 0a0985c |
| `pra_psk` | 9,660 | +157.8 ps | +23.4 ps | +25.1 ps | 0a0985c |
| `pra_csr` (before the ring write checks) | 15,259 | +201.7 ps | +18.1 ps | +17.6 ps | 92cdb6b |

## Known issues

- CI misses its half-hour aim. The run of commit a6b4d2b took 48.5 minutes
  on a loaded machine, and that of 3e0c39c 21.2 minutes.
- `make pnr` fails as a whole, because it refuses `pra_whiten_mac` and
  `pra_precode_apply`, whose lanes are black boxes (`doc/layout.rst`,
  "Units"). Their lanes are laid out as blocks of their own.
- The `pra_rob` layout misses hold. After global routing the repair stopped
  with -76.6 ps at the write data pins of its bank macros (best figure).
- The `pra_ingress` layout has not finished. Its best figures, after global
  routing, are +16.5 ps of hold and +10.3 ps of setup at `events_o`, which
  is combinational from `jobq_view_i` and so carries both port budgets.
- The `pra_csr` layout is of commit 92cdb6b, before the ring write checks
  of db45e59 changed the block, and has not been run again.
- The `pra_ctx_store` layout misses hold at the fast corner by 10.0 ps at
  the write data pins of its row macros, after the repair had met hold with
  10.1 ps on the global route parasitics (first attempt, commit 92cdb6b).
- Nine blocks of the `make pnr` list have no layout. `pra_whiten_lane`,
  `pra_chol_scalars`, `pra_precode_form_lane`, `pra_dma` and
  `pra_chol_subst_lane` have not finished, and `pra_llr_scale`,
  `pra_chol_rows_lane`, `pra_chol_pivot` and `pra_llr_table` need 14 to
  20 GB each.
- The larger units cannot be routed flat, because 60,000 ASAP7 cells need
  about 18 GB, and none was split: `pra_extend`, `pra_chol_column`,
  `pra_chol_matrix`, `pra_chol_subst`, `pra_precode_form`, `pra_gram`,
  `pra_llr`, `pra_whiten_mac`, `pra_precode_apply`, `pra_whiten`,
  `pra_chol`, `pra_precode`, `pra_engine` and the three tops. The
  requirements' `make pnr` build, the reduced top, is one of them.
- Before placement, hold fails by up to 30 ps at macro pins driven straight
  from a port or flop (-30.0 ps at the DMA read buffer). Only the flow's
  hold repair clears this, and it runs only in the layouts.
- The whole-top timing is of commit cd6a6ac, with the `pra_extend` model of
  d4017dc, so it predates the ROB bank-write registers, the resets, the
  block port budgets, the precoder factor reads and the ring write checks.
  A rerun on commit 1dbd5b8 finished 24 of its 34 unit runs and was stopped
  before `pra_llr`, `pra_engine`, `pra_gram`, `pra_precode`, `pra_ingress`
  and the reduced units, so no top was timed again.
- `pra_chol_rows` alone fails its flat 666 ps budget by 4.4 ps at `x_o`,
  which its lanes drive under the budget that `pra_chol` gives them
  (commit 1dbd5b8). In `pra_chol` the path had +385.1 ps (earlier run).
- `pra_llr` has no timing model, because a model-only run was stopped
  unfinished after 17 minutes, so `pra_engine` links its netlist instead.
- Whole-top hold from a unit output is timed with that output's longest
  clock-to-output delay, so a shorter path is not seen. The thinnest margin
  found is +1.4 ps into `beat_i` of `pra_whiten`.
- No complete top netlist runs in a test, because the unit netlists of the
  reduced top come to about 8.2 million cells and would need roughly 80 to
  100 GB. Every unit and the own logic of the two full tops ran one at a time.
- The gate-level reset check of `pra_chol_matrix` fails on X pessimism of the
  cell models, where a bit is ANDed with its own inverse (`make
  gls-reconverge`). The RTL loads the same value, and `make gls-top` passes.
- The gate-level runs of `pra_rob` alone are of its netlist from before
  b0cf8c8. Its current RTL ran only inside the own logic of the two full
  tops, where the reset check sees the outputs of the top.
- The top-level run of `pra_precode_form` is of its f2046b7 netlist. Its RTL
  changed in f0df057 and c87eb60, and the c87eb60 netlist passed only the
  reset check.
- Of the `make gls-top` runs, only those of `pra_gram_lane`,
  `pra_chol_column` and `pra_engine` started their netlist flops from random
  values. The earlier runs predate commit 9f296f6 and most likely started
  them at 0.
- With the RTL assertions in, the `pra_extend` library of `make gls-top`
  fires assertions of the PC, PS and PSK blocks in cycle 7, and the cause is
  not known. The RTL run passes with them, and the netlist has none.
- The reduced build (16 antennas, two engines) is only synthesized and
  linted. No elaboration or top-level test runs it, because the harnesses
  build the full-size tops. Its precoder has a unit test
  (`make unit-pra_precode_reduced`).
- The latency checks are loose. At full load E(v) is 3,300 to 4,400 cycles
  against latencies near 500, so a stall shorter than about 4,000 cycles can
  pass `make throughput`. B(v) and E(v) are argued in the engine note, not
  proved, and the ROB's own late flag catches only a hang.
- While an engine holds a vector with K above 43 and one of more than four
  layers, it admits at most three vectors, to avoid a survivor-slot
  deadlock (engine note, "Deadlock"), so such groups run slower. K = 32 is
  not affected.
- `make gls` uses macro models that hold their read data, and nothing here
  shows whether the real macros do. The platform's models do not. Every RAM
  user takes its read data in the cycle after the read, which we checked by
  reading the RTL and by simulating copies of the RAM models that scramble
  the read data after write and idle cycles (`doc/verification.rst`, "Read
  data timing"). No gate-level run uses macro models that do not hold.
- The slow-group check of `unit-pra_whiten` expects the group's reference
  count to be 1 two cycles after its fourth release, so it fails when the
  fifth release comes within those two cycles. That happened in one run with
  noise on an idle RAM output (`doc/verification.rst`, "Read data timing").
  Without the noise the test passed at seeds 1 to 13.
- After `RING_CTRL.ENABLE` is cleared with descriptors still to fetch, no
  register shows the fetch index or an idle DMA, so firmware must set
  ENABLE again and wait for `RING_HEAD` to equal `RING_TAIL` before it
  resizes the ring (design review RR-06).
- The ring indices cannot be restarted. A ring that must start again at
  index 0, or shrink to `RING_HEAD` or below, needs a reset of the block,
  which also abandons the descriptors in flight (design review RR-09).
- With payload inputs driven X while their valid is low, `cfg_ready_o` of
  `pra_asort` goes X in `make gls`, because it depends on the context in
  `cfg_i`.
- Mutants M25 and M42 are proved equivalent only under conditions that the
  assertions `sort_cfg_ready_a` and `slot_only_on_load_a` check. The latter
  compares values, so it would not see a slot rewritten with its own value.
- The ingress testbench feeds its model from the skid buffer output inside
  the DUT, so only the top-level tests check the skid buffer.
- Lookaside resets in the LLR-write and status-write phases seldom have a
  read burst in flight, because the DMA reads later jobs far ahead. No
  second error response is injected on the reads or LLR writes of a job that
  is already aborted, because the harness places one data error per job.
- Registers that show an input are checked only for 0, because the register
  check runs from reset with no traffic. A counter write with PSTRB 0, which
  clears the counter, is not tested.
- The scaled-identity, phase and gain checks of the precoder weights run
  only up to condition number 3, because the loading moves H^T W away from
  the identity above that. Saturation is checked against the model only.
- A `Cfg` with other segment counts or bank depths than the shipped builds
  is not supported. Some ports are sized by the package constants
  `MaxSegments` and `BankDepth`, and no elaboration check ties them to `Cfg`.
