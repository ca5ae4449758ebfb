# Euclase-EMB

Euclase-EMB is an embedding gather, reduction and update engine for
recommendation inference and training. It sits beside HBM, fetches table rows
over AXI4, pools each bag of rows into one FP32 vector in its reduction lanes,
and sends the vectors to an AXI4-Stream port or to memory. Tables can be
swapped under traffic: descriptors are written to shadow registers and
committed atomically, and jobs in flight finish on the version they were
dispatched with.

```
 APB --> emb_csr <--> emb_tdt (descriptors, versions, epochs, way masks)
            |             |
 rings --> emb_cq ---> emb_idx --(bags, per slice)--> port slice p = 0..P-1
 (control reads   |      |                              emb_rd --> AXI AR/R
  on port 0)      |      |                              emb_rc (row cache, row fence)
                  |      |                              emb_rob (512 beats)
                  |      |                              emb_deq --> emb_red
                  |      |                                 |           |
                  |      +--(bag reservations)--> emb_out <--(words)---+
                  |                               AXI4-Stream, AXI AW/W/B,
                  |                               completion records
                  |                                  ^ row writes  | rows, state
                  |                                  |             v
                  +--> emb_bxp --> emb_bwd --> emb_opt (hazard table, SGD, Adagrad)
```

## Builds

| | large | small |
|---|---|---|
| AXI4 ports | 4 x 512-bit | 1 x 256-bit |
| FP32 reduction lanes | 128 (32 per port) | 16 |
| row cache | 4 x 64 KB | 32 KB |
| tables, rings | 64, 8 | 16, 4 |
| file list | `rtl/emb_large.f` | `rtl/emb_small.f` |

Both builds have the same registers and formats. The specification of the
ports, registers, commands and numerics is `doc/interface.rst`, the
microarchitecture is `doc/design.rst`, and `sw/emb_regs.h` is the register
header.

This is release 1.0. Its `VERSION` register (0x050) reads 0x00000100, major
1 and minor 0, which `regs` in `make test` checks. The release RTL is that
of commit fcaa27e. The figures below name the commit each was measured on,
and where that is an earlier commit, what changed in the RTL since.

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
- A forward expander that issues up to two rows per cycle on the large
  build, with its own request path to each slice, and overlaps consecutive
  jobs.
- A row cache in every slice: 8 ways, 256-byte lines of four 64-byte
  sectors, lines tagged by table, version slot and line, per-class way masks
  committed like descriptors, 64 MSHRs that merge misses to a line being
  filled, non-allocating reads when no MSHR or way is free, no install from
  an errored fill, a sweep that clears replaced versions before their slot
  is reused, and hit, miss, merge and bypass counters per slice.
- Bit-exact FP32 accumulation in index order with round to nearest even,
  interleaved through the three-stage add loop. Results do not depend on
  hits, misses or memory latency.
- Shadow descriptors with atomic commit, four version slots per table, and
  unlimited live epochs. Jobs finish on the descriptors they were dispatched
  with.
- Backward jobs on FP32, FP16 and BF16 tables with sum, weighted-sum and
  mean pooling: each bag's pooled gradient is scattered to its rows,
  duplicates are combined in batch order, and SGD or row-wise Adagrad is
  applied by read-modify-write, at most one per row at a time. The row is
  invalidated in every cache slice before it is written, and a forward row
  read sees the row either before or after its update. Backward jobs on a
  table with a commit pending wait, and the commit waits for the backward
  jobs on its tables. Out-of-range indices, gradient read errors and write
  errors are handled as the specification says. While a port has forward
  rows, `BWD_READ_LIMIT` caps the reorder buffer space that backward row
  reads take in it, and without forward rows they may take all of it.
- The backward expander holds a second job and reads its offsets, indices
  and bag items while the current one expands, so back-to-back backward
  jobs leave the scatter idle for a few cycles between them.
- Command and forward control reads on port 0 go ahead of backward offset,
  index and gradient reads, and a waiting backward read lets at most four
  of them pass. While slice 0 has forward rows waiting, backward control and
  gradient reads start only below `BWD_READ_LIMIT` beats in flight, or when
  none is in flight.
- Out-of-range indices and row read errors either contribute zeros with an
  error record or fault the job, per table. Errors on control reads, command
  fetches and writes are reported as the specification says. An error
  record names its bag by the bag's number within its job, also when jobs
  are cut or their bags interleave with another job's.
- An on-chip error log, interrupt status with enables, and an initialization
  sweep after reset during which no port is active.

