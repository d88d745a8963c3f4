# Praia-MIMO

Praia-MIMO is a massive-MIMO uplink detector and downlink precoder IP in
SystemVerilog. It turns frequency-domain samples and channel estimates from
up to 64 antennas into 8-bit max-log LLRs for up to 8 layers of QPSK to
256-QAM, with a relaxed K-best tree search (K up to 64) on four engines at
one 450 MHz clock, and it precodes up to 8 downlink layers onto 64 antenna
streams. Jobs are programmed over APB4. Two builds come from one
configuration struct:

- the inline build (`pra_inline`) takes samples on a 1024-bit AXI4-Stream,
  emits LLRs on a 256-bit AXI4-Stream and precoded samples on a 1024-bit
  AXI4-Stream;
- the lookaside build (`pra_lookaside`) does detection only and reads its
  jobs from a descriptor ring over a 512-bit AXI4 master (`pra_dma`).

Both tops place the same detection core (`pra_core`: Gram, factorization,
whitening, engines and reorder buffer) behind their own front end.

```
            APB4 --> pra_csr (job queue, descriptor ring, status, counters, irq_o)
                        |
 s_axis_rx --> pra_ingress --+--> pra_gram --> pra_chol --+--> pra_precode --> m_axis_dl (1024 bit)
 (1024 bit)    (framer)      |    (H^H H)     (L, M)      |    (inline only)
 or AXI4 <--> pra_dma        +--------------------------> pra_whiten (A, z, contexts, dispatch)
 (lookaside)                                              |
                      +-----------------------------------+
                      v
               pra_engine x4 (4 depth stages: pra_fetch, pra_extend, 8 x pra_asort; pra_llr)
                      |
                      v
                   pra_rob --> pra_egress --> m_axis_llr (256 bit)
                           \-> pra_dma LLR and status writes (lookaside)
```

## Features

- One configuration struct (`pra_pkg::pra_cfg_t`) for the full inline and
  lookaside builds (64 antennas, 4 engines) and the reduced build (16
  antennas, 2 engines).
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
- Lookaside DMA: descriptor ring with head and tail, the shared job check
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
and Python 3 with NumPy and SciPy. `.ci/run` installs SciPy with pip and
ccache with apt when they are missing, and builds without ccache if it
cannot be installed. The test commands are:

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
| `make lint` | Verilator -Wall and slang on both builds, waivers with reasons in `syn/lint/verilator.vlt` |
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
| `make synth UNIT=...` | ASAP7 synthesis and timing of one unit, against the timing models of its black boxes, and the unit's own timing models |
| `make synth-timing UNIT=... [SYNTH_PARTIAL=1]` | the timing of a finished run again; a partial run leaves black boxes without a model open |
| `make gls UNIT=...` | gate-level simulation of a unit's netlist in Icarus from an all-X start |
| `make gls-top UNIT=...` | one top-level test with every instance of a unit taken from its netlist, in Verilator |
| `make pnr UNIT=...` | place and route of a flat unit with the stock flow, and the routed checks (`doc/layout.rst`) |

`make elab` reads each top at the full configuration with Yosys and checks
it flat, with the engines emptied. The engine (with its stages emptied) and
one stage are checked by runs of their own, because the four engines and the
four stages of each are identical instances. The runs also rule out a
combinational loop through an emptied unit (`doc/verification.rst`, CI
time). The harness builds verilate `pra_stage` once as a library and link it
into every stage instance (`dv/stage_lib.mk`).

CI runs `.ci/run` on a clean clone. It runs `make lint`, `make elab` for
both builds, `make test VARIANT=inline SEED=3`, the same for the lookaside
build, `make formal`, `make mutants` and `make coverage`, side by side where
they do not share build folders, and fails if any of them fails. The last
timed run, on a clean clone of commit e7dc330 with `CI=true` and an empty
`HOME`, passed in 46.2 minutes on the 8-core machine while two layouts and
other builds shared it: 78 inline and 64 lookaside tests, both
elaborations, 33 proofs, the mutants (33.1 minutes, the longest check) and
coverage (`doc/verification.rst`, CI time). The run of commit 3e0c39c,
with less other work on the machine, took 21.2 minutes.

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
antennas, condition number 100.

