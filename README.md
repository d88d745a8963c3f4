# Praia-MIMO

Praia-MIMO is a massive-MIMO uplink detector IP in SystemVerilog. It turns
frequency-domain samples and channel estimates from up to 64 antennas into
8-bit max-log LLRs for up to 8 layers of QPSK to 256-QAM, with a relaxed
K-best tree search (K up to 64) on four engines at one 450 MHz clock. Jobs
are programmed over APB4. This release contains the inline streaming build.

```
            APB4 --> pra_csr (job queue, status, counters, irq_o)
                        |
 s_axis_rx --> pra_ingress --+--> pra_gram --> pra_chol --+
 (1024 bit)    (framer)      |    (H^H H)     (L, M)      |
                             +--------------------------> pra_whiten (A, z, contexts, dispatch)
                                                          |
                      +-----------------------------------+
                      v
               pra_engine x4 (4 depth stages: pra_fetch, pra_extend, 8 x pra_asort; pra_llr)
                      |
                      v
                   pra_rob --> pra_egress --> m_axis_llr (256 bit)
```

## Features

- One configuration struct (`pra_pkg::pra_cfg_t`) for the full build (64
  antennas, 4 engines) and the reduced build (16 antennas, 2 engines).
- AXI4-Stream framer with start markers and 4-bit group sequence numbers,
  recovery from missing or early TLAST and from sequence gaps, and one job
  per channel group.
- Gram matrix with 32 complex MACs and a block exponent per group, optional
  MMSE loading.
- Pivoted fixed-point Cholesky in V-BLAST order with a table-and-Newton
  reciprocal square root, a pivot floor and a rank-deficient flag.
- Whitening with 32 complex MACs, four reference-counted context slots and
  dispatch to the engines in RE order.
- Relaxed K-best engines: PSK enumeration with a pipelined CORDIC, 8 PS
  blocks of 2 PSK units per depth, distributed approximate sorting in up to
  16 segments with hand-over, retry with a doubled radius and a nearest-point
  fallback, recirculation for 5 to 8 layers.
- LLR units with a metric table, MMSE bias removal, clamped or worst-metric
  fill, and a reorder buffer banked per engine.

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL, one module per file, with `pra_inline.f` |
| `dv/` | unit testbenches (`dv/unit`), Python checks (`dv/py`), top-level tests, mutants |
| `model/` | bit-exact C++ model, double-precision references, `pra_ber` |
| `doc/` | interface, registers, algorithm, microarchitecture notes, design review |
| `include/` | C register header `pra_regs.h` |
| `syn/` | lint waivers, synthesis and layout scripts, table generators |

## Use

Tools: Verilator 5, slang, Yosys with slang, g++, Python 3 with NumPy and
SciPy. The test command is:

```
make test VARIANT=inline SEED=3
```

`make lint` runs Verilator -Wall and slang on the build, and `make elab`
elaborates it in Yosys and checks for latches, loops, undriven and multiply
driven nets.

## Measured results

Results are filled in by the make targets that measure them.

## Known issues

- The precoder (`pra_precode`) is not built. The CSR refuses downlink jobs
  with PSLVERR and `m_axis_dl` stays idle.
- The lookaside build (`pra_lookaside`, `pra_dma`) is not built.