## Checks

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys (read_slang) elaboration of both builds, failing on latches, loops, undriven and multiply driven nets |
| `make test` | NumPy/ml-dtypes cross-check of the C model's numerics, unit testbenches and top-level tests on both builds |
| `make mutants` | every planted one-line fault of `dv/mutants/mutants.tsv`, unit and top-level rows on both builds, each a run of a schema build with `+EMB_MUTANT=N` (see `doc/design.rst`, Mutants) |
| `make mutants-top` | the top-level rows alone, each against its unit's list of top-level tests in `dv/mutants/top_tests.tsv` |
| `make formal` | SymbiYosys proofs of the FIFO, round-robin arbiter, control read issue and return modules, `emb_rd`, `emb_tdt`, the reorder buffer and the optimizer's hazard table at reduced sizes (`dv/formal/proofs.tsv`) |
| `make formal-release` | the reorder buffer proof by k-induction and bounded to 10 cycles, both at reduced sizes, and the hazard table with at most 6 live entries (not part of CI) |
| `make model` | the Murphi models of the version and line life cycle and of the row cache pipeline in `model/`, checked with rumur, and their planted bugs |
| `make throughput` | the forward throughput runs against the targets (not part of CI) |
| `make throughput-bwd` | backward throughput (SGD and Adagrad, FP32, dimension 128, 30% duplicates) against 0.6 of one port's write beats, and forward throughput beside backward jobs against 0.95 of steady state, both builds (not part of CI) |
| `make latency` | the cache-hit bag latency on both builds, against 48 cycles on the large build (also one run of `make test`) |
| `make test-macros` | lint, unit testbenches and short top-level tests on both builds with the RAM wrappers mapped to the ASAP7 macros (`EMB_MACROS`, simulation models in `dv/macros`), not part of CI |
| `make test-macros-short` | one test of each of the rob, red, bwd, opt and cqjob unit testbenches and the tests of `dv/tests/macros_short.list` with the macro models, on both builds or on the one `MACRO_SHORT_BUILD` names (CI runs the large build) |
| `make flops` | Yosys elaboration of each large-build unit with the macros as black boxes, and its flop bits per register or array (not part of CI) |
| `make coverage` | Verilator line, branch and toggle coverage of both builds over the top-level tests and the unit testbenches, and the testbench's covergroups, against 90% of the line points and of the branch points of each unit and every bin, report in `doc/coverage_report.txt` (not part of CI) |
| `make pnr` | ASAP7 layout in the OpenROAD flow through detailed routing at 2,500 ps of `emb_csr`, `emb_tdt`, `emb_cq`, `emb_bxp` and `emb_rd` of the large build, one at a time, then `syn/pnr_report.py` (setup and hold at WC and BC, DRC, unrouted nets, macros placed; not part of CI) |
| `make synth` | ASAP7 synthesis in the OpenROAD flow and OpenSTA at 2,500 ps at the slow corner, every unit and the port slice of both builds, then `syn/report.py` (not part of CI, a pass takes hours) |
| `make synth-large-runs`, `make synth-small-runs` | the synthesis runs of one build, and `make synth-<build>/<unit>` one run |

The test command, which CI runs through `.ci/run`, is:

```
make lint elab test mutants test-macros-short model formal MACRO_SHORT_BUILD=large
```

`.ci/run` runs lint and elab first, then three lanes side by side: `test`
and then `mutants` (whose builds reuse the unit objects of `test`),
`test-macros-short`, and `model` and then `formal`.

Tests that are known to fail are listed in `dv/tests/known_issues.list`.
They run and are reported as `KNOWN`, but do not fail the command. A listed
test that passes is reported as `KNOWN-PASS`, so that it can come off the
list.

## Measured results

Forward throughput is row-data R beats accepted on all ports over ports x
cycles (x 0.8 with 20% R stalls), FP16 rows, 32 rows per bag, indices
uniform over four million rows, bursts returned out of order after 150 to
400 cycles. Backward throughput is row write beats per cycle of one port,
FP32 rows of dimension 128, 30% duplicate rows, with the same memory model.
Every figure in the two tables below was measured on the RTL of commit
39d6c5b, which is the RTL of the release commit fcaa27e, from
`make throughput`, `make throughput-bwd`, `make latency`,
`make test-unit-opt`, `make test-unit-bwd` and the top-level tests of
`make test` that the rows name, on seed 1 unless a row names more. The list
entries of `tp_bwd_beside` and `bwd_beside_fwd_short` hold seed 1, and their
seeds 2 to 4 were run with the same plusargs. The exceptions are
`make crosscheck` and `make model`, which do not simulate the RTL, and the
`.ci/run` and `make formal` rows, which come from earlier runs and were not
repeated on this commit, and the backward SGD, backward Adagrad and
`make test-unit-bwd` rows, which were measured again on the RTL of 568e678,
where the combining store is built in banks.

| run | target | large | small |
|---|---|---|---|
| dimension 128, 20% R stalls | 0.85 | 0.876 | 0.856 |
| dimension 128, 20% R stalls, 100,000-cycle window (`tp_d128_long`), seeds 1 to 4 | 0.85 | 0.863 to 0.871, mean 0.868 | 0.868 to 0.881, mean 0.876 |
| dimension 128, no R stalls | 0.85 | 0.932 | 0.935 |
| dimension 128, weighted INT64 jobs, no R stalls | 0.85 | 0.891 | 0.907 |
| dimension 64, 20% R stalls | reported | 0.838 | 0.862 |
| dimension 16, 20% R stalls | reported | 0.541 | 0.577 |
| steady state of the swap run (dimension 128, 20% R stalls) | 0.85 | 0.868 | 0.864 |
| other tables while one is committed every 2,000 cycles, share of steady state | 0.95 | 1.006, every commit applied within 6 cycles | 1.032, every commit applied within 6 cycles |
| backward SGD, row write beats per cycle | 0.6 | 0.856 | 0.677 |
| backward row-wise Adagrad, row write beats per cycle | 0.6 | 0.858 | 0.628 |
| forward throughput of another ring beside back-to-back backward jobs (`tp_bwd_beside`), share of steady state, seeds 1 to 4 | 0.95 | 0.992, 0.964, 0.974, 0.981 | 0.905, 0.909, 0.977, 0.939, a miss on seeds 1, 2 and 4 |
| the same over a 4,000-cycle window (`bwd_beside_fwd_short` in `make test`), seeds 1 to 4 | 0.95 | 0.985, 0.918, 1.011, 1.016, a miss on seed 2 | 0.924, 0.916, 1.031, 0.959, a miss on seeds 1 and 2 |

The slice's unit boundaries were registered after that release (RTL of
6933cb8). On that RTL we ran `make throughput` and `make latency` again on
both builds, and the 100,000-cycle rows below with `dv/run_tests.py
--no-build` and a list of the same plusargs plus `+tp_window=100000`:

