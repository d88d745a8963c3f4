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
  reciprocal square root, double-buffered weights and 64 complex MACs.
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
| `dv/` | unit testbenches (`dv/unit`), Python checks (`dv/py`), inline harness and tests (`dv/top`), lookaside harness and tests (`dv/lookaside`), proofs, mutants |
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
| `make formal` | SymbiYosys proofs of the ROB, job queue, context store and arbiter (`doc/formal.rst`) |
| `make mutants` | the drawn RTL mutants of `dv/mutants/mutants.tsv` against their unit tests |
| `make coverage` | line, branch and cover point coverage of the tests of both builds (`build/cov`) |
| `make test-build` | every build that the two test lists use, in one parallel make |
| `make sim`, `make sim-lookaside` | build the harnesses `build/pra_sim` and `build/pra_sim_lookaside` |
| `make throughput` | the 4,096-vector throughput run of the inline build |
| `make throughput-lookaside` | the same case through the DMA, memory latency 100 cycles |
| `make precode-sqnr` | the precoder SQNR run, 2,048 REs at condition number 100 |
| `make ber` | the full accuracy sweep of `model/pra_ber` |
| `make synth UNIT=...` | ASAP7 synthesis and timing of one unit |
| `make synth-stitch UNIT=...` | timing and totals of a unit linked whole from the netlists of its runs |
| `make gls UNIT=...` | gate-level simulation of a unit's netlist in Icarus |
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
timed run on a clean clone took 7.6 minutes on the 8-core machine, with
little other work on it (`doc/verification.rst`, CI
time).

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
| cycles per vector per engine through the DMA | at most 45 | 39.27 | `make throughput-lookaside` |
| read bursts in flight (`DMA_RD_HWM`, descriptor reads included) | at least 32 | 33 | `make throughput-lookaside` |
| gap to double-precision strict-sort K-best at BER 1e-3 | at most 0.3 dB | 0.000 dB | `make ber` |
| L against NumPy, relative Frobenius error, condition up to 100 | 2^-10 | 4.1e-6 | `make unit-pra_chol` |
| A against NumPy, contexts of the top | 2^-10 | 1.9e-5 | `make test` (`test_top_factor`) |
| precoder SQNR against double precision, 2,048 REs | at least 45 dB | 75.26 dB | `make precode-sqnr` |
| precoder sample mismatches against the model, same run | 0 | 0 | `make precode-sqnr` |
| factorization cycles, four layers | at most 150 | 147 | `make unit-pra_chol` |
| factorization cycles, eight layers | stated | 291 | `make unit-pra_chol` |
| whitening cycles per four-layer 64-antenna group | 180 | 148 | `make unit-pra_whiten` |
| ROB high-water mark | reported | 52 | `make throughput` |
| largest latency over its bound B(v) | at most 1 | 0.213 | `make throughput` |
| bank-pair occupancy per vector, stages 0 to 3 | at most 90 cycles each | 73.9, 72.5, 72.4, 56.4 | `make throughput` |
| RTL line coverage, both builds, seed 3 | 90 % | 98.7 % | `make coverage` |
| RTL branch coverage, same run | 90 % | 97.7 % | `make coverage` |
| cover points of the test plan hit | all | 66 of 66 | `make coverage` |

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
the fast corner (see `doc/synthesis.rst`). RAMs above 4,096 bits are
macros, and nothing is mocked. Large units are synthesized block by block
(`make synth UNIT=...`), and `make synth-stitch UNIT=...` links the netlists
of a unit and its blocks in OpenSTA and times the unit whole, including the
paths between blocks. The hold failures of 30 ps are at macro pins driven
straight from ports or flops, before any hold repair.

