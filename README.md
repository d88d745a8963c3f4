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

Uplink: four 64-QAM layers, 64 antennas, K = 32, 16 segments, i.i.d.
Rayleigh channels. Downlink: eight layers, 64 antennas, condition number 100.
Details are in the verification note, "Results".

| figure | target | measured | commit | make target |
|---|---|---|---|---|
| LLR mismatches against the model, 4,096 vectors at 20 dB | 0 | 0 | be5194c | `throughput` |
| cycles per vector per engine, inline and through the DMA | at most 45 | 39.02, 39.26 | be5194c | `throughput`, `throughput-lookaside` |
| read bursts of 256 bytes in flight | at least 32 | 32 | be5194c | `throughput-lookaside` |
| ROB high-water mark | reported | 53 | be5194c | `throughput` |
| gap to double-precision strict-sort K-best at BER 1e-3 | at most 0.3 dB | 0.000 dB | 1dbd5b8 | `ber` |
| L and A against NumPy, condition 1 to 100 | 2^-10 | 6.23e-6, 3.19e-6 | be5194c | `test` |
| precoder SQNR, 2,048 REs, no sample mismatch | at least 45 dB | 75.26 dB | be5194c | `precode-sqnr` |
| mutants killed, proved, waived, open (53 rows) | at most 2 waived | 46, 5, 2, 0 | a6b4d2b | `mutants` |
| RTL line and branch coverage | 90 % | 98.7 %, 97.7 % | a6b4d2b | `coverage` |

Synthesis at 2.22 ns on ASAP7, before placement, each top timed against the
timing models of its units (synthesis note, "Results"). Cells and area are
sums of the unit runs.

| top | cells | area (µm²) | setup | hold | hold at macro pins | commit | make target |
|---|---|---|---|---|---|---|---|
| `pra_inline` | 10.4 million | 1,424,512 | +296.4 ps | +1.4 ps | -1.6 ps | cd6a6ac | `synth-timing UNIT=pra_inline` |
| `pra_lookaside` | 8.8 million | 1,216,742 | +423.1 ps | +1.4 ps | -30.0 ps | cd6a6ac | `synth-timing UNIT=pra_lookaside` |
| `pra_inline`, reduced | 7.1 million | 959,422 | +307.2 ps | +1.4 ps | -1.6 ps | cd6a6ac | `synth-timing UNIT=pra_inline CONFIG=reduced` |

Six blocks pass every layout check (`make pnr UNIT=...`, layout note,
"Results"): `pra_egress`, `pra_asort`, `pra_psk` and `pra_precode_lane` on
commit 0a0985c, `pra_gram_lane` on cebadf3 and `pra_csr` on 92cdb6b, with
at least +45.9 ps of setup and +9.8 ps of hold. Every unit netlist but
`pra_chol_matrix` passes `make gls`, and every unit has passed `make gls-top`,
with the limits given under the known issues (verification note, "Gate-level
simulation").

## Known issues

- CI took 48.5 minutes on commit a6b4d2b, over its half-hour aim, on a loaded machine (best 21.2 minutes).
- The requirements' `make pnr` build (reduced top, 7.1 million cells) has no layout, because 60,000 cells take 18 GB of the 23 GB here.
- `make pnr` fails as a whole, because it refuses `pra_whiten_mac` and `pra_precode_apply` (black-box lanes).
- The `pra_rob` and `pra_ctx_store` layouts miss hold at macro write data pins (best -76.6 and -10.0 ps), because the repair stops short.
- The `pra_ingress` layout has not finished, because routing takes hours (best +10.3 ps setup, +16.5 ps hold).
- The `pra_csr` layout predates the ring write checks, because it has not been run again.
- Nine blocks of `PNR_UNITS` have no layout, because five did not finish or run and four need 14 to 20 GB (layout note).
- Before placement, macro pins fed straight from a port or flop fail hold by up to 30 ps, because of the macros' flat 50 ps hold time.
- The tops were last timed on commit cd6a6ac, because a rerun on 1dbd5b8 was stopped before every unit had run.
- `pra_chol_column` (-395.2 ps), `pra_chol_subst` (-228.1 ps) and `pra_chol_rows` (-4.4 ps) fail their flat port budgets and pass only in an older `pra_chol` timing.
- `pra_llr` has no timing model, because writing one did not finish in 17 minutes, so `pra_engine` links its netlist.
- Whole-top hold from a unit output uses its longest clock-to-output delay, because a model keeps one delay per arc (thinnest +1.4 ps).
- No complete top netlist runs in a test, because it would need roughly 80 to 100 GB.
- The gate-level reset check of `pra_chol_matrix` fails, because the cell models AND a bit with its own inverse to X (`make gls-reconverge`).
- The gate-level runs of `pra_rob` alone predate b0cf8c8, because its present netlist ran only inside the two full tops.
- The `make gls-top` run of `pra_precode_form` is of commit f2046b7, because the netlist of its present RTL has run only the reset check.
- Only the `make gls-top` runs of `pra_gram_lane`, `pra_chol_column` and `pra_engine` started flops from random values, because the others predate 9f296f6.
- With the RTL assertions in, the `pra_extend` library of `make gls-top` fires assertions of the PC, PS and PSK blocks in cycle 7, and the cause is not known. The RTL run passes with them, and the netlist has none.
- The reduced build (16 antennas, two engines) is only synthesized and linted. No elaboration or top-level test runs it, because the harnesses build the full-size tops. Its precoder has a unit test (`make unit-pra_precode_reduced`).
- The retry and fallback events of `pra_engine` wait in 4-bit pending counts that only an assertion keeps from wrapping, so a long burst could lose events.
- The latency checks are loose, because at full load E(v) is 3,300 to 4,400 cycles against latencies near 500.
- An engine holding a vector with K above 43 and one of more than four layers admits at most three vectors, to avoid a survivor-slot deadlock.
- `make gls` uses macro models that hold their read data, because nothing here shows whether the real macros do.
- The slow-group check of `unit-pra_whiten` fails when the fifth release comes within two cycles of the fourth, because it samples the count two cycles after the fourth.
- After `RING_CTRL.ENABLE` is cleared with descriptors still to fetch, no register shows the fetch index or an idle DMA, so firmware must set ENABLE again and wait for `RING_HEAD` to equal `RING_TAIL` before it resizes the ring (design review RR-06).
- The ring indices cannot be restarted. A ring that must start again at index 0, or shrink to `RING_HEAD` or below, needs a reset of the block, which also abandons the descriptors in flight (design review RR-09).
- `cfg_ready_o` of `pra_asort` goes X in `make gls` when `cfg_i` is X with its valid low, because it depends on the context in `cfg_i`.
- Mutants M25 and M42 are proved equivalent only under assertions, and `slot_only_on_load_a` would not see a slot rewritten with its own value.
- Only the top-level tests check the ingress skid buffer, because the ingress testbench feeds its model from the skid buffer output.
- Lookaside resets in the write phases seldom meet a read in flight, because the DMA reads far ahead, and an aborted job gets no second error.
- Registers that show an input are checked only for 0 and a counter write with PSTRB 0 is not tested, because the register check runs from reset without traffic.
- The identity, phase and gain checks of the precoder weights stop at condition number 3, because the loading moves H^T W from the identity above it.
- A `Cfg` with other segment counts or bank depths than the shipped builds is not supported. Some ports are sized by the package constants `MaxSegments` and `BankDepth`, and no elaboration check ties them to `Cfg`.