| run | target | large | small |
|---|---|---|---|
| dimension 128, 20% R stalls | 0.85 | 0.859 | 0.869 |
| dimension 128, 20% R stalls, 100,000-cycle window (`tp_d128_long`), seeds 1 to 4 | 0.85 | 0.865, 0.870, 0.868, 0.871, mean 0.869 | 0.885, 0.883, 0.881, 0.875, mean 0.881 |
| dimension 128, no R stalls | 0.85 | 0.937 | 0.938 |
| dimension 128, weighted INT64 jobs, no R stalls | 0.85 | 0.853 | 0.891 |
| the same over 100,000 cycles, seeds 1 to 4 | 0.85 | 0.863, 0.876, 0.859, 0.871, mean 0.867 | not run |
| dimension 64, 20% R stalls | reported | 0.808 | 0.846 |
| the same over 100,000 cycles, seeds 1 to 4 | reported | 0.833, 0.816, 0.828, 0.837 | not run |
| dimension 16, 20% R stalls | reported | 0.549 | 0.581 |
| the same over 100,000 cycles, seeds 1 to 4 | reported | 0.541, 0.542, 0.537, 0.536 | not run |
| steady state of the swap run | 0.85 | 0.877 | 0.896 |
| other tables while one is committed every 2,000 cycles, share of steady state | 0.95 | 0.970, every commit applied within 6 cycles | 0.974, every commit applied within 6 cycles |
| backward SGD, row write beats per cycle | 0.6 | 0.858 | 0.685 |
| backward row-wise Adagrad, row write beats per cycle | 0.6 | 0.858 | 0.613 |
| `tp_bwd_beside`, seed 1 | 0.95 | 0.993 | 0.932, a miss (listed) |
| cache-hit bag latency (`make latency`) | 48 (large) | 48 | 58 |

Against the release figures above, the 100,000-cycle rows and the
no-stall, dimension 16 and backward rows hold or rise. Several
20,000-cycle rows fall by more than 0.01 (dimension 128 with stalls on the
large build, the weighted INT64 row on both builds, dimension 64 and the
swap share), which is within the scatter that a one-cycle change brings to
that window: the weighted INT64 row over 100,000 cycles has the same mean as
the release RTL (0.866 on seeds 1 to 4). The 100,000-cycle dimension 64 row
has no release figure to compare with.

The 20,000-cycle window moves with the seed by several hundredths (0.856
for seed 1 on the small build, against 0.868 to 0.881 over 100,000
cycles), so it cannot show a change of 0.01 in the design, and changes are
compared on `tp_d128_long`. The short run of `make test` (3,000-cycle
window, dimension 128, 20% R stalls) gives 0.879 on the large build and
0.910 on the small one. With dimension 128 the large build is limited by
the reorder buffers, which stay nearly full (see `doc/design.rst`, Known
limits). The forward-beside-backward runs print the R beats of each source
per port, the reorder buffer beats of forward and optimizer rows, and the
forward expander's stalls by reason, and `doc/design.rst` (Forward reads
beside backward jobs) gives the breakdown.

| check | result | target |
|---|---|---|
| cache-hit bag latency, `make latency` (also in `make test`) | 48 cycles large, 58 small | 48 (large) |
| 48 hot rows reused over six passes, `rc_hot` in `make test` | last pass 6.44 hits and 0.50 row reads per bag (large), 6.94 and 0.00 (small), bags of 4 to 12 rows | reported |
| `make crosscheck` | C numerics equal to NumPy with ml-dtypes, rsqrt within 1.73 ulp | 2 ulp |
| `make model` | both Murphi models pass and all seven planted bugs are found | all |
| `make test-unit-opt`, optimizer alone | 0.695 (SGD) and 0.649 (Adagrad) row write beats per cycle (large), 0.790 and 0.795 (small) | 0.6 |
| backward job of 4 bags beside endless forward traffic with `BWD_READ_LIMIT` at 0, `bwd_least_share` in `make test` | finished in 23,840 cycles (large) and 61,952 (small) | within 262,144 |
| `make test-unit-bwd`, backward scatter alone | 0.803 row beats per cycle for one job, 0.838 for four jobs back to back (large), 0.873 and 0.891 (small) | 0.6 for the whole backward path |
| scatter idle cycles between back-to-back backward jobs, `bwd_throughput_jobs` in `make test-unit-bwd` | 27 over three job boundaries on both builds (1,732 large and 1,993 small on earlier RTL that read the next job only after the current one ended) | reported |
| `.ci/run` from a clean clone of 969adbe on two cores (`taskset -c 0,1`), the other cores busy | passed in 4,456 s (74 minutes), the `make test` and `make mutants` lane 4,244 s of it; not measured again since 26 mutant rows joined `make mutants` | under 90 minutes on two cores (the requirements aim at half an hour) |
| `make coverage` without toggle points (`dv/coverage.py`, report in `doc/coverage_report.txt`), seed 1 | every unit at 96.6% of its line points and 93.5% of its branch points or more, and 263 of 263 functional bins, on both builds; the large build on the RTL of 570bdc6, the small one on the release RTL | 90% of lines and of branches per unit, every bin |
| `.ci/run` from a clean clone of 6285baa (release RTL) with an empty HOME on the shared eight-core machine | passed, 431 passed and 0 failed, in 2,963 s (49 minutes), with `make mutants` running its 56 rows | none on eight cores |
| `.ci/run` from a clean clone of 3a35b4a (registered slice and banked backward store, before the registered RAM inputs and the reworked `rings` and `commit_swap_short`) with an empty HOME on the shared eight-core machine | `make lint` 42 s, `make elab` 61 s, `make test` 893 s (2,203 processor seconds), `make mutants` 1,597 s (7,254; 220 killed, 38 proved, M060 and M425 waived, no survivor), `make test-macros-short` 863 s, `make model` 641 s and `make formal` 108 s; 436 passed and 2 failed, the small build's `rings` and `commit_swap_short`, since reworked and passing on the final RTL | none on eight cores |
| `.ci/run` from a clean clone of 795e30b (release RTL, the whole mutant table) with an empty HOME on the shared eight-core machine at a load of 20 to 35 | `make lint` 77 s, `make elab` 132 s, `make test` 1,923 s (3,992 processor seconds), `make test-macros-short` 1,836 s, `make model` 1,723 s and `make formal` 243 s, all passed; `make mutants` (one row per core) started after `make test` and had run 162 of the 258 rows (135 killed, 26 proved, M060 waived), with no other survivor, when these notes were written | none on eight cores |
| `make formal` | all ten proofs pass, nine of them full proofs at reduced sizes (the hazard table with at most 4 of its 64 entries live) and one bounded (the reorder buffer to 6 cycles), in 598 s on the shared machine at a load of about 35 | all |

