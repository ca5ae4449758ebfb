# Euclase-EMB

Euclase-EMB is an embedding gather, reduction and update engine for
recommendation inference and training. It sits beside HBM, fetches table rows
over AXI4, pools each bag of rows into one FP32 vector in its reduction lanes,
and sends the vectors to an AXI4-Stream port or to memory. Tables can be
swapped under traffic: descriptors are written to shadow registers and
committed atomically, and jobs in flight finish on the version they were
dispatched with.

```
 APB --> emb_csr <--> emb_tdt (descriptors, versions, epochs)
            |             |
 rings --> emb_cq ---> emb_idx --(bags, steered)--> port slice p = 0..P-1
 (control reads          |                            emb_rd --> AXI AR/R
  on port 0)             |                            emb_rob (512 beats)
                         |                            emb_deq --> emb_red
                         |                                           |
                         +--(bag reservations)--> emb_out <--(words)-+
                                                  AXI4-Stream, AXI AW/W/B,
                                                  completion records
```

## Builds

| | large | small |
|---|---|---|
| AXI4 ports | 4 x 512-bit | 1 x 256-bit |
| FP32 reduction lanes | 128 (32 per port) | 16 |
| tables, rings | 64, 8 | 16, 4 |
| file list | `rtl/emb_large.f` | `rtl/emb_small.f` |

Both builds have the same registers and formats. The specification of the
ports, registers, commands and numerics is `doc/interface.rst`, the
microarchitecture is `doc/design.rst`, and `sw/emb_regs.h` is the register
header.

## Features that work today

- Command rings in memory with doorbells, command prefetch, weighted
  round-robin dispatch, barriers, drain, abort and resume of one ring, and
  completion records written in command order.
- Forward jobs over INT32 or INT64 offsets and indices, with optional FP32
  per-sample weights: sum, weighted sum, mean and max pooling, FP32, FP16 or
  BF16 output, to the stream (TID and TUSER identify the job on every beat)
  or to memory.
- Tables in FP32, FP16, BF16 and row-wise quantized INT8 and INT4 with FP16 or
  FP32 scale and bias, dimensions 4 to 1,024, strides of 8, 16, 32 or a
  multiple of 64 bytes.
- Bit-exact FP32 accumulation in index order with round to nearest even,
  interleaved through the three-stage add loop.
- Shadow descriptors with atomic commit, four version slots per table, and
  unlimited live epochs. Jobs finish on the descriptors they were dispatched
  with.
- Out-of-range indices and row read errors either contribute zeros with an
  error record or fault the job, per table. Errors on control reads, command
  fetches and writes are reported as the specification says.
- An on-chip error log, interrupt status with enables, and an initialization
  sweep after reset during which no port is active.

## Checks

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys (read_slang) elaboration of both builds, failing on latches, loops, undriven and multiply driven nets |
| `make test` | NumPy/ml-dtypes cross-check of the C model's numerics, unit testbenches and top-level tests on both builds |
| `make mutants` | the planted one-line faults of `dv/mutants/mutants.tsv` for the units listed in `dv/mutants/ci_units.list` |
| `make throughput` | the forward throughput runs against the targets (not part of CI) |
| `make latency` | the cache-hit bag latency on both builds, against 48 cycles on the large build (also one run of `make test`) |

The test command, which CI runs through `.ci/run`, is:

```
make lint elab test mutants
```

Tests that are known to fail are listed in `dv/tests/known_issues.list`.
They run and are reported as `KNOWN`, but do not fail the command. A listed
test that passes is reported as `KNOWN-PASS`, so that it can come off the
list.

## Measured results

Throughput is row-data R beats accepted on all ports over ports x cycles
(x 0.8 with 20% R stalls), FP16 rows, 32 rows per bag, indices uniform over
four million rows, bursts returned out of order after 150 to 400 cycles.
Measured by `make throughput` (seed 1).

| run | target | large | small |
|---|---|---|---|
| dimension 128, 20% R stalls | 0.85 | 0.766 (below) | 0.861 |
| dimension 128, no R stalls | 0.85 | 0.742 (below) | 0.931 |
| dimension 128, weighted INT64 jobs, no R stalls | 0.85 | 0.689 (below) | 0.876 |
| dimension 64, 20% R stalls | reported | 0.511 | 0.875 |
| dimension 16, 20% R stalls | reported | 0.276 | 0.433 |
| other tables while one is committed every 2,000 cycles, share of steady state | 0.95 | 1.022, every commit applied within 6 cycles | 0.989, every commit applied within 6 cycles |

| check | result | target |
|---|---|---|
| `make crosscheck` | C numerics equal to NumPy with ml-dtypes, rsqrt within 1.73 ulp | 2 ulp |
| `make mutants` (units whose own tests pass) | 5 killed, 0 survived | all killed or waived |

The bag latency target is 48 cycles for eight cache-hit FP16 rows of
dimension 64 on the large build, from the R handshake of the index beat to
the TLAST handshake. `make latency` measures it on both builds and fails
unless every row hit in the cache. Without the cache the rows miss, and the
same bag takes 90 cycles on the large build and 102 on the small one with
memory latencies of 20 to 40 cycles. The cycle count in `doc/design.rst`
comes to 54 from the design.

## Known issues

- Forward throughput on the large build is below target (figures above). The
  slices' reorder buffers run about 85% full with in-order delivery, and the
  next job's indices arrive late at a job start because the expander holds
  two jobs.
- The cache slice (`emb_rc`), the backward path (`emb_bwd`, `emb_opt`) and
  the backward expander are not built. A backward command completes with
  status `UNSUPPORTED`. The bag latency target depends on the cache.
- The Murphi models (`make model`), `coverage`, `formal`, `synth` and `pnr`
  targets do not exist yet. Timing at 400 MHz has only been estimated unit by
  unit with Yosys and OpenSTA outside these targets, without wires.
- Of the 30 mutants in `dv/mutants/mutants.tsv`, only those of `emb_red`,
  `emb_fp32_add`, `emb_rd` and `emb_rob` run (in CI). The other 25 belong to
  units whose own tests are the top-level tests, and a mutant run per
  top-level suite does not yet fit the CI budget.
- `emb_out`'s two 512-word 1R1W RAMs match no ASAP7 macro in the flow and
  will need banking before layout.
- Yosys warns about loop indices and function locals assigned inside
  clocked blocks with asynchronous reset (no state is inferred, and `make
  elab` passes).
- The slice intake queue is 32 tokens of flops per slice (about 17k flops on
  the large build). A RAM would be smaller.