| unit | cells | area (µm²) | setup slack (register to register) | hold slack | make target |
|---|---|---|---|---|---|
| `pra_engine`: 4 `pra_extend`, 32 `pra_asort`, `pra_llr` | 1,636,119 | 227,081 | +160.8 ps (+160.8 ps) | +1.1 ps | `synth-stitch UNIT=pra_engine` |
| `pra_extend` | 278,208 | 36,740 | +160.8 ps (+160.8 ps) | +30.8 ps | `synth UNIT=pra_extend` |
| `pra_asort` (8 macros) | 6,389 | 1,279 | +534.5 ps (+819.4 ps) | +1.1 ps | `synth UNIT=pra_asort` |
| `pra_llr`, with table and scaling | 154,760 | 18,925 | +172.1 ps (+316.4 ps) | +21.0 ps | `synth-stitch UNIT=pra_llr` |
| `pra_chol`, with its 21 blocks | 1,270,411 | 156,806 | +140.8 ps (+140.8 ps) | +24.9 ps | `synth-stitch UNIT=pra_chol` |
| `pra_gram`, with its 32 lanes (46 macros) | 332,522 | 45,400 | -10.3 ps at an input (+55.6 ps) | -30.0 ps at the macros | `synth-stitch UNIT=pra_gram` |
| `pra_whiten`, with context store and multipliers | 626,993 | 88,372 | +359.8 ps (+419.1 ps) | -30.0 ps at the macros | `synth-stitch UNIT=pra_whiten` |
| `pra_precode`, with former, apply and lanes | 1,540,446 | 206,937 | +152.8 ps (+152.8 ps) | -30.0 ps at the macros | `synth-stitch UNIT=pra_precode` |
| `pra_ingress` | 22,767 | 3,566 | +159.1 ps (+1,258.2 ps) | +26.7 ps | `synth UNIT=pra_ingress` |
| `pra_rob` (48 macros) | 29,083 | 7,811 | +185.9 ps (+527.6 ps) | -30.0 ps at the macros | `synth UNIT=pra_rob` |
| `pra_dma` (8 macros) | 33,315 | 6,978 | +699.0 ps (+976.4 ps) | -30.0 ps at the macros | `synth UNIT=pra_dma` |
| `pra_inline`, own logic (48 macros) | 89,641 | 17,381 | +410.5 ps (+596.0 ps) | +22.9 ps | `synth UNIT=pra_inline` |
| `pra_lookaside`, own logic | 73,612 | 16,616 | +391.5 ps (+561.4 ps) | -30.0 ps at the macros | `synth UNIT=pra_lookaside` |
| `pra_inline` reduced, own logic | 78,293 | 14,009 | +395.1 ps (+768.7 ps) | +22.9 ps | `synth UNIT=pra_inline CONFIG=reduced` |

Added over the runs of all their parts ("Top totals" in `doc/synthesis.rst`),
the full-size inline top comes to 10.4 million cells and 1,423,946 µm², 64
percent of it in the four engines, the reduced top to 7.1 million cells and
959,422 µm², and the lookaside top to 8.8 million cells and 1,216,240 µm².
The area of `pra_extend` is 54.3 percent and that of `pra_asort` 43.3
percent of their area before the area work.

`make gls UNIT=...` simulates a synthesized netlist in Icarus from an
all-X start with macro models that hold their read data
(`doc/verification.rst`, "Gate-level simulation"). The netlists of
`pra_ingress`, `pra_rob`, `pra_asort`, `pra_dma`, `pra_llr`, `pra_llr_table`,
`pra_llr_scale`, `pra_engine` and the reduced top leave reset with every
control output known, and five of them also pass a short transaction test.

Place and route at 2.22 ns (`make pnr UNIT=pra_asort`, `doc/layout.rst`):
`pra_asort` routes with every net routed and no DRC violation, +355.0 ps
setup at the slow corner and +13.4 ps hold at the fast corner, in a 5,489
µm² core at 43.6 percent utilisation. No other unit has a layout yet (known
issues).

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
- The per-vector latency bound B(v) is checked in every top-level run, but
  under full load it reaches about 20,000 cycles, so a starve of a few
  thousand cycles is caught only at light load (a deliberate test bug that
  holds one token 5,000 cycles fails it at light load, see
  `doc/verification.rst`). The ROB's own late flag
  (about 3.7 million cycles) still catches only a hang. The case of review
  finding ER-01 was met in `top-overtake_five_layers` but no vector broke
  even the narrower bound, so the runs do not show that fault.