The mutant table `dv/mutants/mutants.tsv` holds 260 deliberate one-line
faults, and `make mutants` runs all of them in CI from a mutant schema: one
copy of the RTL under `build/` holds every fault behind a run-time select
(`+EMB_MUTANT=N`), each testbench is built from it once, and each row is a
run of that build. `rtl/` itself never holds a fault. It prints a line per
row and the counts of killed, proved, surviving, waived and known rows, and
fails on any other survivor. The latest result of every row gives 220
killed, 38 proved equivalent and M060 and M425 waived, with no survivor.
M020 is killed by `fwd_page_cross` and M182 by `regs` in the mutant lane
of a clean-clone `.ci/run` of 3a35b4a. Most rows ran on the RTL of
eb9c840, the 29 rows of the `emb_bwd` files again on 568e678, which built
the combining store in banks, and the 38 rows of the slice's files on
6933cb8, which registered the slice's unit boundaries. The mutant lane of
the clean-clone CI run of 3a35b4a ran the whole table and gave the same
verdicts. `doc/design.rst` (Mutants) gives
which run each result comes from, the counts per unit, the tests added
for some rows, the proofs and the sizes they hold at, the waivers and the
run times.

Thirty-one rows have left the table, eighteen whose lines were rewritten and
thirteen that do not build. The last six (M089, M107, M108, M112, M120 and
M197) left with the registered slice boundaries, all with results, and
M430 to M433 were drawn in their files. Five of the first had never run, and their faults
are back as M420 to M424 on the lines that now do the same job. On the RTL
of eb9c840 all five are killed, M424 by the job table testbench and M420 to
M423 by the top-level tests of their units. M185, also never run, is the
same fault as M415, and the other six were killed before they left. The
twelve that do not build, and six faults dropped before their draws were
committed (M183, M184, M190, M201, M213 and M216), still fail the build
checks of `dv/mutants/run.sh` on that RTL. The thirteenth, M429 (the bank
loop of `emb_bwd_cam` run one past its end), was drawn on 568e678 and
rejected by slang there.

Synthesis and timing come from `make synth` (ASAP7 flow synthesis, OpenSTA at
2,500 ps at the slow corner, no wires and no buffering of nets yet). Both
builds are synthesized unit by unit and their port slices whole. The small
build is not synthesized as one design, because a run of the whole design
never finished, and its unit and slice runs take its place. A flat run maps the
whole unit in one ABC call. A hierarchical run (`SYNTH_HIER` in
`syn/synth.mk`) keeps the unit's modules and maps each one alone, which we
use for the units whose flat mapping did not finish in over an hour.
`syn/report.py` fails unless every run it is given is on one RTL commit.
The large build's units ran on the RTL named beside each:

| unit | RTL | synthesis | cells | macros | worst slack (ps) | worst path | result |
|---|---|---|---|---|---|---|---|
| `emb_cq` | d6e08ae | flat | 46,496 | 12 x fakeregfile_32x46, 5 x fakeregfile_128x64 | 245.9 | `rb_addr[8]` to `desc_rd_table[2]` | met |
| `emb_tdt` | a2df840 | flat | 40,353 | 2 x fakeregfile_128x64 | 983.2 | `rb_addr[1]` to `rb_err` | met |
| `emb_csr` | a2df840 | flat | 4,591 | 2 x fakeregfile_64x64 | 1093.8 | `ext_ev_valid[2]` to `ext_ev_ready[8]` | met |
| `emb_crd_arb` | 07dde8d | flat | 528 | none | 943.1 | `bwd_read_limit[7]` to `req_addr[0]` | met |
| `emb_rd` | a2df840 | flat | 59,284 | 4 x fakeregfile_32x46 | 932.3 | `init_done` to `rd_tag_busy[11]` | met |
| `emb_rob` | a2df840 | flat | 99,093 | 4 x fakeregfile_128x64, 16 x fakeram7_64x256 | 978.3 | `alc_slot[0]` to a row RAM macro's `wdata_in[4]` | met |
| `emb_bxp` | 1680acf | flat | 54,924 | 24 x fakeregfile_32x46, 8 x fakeregfile_64x64 | 239.9 | `u_fetch.err_job` to `u_walk.wk_bag[31]` | met |
| `emb_idx` | 956f203 | hierarchical | 126,800 | 12 x fakeregfile_32x46, 16 x fakeregfile_64x64 | 52.5 | `job_cut[1]` to `u_bag.ent_left[86]` | met |
| `emb_rc` | 81f0586 | hierarchical | 179,139 | 8 x fakeram7_256x256 | 216.9 | `c_line_q[4]` to `iss_mshr_valid` | met |
| `emb_out` | 277fe06 | hierarchical | 192,525 | 44 x fakeregfile_128x64 | 51.0 | `rd_ptr_q[5]` to `u_stream/fifo_mem[0][531]` | met |
| `emb_red` | 6a8b01b | hierarchical | 516,160 | 16 x fakeregfile_128x64 | 130.5 | `u_in_fifo/fifo_rd_ptr` to `g_mul[0].u_mul/mul_lo_s1[33]` | met |
| `emb_opt` | f0ec129 | hierarchical | 474,667 | 2 x fakeregfile_64x64, 128 x fakeregfile_128x64, 13 x fakeregfile_32x46 | 289.1 | `hdr_row_q[14]` to `open_ptr_q[7]` | met |
| `emb_bwd` | 34e1581 | hierarchical | 668,205 | 160 x fakeregfile_128x64 | 37.8 | `u_comb/scale_s1[30]` to `u_comb/g_mul[0].u_mul/mul_exp_s1[8]` | met |
| port slice `emb_slice` | 6933cb8 | hierarchical | 1,030,879 | 8 x fakeram7_256x256, 16 x fakeram7_64x256, 20 x fakeregfile_128x64, 4 x fakeregfile_32x46 | 104.5 | `u_red/u_fin/f1_scaled` to `u_red/u_fin/g_scale[16].u_scale/mul_hi_s1[35]` | met |

