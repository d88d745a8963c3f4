# Praia-MIMO

Praia-MIMO is a massive-MIMO uplink detector and downlink precoder IP in
SystemVerilog. It turns samples from up to 64 antennas into 8-bit max-log
LLRs for up to 8 layers of QPSK to 256-QAM with a relaxed K-best search (K up
to 64) at 450 MHz, and precodes up to 8 downlink layers onto 64 antennas.
Jobs are programmed over APB4. Two builds come from one configuration struct:

- The inline build (`pra_inline`) takes samples on a 1024-bit AXI4-Stream,
  emits LLRs on a 256-bit AXI4-Stream and precoded samples on a 1024-bit
  AXI4-Stream.
- The lookaside build (`pra_lookaside`) does detection only and reads its
  jobs from a descriptor ring over a 512-bit AXI4 master (`pra_dma`).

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

- A reduced configuration (16 antennas, 2 engines) of `pra_pkg::pra_cfg_t`,
  which is elaborated, tested with a top-level list of its own and
  synthesized.
- AXI4-Stream framing with group sequence numbers and recovery from framing
  errors, or a lookaside DMA with a checked descriptor ring, 32 read bursts of
  256 bytes in flight, abort on a bus error, an idle status and a restart of
  the ring at index 0.
- Gram matrix and whitening with 32 complex MACs each, and a pivoted
  fixed-point Cholesky in V-BLAST order with a rank-deficient flag.
- Four relaxed K-best engines: PSK enumeration, distributed approximate
  sorting in up to 16 segments, retry with a doubled radius, nearest-point
  fallback, and LLRs from a metric table with clamped or worst-metric fill.
- Reorder buffer that returns vectors in subcarrier order.
- Regularized zero-forcing precoder with 64 complex MACs.
- RAMs above 4,096 bits on ASAP7 macros, behind `pra_ram_1p` and
  `pra_ram_1r1w`.

The notes in `doc/` describe the interface, the registers, the algorithm,
each unit, the design review, verification, synthesis and layout. The C
register header is `include/pra_regs.h`.

## Use

Tools: Verilator 5, slang, Yosys with the slang frontend, SymbiYosys, the
OpenROAD flow on ASAP7, g++ and Python 3 with NumPy and SciPy (`.ci/run`
installs the missing ones). The tests of each build run with

```
make test VARIANT=inline SEED=3
make test VARIANT=lookaside SEED=3
make test VARIANT=inline CONFIG=reduced SEED=3
```

The first two run every unit testbench, the Python checks, a short accuracy
sweep and every top-level test of their build. The third runs the top-level
list of the reduced build (`dv/top/tests_reduced`) on `build/pra_sim_reduced`.
Each ends with `N passed, N failed`. Tests
listed in `dv/known_failures.txt` are reported apart. The harness takes the
options of the requirements:

```
build/pra_sim --variant inline --rx 64 --layers 4 --qam 64,64,64,64 --k 32 \
  --segments 16 --esn0 20 --vectors 4096 --seed 11
build/pra_sim --variant inline --dl --tx 64 --layers 8 --cond 100 --vectors 2048
build/pra_sim --variant lookaside --ring 256 --jobs 40 --backpressure 30
model/pra_ber --k 32 --qam 64 --esn0 14:24:0.5 --vectors 200000
```

| target | what it does |
|---|---|
| `make lint`, `elab`, `formal`, `mutants`, `coverage` | the checks that CI (`.ci/run`) runs with `make test` |
| `make unit-<unit>` | one unit testbench |
| `make sim`, `sim-lookaside`, `model-tools` | the harnesses and `model/pra_ber` |
| `make throughput`, `throughput-lookaside`, `precode-sqnr`, `ber` | the runs of the measured results |
| `make synth`, `synth-timing`, `gls`, `gls-top`, `pnr` with `UNIT=...` | synthesis, timing, gate-level runs and layout of one unit |

## Measured results

Uplink: four 64-QAM layers, 64 antennas, K = 32, 16 segments, alpha = 0.25, i.i.d.
Rayleigh channels. Downlink: eight layers, 64 antennas, condition number 100.
Commit 3f74e44 holds the release RTL. Details are in the verification note,
"Results".