| figure | target | measured | make target |
|---|---|---|---|
| LLR mismatches against the model, 4,096 vectors at 20 dB | 0 | 0 | `make throughput` |
| cycles per vector per engine, average | at most 45 | 39.02 | `make throughput` |
| LLR mismatches through the DMA, same case | 0 | 0 | `make throughput-lookaside` |
| cycles per vector per engine through the DMA | at most 45 | 39.26 | `make throughput-lookaside` |
| read bursts in flight (`DMA_RD_HWM`, descriptor reads included) | at least 32 | 33 | `make throughput-lookaside` |
| gap to double-precision strict-sort K-best at BER 1e-3 | at most 0.3 dB | 0.000 dB | `make ber` |
| L against NumPy, relative Frobenius error, condition up to 100 | 2^-10 | 4.1e-6 | `make unit-pra_chol` |
| A against NumPy, contexts of the top | 2^-10 | 1.9e-5 | `make test` (`test_top_factor`) |
| precoder SQNR against double precision, 2,048 REs | at least 45 dB | 75.26 dB | `make precode-sqnr` |
| precoder sample mismatches against the model, same run | 0 | 0 | `make precode-sqnr` |
| factorization cycles, four layers | at most 150 | 147 | `make unit-pra_chol` |
| factorization cycles, eight layers | stated | 291 | `make unit-pra_chol` |
| whitening cycles per four-layer 64-antenna group | 180 | 148 | `make unit-pra_whiten` |
| ROB high-water mark | reported | 53 | `make throughput` |
| largest latency over its bound B(v) | at most 1 | 0.213 | `make throughput` |
| largest latency over the stage bound E(v), from admission | at most 1 | 0.301 | `make throughput` |
| bank-pair occupancy per vector, stages 0 to 3 | at most 90 cycles each | 74.13, 72.83, 72.83, 56.40 | `make throughput` |
| precoder weights against NumPy, relative Frobenius error, condition up to 100 | 2^-10 | 6.9e-4 | `make test` (`test_precode_weights`) |
| requests of an aborted job after the error response in cycle t | none after t + 1 | none after t + 1 | `make test VARIANT=lookaside` (`abort_reaction_reads`, `abort_reaction_writes`) |
| `irq_o` after an error response in cycle t | in cycle t + 2 | t + 2 in every case | `make test VARIANT=lookaside` (`bus_errors_interrupt`) |
| mutant rows killed, proved equivalent, waived, open (48 rows, 24 control, 24 data) | all killed or proved, at most 2 waived | 41, 5, 2, 0 | `make mutants` |
| RTL line coverage, both builds, seed 3 | 90 % | 98.7 % | `make coverage` |
| RTL branch coverage, same run | 90 % | 97.7 % | `make coverage` |
| cover points of the test plan hit | all | 66 of 66 | `make coverage` |

The figures of `make throughput`, `make throughput-lookaside` and
`make precode-sqnr` were measured on a clean clone of commit 785b76c, whose
RTL, harnesses and model are those of the tree as it stands, and were the
same as on the earlier commit 7094385. The factorization, whitening,
NumPy, mutant and coverage figures were printed by the CI run of commit
e7dc330. The BER gap is from an earlier full run of
`make ber` (`doc/verification.rst`); the short sweep of `make test` gave a
gap of 0.000 dB in the same CI run.

Uplink rate by group size (DR-08), 256 vectors at seed 11, from
`build/pra_sim --variant inline --rx 64 --layers 4 --qam 64,64,64,64 --k 32
--segments 16 --esn0 20 --vectors 256 --seed 11 --group N`:

| group size | cycles per vector | cycles per vector per engine |
|---|---|---|
| 1 | 148.54 | 594.17 |
| 4 | 38.52 | 154.08 |
| 16 | 11.64 | 46.58 |

The factorization sets the rate at the small sizes. At group size 16 the
short run includes the fill of the first group, which the 4,096 vectors of
`make throughput` spread out. The downlink rate from the
`make precode-sqnr` run is 304.2 cycles per group of 16 REs, 19.0 per RE, and
`doc/verification.rst` tables it by layers and group size. Survivors,
examinations and bank occupancy per stage are tabled there too.

Synthesis before placement at 2.22 ns, setup at the slow corner and hold at
the fast corner on data pins (`doc/synthesis.rst`). RAMs above 4,096 bits
are macros, and nothing is mocked. Large units are synthesized block by
block. Every run of a block writes an OpenSTA timing model of it at both
corners, and its parent is timed against those models, so the paths between
units are timed without linking their netlists. Each row below is one run,
of its unit without the blocks that have runs of their own, with the commit
of the run. Hold at the macro pins (a flat 50 ps hold time) is repaired in
the layouts and is given apart.