The release RTL differs from the RTL of these runs in `emb_tdt`, `emb_csr`,
`emb_rd`, `emb_rob`, `emb_idx`, `emb_rc`, `emb_red` and `emb_opt`, and in
the shared include files and common modules that most units use, and those
runs were not repeated on it. The other units differ only in the `VERSION`
constants of the include file. `emb_bwd` ran on 34e1581, whose `emb_bwd`
files build the combining store in banks with registered inputs, which the
release RTL does not. The port slice ran on 6933cb8, whose slice units
have their boundaries registered, before the registered RAM inputs of
`emb_red`. `emb_csr` was synthesized again as the first
step of its layout, on c6a3930 (below).

Most worst paths of the flat runs start at input ports and use the 500 ps
port budget of `syn/emb.sdc`. `emb_deq`, synthesized the same way before the
RAM mapping was merged (it has no arrays), gave 150,744 cells and 705.1 ps,
and inside the port slice 189.6 ps. `emb_opt` ran before the optimizer was
split into modules, which moved logic without changing it. The miss of
the port slice is in the Known issues. `doc/design.rst` (Synthesis and
timing) gives the constraints and the details.

Six runs of the small build have results, on two RTL commits, so they are
not yet the one-commit table that `syn/report.py` asks for. The five units
ran on the RTL of fcaa27e, which the later commits leave unchanged in those
units, and the port slice on the registered slice RTL of 6933cb8, before
the registered RAM inputs of `emb_red`:

| unit | RTL | synthesis | cells | macros | worst slack (ps) | worst path | result |
|---|---|---|---|---|---|---|---|
| `emb_crd_arb` | fcaa27e | flat | 528 | none | 943.1 | `bwd_read_limit[7]` to `req_addr[0]` | met |
| `emb_csr` | fcaa27e | flat | 3,389 | 2 x fakeregfile_64x64 | 1125.0 | `ext_ev_valid[0]` to `ext_ev_ready[5]` | met |
| `emb_tdt` | fcaa27e | flat | 42,174 | none | 998.1 | `rb_addr[1]` to `rb_err` | met |
| `emb_cq` | fcaa27e | flat | 100,040 | 10 x fakeregfile_32x46 | 607.4 | `rb_addr[14]` to `desc_rd_table[2]` | met |
| `emb_bxp` | fcaa27e | flat | 48,903 | 12 x fakeregfile_32x46, 4 x fakeregfile_64x64 | 359.9 | `u_offs.or_addr[8]` to `u_fetch.fch_next[31]` | met |
| port slice `emb_slice` | 6933cb8 | hierarchical | 611,600 | 4 x fakeram7_256x256, 8 x fakeram7_64x256, 20 x fakeregfile_128x64, 4 x fakeregfile_32x46 | 212.6 | `u_rob/u_head_fifo.fifo_rd_ptr[0]` to `u_rd/g_tag_busy[6].busy_rows_q[9]` | met |

In the small slice the row cache has 293.3 ps, the row fence 579.4 ps and
the row tracker 601.0 ps, each on a path from the `bwd_read_limit` input
through the allocation decision of `emb_rd`. The slice took 53 minutes and
4.3 GB. Small `emb_cq` has more cells than the large one because arrays
that are macros in the large build stay in flops below 4,096 bits.

Layout comes from `make pnr` (OpenROAD flow on ASAP7 through detailed
routing at 2,500 ps, then setup and hold at each corner from the routed
parasitics). Each unit of the large build is laid out alone, one at a time
with three threads. Cells are counted after layout without fill, decap and
tap cells, and utilization is cell and macro area over the core area.

| unit | RTL | cells | macros | setup WNS / TNS, WC (ps) | hold WNS, BC (ps) | core area (um²) | utilization | DRC | result |
|---|---|---|---|---|---|---|---|---|---|
| `emb_csr` | c6a3930 | 6,885 | 2 x fakeregfile_64x64, both placed | 860.7 / 0.0 | 12.2 | 2,617.8 | 46.2% | 0 | met |
| `emb_tdt` | 02051f8 | 40,469 synthesized | 2 x fakeregfile_128x64 | not finished | not finished | not finished | not finished | not finished | killed for lack of memory in its first detailed-routing iteration (15.0 GB) after 1 h 33 min |
| `emb_cq` | eb9c840 | 46,496 synthesized | 5 x fakeregfile_128x64, 12 x fakeregfile_32x46 | none | none | none | none | none | failed global routing (congestion) after 1 h 37 min |
| `emb_rd` | eb9c840 | 59,284 synthesized | 4 x fakeregfile_32x46 | not finished | not finished | not finished | not finished | not finished | stopped in the flow's synthesis after 19 min |
| `emb_bxp` | none | 54,924 synthesized | 24 x fakeregfile_32x46, 8 x fakeregfile_64x64 | not run | not run | not run | not run | not run | not run |