| figure | target | measured | commit | make target |
|---|---|---|---|---|
| LLR mismatches against the model, 4,096 vectors at 20 dB | 0 | 0 | 3f74e44 | `throughput` |
| cycles per vector per engine, inline and through the DMA | at most 45 | 39.02, 39.26 | 3f74e44 | `throughput`, `throughput-lookaside` |
| read bursts of 256 bytes in flight | at least 32 | 32 | 3f74e44 | `throughput-lookaside` |
| ROB high-water mark | reported | 53 | 3f74e44 | `throughput` |
| gap to double-precision strict-sort K-best at BER 1e-3 | at most 0.3 dB | 0.000 dB | 1dbd5b8 (model unchanged since) | `ber` |
| L and A against NumPy, condition 1 to 100 | 2^-10 | 6.23e-6, 3.19e-6 | 3f74e44 | `test` |
| precoder SQNR, 2,048 REs, no sample mismatch | at least 45 dB | 75.26 dB | 3f74e44 | `precode-sqnr` |
| precoder SQNR of the reduced build, 16 antennas | at least 45 dB | 78.3 dB | 3f74e44 | `test CONFIG=reduced` |
| mutants killed, proved, waived, open (53 rows) | at most 2 waived | 46, 5, 2, 0 | 3f74e44 | `mutants` |
| RTL line and branch coverage, cover points | 90 %, all | 99.0 %, 98.1 %, 66 of 66 | 3f74e44 | `coverage` |

Synthesis at 2.22 ns on ASAP7, before placement, each top timed against the
timing models of its units (synthesis note, "Results"). Cells and area are
sums of the unit runs, of the release RTL and, for `pra_lookaside`, of 3dcf6a7,
which changes only the DMA write unit. Paths to and from the RAM macros are
timed with typical macro arcs at both corners, and every slack is against an
ideal clock and ideal ports.

| top | cells | area (µm²) | setup | hold | hold at macro pins | commit | make target |
|---|---|---|---|---|---|---|---|
| `pra_inline` | 10.4 million | 1,426,223 | +97.9 ps | +1.4 ps | -2.3 ps | 3f74e44 | `synth UNIT=pra_inline` |
| `pra_lookaside` | 8.9 million | 1,218,509 | +181.3 ps | +1.4 ps | -30.0 ps | 3dcf6a7 | `synth UNIT=pra_lookaside` |
| `pra_inline`, reduced | 6.3 million | 849,243 | +112.8 ps | +1.4 ps | -2.3 ps | 3f74e44 | `synth UNIT=pra_inline CONFIG=reduced` |

Seven blocks pass every layout check (`make pnr UNIT=...`, layout note,
"Results"): `pra_egress`, `pra_asort`, `pra_psk` and `pra_precode_lane` on
commit 0a0985c, `pra_gram_lane` on cebadf3, and `pra_csr` in the inline
configuration and `pra_whiten_lane` on the release commit 3f74e44, with at
least +45.9 ps of setup and +9.8 ps of hold. Every unit netlist of the release
RTL but `pra_chol_matrix` passes `make gls`, and every unit has passed
`make gls-top`, with the limits given under the known issues (verification
note, "Gate-level simulation").

## Known issues