| unit | cells | area (µm²) | setup slack (register to register) | hold slack | commit | make target |
|---|---|---|---|---|---|---|
| `pra_extend` | 278,321 | 36,751 | +160.8 ps (+160.8 ps) | +30.8 ps | 1dbd5b8 | `synth UNIT=pra_extend SYNTH_CORES=2` |
| `pra_asort` (8 macros) | 6,397 | 1,279 | +534.5 ps (+819.4 ps) | +1.1 ps | 53cac4c | `synth UNIT=pra_asort` |
| `pra_llr`, against its table and scaling models | 40,983 | 4,977 | +172.1 ps (+332.1 ps) | +21.0 ps | 53cac4c | `synth UNIT=pra_llr` |
| `pra_engine`, own logic | 163,860 | 20,256 | +967.8 ps (+967.8 ps) | +36.2 ps | f681b1d | `synth UNIT=pra_engine` |
| `pra_chol`, own logic | 83,386 | 11,211 | +793.7 ps (+793.7 ps) | +24.9 ps | 02f5db0 | `synth UNIT=pra_chol` |
| `pra_gram`, against its lane model (48 macros) | 104,907 | 18,287 | +527.2 ps (+527.2 ps) | +1.1 ps at the macros | 53cac4c | `synth UNIT=pra_gram` |
| `pra_whiten`, own logic | 20,413 | 14,477 | +359.8 ps (+1,010.2 ps) | -11.8 ps into the context store model, -30.0 ps at the macros | 1dbd5b8 | `synth UNIT=pra_whiten SYNTH_CORES=2` |
| `pra_precode`, with former and apply, without lanes | 170,204 | 41,017 | +282.3 ps (+282.3 ps) | -30.0 ps at the macros | 86b33bb | `synth UNIT=pra_precode CONFIG=boundary` (`doc/synthesis.rst`) |
| `pra_ingress` | 22,767 | 3,566 | +159.1 ps (+1,258.2 ps) | +26.7 ps | f681b1d | `synth UNIT=pra_ingress` |
| `pra_rob` (48 macros) | 35,897 | 9,172 | +127.7 ps (+471.8 ps) | +10.0 ps, -1.9 ps at the macros | 1dbd5b8 | `synth UNIT=pra_rob SYNTH_CORES=2` |
| `pra_dma` (8 macros) | 33,315 | 6,978 | +699.0 ps (+976.4 ps) | +15.7 ps, -30.0 ps at the macros | 1dbd5b8 | `synth UNIT=pra_dma SYNTH_CORES=2` |