Setup at BC has 1,168.6 ps and hold at WC 5.5 ps on `emb_csr`. These
figures predate the port constraint of the current flow, which times a port
against the unit's own clock tree at each corner apart. Timed again with it
on its routed design, `emb_csr` has 918.5 ps of setup at WC and 12.2 ps of
hold at BC (setup at BC 1,226.4 ps, hold at WC 63.3 ps), but its layout was
not redone. The cells of `emb_tdt` and `emb_cq` are those of the flow's
own synthesis, and those of `emb_rd` and `emb_bxp` come from the
synthesis table above. `emb_cq` ran with the earlier port constraint
(Known issues). `doc/design.rst` (Layout) gives the flow settings, the
constraints and what the runs showed.

## Known issues

- On the RTL of 6933cb8 the release proof `rob_kind` (`make
  formal-release`) did not finish within its 2,400 s at a machine load of
  about 28, so it is undecided. The proofs `rd` and `rob` of `make formal`
  and `rob_small` pass on that RTL.
- At dimension 16 the forward path has a second, slow operating point.
  When all eight bag slots of a slice in `emb_idx` are taken, a freed slot
  admits one bag at a time, so the slice's rows come from one bag, every
  row (one chunk) waits three cycles for its accumulator in the add loop,
  the reorder buffer head waits for output room and bags hold their slots
  longer. A run that enters this state stays in it: 0.425 to 0.439 against
  about 0.54 (`tp_d16` over 100,000 cycles, large build). On the RTL of
  02051f8 seeds 9, 10 and 22 of 36 lock, on the earlier attempt that sent
  every miss through the issue queue 7 of 36. This was measured with
  testbench monitors that are not in the repository, and no design change
  has been made for it.
- The weighted INT64 run over the 20,000-cycle window (`tp_wsum_int64`,
  large build, RTL of 02051f8) gives 0.846 on seed 3 against the target of
  0.85, and 0.867 to 0.891 on seeds 1, 2 and 4. Over 100,000 cycles seeds 1
  to 4 give 0.857 to 0.872 (mean 0.866). `make throughput` runs seed 1 only.
- The allocation decision of `emb_rd` still takes flops of `emb_rob`,
  `emb_rc` and `emb_fence` and drives `emb_rob`, `emb_rc` and the fence's
  compare in the same cycle, so those paths cross two unit boundaries, and
  so do the handshake term of `rd_tag_busy` (from `emb_idx` through
  `emb_rd` into `emb_cq`) and the output word handshake (from `emb_red`
  through `emb_out` and back). `doc/design.rst` (Interfaces inside the port
  slice) lists them. Whether they meet 2,500 ps is shown only by a
  synthesis of the port slice on the registered RTL.
- The issue queue's bound rests on a credit sum across `emb_rc` and
  `emb_rd` that no assertion checks, and no directed test sends a cancel in
  the cycle that a merge lands (`doc/design_review.rst`, S5 and S6).
- The port slice rows of the registered RAM inputs that still come from
  logic (`emb_rc_data`, `emb_rob_store`, `emb_red`'s read) would each add a
  cycle to the cache-hit latency of 48 cycles if registered, and the
  control-plane rows (`emb_cq`, `emb_tdt`, `emb_csr`, `emb_bxp`) were not
  changed (`doc/design.rst`, Registered RAM inputs).
- Table 0 of the swap runs gives about 0.90 for its first 15,000 to 20,000
  cycles and about 0.875 after that, with or without commits.
  `commit_swap_short` now starts after that drift, but `commit_swap` and
  `tp_swap` of `make throughput` start their steady window at cycle 4,000
  and `bwd_beside_fwd_short` at cycle 2,000, inside it, so their shares may
  be biased low. They were not run again.
- Forward throughput of another ring beside back-to-back backward jobs
  misses 0.95 of its steady state on the small build after two attempts:
  0.905, 0.909, 0.977 and 0.939 in `tp_bwd_beside` (`make throughput-bwd`,
  seeds 1 to 4) and 0.924, 0.916, 1.031 and 0.959 in
  `bwd_beside_fwd_short` (`make test`), on the RTL of 39d6c5b. On the same
  RTL the large build passes `tp_bwd_beside` on seeds 1 to 4 (0.992, 0.964,
  0.974 and 0.981), and its `bwd_beside_fwd_short` misses on seed 2 (0.918,
  against 0.985, 1.011 and 1.016 on seeds 1, 3 and 4). The first attempt
  gave forward work the first turn for control reads on port 0, capped
  backward control and gradient reads and let the backward expander read
  the next job ahead. The second measured where a forward row's time goes
  (small build, seed 1, `tp_bwd_beside`, the same figures on 39d6c5b): it
  spends 2 cycles in the engine before its AR in both windows, and never
  waits for a read ID, an AR grant or a control read. Its time in the
  reorder buffer grows from 716 to 771 cycles after the AR, in the memory
  model's R channel (the backlog of due beats grows from 64.7 to 72.9 while
  gradient and optimizer bursts take 175 and 234 cycles from first to last
  beat) and in the in-order wait for older rows. With the 14 of 512 reorder
  buffer beats that optimizer reads hold, the share the specification
  grants them, that gives 0.903 of steady against the measured 0.905. The
  engine cannot reorder the memory's returns, so no design change was made
  in the second attempt, and the miss stands. `doc/design.rst` (Forward
  reads beside backward jobs) has the breakdown.
- The 4,000-cycle window of `bwd_beside_fwd_short` is noisy. Its steady
  part alone spreads from 0.684 to 0.741 R beats per cycle between seeds on
  the small build. On the large build seed 2 has both the fastest steady
  window (0.706 forward row beats per cycle and port, against 0.650 to
  0.687) and the slowest beside window (0.648, against 0.658 to 0.687), and
  that seed has not been analysed further. Both list entries run seed 1, so
  `make test` meets the small build's miss of `bwd_beside_fwd_short` and
  `make throughput-bwd` that of `tp_bwd_beside`, while the other misses
  show only with more seeds. Every miss is listed in
  `dv/tests/known_issues.list`. With the registered slice and RAM inputs
  (RTL of b4c279c) seed 1 gives 0.985 on the small build and 0.999 on the
  large one, so `make test` reports the small build's entry as
  `KNOWN-PASS`. Seed 2, which missed on both builds, was not run again, so
  the entries stay.