- At eight layers the precoder forms one set of weights every 299 cycles,
  against the factorization's 291, so it sets the downlink rate there
  (`make unit-pra_precode`).
- No run times the paths between a top and its units. `make synth-stitch`
  links and reads both tops, but the timing update needs about 27 GB for
  the reduced top and 43 GB for the full top, more than this 23 GB machine
  has. No top is synthesized flat, and the synthesized netlist has not
  passed a top-level test, because no complete top netlist exists.
- `pra_gram` fails setup by 10.3 ps at its input `beat_i`, where one cell
  drives the write enables of its 46 column buffer macros before any
  buffering. Inside the tops `beat_i` comes from one flop in
  `pra_beat_route`, which only a stitched top would time. Its address
  fields also reach 16 to 32 macro pins of `pra_whiten`.
- Hold fails by up to 30 ps at macro inputs before placement, where ports
  or flops drive the macro pins directly. The flow's hold repair has run
  only in the layouts of `make pnr`.
- `make pnr` passes only for `pra_asort`. The layouts of `pra_ingress` and
  `pra_rob` stop in the clock tree step, because the minimum port delays
  are taken from the ideal clock edge, so after the clock tree every path
  from a port into a flop or macro fails hold and the hold repair runs out
  of buffers (`doc/layout.rst`). The port budgets of the constraints have
  to allow for the clock latency of the driving flops first. `pra_dma` and
  the reduced top have no layout, and a unit with black boxes cannot be
  placed.
- Area: `pra_extend` is 36,740 µm², 54.3 percent of its area before the
  area work, so the aim of halving it is missed after two rounds
  (`make synth UNIT=pra_extend`, "Engine area" in `doc/synthesis.rst`).
  `pra_asort` is at 43.3 percent and meets it.
- The reduced build carries the full 64-antenna precoder, because
  `pra_precode` is sized by package constants and not by `Cfg.max_rx`.
- A nearest-point child holds stage S1 of sorter 0 for 19 cycles while its
  step is formed, so beats dealt to PS block 0 behind it wait (review
  finding SR-02). The throughput run has no fallback and is not affected.
- `make gls` uses macro models that hold their read data. The platform's
  fakeram model changes its read data in a write cycle, and nothing here
  shows which the real macro does. The RAM wrappers assume it holds. With
  payload inputs driven X while their valid is low, `cfg_ready_o` of
  `pra_asort` goes X, because it depends on the context in `cfg_i`.
- `rtl/pra_whiten.sv` has about 690 lines of logic, past the guide of
  splitting a module at about 600.
- The ROB ordering and progress proofs are bounded (BMC depth 14); the other
  proofs are unbounded.
- Mutants M10 and M23 survive their tests and are equivalent by reading,
  without an equivalence proof. M25 (sorter configuration accept in
  `pra_stage_ctrl`) survives because the case cannot occur, which the
  assertion `sort_cfg_ready_a` checks in every run, without an equivalence
  proof. All three are listed in `dv/mutants/open.tsv` and reported by
  `make mutants` without failing it. M02 and M13 are waived with reasons
  (`dv/mutants/waivers.tsv`). M07 left the table when the context arbiter
  was rewritten and M32 was drawn in its place, M27 left when the stage
  sequencer was rewritten and M37 was drawn in its place, M08 left when the
  whitening unit got three group banks and M38 was drawn in its place, and
  M18 left when the sorter lost its write stage and M39 was drawn in its
  place.
  The table has more mutants on control lines than on data lines, because
  each unit's odd share went to control, and a one-row draw gives a control
  line.
- `pra_llr` and `pra_fetch` have no unit testbench of their own. They are
  checked through the engine testbench (`unit-pra_engine`) and the tops.
- The ingress testbench watches the framer input inside the DUT since the
  receive port got its skid buffer.
- Lookaside tests reset at one point of a job only, and allow the DMA 4
  cycles to react to an error response.
- The NumPy weight check of the precoder runs at condition numbers up to 3
  only. Saturation at full scale is checked against the bit-exact model
  (`top-dl_saturation`, `top-dl_full_scale`), not against NumPy.