- `engine_bank_wait` does not check that a child waits for a bank held by an older vector, because no port or probe shows that wait (the other engine tests require their counts).
- The CI test `throughput_short` reads 43.27 cycles per vector per engine over 512 vectors against the 45-cycle mark, so its margin is small.
- The lookaside register block (`pra_csr` with the ring registers) has no layout.
- The `pra_lookaside` figures are of 3dcf6a7 and the other rows of 3f74e44, and the summed cells and area take the unit runs of 3f74e44, which 3dcf6a7 does not change.
- CI took 32.3 minutes on commit 3f74e44, over its half-hour aim, on a machine shared with synthesis runs (the mutants and the inline elaboration are the longest checks).
- The requirements' `make pnr` build (reduced top, 6.3 million cells) has no layout, because 60,000 cells take 18 GB of the 23 GB here.
- `make pnr` fails as a whole, because it refuses `pra_whiten_mac` and `pra_precode_apply` (black-box lanes).
- The `pra_rob` and `pra_ctx_store` layouts miss hold at macro write data pins (best -76.6 and -10.0 ps), because the repair stops short.
- The `pra_ingress` layout has not finished, because routing takes hours (best +10.3 ps setup, +16.5 ps hold).
- Eight blocks of `PNR_UNITS` have no layout, because four did not finish or run and four need 14 to 20 GB (layout note).
- Before placement, macro pins fed straight from a port or flop fail hold by up to 30 ps, because of the macros' flat 50 ps hold time.
- `pra_chol_column` (-395.2 ps), `pra_chol_subst` (-228.1 ps) and `pra_chol_rows` (-4.4 ps) fail their flat port budgets alone, because their inputs or outputs have no budget of their own, and pass in `pra_chol` (+119.3, +195.5 and +377.5 ps).
- `pra_llr` has no timing model, because writing one did not finish in 17 minutes, so `pra_engine` links its netlist.
- Whole-top hold from a unit output uses its longest clock-to-output delay, because a model keeps one delay per arc (thinnest +1.4 ps).
- Only the `make gls-top` runs of `pra_csr`, `pra_rob`, `pra_dma`, `pra_engine` and the own logic of the two full tops are of release netlists. The others are of earlier netlists, because the runs take up to 20 minutes each (verification note, "Gate-level simulation").
- No complete top netlist runs in a test, because it would need roughly 80 to 100 GB.
- The gate-level reset check of `pra_chol_matrix` fails, because the cell models AND a bit with its own inverse to X (`make gls-reconverge`).
- Only the `make gls-top` runs of `pra_gram_lane`, `pra_chol_column` and `pra_engine` started flops from random values, because the others predate 9f296f6.
- The reduced build has no throughput target of its own (about 72 cycles per vector per engine at 16 antennas) and no coverage or gate-level run.
- The engine's retry and fallback queues are sized from a backlog of 10 that the engine note argues from a 19-cycle gap between two events of one vector, and that gap is checked by an assertion in simulation, not proved.
- The latency checks are loose, because at full load E(v) is 3,300 to 4,400 cycles against latencies near 500.
- An engine holding a vector with K above 43 and one of more than four layers admits at most three vectors, to avoid a survivor-slot deadlock.
- `make gls` uses macro models that hold their read data, because nothing here shows whether the real macros do.
- The slow-group check of `unit-pra_whiten` fails when the fifth release comes within two cycles of the fourth, because it samples the count two cycles after the fourth.
- `cfg_ready_o` of `pra_asort` and `beat_ready_o` of `pra_whiten` go X at gate level when their payload is X with its valid low, because each reads a payload field.
- `make synth UNIT=pra_csr` maps the register block at its module defaults, which neither top uses, so its gate-level runs take the netlist of `make pnr UNIT=pra_csr`.
- Mutants M25 and M42 are proved equivalent only under assertions, and `slot_only_on_load_a` would not see a slot rewritten with its own value.
- Only the top-level tests check the ingress skid buffer, because the ingress testbench feeds its model from the skid buffer output.
- Lookaside resets in the write phases seldom meet a read in flight, because the DMA reads far ahead, and an aborted job gets no second error.
- Registers that show an input are checked only for 0 and a counter write with PSTRB 0 is not tested, because the register check runs from reset without traffic.
- The identity, phase and gain checks of the precoder weights stop at condition number 3, because the loading moves H^T W from the identity above it.
- A `Cfg` whose segment count or bank depth differs from `MaxSegments` or `BankDepth` is refused at elaboration, because `pra_llr` still sizes its ports from these constants.
- At a saturated radius (2^24 - 1) the PSK walk skips the rings outside the reach interval, so an attempt can examine fewer points than the constellation holds. The model does the same, and only the unit test's stimulus reaches this case.
- The checkers of `dv/formal/sva` are bound into unit tests and, for the walker, the stage library, but not into the top-level harness. Three parts of the proofs have no concurrent twin, `pra_fifo` has no proof of its own, and the ROB checker compares records by value.
- Restarts refused while busy are tried only while a descriptor is between its read and its status write. The end of a drain is covered by `IDLE` reads, not by restarts.
- CI runs each unit testbench at seed 3 only. A fault of the DMA testbench showed at seed 18 and is fixed, and other seeds are not run in CI.
- Direct `pra_sim` runs check `BUILD` only against the model, and the register note gives no `ROB_HWM` bound for the reduced build.
- The duplicate-child check of design review row DR-14 is a check of the extend testbench, not an RTL assertion.