- `bwd_b2_slow_fill` and `bwd_fwd_barrier` do not reach their B2 case on
  either build, and both are listed as known issues. Reading `emb_rd`,
  `emb_opt_addr` (its row fence) and the fence rule in `doc/design/opt.rst`,
  we find the case cannot arise: a forward read of the row that passed the
  fence before it was set is in the fence's snapshot, and the backward write
  waits until it is delivered, while a forward read after the set is held
  until the write's response and reads the updated row. So the slow fills
  have always returned before the barrier job looks the row up, also with
  latencies of 6,000 cycles. This is an argument from the RTL, not a proof.
  `bwd_fwd_barrier`'s data checks and its R1 case pass on both builds, and
  the merge rule is checked by the row cache unit testbench
  (`make test-unit-rc`).
- The forward throughput runs at dimension 128 with 20% R stalls pass with
  little margin (0.876 large, 0.856 small, `tp_d128_stall20`, RTL of
  39d6c5b). Over 100,000 cycles (`tp_d128_long`, seeds 1 to 4) the means
  are 0.868 and 0.876, and the lowest seed gives 0.863 on the large build.
- Backward row-wise Adagrad on the small build gives 0.610 row write beats
  per cycle against 0.6 (`tp_bwd_adagrad`, RTL of 39d6c5b), down from
  0.636 before the backward expander read the next job ahead and the
  control read arbiter changed. Which of the two cost it was not measured.
  With the combining store in banks (RTL of 568e678) it gives 0.628.
- A reducer finish one cycle earlier gave 46 cycles of latency on the large
  build, and it was taken out because it lowered the small build's short
  throughput run from 0.91 to 0.83. The short run's 3,000-cycle window is
  noisier still than the 20,000-cycle one, and the earlier finish has not
  been measured with `tp_d128_long`.
- M060 (`emb_bwd_drain`, one read credit fewer for the drain's row
  information) is waived by argument, one of the two waivers of the table, and it
  is not proved. It delays only reads of an internal RAM, and the miter
  gives both copies the same read data in the same cycle, so it cannot
  compare them. With the fault every `bwd_tb` test ends in the same cycle as
  without it. M039, the other waiver before, is now proved.
- M425 (`emb_bwd_store`, the reset value of a bank's read enable set
  instead of clear) survives `make test-unit-bwd` and is the second and
  last waiver, argued and not proved. It reads word 0 of every bank once
  after reset, and no reader takes that word. Every `bwd_tb` test ends in
  the same cycle as without it, but the proof flow compares the RAM
  requests of both copies and cannot show it equivalent.
- `.ci/run` has not been run on two cores with the whole mutant table. A
  clean-clone run of 3a35b4a on the shared eight-core machine took 2,593 s
  to its end and 10,735 processor seconds in all, of which `make mutants`
  took 7,254 and `make test` 2,203 (Measured results). Spread perfectly
  over two cores that is about 90 minutes, our target, with no room for
  the time the lanes wait on each other, so CI on two cores is likely over
  90 minutes and close to the 120 at which CI stops. The macro tiles have
  no rows.
- The M208 proof on the full `emb_opt` took 602 processor seconds and 912 s
  of wall time on the loaded machine, against the 1,200 s wall-clock limit
  of `dv/mutants/proof/prove.sh`, so a slower or busier machine may stop it
  before it closes, and the row then fails `make mutants`.
- `a_slot_read_ahead`, the new assertion of the optimizer's bound checker
  that kills M264, was run in `make test-unit-opt` on both builds but not
  in the top-level tests, which bind the same checker.
- The row cache mutants M033, M035 and M038 are proved equivalent on the
  small build with 4 MSHRs and 4 merge entries instead of 64, and M055 with
  a segment capacity of 128 rows instead of 512, so these proofs do not
  cover the full size. Where a proof compares an output only while its valid
  is high (M015, M023, M047, M061, M210, M219, M222), or `dlv_data` only for ROW items
  (M120), that its reader does the same was read in the RTL, not proved.
  The same holds for M134, whose epoch tree is compared from the fourth
  cycle after reset because no register read reaches `emb_tdt` before the
  initialization sweep ends, and M135, whose BF16 NaNs are compared only as
  NaNs because every reader of the conversion gives the canonical NaN for
  any NaN. The
  M239 proof assumes that a record's write response comes only while its
  write is outstanding, which AXI4 requires of the memory. The M127 and
  M129 proofs compare the reorder buffer's row flags only for rows
  allocated since reset, and that `emb_rob` uses them only for such rows
  was read in the RTL, not proved. M179 is proved for an arbiter of four
  requesters, as in `emb_crd_arb`, while its other instances have 4 to 16,
  and M167 for 8 IDs, as in its instances, but with 2 context bits instead
  of theirs.
- `make formal` bounds the reorder buffer proof to 6 cycles after reset, so
  it cannot reach a pointer wrap. Its k-induction at reduced sizes (16
  beats, 2 rows) in `make formal-release` did not finish in 900 s with
  yices, 1,200 s with bitwuzla or 3,000 s with abc pdr, so that target
  fails, and its bounded run at those sizes reaches 10 cycles. The hazard
  table is proved by induction with at most 4 live entries in
  `make formal` and 6 in `make formal-release`; with 8 or with no limit it
  did not finish in 2,400 s. `emb_rd` is proved on a port without control
  reads, and `emb_tdt` with 4 tags and 2 tables, assuming that dispatch
  stamps the current version, which a bound checker asserts in simulation.
  The hazard table proof assumes one completion per started entry, and the
  bound checker of `emb_opt` asserts in simulation that every completion
  names a live entry that is neither done nor leaving; that assertion has
  not been shown to fire on a planted fault.
