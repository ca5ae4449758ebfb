# Euclase-EMB

Euclase-EMB is an embedding gather, reduction and update engine for
recommendation inference and training. It sits beside HBM, fetches table rows
over AXI4, pools each bag of rows into one FP32 vector in its reduction lanes,
and sends the vectors to an AXI4-Stream port or to memory. Backward jobs
scatter pooled gradients to their rows and apply SGD or row-wise Adagrad.
Tables can be swapped under traffic. Descriptors are written to shadow
registers and committed atomically, and jobs in flight finish on the version
they were dispatched with.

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

 emb_opt (before a row write) and emb_out (after a bag or record write)
   --> emb_inv --(line invalidations)--> emb_rc of every slice
```

## Builds

| | large | small |
|---|---|---|
| AXI4 ports | 4 x 512-bit | 1 x 256-bit |
| FP32 reduction lanes | 128 (32 per port) | 16 |
| row cache | 4 x 64 KB | 32 KB |
| tables, rings | 64, 8 | 16, 4 |
| file list | `rtl/emb_large.f` | `rtl/emb_small.f` |

Both builds have the same registers and formats.

| document | contents |
|---|---|
| `doc/interface.rst` | Euclase-EMB interface specification: ports, registers, commands, numerics, ordering and errors |
| `doc/design.rst` | Euclase-EMB design: microarchitecture, unit notes, verification and implementation flow |
| `doc/design_review.rst` | Design review: the failing cases found in review, their fixes and the tests that cover them |
| `doc/results.rst` | Euclase-EMB measured results: the runs behind the tables below and the analysis of the known issues |
| `sw/emb_regs.h` | register header |

## Release

This is release 1.0. The `VERSION` register (0x050) reads 0x00000100, major
1 and minor 0, and the `regs` test of `make test` checks it on both builds.
The release RTL of 1.0 was that of commit 2bb9f56, which differs from
b4c279c only in one comment of `rtl/units/emb_rd.v`. The RTL has changed
since, at 0bdc70b: every write of the engine now removes its lines from the
row cache, which changes `emb_rc`, `emb_out`, the port slice and `emb_top`
and adds `emb_inv`. `VERSION` still reads 1.0. Synthesis rows of those
units below are of b4c279c unless they say otherwise. Every figure below names the make
target or CI run and the RTL commit it was measured on (`none` where no RTL
was simulated).

## Features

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
  is reused, and hit, miss, merge and bypass counters per slice. Every
  write of the engine removes the lines it covers from every slice, whatever
  table and version they were read for, and a bag or completion record
  write counts as done only after that, so a barrier job reads what an
  earlier job of its ring wrote.
- Bit-exact FP32 accumulation in index order with round to nearest even,
  interleaved through the three-stage add loop. Results do not depend on
  hits, misses or memory latency.
- Shadow descriptors with atomic commit, four version slots per table, and
  unlimited live epochs. Jobs finish on the descriptors they were dispatched
  with.
- Backward jobs on FP32, FP16 and BF16 tables with sum, weighted-sum and
  mean pooling: each bag's pooled gradient is scattered to its rows,
  duplicates are combined in batch order, and SGD or row-wise Adagrad is
  applied by read-modify-write, at most one per row at a time. The row and
  its Adagrad state word are invalidated in every cache slice before they
  are written, and a forward row read sees the row either before or after
  its update. Backward jobs on a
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

## Build and test

| target | what it runs | in CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds | yes |
| `make elab` | Yosys (read_slang) elaboration of both builds, failing on latches, loops, undriven and multiply driven nets | yes |
| `make test` | `make crosscheck` (NumPy/ml-dtypes cross-check of the C model's numerics), the unit testbenches (`make test-unit-<unit>`) and the top-level tests of `dv/tests/tests.list` on both builds | yes |
| `make mutants` | every row of `dv/mutants/mutants.tsv` except the eight of `dv/mutants/slow.tsv`, each a run of a mutant schema build with `+EMB_MUTANT=N` | yes |
| `make mutants-top` | the top-level rows alone, each against its unit's tests in `dv/mutants/top_tests.tsv` | no |
| `make mutants-slow` | the eight rows of `dv/mutants/slow.tsv` (the two small-build rows and the six slowest proofs), held out of `make mutants` to keep CI on two cores under 90 minutes | no |
| `make test-macros-short` | one test of each of the rob, red, bwd, opt and cqjob unit testbenches and `dv/tests/macros_short.list`, with the RAM wrappers mapped to the ASAP7 macro models | yes, large build (`MACRO_SHORT_BUILD=large`) |
| `make test-macros` | lint, unit testbenches and `dv/tests/macros.list` on both builds with the macro models | no |
| `make model` | the two Murphi models in `model/`, checked with rumur, and their planted bugs | yes |
| `make formal` | SymbiYosys proofs of the FIFO, round-robin arbiter, control read issue and return modules, `emb_rd`, `emb_tdt`, the reorder buffer and the optimizer's hazard table at reduced sizes (`dv/formal/proofs.tsv`) | yes |
| `make formal-release` | the reorder buffer by k-induction (bitwuzla) and bounded to 10 cycles, both at reduced sizes, and the hazard table with at most 6 live entries | no |
| `make throughput` | every run of `dv/tests/throughput.list`, forward and backward, against its target | no |
| `make throughput-bwd` | backward SGD and Adagrad throughput against 0.6 of one port's write beats and forward throughput beside backward jobs against 0.95 of steady state, both builds, with known-issue entries not excusing a miss | no |
| `make latency` | the cache-hit bag latency on both builds, against 48 cycles on the large build (also a test of `make test`) | no |
| `make coverage` | Verilator line, branch and toggle coverage and the covergroups over the top-level tests and unit testbenches of both builds, against 90% of the line and of the branch points of each unit and every bin, report in `doc/coverage_report.txt` | no |
| `make flops` | Yosys elaboration of each large-build unit with the macros as black boxes, and its flop bits per register or array | no |
| `make synth` | ASAP7 synthesis and OpenSTA at 2,500 ps at the slow corner of every unit and port slice of both builds, then `syn/report.py`, a pass taking hours (`make synth-large-runs`, `make synth-small-runs`, or one run with `make synth-<build>/<unit>`) | no |
| `make sta-top` | OpenSTA at 2,500 ps at the slow corner of the assembled `emb_top` of each build (`make sta-top-large`, `make sta-top-small`), linked from the netlists of `make synth` and of the glue run `make synth-<build>/emb_top`, each checked against the RTL's files, failing on negative slack, with the worst path through each pin list of `syn/top_paths.txt` | no |
| `make sta-top-model-<build>`, `make sta-top-compare-<build>` | the same design with each unit cut to its interface logic and the port slice replaced by timing models with a 10 ps margin (`STA_TOP_EXACT` keeps named instances exact), and its unit pins compared with those of `make sta-top-<build>` | no |
| `make sta-paths-<build>/<unit>` | OpenSTA on one `make synth` netlist, the worst path through each pin list of `STA_PATHS` (by default `syn/slice_paths.txt`) | no |
| `make gls` | the netlists of `make synth` (`GLS_SYNTH_DIR`): every run of the small build released from reset in Icarus with all flops at X, failing on any unknown control output, and one top-level test on the small top with its units taken from their netlists | no |
| `make pnr` | ASAP7 layout through detailed routing at 2,500 ps of `emb_csr`, `emb_tdt`, `emb_cq`, `emb_bxp` and `emb_rd` of the large build, then `syn/pnr_report.py` (setup and hold at WC and BC, DRC, unrouted nets, macros placed) | no |

CI runs `.ci/run`, which is:

```
make lint elab test mutants test-macros-short model formal MACRO_SHORT_BUILD=large
```

It runs lint and elab first, then three lanes side by side: `test` and then
`mutants`, `test-macros-short`, and `model` and then `formal`.

Tests that are known to fail are listed in `dv/tests/known_issues.list`.
Each line names a test, its build (or both), the seeds that fail, the way
they fail and the reason. The way is `metric:NAME` when the target of the
`METRIC` line NAME is missed, or `unreached:NAME` when the test did not
reach the case NAME, and the testbench tags the failure message of that
check with `[metric NAME]` or `[unreached NAME]`. The target checks of the
throughput, backward throughput and latency tests and the B2 and R1 case
checks carry tags. A listed run is reported as `KNOWN`, and does not fail
the command, only when it ran to its verdict, printed every failure it
counted, and each of them carries its entry's tag. Any other failure of
a listed run (a data mismatch, a watchdog, an assertion, a crash, a
time-out or a failed build) and any output that cannot be read are
reported as `FAIL`, and every failed run is printed with all of its
failure messages. A listed run that passes is reported as `KNOWN-PASS`, so
that it can come off the list.

## Measured results

Forward throughput is row-data R beats over ports x cycles (x 0.8 with 20%
R stalls) on FP16 rows, 32 rows per bag, indices uniform over four million
rows and bursts returned out of order after 150 to 400 cycles. Backward
throughput is row write beats per cycle of one port on FP32 rows of
dimension 128 with 30% duplicate rows. Each figure is from seed 1 unless the
row says otherwise, and figures in parentheses are of 2bb9f56, before the
write invalidation. The runs on earlier RTL and the analysis of each miss
are in the results notes.

| run | target | large | small | make target | RTL |
|---|---|---|---|---|---|
| dimension 128, 20% R stalls (`tp_d128_stall20`) | 0.85 | 0.868 | 0.869 | `make throughput` | 4d79b1c |
| the same over 100,000 cycles, seeds 1 to 4 (`tp_d128_long`) | 0.85 | 0.874, 0.864, 0.863, 0.868 | 0.884, 0.876, 0.882, 0.873 | `make throughput` | 4d79b1c |
| dimension 128, no R stalls (`tp_d128_nostall`) | 0.85 | 0.934 | 0.938 | `make throughput` | 4d79b1c |
| dimension 128, weighted INT64 jobs, no R stalls (`tp_wsum_int64`) | 0.85 | 0.857 | 0.891 | `make throughput` | 4d79b1c |
| dimension 64, 20% R stalls (`tp_d64`) | reported | 0.777 | 0.828 | `make throughput` | 4d79b1c |
| dimension 16, 20% R stalls (`tp_d16`) | reported | 0.545 | 0.486 | `make throughput` | 4d79b1c |
| other tables while one is committed every 2,000 cycles, share of steady state (`tp_swap`, `commit_swap`) | 0.95 | 0.982 (1.029, 0.998, 1.024 on seeds 2 to 4), every commit applied within 6 cycles | 0.974 (1.002, 0.949 and 0.968 on seeds 2 to 4 on 27f25f5, seed 3 listed), every commit applied within 6 cycles | `make throughput` | 4d79b1c |
| backward SGD (`tp_bwd_sgd`) | 0.6 | 0.857 | 0.672 | `make throughput-bwd` | 4d79b1c |
| backward row-wise Adagrad (`tp_bwd_adagrad`) | 0.6, and on the small build 0.624 (seed 1 of 0bdc70b) | 0.858 | 0.606, under 0.624 (listed); seeds 1 to 8 give 0.583 to 0.633, mean 0.610, against 0.611 on 0bdc70b, and seed 2 misses 0.6 (0.583, listed) | `make throughput` (seed 1), seeds 2 to 8 by `dv/run_tests.py` | 4d79b1c |
| forward throughput beside back-to-back backward jobs, share of steady state (`tp_bwd_beside`) | 0.95 | 0.976 (seed 1), 0.951 on seed 2 on 0bdc70b | 0.930 (seed 1), 0.963, 0.921, 0.944 on seeds 2 to 4 on 0bdc70b, missed on 1, 3 and 4 (listed) | `make throughput-bwd` (seed 1), seeds 2 to 4 by the test binary | 4d79b1c (seed 1) |
| cache-hit bag latency, cycles | 48 (large) | 48 | 58 | `make latency` (the `latency` test) | 4d79b1c |
| backward SGD, FP32 rows of dimension 64 (one line), seeds 1 to 3 (`tp_bwd_sgd_d64`) | reported | 0.617, 0.627, 0.631 (0.613, 0.626, 0.627 on 2bb9f56) | 0.648, 0.669, 0.673 (0.635, 0.663, 0.663 on 2bb9f56) | `make throughput` | 4d79b1c |
| backward row-wise Adagrad, dimension 64, seeds 1 to 3 (`tp_bwd_adagrad_d64`) | 0.569 (large) and 0.565 (small), the lowest seeds of 0bdc70b | 0.578, 0.573, 0.574 (0.570, 0.569, 0.572 on 0bdc70b) | 0.573, 0.590, 0.573 (0.567, 0.584, 0.565 on 0bdc70b) | `make throughput` | 4d79b1c |
| backward SGD, dimension 16, seeds 1 to 3 (`tp_bwd_sgd_d16`) | reported | 0.167, 0.167, 0.167 (0.165, 0.166, 0.165 on 2bb9f56) | 0.286, 0.301, 0.298 (0.282, 0.298, 0.298 on 2bb9f56) | `make throughput` | 4d79b1c |
| backward row-wise Adagrad, dimension 16, seeds 1 to 3 (`tp_bwd_adagrad_d16`) | 0.143 (large) and 0.265 (small), the lowest seeds of 0bdc70b | 0.149, 0.148, 0.148 (0.143, 0.143, 0.143 on 0bdc70b) | 0.267, 0.270, 0.270 (0.265, 0.269, 0.271 on 0bdc70b) | `make throughput` | 4d79b1c |
| forward FP32 rows of dimension 16, four-row bags, bags per cycle, stream and memory output at a 4 KB stride (`tp_fwd_r4_stream`, `tp_fwd_r4_mem`) | reported | 0.0732, 0.0738 (0.0731, 0.0744) | 0.0198, 0.0198 (0.0198, 0.0201) | `make throughput` | 4d79b1c |
| the same, one-row bags, indices below row 256 (`tp_fwd_hit_r1_stream`, `tp_fwd_hit_r1_mem`) | reported | 0.0831, 0.0765 (0.0831, 0.0804) | 0.0378, 0.0334 (0.0378, 0.0342) | `make throughput` | 4d79b1c |
| the same, one-row bags, latency 20 to 40 cycles, no R stalls (`tp_fwd_fast_r1_stream`, `tp_fwd_fast_r1_mem`) | reported | 0.467, 0.244 (0.467, 0.468) | 0.129, 0.129 (0.129, 0.129) | `make throughput` | 4d79b1c |

| check | result | make target | RTL |
|---|---|---|---|
| C model numerics against NumPy with ml-dtypes | equal, rsqrt within 1.73 ulp against 2 | `make crosscheck` | none (C model) |
| Murphi models | both pass (life cycle 2,864,976 states, pipeline 1,026,060), all seventeen planted bugs found | `make model` | none (models) |
| proofs | all 10 pass | `make formal` (in `.ci/run` of ee3cfbe) | 4d79b1c |
| proofs, one at a time | all 10 pass in 272 s | `make formal FORMAL_JOBS=1` | b4c279c |
| release proofs, one at a time | `rob_kind` (k-induction, 16 beats, 2 rows) 140 s, `rob_small` (10 cycles) 70 s, `haz6` 591 s, all pass, 802 s in all | `make formal-release FORMAL_JOBS=1` | b4c279c |
| mutants | the 251 rows of `make mutants`: 217 killed, 31 proved equivalent, M060 and M425 waived, M434 a listed survivor. The eight rows of `make mutants-slow` were last run on b4c279c (M067 and M110 killed, five proved, M208 proved alone with `dv/mutants/run.sh M208`) | `make mutants` (`.ci/run` of ee3cfbe), `make mutants-slow` | 4d79b1c (`make mutants`), b4c279c (`make mutants-slow`) |
| coverage with toggle points, the 71 runs per build of `dv/tests/tests.list` before eleven short tests joined it | every unit at 96.8% of its line points and 93.5% of its branch points or more on the large build, 97.1% and 93.5% on the small one, 263 of 263 functional bins on both; toggle points 94.1% of 295,978 (large, lowest unit `emb_csr` 75.6%) and 96.5% of 301,876 (small, lowest `emb_tdt` 87.6%) | `make coverage` | b4c279c |
| CI from a clean clone, empty HOME, eight cores, nothing else running | passed, 640 passed and 0 failed, in 1,855 s (`make mutants` 251 rows: 217 killed, 31 proved, M060 and M425 waived, M434 a listed survivor) | `.ci/run` of ee3cfbe | 4d79b1c |
| CI from a clean clone, empty HOME, eight cores shared with two timing runs and two helpers' simulations | passed, 582 passed and 0 failed, in 2,055 s (`make mutants` 252 rows: 218 killed, 32 proved, 2 waived, no survivor) | `.ci/run` of 3cc85db | 0bdc70b |
| CI from a clean clone, empty HOME, eight cores shared with a layout run | passed, 530 passed and 0 failed, in 1,836 s (`make mutants` 252 rows: 218 killed, 32 proved, 2 waived) | `.ci/run` of c165f7f | 2bb9f56 (b4c279c with one comment changed) |
| CI from a clean clone, two cores (`taskset -c 0,1`), empty HOME, the other six cores busy | passed in 4,805 s (80 minutes), 446 passed and 0 failed, `make mutants` 252 rows (218 killed, 32 proved, 2 waived) | `.ci/run` of 819438b | b4c279c |

Synthesis comes from `make synth`, which times the ASAP7 netlist with
OpenSTA at 2,500 ps at the slow corner, with no wires and no buffering of
nets, and all 30 rows meet. The RTL is that of 4d79b1c. Rows marked
4d79b1c were run on it. Rows marked 27f25f5 were run on the RTL of
27f25f5, and the files of those units are the same in 4d79b1c
(`syn/top_prepare.py` checks this for every unit of the assembled timing).
Where the table repeats a figure of 27f25f5, the unit gave the same cells
and slack as its earlier run. The `emb_rd`, `emb_rob` and `emb_deq` rows
were not run again. Their files are unchanged since the runs named in the
results notes (Synthesis), and the units are inside the port slice, which
was. Each build is synthesized unit by unit, with its port slice whole. A
run of the small build as one design never finished, and these runs take
its place (results notes, Synthesis).

The large port slice of 27f25f5 missed by 50.1 ps in `emb_red_fin`, on the
path from `f1_scaled` through the mean scale mux into the first stage of
all 128 lane multipliers. The multipliers are kept as modules of their own,
so the mux output of each bit drives about 190 pins (111 fF) of them on a
net that nothing buffers, and its delay rests on the gate that synthesis
picks for the mux without seeing that load (735 ps on a NAND2x1 with a
1,584 ps slew in `emb_red_fin` alone on 27f25f5, where the path meets with
199.4 ps). Since 4d79b1c each lane's multiplier registers the scale itself
(`B_REG`), and `emb_red_fin` alone meets with 738.1 ps (results notes,
Synthesis). The same shape remains in `emb_bwd` (`u_comb/scale_s1` into
its 128 multipliers), which meets with 114.1 ps.

The assembled design of each build is timed from these runs on 4d79b1c,
and both meet at 2,500 ps (results notes, Assembled small build and
Assembled large build):

| build | run | cells | worst slack (ps) | worst path between units (ps) | OpenSTA | result |
|---|---|---|---|---|---|---|
| small | `make sta-top-small`, the whole netlist | 1,735,165 | 167.1, inside `emb_out` | 242.2, `emb_bxp` through `emb_bwd` and back | 11.3 GB | met |
| small | `make sta-top-model-small`, interface logic and slice models | 500,671 | 167.1 | every unit pin within the model's margin of the full run (`make sta-top-compare-small`) | 3.5 GB | met |
| large | `make sta-top-model-large`, interface logic and slice models written at 560 ps | 670,230 | 178.4, from `commit_pending` of `emb_tdt` through `emb_cq` and `emb_tdt` to the `bwd_busy` input of each slice model, with its 10 ps margin | 178.4 | 4.7 GB | met |

The whole large netlist (`make sta-top-large`) was not timed, because by
the small build's figures it needs about 38 GB. The large slice model was
checked against slice 0 kept exact on 0bdc70b (results notes, Assembled
large build), and not again on 4d79b1c. The paths that cross two units and
leave the slice meet on the large build with 462.2 ps (`desc_rd_table`),
1,716.1 ps (`rd_tag_busy`) and 1,566.2 ps (output word handshake), the
last two through the slice models (`make sta-top-model-large`), and on the
small build with 627.9, 1,864.2 and 1,913.8 ps in the whole netlist (`make
sta-top-small`).

The large build:

| unit | synthesis | cells | macros | worst slack (ps) | worst path | result |
|---|---|---|---|---|---|---|
| `emb_crd_arb` (27f25f5) | flat | 528 | none | 943.1 | `bwd_read_limit[7]` to `req_addr[0]` | met |
| `emb_csr` (27f25f5) | flat | 4,759 | 2 x fakeregfile_64x64 | 1098.7 | `ext_ev_valid[0]` to `ext_ev_ready[7]` | met |
| `emb_tdt` (27f25f5) | flat | 40,469 | 2 x fakeregfile_128x64 | 1043.0 | `rb_addr[8]` to `rb_err` | met |
| `emb_cq` (27f25f5) | flat | 46,496 | 5 x fakeregfile_128x64, 12 x fakeregfile_32x46 | 245.9 | `rb_addr[8]` to `desc_rd_table[2]` | met |
| `emb_rd` (27f25f5) | flat | 66,686 | 5 x fakeregfile_32x46 | 506.0 | `sreq_addr[6]` to `fnc_next_last[46]` | met |
| `emb_bxp` (27f25f5) | flat | 54,924 | 24 x fakeregfile_32x46, 8 x fakeregfile_64x64 | 239.9 | `u_fetch.err_job` to `u_walk.wk_bag[31]` | met |
| `emb_rob` | flat | 88,248 | 16 x fakeram7_64x256, 4 x fakeregfile_128x64 | 1054.4 | `rwr_valid` to `u_track.g_row[47].done_q` | met |
| `emb_idx` (27f25f5) | hierarchical | 126,403 | 12 x fakeregfile_32x46, 16 x fakeregfile_64x64 | 187.2 | `job_cut[1]` to `u_bag/ent_left[195]` | met |
| `emb_deq` | flat | 145,817 | none | 595.8 | `dlv_row_first` to `dlv_ready` | met |
| `emb_rc` (4d79b1c) | hierarchical | 175,436 | 8 x fakeram7_256x256 | 359.4 | `c_line_q[1]` to `u_mshr/g_mshr[57].head_q[0]` | met |
| `emb_out` (27f25f5) | hierarchical | 239,434 | 44 x fakeregfile_128x64 | 200.9 | `rd_ptr_q[4]` to `buf_rd_armed_q` | met |
| `emb_red` (4d79b1c) | hierarchical | 509,690 | 16 x fakeregfile_128x64 | 128.3 | `u_in_fifo/fifo_rd_ptr` to `g_mul[0].u_mul/mul_lo_s1[35]` | met |
| `emb_opt` (4d79b1c) | hierarchical | 482,261 | 2 x fakeregfile_64x64, 128 x fakeregfile_128x64, 13 x fakeregfile_32x46 | 331.3 | `u_haz/hdr_tag_q[1]` to `opt_tag_busy[0]` | met |
| `emb_bwd` (4d79b1c) | hierarchical | 665,389 | 160 x fakeregfile_128x64 | 114.1 | `u_comb/scale_s1[29]` to `u_comb/g_mul[0].u_mul/mul_exp_s1[8]` | met |
| port slice `emb_slice` (4d79b1c) | hierarchical | 1,113,369 | 8 x fakeram7_256x256, 16 x fakeram7_64x256, 20 x fakeregfile_128x64, 5 x fakeregfile_32x46 | 15.5 | `sreq_addr[8]` input to `u_fence/fnc_stall` | met |

The small build:

| unit | synthesis | cells | macros | worst slack (ps) | worst path | result |
|---|---|---|---|---|---|---|
| `emb_crd_arb` (27f25f5) | flat | 528 | none | 943.1 | `bwd_read_limit[7]` to `req_addr[0]` | met |
| `emb_csr` (27f25f5) | flat | 3,389 | 2 x fakeregfile_64x64 | 1125.0 | `ext_ev_valid[0]` to `ext_ev_ready[5]` | met |
| `emb_tdt` (27f25f5) | flat | 42,174 | none | 998.1 | `rb_addr[1]` to `rb_err` | met |
| `emb_cq` (27f25f5) | flat | 100,040 | 10 x fakeregfile_32x46 | 607.4 | `rb_addr[14]` to `desc_rd_table[2]` | met |
| `emb_rd` (27f25f5) | flat | 64,764 | 5 x fakeregfile_32x46 | 589.3 | `rob_free_beats[6]` to `fnc_next_addr[20]` | met |
| `emb_bxp` (27f25f5) | flat | 48,903 | 12 x fakeregfile_32x46, 4 x fakeregfile_64x64 | 359.9 | `u_offs.or_addr[8]` to `u_fetch.fch_next[31]` | met |
| `emb_rob` | flat | 62,212 | 8 x fakeram7_64x256, 4 x fakeregfile_128x64 | 1020.5 | `rwr_valid` to `rel_valid` | met |
| `emb_idx` (27f25f5) | flat | 74,279 | 8 x fakeregfile_128x64, 6 x fakeregfile_32x46 | 589.6 | `job_cut[3]` to `u_bag.ent_k[152]` | met |
| `emb_deq` | flat | 75,283 | none | 580.5 | `dlv_dim[0]` to `dlv_ready` | met |
| `emb_rc` (4d79b1c) | hierarchical | 99,254 | 4 x fakeram7_256x256 | 422.4 | `u_mshr/g_mshr[60].state_q[0]` to `ls_valid_q[213]` | met |
| `emb_out` (27f25f5) | flat | 81,903 | 44 x fakeregfile_128x64 | 167.1 | `rd_ptr_q[4]` to `buf_rd_armed_q` | met |
| `emb_red` (4d79b1c) | hierarchical | 282,833 | 16 x fakeregfile_128x64 | 331.0 | `u_in_fifo/fifo_rd_ptr` to `g_mul[0].u_mul/mul_hi_s1[35]` | met |
| `emb_opt` (4d79b1c) | hierarchical | 310,001 | 2 x fakeregfile_64x64, 32 x fakeregfile_128x64, 7 x fakeregfile_32x46 | 394.9 | `u_haz/hdr_tag_q[0]` to `opt_tag_busy[0]` | met |
| `emb_bwd` (4d79b1c) | hierarchical | 385,114 | 152 x fakeregfile_128x64 | 368.8 | `btk_row[10]` to `btk_ready` | met |
| port slice `emb_slice` (4d79b1c) | hierarchical | 688,361 | 4 x fakeram7_256x256, 8 x fakeram7_64x256, 20 x fakeregfile_128x64, 5 x fakeregfile_32x46 | 222.0 | `sreq_addr[5]` input to `u_fence/fnc_stall` | met |

Layout comes from `make pnr` (OpenROAD flow on ASAP7 through detailed
routing at 2,500 ps, setup and hold at each corner from the routed
parasitics), one unit of the large build at a time. The results notes
(Layout) give the run history. The layout run folders were not kept, and the
table gives the figures recorded when each run was made.

| unit | RTL | cells | macros | setup WNS / TNS, WC (ps) | hold WNS, BC (ps) | core area (um²) | utilization | DRC | result |
|---|---|---|---|---|---|---|---|---|---|
| `emb_csr` | b4c279c | 6,884 | 2 x fakeregfile_64x64, both placed | 921.4 / 0.0 | 11.7 | 2,617.8 | 46.2% | 0 | met |
| `emb_tdt` | 02051f8 | 40,469 synthesized | 2 x fakeregfile_128x64 | not finished | not finished | not finished | not finished | not finished | killed for lack of memory in its first detailed-routing iteration (15.0 GB) after 1 h 33 min |
| `emb_cq` | b4c279c (30% core) | 58,392 | 5 x fakeregfile_128x64, 12 x fakeregfile_32x46, all placed | 32.7 / 0.0 | -36.2 (TNS -17,083.4) | 28,897.3 | 33.2% | 0 | missed hold at BC after two attempts, on paths from the `epoch_slot` and `epoch` inputs |
| `emb_rd` | eb9c840 | 59,284 synthesized on eb9c840 (64,856 on b4c279c) | 4 x fakeregfile_32x46 | not finished | not finished | not finished | not finished | not finished | stopped in the flow's synthesis after 19 min |
| `emb_bxp` | none | 54,924 synthesized | 24 x fakeregfile_32x46, 8 x fakeregfile_64x64 | not run | not run | not run | not run | not run | not run |

## Known issues

Each entry names the test or target that shows it, where there is one, and
the section of the results notes (Euclase-EMB measured results) or design
notes that gives the detail.

- Mutant M434 (`emb_opt_addr.v`, every fence wait bit set at reset)
  survives `make test-unit-opt` and is listed in
  `dv/mutants/known_survivors.tsv`. By our reading it is equivalent while
  the slices' fence counters are zero after reset, which they are in the
  engine. A proof of `emb_opt_addr` alone under that assumption passed
  outside the repository, and no proof at the `emb_opt` level was made.
- Forward throughput beside back-to-back backward jobs misses 0.95 of
  steady state on some seeds. On 0bdc70b `tp_bwd_beside` misses on seeds
  1, 3 and 4 of the small build (0.930, 0.921, 0.944), so `make
  throughput-bwd`, which runs seed 1, fails on the small build, and
  `bwd_beside_fwd_short` (`make test`) misses on seed 4 of the small build
  (0.887). The large build gives 0.960 and 0.951 on seeds 1 and 2. The
  ratio of two noisy windows misses on 8 of seeds 1 to 16 on 0bdc70b
  (mean 0.947) and on 6 on 2bb9f56 (mean 0.954). The write invalidation is
  not the cause: in this run its walks hold back at most 4 forward lookups
  per window and clear no line, and they shift the memory model's random
  draws by moving one AR by a cycle. The loss is in the memory's R channel
  and the in-order wait for older rows, which the engine cannot reorder.
  The misses are listed in `dv/tests/known_issues.list` (results notes,
  Forward reads beside backward jobs).
- `bwd_b2_slow_fill` and `bwd_fwd_barrier` do not reach their B2 case on
  either build and are listed. By our reading of the row fence the case
  cannot arise, which is an argument and not a proof (results notes, Row
  fence and the B2 case).
- The reorder buffer is proved for all time only at reduced sizes (16
  beats, 2 rows, `rob_kind` of `make formal-release`, 140 s with bitwuzla
  on b4c279c). At the sizes of `make formal` (32 beats, 4 rows) the same
  depth-1 induction step was still open after 6,000 s with bitwuzla on
  b4c279c (`dv/formal/run_formal.py` with the `rob` row set to
  `kind:bitwuzla`), with no counterexample (results notes, Formal proofs).
- At dimension 16 a run can settle in a slow operating point of 0.425 to
  0.439 (`tp_d16` over 100,000 cycles, large build, seeds 9, 10 and 22 of
  36 on 02051f8). It was found with monitors that are not in the repository
  (results notes, Dimension 16 operating points).
- `tp_wsum_int64` gave 0.846 against 0.85 on seed 3 of the large build on
  02051f8. On b4c279c seeds 1 to 4 give 0.853 to 0.882, and seed 1, which
  `make throughput` runs, passes by 0.003 (results notes, Throughput).
- The small build's backward Adagrad misses 0.6 on seed 2 (0.583, listed
  in `dv/tests/known_issues.list`), and seeds 1 to 8 give 0.583 to 0.633,
  mean 0.610. Seed 1, which `make throughput` runs, gives 0.606, under the
  0.624 that seed 1 gave on 0bdc70b, and its floor of 0.624 is listed
  (`make throughput-bwd`, which does not read the list, fails on it). The
  means of seeds 1 to 8 on 0bdc70b and 27f25f5 are 0.611 and 0.612, and
  0bdc70b gives less than 0.624 on five of them, so the walks do not set
  this rate. It is set by the optimizer's 512-beat buffers per port and the
  reorder buffer, which hold each row until every older row of the port has
  arrived. The fall of the small build's SGD figure from 0.685 (6933cb8) to
  0.639 is the scatter of one window (means of 0.657 and 0.649 over seeds 1
  to 8). Dimension 128 with 20% R stalls passes with little margin (results
  notes, Backward throughput).
- `commit_swap` and `tp_swap` (`make throughput`) and `bwd_beside_fwd_short`
  start their steady window inside a warm-up drift, so their shares may be
  biased low. `tp_swap` gives 0.949 against 0.95 on seed 3 of the small
  build, on 27f25f5 and 4d79b1c alike, which is listed (results notes, Table
  swaps).
- The allocation decision of `emb_rd` and two handshakes still cross two
  unit boundaries in the port slice, against the rule that no path crosses
  more than one. On 4d79b1c every path through the allocation outputs
  meets with 15.5 ps or more in the large slice and 222.0 ps or more in
  the small one (`make sta-paths-<build>/emb_slice`), each with its 500 ps
  input budget. The least is the fence's path from the `sreq_addr` input
  through `fnc_next_last` (the row's last byte, added on intake in
  `emb_rd`) into the 64 entries' compares and `fnc_stall`, which leaves the
  large slice 15.5 ps. In the assembled large design, where `sreq_addr`
  comes from a flop of `emb_idx`, the paths into the slice models through
  `sreq_addr` meet with 298.3 ps or more. The `rd_tag_busy`
  and output word handshakes meet with 1,716.1 and 1,566.2 ps (large) and
  1,864.2 and 1,913.8 ps (small). RAM wrapper inputs driven by logic remain
  in the slice and the control units, and the slice has no layout (results
  notes, Synthesis, and design notes, Registered RAM inputs).
- The row fence holds a forward row that shares only a 64-byte sector with
  a row being updated, as rows of tables with a stride of 8, 16 or 32
  bytes do with their neighbours, because a fill installs the whole sector.
  This costs forward reads of such tables beside a backward job on the
  same rows' sectors, and it has not been measured (design review, W6).
- Backward updates of rows of one 256-byte line or less are limited by the
  invalidation walks, of which one is out at a time for all ports. A walk
  of a one-line row takes six cycles, one more for an Adagrad row's state
  word line. Row-wise Adagrad on FP32 rows of dimension 64 gives 0.578,
  0.573 and 0.574 of one port's write beats on the large build and 0.573,
  0.590 and 0.573 on the small one (seeds 1 to 3, `tp_bwd_adagrad_d64`),
  below 0.6, and SGD 0.617 and 0.648 (seed 1, `tp_bwd_sgd_d64`). Every
  Adagrad figure of rows of one line or less is at or above that of
  0bdc70b, before the state word's line was walked, except seed 3 of the
  small build's `tp_bwd_adagrad_d16` (0.270 against 0.271), which is above
  its floor of 0.265. The
  target is held on rows of dimension 128 (`tp_bwd_sgd`, `tp_bwd_adagrad`),
  which meet it. Memory output of one-row bags at a 4 KB stride is held to
  0.244 bags per cycle against 0.467 streamed on the large build at 20 to
  40 cycles of latency. With the memory latency of the forward target it
  costs little (design review, W3 and W4, results notes, Rows of one line
  and Memory output of small bags).
- Some seed-1 figures of `make throughput` on 4d79b1c are below those of
  27f25f5: `tp_swap` on the large build (0.982
  against 1.008), and memory output of small bags on the small build
  (`tp_fwd_r4_mem` 0.0198 against 0.0200, `tp_fwd_hit_r1_mem` 0.0334
  against 0.0348). Over seeds 1 to 4 they lie within the scatter of
  27f25f5 (for `tp_swap` 0.982 to 1.029 against 0.991 to 1.014), so we take
  them as moved draws of the memory model, but the cause was not traced.
- The pipeline model of `make model` checks write walks with one sector. A
  walk that meets a sector fill of a line already present is checked only
  by a planted bug on a two-sector copy, whose clean run takes over five
  minutes and was made once by hand without its liveness property (design
  notes, Models, design review, W1).
- `rc_cancel_merge` reaches its case (a cancel in the cycle a merge lands
  in `emb_rc`) within its six rounds with little margin. On b4c279c seed 3
  of the large build needed all six and seed 4 of the small build five
  (design review, S6).
- `make pnr` has not passed. `emb_csr` meets. `emb_cq` routes with no DRC
  violation and meets setup, but misses hold at BC by 36.2 ps on paths
  from its `epoch_slot` and `epoch` inputs into its job table, after two
  attempts (the second with a 30% core). `emb_tdt` was killed for lack of
  memory in detailed routing, and `emb_rd` and `emb_bxp` have no finished
  run. Detailed routing of `emb_cq` peaked at 20.8 GB with two threads, so
  the larger units need the machine to themselves. The other units and the
  port slice have no layout (results notes, Layout).
- The synthesized netlist has been simulated only in part (`make gls`,
  design notes, Gate-level simulation). On b4c279c, 13 runs of the small
  build (every unit but `emb_bwd` and `emb_opt`, and the port slice) and 13
  of the large build leave reset from X in Icarus with every control output
  known. The large `emb_opt` fails that check, with eight outputs qualified
  by `opt_aw_push` and `opt_w_push` X after reset, which the check does not
  take as qualifiers. The small `emb_bwd` and `emb_opt` and the large port
  slice have not been run. On the small top with `emb_crd_arb`, `emb_csr`,
  `emb_bxp`, `emb_idx` and `emb_out` from their netlists, `regs` passes and
  `smoke`, `latency`, `bwd_dispatch_checks` and `commit` fail because no
  job that moves rows completes. `smoke` passes with `emb_out` alone from
  its netlist and fails the same way with `emb_idx` alone, so the fault is
  in the `emb_idx` netlist or in how it is simulated, and it has not been
  found further. With
  `emb_crd_arb`, `emb_csr`, `emb_tdt`, `emb_cq` and `emb_bxp` from their
  netlists, `latency`, `regs`, `smoke` and `commit` pass. No build with the
  port slice, `emb_bwd` or `emb_opt` netlist has been made, so the whole top
  has not run at gate level.
- CI on two cores no longer stays under the 90 minutes that the split of
  `make mutants-slow` aims at. A clean-clone `.ci/run` of 1bfbf49 on two cores (`taskset -c
  6,7`), with the rest of the machine at a load of 10 to 16 that also ran
  on those cores, passed in 6,864 s (114 minutes), against 80 minutes on
  819438b. The `make test` and `make mutants` lane set the time (3,033 s
  and 3,724 s), and the processor time of all targets came to 11,343 s,
  which is 95 minutes on two free cores at best. Three tests joined `make
  test` after that run, and the eight-core run of 3cc85db took 12,735
  processor seconds on a shared machine, where they run higher than on two
  cores for the same work. `make mutants-slow`, not in
  CI, failed on a machine at a load of 25 because the M208 proof reached
  the 1,200 s limit of its proof script. Alone on a quiet machine M208 was
  proved in 320 s (results notes, Continuous integration runs).
- The mutant waivers M060 and M425 are argued and not proved, and several
  equivalence proofs hold at reduced sizes or with read assumptions.
  M264 was run only against `make test-unit-opt`, where
  `a_slot_read_ahead` kills it. The top-level tests bind the same checker
  but were not run with M264 (`make mutants`, results notes, Waivers and
  proof sizes).
- `a_done_names_live` and `a_final_names_live`, which carry the hazard
  table proof's completion assumption in simulation, have not been shown to
  fire on a planted fault (results notes, Formal proofs).
- `make formal` proves the reorder buffer to 6 cycles and the hazard table
  with at most 4 live entries, `emb_rd` without control reads and `emb_tdt`
  at 4 tags and 2 tables (results notes, Formal proofs).
- `make test-macros-short` runs the large build only in CI, and a unit
  that relied on the read hold of an array in flops would not be shown
  (results notes, Continuous integration runs).
- Five line points of `doc/coverage_report.txt` have a written reason in
  `dv/coverage_reasons.txt` instead of a test. One of them, the cut arm of
  the offset reader's idle state in `emb_idx_offs`, can be reached.
  `cov_offs_cut` reaches it on both builds by its own count of the reader's
  state, and a coverage run of that test alone shows it hit on the large
  build. The full `make coverage` ran before `rc_cancel_merge`, the nine
  tests where requests meet and `cov_offs_cut` joined `make test`, and has
  not been rerun since. `make coverage` is not in CI (results notes,
  Coverage).
- `mixed_rate` of `make test-unit-rob` delivers 0.851 beats per cycle
  against its bound of 0.85 on seed 1 of the large build (b4c279c), with
  `bwd_read_limit` at its reset value. With the share open it gives 0.990
  (design notes, Port slice read path, Unit test).
- `emb_bxp` reads only the next backward job ahead, and a third backward
  job waits in dispatch (results notes, Backward expander).
- The per-tag bag numbering of `emb_out` has never met interleaved
  reservations, because the forward expander does not interleave them
  (`fwd_cut_write_errors` checks every bag number of cut jobs of two rings).
  An INT64 index of exactly 2^32 - 1 reads back flagged,
  with the same result because it is out of range in every table (results
  notes, Bag numbers and flagged indices).
- Seven rules where requests meet have no targeted test: backward jobs on
  one row from two rings, a `PI` more than the ring's size ahead or moved
  back, two jobs writing one output address, a full queue of completion
  record errors, and three same-cycle register rules that need an
  assertion. Two rules are for software and are not enforced (results
  notes, Rules where requests meet).
- The Murphi models run at small sizes (`make model`, design notes, Models).