Each top is timed whole, setup at the slow corner and hold at the fast
corner, against the models of its units. The engine and the factorization
are models written from runs with their blocks linked as netlists, and the
precoder is linked with its former and apply blocks (`SYNTH_LINKED`,
"Whole-top timing" in `doc/synthesis.rst`):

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
parents: `pra_chol_column` with +140.8 ps (-381.8 ps alone) and
`pra_chol_subst` with +171.8 ps (-228.1). Three others take their parents'
budgets at the ports that a parent flop drives or captures ("Block port
budgets" in `doc/synthesis.rst`), and then pass alone: `pra_chol_pivot`
with +250.6 ps and `pra_chol_rows_lane` with +50.5 ps on commit c84bd15,
and `pra_llr_scale` with +264.9 ps on commit 3587dd6
(`synth UNIT=<block> SYNTH_CORES=2`). Every unconstrained endpoint that
was traced is fed by a unit output tied low. The `pra_beat_route` flop into `beat_i` of `pra_gram` has +1,557.7 ps setup
and +38.2 ps hold. Added over the runs of all their parts ("Top totals" in
`doc/synthesis.rst`), the full-size inline top comes to 10.4 million cells
and 1,424,509 µm², the reduced top to 7.1 million cells and 959,422 µm² with
the earlier full-size precoder runs, and the lookaside top to 8.8 million
cells and 1,216,739 µm². With the 16-antenna precoder runs the reduced top
comes to about 6.2 million cells and 845,308 µm² (added by hand in
`doc/uarch_precode.rst`, not in the totals table).

`make gls UNIT=...` simulates a synthesized netlist in Icarus from an
all-X start with macro models that hold their read data
(`doc/verification.rst`, "Gate-level simulation"). The netlists of
`pra_ingress`, `pra_rob`, `pra_asort`, `pra_dma`, `pra_llr`, `pra_llr_table`,
`pra_llr_scale`, `pra_engine`, the reduced top's own logic, `pra_egress`,
`pra_csr`, `pra_gram`, `pra_ctx_store`, `pra_chol`, `pra_chol_scalars`,
`pra_chol_rows`, `pra_chol_subst`, `pra_whiten`, `pra_precode`,
`pra_precode_apply`, `pra_extend`, `pra_psk`, `pra_whiten_mac`,
`pra_chol_pivot`, `pra_precode_form`, `pra_chol_column`, six product lanes
and the own logic of the full inline and lookaside tops leave reset with
every control output known. `pra_chol_matrix` fails this check (known
issues).
`make gls-top` runs `top-dl_reset_mid` (uplink and downlink, backpressure,
a reset in mid-traffic and an APB access in the first cycle after it) with
every instance of one unit taken from its netlist. It printed exactly the
output of the RTL run with `pra_rob`, `pra_ingress`, `pra_asort` (128
instances), `pra_egress`, `pra_csr`, `pra_chol_scalars`, `pra_ctx_store`,
the six product lanes, `pra_llr_table`, `pra_llr_scale`, `pra_llr`,
`pra_chol_pivot`, `pra_chol_matrix`, `pra_chol_rows`, `pra_chol_subst`,
`pra_chol`, `pra_gram`, `pra_whiten_mac`, `pra_whiten`, `pra_precode`,
`pra_precode_form`, `pra_precode_apply`, `pra_chol_column` (commit
1b930f9), `pra_extend` (16 instances, 278,321 cells each, commit
f0df057) and `pra_engine` (4 instances, 164,181 cells of its own each,
commit f0df057) as netlists, and `pra_dma` passed
`bus_errors_reset_mid` in the lookaside harness. The own logic of both full
tops ran as netlists with their units as RTL (`make gls-top
UNIT=pra_inline`, 96,853 cells, and `UNIT=pra_lookaside`, 80,487 cells, RTL
of commit f0df057). The lookaside top printed the output of its RTL run of
`bus_errors_reset_mid`, and the inline top that of `top-dl_reset_mid` except
for the ROB latency, which its netlist does not keep.

Place and route at 2.22 ns (`make pnr UNIT=<unit>`, `doc/layout.rst`):
these blocks route with every net routed, no DRC violation and no negative
slack at either corner, on the extracted parasitics.

| block | cells after placement | setup, slow corner | hold, fast corner | hold, slow corner | commit |
|---|---|---|---|---|---|
| `pra_egress` | 3,553 | +749.7 ps | +27.1 ps | +36.1 ps | 0a0985c |
| `pra_asort` | 7,210 | +448.7 ps | +9.8 ps | +46.0 ps | 0a0985c |
| `pra_gram_lane` | 7,573 | +52.6 ps | +36.7 ps | +66.2 ps | cebadf3 |
| `pra_precode_lane` | 9,555 | +45.9 ps | +47.6 ps | +81.4 ps | 0a0985c |
| `pra_psk` | 9,660 | +157.8 ps | +23.4 ps | +25.1 ps | 0a0985c |
| `pra_csr` (older wrapper netlist) | 15,235 | +167.2 ps | +10.2 ps | +8.5 ps | 5c7deaa |

## Known issues

- While a vector with K above 43 and a vector of more than four layers are
  in an engine's stages, the engine admits at most three vectors, because
  the three survivor slots per PS block and the PC block hold only 43
  survivors of an attempt that waits for its bank (engine note). Groups
  of five to eight layers at such K therefore run at a lower rate than at
  the loop limit of 7. The throughput target (K = 32) is not affected.
- The per-stage row memories of the engine redesign are not built.
- The group pipeline, not the engines, sets the uplink rate: in the
  `make throughput` run `pra_whiten` waited 15,297 cycles for a free
  context slot (read from a copy of the design that printed
  `stall_cycles_o`), about 156 cycles per group against 148 of multiplier
  time. A faster rate needs more context slots or shorter slot holds.
- The top-level tests use a fixed watchdog of 20,000 cycles without
  progress. Eight 256-QAM layers at K = 64 and alpha 2 went 7,922 cycles
  without progress (`build/pra_sim --variant inline --seed 3 --layers 8
  --qam 256 --k 64 --alpha 2 --vectors 128`). A run that does not give
  `--watchdog` derives it from the jobs instead (11 or 7 vectors times the
  largest T(v)), which comes to about 1.3 million cycles for that job, so
  there the run's cycle limit is what stops a hang.
- Both harnesses check the bound B(v) and the stage bound E(v), counted
  from the vector's admission into its engine, for every vector. At full
  load E(v) is about 3,300 to 4,400 cycles for four 64-QAM layers, so the
  deliberate test bug that holds one token 5,000 cycles fails
  `make throughput`, but a hold shorter than about 4,000 cycles can still
  pass. E(v) is argued in the engine note, not proved. The ROB's own late
  flag still catches only a hang. The case of review finding ER-01 was met
  in `top-overtake_five_layers` without any vector breaking the bounds.
- At eight layers the precoder forms one set of weights every 299 cycles,
  against the factorization's 291, so it sets the downlink rate there
  (`make unit-pra_precode`).
- The whole-top timing is of commit cd6a6ac and uses the `pra_extend`
  model of commit d4017dc. It was not run again after the resets of
  commits f0df057, c87eb60 and 1b930f9 or the block budgets, because the
  netlists of every unit would have had to be made again. No model of
  `pra_llr` was written (a model-only run was stopped after 17 minutes),
  so `pra_engine` links its netlist instead.
- The tops have 22 (inline), 16 (lookaside) and 13 (reduced) unconstrained
  endpoints, each traced to a unit output tied low, not to an open path.
- A timing model keeps one delay per arc, the longest, so hold from a unit
  output is timed with its longest clock-to-output path. Hold into
  `beat_i` of `pra_whiten` from the beat-route flop has only +1.4 ps,
  because the beat data goes straight to the buffer macros.
- Hold fails by up to 30 ps at macro inputs before placement, where ports
  or flops drive the macro pins directly: -1.6 ps into the precoder symbol
  store from `pra_beat_route` in the inline tops, -30.0 ps at the DMA read
  buffer of the lookaside top, -1.9 ps at the `pra_rob` banks from its
  write registers, -11.8 ps in `pra_ctx_store` (commit 53cac4c). The flow's
  hold repair runs only in the layouts of `make pnr`.
- `make pnr` misses for `pra_rob`: its second attempt left -76.6 ps of
  hold at the write data pins of its bank macros after the repair on the
  global route parasitics (`doc/layout.rst`, "Runs not finished").
  `pra_csr` passes on the netlist of an older wrapper that left the unused
  ring and DMA inputs open (13,528 cells against 13,510 now,
  `rtl/pra_csr.sv` unchanged), and the layout of the current wrapper was
  in detailed routing when this was written.
  The resumed `pra_ingress` layout was lost when the machine was shut down
  in detailed routing and has not been run again. `pra_ctx_store`,
  `pra_whiten_lane`, `pra_chol_scalars`, `pra_precode_form_lane`,
  `pra_dma` and `pra_chol_subst_lane` have not been laid out for lack of
  time. `pra_llr_scale`, `pra_chol_rows_lane`, `pra_chol_pivot` and
  `pra_llr_table` need 14 to 20 GB and can only run alone here, and none of
  them has been laid out. Three of them failed their own 666 ps port
  budgets in synthesis (pivot -34.2 ps, rows lane -4.4 ps, scaling
  -145.1 ps) at ports that their parents drive or capture from a flop.
  With budgets taken from the parents they pass in synthesis (pivot
  +250.6 ps and rows lane +50.5 ps on commit c84bd15, scaling +264.9 ps on
  commit 3587dd6, `make synth UNIT=<block> SYNTH_CORES=2`).
- These units cannot be routed flat on this machine, where 60,000 ASAP7
  cells take about 18 GB of its 23 GB, so they are misses of the
  requirements' `make pnr` build (own logic and flat cells): `pra_extend`
  (278,208), `pra_chol_column` (238,964), `pra_chol_matrix` (73,015),
  `pra_chol_subst` (130,537 and 387,878), `pra_precode_form` (113,094 and
  908,934), `pra_gram` (104,522 and 332,522), `pra_llr` (40,983 and
  154,760), `pra_whiten_mac` (37,486 and 592,462), `pra_precode_apply`
  (50,460 and 629,532), `pra_whiten` (20,421 and 626,993), `pra_chol`
  (83,386 and 1,270,411), `pra_precode` (2,078 and 1,540,446),
  `pra_engine` (163,860 and 1,636,119) and the 16-antenna two-engine build
  (78,293 and about 7.1 million). No RTL was split for layout.
- The `events_o` output of `pra_ingress` is combinational from
  `jobq_view_i`, so it carries both port budgets. It had 10.3 ps of setup
  slack after global routing.
- No complete top netlist runs in a test. Every unit and the own logic of
  the two full tops ran as netlists one at a time in the harness. The whole
  reduced top (about 7.1 million cells) would need roughly 60 to 100 GB. A
  netlist of the inline top does not keep `rob_max_latency`, so that run
  prints no dispatch-to-write latency.
- The gate-level reset check fails for `pra_chol_matrix` (netlist of
  commit c87eb60). After the group load 16 bits of `x_o` stay X, because
  the netlist forms their next state from the flop's own output both
  inverted and direct, and the cell models give X for the AND of an X and
  its inverse (`make gls-reconverge`). In two-valued logic each of these
  bits loads its RTL value, and the top-level run of the netlist passes.
- The gate-level reset check of `pra_chol_column` (`make gls
  UNIT=pra_chol_column`, netlist of commit 1b930f9, 239,830 cells) passed on
  a copy of the netlist without its `src` attributes, which took 2.50 GB to
  compile and did not compile within 2.5 GB of address space. The full
  netlist of commit f0df057 did not compile within 2.5 GB, and that of
  1b930f9 was not tried.
- Of the `make gls-top` runs, only `pra_gram_lane` started its netlist
  flops from random values. The cell models started them at 0 in Verilator
  until commit 9f296f6, and the other units have not been run again.
- The `pra_extend` library of `make gls-top` was checked with the RTL in
  place of the netlist only with the RTL assertions left out. With them,
  assertions of the PC, PS and PSK blocks fire in cycle 7 inside the
  library, and the cause was not found. The netlist has no assertions.
- Area: `pra_extend` is 36,740 µm², 54.3 percent of its area before the
  area work, so the aim of halving it is missed after two rounds
  (`make synth UNIT=pra_extend`, "Engine area" in `doc/synthesis.rst`).
  `pra_asort` is at 43.3 percent and meets it.
- The 16-antenna precoder is simulated only by its own unit test
  (`make unit-pra_precode_reduced`), because the harness builds the
  full-size top only. The reduced build still sends one 1024-bit beat per
  RE, with lanes 16 to 31 zero.
- A nearest-point child holds stage S1 of sorter 0 for 19 cycles while its
  step is formed, so beats dealt to PS block 0 behind it wait (review
  finding SR-02). The throughput run has no fallback and is not affected.
- `make gls` uses macro models that hold their read data. The platform's
  fakeram model changes its read data in a write cycle, and nothing here
  shows which the real macro does. The RAM wrappers assume it holds. With
  payload inputs driven X while their valid is low, `cfg_ready_o` of
  `pra_asort` goes X, because it depends on the context in `cfg_i`.
- Mutants M25 and M42 are proved equivalent only under conditions that the
  assertions `sort_cfg_ready_a` and `slot_only_on_load_a` check in every
  run (`doc/verification.rst`, "Mutants"). `slot_only_on_load_a` compares
  values, so it would not see `pra_whiten` rewrite a slot with the value
  that the bank already holds. M02 and M13 are waived with reasons
  (`dv/mutants/waivers.tsv`).
- `pra_llr` and `pra_fetch` have no unit testbench of their own. They are
  checked through the engine testbench (`unit-pra_engine`) and the tops.
- The ingress testbench watches the framer input inside the DUT since the
  receive port got its skid buffer.
- The DMA's reaction figures in the interface note (no request of an
  aborted job after cycle t + 1, `irq_o` in cycle t + 2) were set from the
  register stages and the ports of this design, and are checked exactly.
  In the lookaside resets of the LLR-write and status-write phases usually
  no read burst is in flight, because the DMA reads later jobs far ahead.
  Further error responses on the reads and LLR writes of a job that is
  already aborted are not injected, because the lookaside harness places
  one data error per job.
- The register check reads the registers that show an input as 0 after
  reset with no traffic. A counter write with PSTRB 0, which clears the
  counter as any write does, is not tested.
- The NumPy check compares the precoder weights with NumPy's within 2^-10
  up to condition number 100. Its scaled-identity, phase and gain checks
  run only up to condition number 3, because the loading moves H^T W away
  from the identity above that. Saturation at full scale is checked
  against the bit-exact model (`top-dl_saturation`, `top-dl_full_scale`),
  not against NumPy.
- Some ports of `pra_stage`, `pra_fetch`, `pra_llr` and `pra_engine` are
  sized by the package constants `MaxSegments` and `BankDepth`, which
  match `Cfg` only at the sizes of the shipped builds. `pra_psk`, `pra_pc`,
  `pra_ps` and `pra_extend` size their contexts by `StageCtxW`, which
  `pra_stage_ctrl` checks against `Cfg.stage_contexts` at elaboration.