- CI runs `make test-macros-short` on the large build only. Every array that
  the small build takes from macros is taken from macros on the large build
  too, but the small build's tilings run with the macro models only outside
  CI. Arrays of 4,096 bits or less stay in flops with the macros too, so a
  unit that relies on their read hold would not be shown by it or by
  `make test-macros`.
- The port slice was a miss of 234.5 ps (RTL of 6d6c6d9, the release's
  slice) and of 44.1 ps in a second attempt (570bdc6), on paths that ran
  from the row cache's lookup through `emb_rd` into the row tracker and
  from `emb_rd`'s intake through the row fence into the MSHR match. With
  the unit boundaries registered (RTL of 6933cb8) the large slice meets
  with 104.5 ps and the small one with 212.6 ps (`make synth-large/emb_slice`,
  `make synth-small/emb_slice`). Those runs came before the registered RAM
  inputs of `emb_red`, `emb_out`, `emb_idx` and `emb_opt` and before the
  banked store of `emb_bwd`, and the table of both builds on one commit
  has not been made.
- The small build is synthesized unit by unit, and only six of its fifteen
  runs have results (above), so the paths of its other units at 2,500 ps
  are unknown. `emb_idx` meets with 52.5 ps before
  wires on the large build, and its issue stage is likely to need another
  cut at layout.
- `emb_bxp` reads only the next backward job ahead, and a third backward
  job waits in dispatch.
- The per-tag bag numbering of `emb_out` has never met two jobs whose
  reservations interleave, because the forward expander does not
  interleave them. `fwd_cut_write_errors` runs cut jobs of two rings with
  failed writes in flight together and checks every bag number.
- The stream buffer stores a flagged index as all ones, so a valid INT64
  index of exactly 2^32 - 1 reads back flagged. It is out of range in every
  table either way, so the result is the same.
- `doc/coverage_report.txt` comes from `dv/coverage.py` runs without
  toggle coverage, so it has no toggle figures, although `make coverage`
  collects them. Its large build was measured on the RTL of 570bdc6, the
  issue-queue change to `emb_rc` that was later taken back, and its small
  build on the release RTL. Both builds hit 263 of 263 functional bins over
  62 top-level tests and the unit testbenches at seed 1, with every unit at
  96.6% of its line points or more (`emb_red` lowest on both). Four line
  points have a written reason in `dv/coverage_reasons.txt` instead of a
  test. `make coverage` is not in CI; the large build's coverage build took
  about 19 minutes and its top-level runs 16 minutes on the loaded machine.
- `make pnr` has a finished layout only of `emb_csr`, which passes
  `syn/pnr_report.py` with 12.2 ps of hold at BC. Its figures come from the
  earlier port constraint, which gave a virtual port clock the early
  arrival at BC and the late one at WC together, and the layout was not
  redone with the current one. The second attempt at `emb_tdt` (the first
  was stopped in the timing repair after global routing) ran with the
  current constraint and was stopped in its first detailed-routing iteration
  (10% done) 1 h 45 min after the start, to free the machine, so it has no
  DRC or slack after routing. A third run on 02051f8 (`make pnr-emb_tdt`,
  RTL of `emb_tdt` unchanged since eb9c840) reached detailed routing after
  29 minutes and was killed by the kernel for lack of memory 64 minutes
  later, in the first optimization iteration (half done, 7,795 violations
  left), when the router held 15.0 GB and other builds shared the machine.
  So `emb_tdt` needs more than 15 GB to route and must run with the
  machine otherwise nearly idle. Its repairs after clock tree synthesis and after global routing
  found no hold or setup violation, where the first attempt inserted 897
  hold buffers. `emb_cq` was started before the change, with the earlier
  constraint, and its repair after clock tree synthesis inserted 9,241 hold
  buffers (7.2% more area), which took it to 64,334 cells, and global
  routing then failed with a total overflow of 56 after its 30 extra
  iterations, 1 h 37 min after the start. It has no second attempt, and
  it needs one with the current constraint. `emb_rd` (59,284 cells
  synthesized) was started in the freed slot and stopped in the flow's
  synthesis with the `emb_tdt` run, and `emb_bxp` (54,924) was not started, so
  their routing, DRC and slack are unknown.
  Detailed routing of `emb_csr` (6,885 cells) took 54 minutes on the shared
  machine, where the router averaged 1.3 of its three threads, and the pin
  access of global routing alone took 26 minutes on `emb_tdt` and 30 on
  `emb_cq`. `make pnr` covers only the units of 60,000 cells or fewer, and
  the other units and the port slice have no layout. The report script does
  not check slew, capacitance, fanout or antenna results. For `emb_csr` the
  flow's final report lists no slew, capacitance or fanout violator and the
  router's antenna check found none, which we read in the flow's reports.
- Where requests meet, `doc/interface.rst` now gives the outcome of
  `INT_STATUS` and error log writes against events, a ring disabled with
  jobs in flight, `RESUME` before the jobs retire, a `CLASS_MASK` commit
  against fills in flight, `PI` beyond the ring size and memory regions
  that backward updates must not share. These rules were read from the RTL
  and no test checks them. Two of them are rules for software that the
  engine does not enforce: `CPL_BASE` and `SIZE` are accepted on a
  disabled ring whose jobs are still in flight, so their records may go to
  the old or the new address, and `PI` is not checked against `CI`, so a
  doorbell more than the ring's size ahead runs stale slots again. A new
  `CLASS_MASK` also applies to lookups of jobs stamped before its commit,
  which changes only which ways they allocate.
- The synthesized netlist has not been simulated: no top-level test runs on
  it, and no Icarus run from X shows every control output known after
  reset.
- The Murphi models run at small sizes (one slice in the life-cycle model,
  one set of two ways in the pipeline model). `doc/design/model.rst` lists
  what each leaves out.