Euclase-EMB measured results
============================

These notes hold the measurements behind the README tables, the runs that
came before them and the analysis of the known issues. Every figure names
the make target or test that measured it and the RTL commit it ran on. The
release RTL is b4c279c. Figures measured on an earlier commit say so, and
the RTL changes since are listed where they matter.

Throughput
----------

Forward throughput is row-data R beats accepted on all ports over ports x
cycles (x 0.8 with 20% R stalls), FP16 rows, 32 rows per bag, indices
uniform over four million rows, bursts returned out of order after 150 to
400 cycles. Backward throughput is row write beats per cycle of one port,
FP32 rows of dimension 128, 30% duplicate rows, with the same memory model.

Release RTL
~~~~~~~~~~~

``dv/run_tests.py --list dv/tests/throughput.list`` on both builds (the runs
of ``make throughput`` and ``make throughput-bwd``) on the RTL of b4c279c
passed every row, 28 runs in 330 s on a nearly idle machine, and the README
gives the figures. The forward figures equal those of 6933cb8 to the third
decimal, and the swap shares are 0.970 and 0.974 again. The small build's
backward SGD fell from 0.685 on 6933cb8 to 0.639, and its Adagrad from
0.613 to 0.609, while the large build's gave 0.857 and 0.858 (0.858 and
0.858 on 6933cb8). The fall is the scatter of one 20,000-cycle window, and
over eight seeds the banked store of ``emb_bwd`` shows no loss of 0.01 or
more (Backward throughput, below). ``tp_bwd_beside`` gave 0.972 on the
small build and 0.968 on the large one.

We ran seeds 1 to 4 of the forward-beside-backward runs and of
``tp_wsum_int64`` again on b4c279c with ``dv/run_tests.py --no-build`` and a
list of those seeds with the plusargs of ``dv/tests/throughput.list`` and
``dv/tests/tests.list``. The ``latency`` test, which ``make latency`` runs,
ran in the same pass at seed 1 and gave 48 cycles on the large build and 58
on the small one.

.. list-table::
   :header-rows: 1

   * - Run, seeds 1 to 4
     - Target
     - Large
     - Small
   * - ``tp_bwd_beside``
     - 0.95
     - 0.968, 0.938, 0.962, 0.962, a miss on seed 2 (listed)
     - 0.972, 0.955, 0.928, 0.972, a miss on seed 3 (listed)
   * - ``bwd_beside_fwd_short``
     - 0.95
     - 0.999, 0.965, 0.977, 1.011
     - 0.985, 0.980, 0.995, 0.887, a miss on seed 4 (listed)
   * - ``tp_wsum_int64``
     - 0.85
     - 0.853, 0.882, 0.880, 0.881
     - not run

The large build's miss on seed 2 of ``tp_bwd_beside`` is new and is listed
in ``dv/tests/known_issues.list``. ``make throughput-bwd`` runs seed 1 and
does not meet it. The misses move between seeds from one RTL to
the next (on 39d6c5b the large build's ``tp_bwd_beside`` passed seed 2 and
its ``bwd_beside_fwd_short`` missed it), and the cause of this one was not
analysed. Seed 3 of ``tp_wsum_int64``, which gave 0.846 on 02051f8, gives
0.880.

RTL of fcaa27e
~~~~~~~~~~~~~~

Every figure in this table was measured on the RTL of commit 39d6c5b, which
is the RTL of fcaa27e, from ``make throughput``, ``make throughput-bwd`` and
the top-level tests of ``make test`` that the rows name, on seed 1 unless a
row names more. The list entries of ``tp_bwd_beside`` and
``bwd_beside_fwd_short`` hold seed 1, and their seeds 2 to 4 were run with
the same plusargs. The backward SGD and Adagrad rows were measured again on
the RTL of 568e678, where the combining store is built in banks. On 39d6c5b
itself they gave 0.859 and 0.683 (SGD) and 0.858 and 0.610 (Adagrad) on the
large and small builds.

.. list-table::
   :header-rows: 1

   * - Run
     - Target
     - Large
     - Small
   * - dimension 128, 20% R stalls (``tp_d128_stall20``)
     - 0.85
     - 0.876
     - 0.856
   * - dimension 128, 20% R stalls, 100,000-cycle window (``tp_d128_long``), seeds 1 to 4
     - 0.85
     - 0.863 to 0.871, mean 0.868
     - 0.868 to 0.881, mean 0.876
   * - dimension 128, no R stalls (``tp_d128_nostall``)
     - 0.85
     - 0.932
     - 0.935
   * - dimension 128, weighted INT64 jobs, no R stalls (``tp_wsum_int64``)
     - 0.85
     - 0.891
     - 0.907
   * - dimension 64, 20% R stalls (``tp_d64``)
     - reported
     - 0.838
     - 0.862
   * - dimension 16, 20% R stalls (``tp_d16``)
     - reported
     - 0.541
     - 0.577
   * - steady state of the swap run (dimension 128, 20% R stalls)
     - 0.85
     - 0.868
     - 0.864
   * - other tables while one is committed every 2,000 cycles, share of steady state
     - 0.95
     - 1.006, every commit applied within 6 cycles
     - 1.032, every commit applied within 6 cycles
   * - backward SGD, row write beats per cycle (``tp_bwd_sgd``)
     - 0.6
     - 0.856
     - 0.677
   * - backward row-wise Adagrad, row write beats per cycle (``tp_bwd_adagrad``)
     - 0.6
     - 0.858
     - 0.628
   * - forward throughput of another ring beside back-to-back backward jobs (``tp_bwd_beside``), share of steady state, seeds 1 to 4
     - 0.95
     - 0.992, 0.964, 0.974, 0.981
     - 0.905, 0.909, 0.977, 0.939, a miss on seeds 1, 2 and 4
   * - the same over a 4,000-cycle window (``bwd_beside_fwd_short`` in ``make test``), seeds 1 to 4
     - 0.95
     - 0.985, 0.918, 1.011, 1.016, a miss on seed 2
     - 0.924, 0.916, 1.031, 0.959, a miss on seeds 1 and 2

Registered port slice, RTL of 6933cb8
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The slice's unit boundaries were registered in 6933cb8. On that RTL we ran
``make throughput`` and ``make latency`` again on both builds, and the
100,000-cycle rows below with ``dv/run_tests.py --no-build`` and a list of
the same plusargs plus ``+tp_window=100000``.

.. list-table::
   :header-rows: 1

   * - Run
     - Target
     - Large
     - Small
   * - dimension 128, 20% R stalls (``tp_d128_stall20``)
     - 0.85
     - 0.859
     - 0.869
   * - dimension 128, 20% R stalls, 100,000-cycle window (``tp_d128_long``), seeds 1 to 4
     - 0.85
     - 0.865, 0.870, 0.868, 0.871, mean 0.869
     - 0.885, 0.883, 0.881, 0.875, mean 0.881
   * - dimension 128, no R stalls (``tp_d128_nostall``)
     - 0.85
     - 0.937
     - 0.938
   * - dimension 128, weighted INT64 jobs, no R stalls (``tp_wsum_int64``)
     - 0.85
     - 0.853
     - 0.891
   * - the same over 100,000 cycles, seeds 1 to 4
     - 0.85
     - 0.863, 0.876, 0.859, 0.871, mean 0.867
     - not run
   * - dimension 64, 20% R stalls (``tp_d64``)
     - reported
     - 0.808
     - 0.846
   * - the same over 100,000 cycles, seeds 1 to 4
     - reported
     - 0.833, 0.816, 0.828, 0.837
     - not run
   * - dimension 16, 20% R stalls (``tp_d16``)
     - reported
     - 0.549
     - 0.581
   * - the same over 100,000 cycles, seeds 1 to 4
     - reported
     - 0.541, 0.542, 0.537, 0.536
     - not run
   * - steady state of the swap run
     - 0.85
     - 0.877
     - 0.896
   * - other tables while one is committed every 2,000 cycles, share of steady state
     - 0.95
     - 0.970, every commit applied within 6 cycles
     - 0.974, every commit applied within 6 cycles
   * - backward SGD, row write beats per cycle (``tp_bwd_sgd``)
     - 0.6
     - 0.858
     - 0.685
   * - backward row-wise Adagrad, row write beats per cycle (``tp_bwd_adagrad``)
     - 0.6
     - 0.858
     - 0.613
   * - ``tp_bwd_beside``, seed 1
     - 0.95
     - 0.993
     - 0.932, a miss (listed)
   * - cache-hit bag latency (``make latency``)
     - 48 (large)
     - 48
     - 58

Against the figures of fcaa27e, the 100,000-cycle rows and the no-stall,
dimension 16 and backward rows hold or rise. Several 20,000-cycle rows fall
by more than 0.01 (dimension 128 with stalls on the large build, the
weighted INT64 row on both builds, dimension 64 and the swap share), which
is within the scatter that a one-cycle change brings to that window. The
weighted INT64 row over 100,000 cycles has the same mean as the RTL of
fcaa27e (0.866 on seeds 1 to 4). The 100,000-cycle dimension 64 row has no
earlier figure to compare with.

The release RTL b4c279c adds the registered RAM inputs of ``emb_out``,
``emb_red``, ``emb_idx`` and ``emb_opt`` to 6933cb8 and the banked store of
``emb_bwd`` (568e678). The tables above were not measured again on it, and
its own runs are under Release RTL above. What was run on those changes is
listed in the design notes (Registered RAM inputs).

Window length and scatter
~~~~~~~~~~~~~~~~~~~~~~~~~

The 20,000-cycle window moves with the seed by several hundredths (0.856
for seed 1 on the small build, against 0.868 to 0.881 over 100,000 cycles,
RTL of 39d6c5b), so it cannot show a change of 0.01 in the design, and
changes are compared on ``tp_d128_long``. The short run of ``make test``
(``throughput_short``, 3,000-cycle window, dimension 128, 20% R stalls)
gave 0.879 on the large build (RTL of f0ec129) and 0.910 on the small one
(RTL of f7c4d82), and on b4c279c it gives 0.861 and 0.908. With dimension
128 the large build is limited by the reorder buffers, which stay nearly
full (design notes, Known limits). The forward-beside-backward runs print
the R beats of each source per port, the reorder buffer beats of forward
and optimizer rows, and the forward expander's stalls by reason, and the
design notes (Forward reads beside backward jobs) give the breakdown.

The forward runs at dimension 128 with 20% R stalls pass with little
margin (0.876 large, 0.856 small, ``tp_d128_stall20``, RTL of 39d6c5b).
Over 100,000 cycles (``tp_d128_long``, seeds 1 to 4) the means are 0.868
and 0.876, and the lowest seed gives 0.863 on the large build.

The weighted INT64 run over the 20,000-cycle window (``tp_wsum_int64``,
large build, RTL of 02051f8, which is the RTL of fcaa27e) gives 0.846 on
seed 3 against the target of 0.85, and 0.867 to 0.891 on seeds 1, 2 and 4.
Over 100,000 cycles seeds 1 to 4 give 0.857 to 0.872 (mean 0.866).
``make throughput`` runs seed 1 only.

Dimension 16 operating points
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At dimension 16 the forward path has a second, slow operating point. When
all eight bag slots of a slice in ``emb_idx`` are taken, a freed slot admits
one bag at a time, so the slice's rows come from one bag. Every row (one
chunk) then waits three cycles for its accumulator in the add loop, the
reorder buffer head waits for output room, and bags hold their slots
longer. A run that enters this state stays in it, at 0.425 to 0.439 against
about 0.54 (``tp_d16`` over 100,000 cycles, large build). On the RTL of
02051f8 (that of fcaa27e) seeds 9, 10 and 22 of 36 lock, and on the earlier
attempt that sent every miss through the issue queue (570bdc6) 7 of 36 do.
This was measured with testbench monitors that are not in the repository,
and no design change has been made for it.

Table swaps
~~~~~~~~~~~

Table 0 of the swap runs gives about 0.90 for its first 15,000 to 20,000
cycles and about 0.875 after that, with or without commits.
``commit_swap_short`` now starts after that drift, but ``commit_swap`` and
``tp_swap`` of ``make throughput`` start their steady window at cycle 4,000
and ``bwd_beside_fwd_short`` at cycle 2,000, inside it, so their shares may
be biased low. They were not run again.

Forward reads beside backward jobs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Forward throughput of another ring beside back-to-back backward jobs misses
0.95 of its steady state on the small build after two attempts: 0.905,
0.909, 0.977 and 0.939 in ``tp_bwd_beside`` (``make throughput-bwd``, seeds
1 to 4) and 0.924, 0.916, 1.031 and 0.959 in ``bwd_beside_fwd_short``
(``make test``), on the RTL of 39d6c5b. On the same RTL the large build
passes ``tp_bwd_beside`` on seeds 1 to 4 (0.992, 0.964, 0.974 and 0.981),
and its ``bwd_beside_fwd_short`` misses on seed 2 (0.918, against 0.985,
1.011 and 1.016 on seeds 1, 3 and 4).

The first attempt gave forward work the first turn for control reads on
port 0, capped backward control and gradient reads and let the backward
expander read the next job ahead. The second measured where a forward row's
time goes (small build, seed 1, ``tp_bwd_beside``, RTL of 39d6c5b). The row
spends 2 cycles in the engine before its AR in both windows, and never
waits for a read ID, an AR grant or a control read. Its time in the reorder
buffer grows from 716 to 771 cycles after the AR, in the memory model's R
channel (the backlog of due beats grows from 64.7 to 72.9 while gradient
and optimizer bursts take 175 and 234 cycles from first to last beat) and
in the in-order wait for older rows. With the 14 of 512 reorder buffer
beats that optimizer reads hold, the share the specification grants them,
that gives 0.903 of steady against the measured 0.905. The engine cannot
reorder the memory's returns, so no design change was made in the second
attempt, and the miss stands. The design notes (Forward reads beside
backward jobs) have the breakdown.

The 4,000-cycle window of ``bwd_beside_fwd_short`` is noisy. Its steady
part alone spreads from 0.684 to 0.741 R beats per cycle between seeds on
the small build. On the large build seed 2 has both the fastest steady
window (0.706 forward row beats per cycle and port, against 0.650 to 0.687)
and the slowest beside window (0.648, against 0.658 to 0.687), and that
seed has not been analysed further. With the registered slice and RAM
inputs (RTL of b4c279c) seed 1 of ``bwd_beside_fwd_short`` gives 0.985 on
the small build and 0.999 on the large one. Seeds 1 to 4 of both runs on
b4c279c are under Release RTL above. The small build still misses on one
seed of each run, and the large build now misses on seed 2 of
``tp_bwd_beside``. Only those seeds are listed in
``dv/tests/known_issues.list``, so a miss on seed 1, which ``make test``
and ``make throughput`` run, fails the command.

With the write invalidation (RTL of 0bdc70b) the small build's
``tp_bwd_beside`` gave 0.930, 0.963, 0.921 and 0.944 on seeds 1 to 4. We
ran both RTLs on the same seeds with ``dv/run_tests.py`` and a list of
seeds with the plusargs of ``dv/tests/throughput.list`` and
``dv/tests/tests.list``, and counted the invalidation walks with a monitor
that is not in the repository. The small build's figures of the b4c279c
column were run on 2bb9f56, whose RTL differs from b4c279c only in a
comment, and the large build's are those of Release RTL above.

.. list-table::
   :header-rows: 1

   * - Run
     - b4c279c
     - 0bdc70b
   * - ``tp_bwd_beside``, small, seeds 1 to 4
     - 0.972, 0.955, 0.928, 0.972
     - 0.930, 0.963, 0.921, 0.944
   * - ``tp_bwd_beside``, small, seeds 1 to 16, mean (lowest, highest)
     - 0.954 (0.917, 0.988), 6 seeds under 0.95
     - 0.947 (0.903, 0.993), 8 seeds under 0.95
   * - ``tp_bwd_beside``, large, seeds 1 and 2
     - 0.968, 0.938
     - 0.960, 0.951
   * - ``bwd_beside_fwd_short``, small, seeds 1 to 4
     - 0.985, 0.980, 0.995, 0.887
     - 0.985, 0.980, 0.995, 0.887
   * - ``bwd_beside_fwd_short``, large, seed 2
     - 0.965
     - 0.951

The walks take almost nothing from the forward reads. In the small build's
20,000-cycle beside window the optimizer starts 32 to 34 walks and the
output writer three (for completion records), the broadcast is busy for
172 to 182 cycles and the slice walks for 102 to 108 (seeds 1 to 16).
On seeds 1 to 4 a walk held back the lookup of a row that was ready for
the ROB in 0 to 4 cycles of the window (3 on each seed before), against
about 1,700 row allocations. No walk cleared a line or staled an MSHR, and
no forward row hit in the cache, because the rows are uniform over four
million. An
optimizer walk takes 6 cycles from request to completion, one more than
before, for the register in ``emb_inv``. The beside window of
``bwd_beside_fwd_short`` on the small build holds no optimizer write and
no walk, and its seeds give the same figures on both RTLs.

What the walks change is the timing. On each seed both RTLs issue the same
ARs on the same cycles until a walk delays one forward row's AR by a cycle.
That is a record walk on seeds 1 and 4 (cycles 26,053 and 20,295, the
latter inside the steady window, where it is the only lookup a walk held
back) and an optimizer walk, one cycle later than before, on seeds 2 and
3. From there the memory model's latencies, R
stalls, return order and AR backpressure, which come from one random
generator, fall on other bursts, and the rest of the run is another sample
of the same traffic. Seeds 1 to 3 keep the same steady window on both RTLs,
and seed 4 does not (0.871 of the R bandwidth before, 0.883 now).

Over seeds 1 to 16 the new RTL is lower by 0.007 on average, with a
standard deviation of 0.019 between seeds (a standard error of 0.005), and
it is higher on 6 of them, so 16 seeds do not tell it from no change. Each
window alone moves by about
0.014 of the R bandwidth between seeds (the steady window from 0.848 to
0.897), so their ratio misses 0.95 on a third to a half of the seeds on
either RTL. The fall on seeds 1 to 4 is a new draw of the same noise, not
a cost of the invalidation, and no design change recovers it. The
forward row's time is lost where it was before, in the R channel and the
in-order wait. On seed 1 a forward row beat stays 755 cycles in the ROB
in the beside window, against 725 on the earlier RTL. The wait for the R
channel grows by 8 cycles and the wait for older rows by 24.

Backward throughput
~~~~~~~~~~~~~~~~~~~

On the small build the backward rate is set by the gradient and row buffers
of ``emb_opt``. A row reserves its beats in both at admission and frees them
when the update path has read it, and the port has 512 beats, which is 32
FP32 rows of dimension 128. Each row holds its space for one read round trip
and its wait for older rows in the ROB, 716 and 768 cycles at seed 1 (table
below), so the buffers allow about 0.7 row write beats per cycle. On the
large build the rows are spread over four ports with a buffer each, and its
0.857 is close to the drain rate of ``emb_bwd`` (8/9 of a beat per cycle).
We did not count cycles on the large build.

We counted where the cycles of the measured window go with a monitor that is
not in the repository, on the small build at seed 1 of ``tp_bwd_sgd``
(``make throughput-bwd``). Residency is the mean number of beats held over
the beats admitted per cycle.

.. list-table::
   :header-rows: 1

   * - Quantity, share of the 20,000 cycles unless a unit is given
     - 6933cb8
     - b4c279c
   * - row write beats per cycle
     - 0.685
     - 0.639
   * - token from ``emb_bxp`` held by ``emb_bwd``
     - 0.878
     - 0.880
   * - full segment waiting for the other store half to drain
     - 0.519
     - 0.525
   * - ``bop`` item held because ``emb_opt`` has no buffer room
     - 0.257
     - 0.306
   * - ``bop`` item held for any other reason
     - 0
     - 0
   * - ``emb_bwd`` drain with no store word for its next beat
     - 0
     - 0
   * - hazard table entries in use, mean of 64
     - 31.1
     - 31.2
   * - optimizer buffer beats in use, mean of 512
     - 490
     - 490
   * - buffer residency, cycles
     - 716
     - 768
   * - ROB beats held by optimizer rows, mean of 512
     - 460
     - 465
   * - R beats accepted on the port
     - 0.722
     - 0.680
   * - R channel idle with no beat due in the memory model
     - 0.090
     - 0.144
   * - AR, AW or W held by the memory model
     - 0
     - 0

Both RTLs are limited in the same place, and the buffers stay nearly full.
The combining store fills faster than it drains, so tokens wait at
``emb_bwd`` most of the time without costing throughput.
The difference at seed 1 lies in the memory's draws. On b4c279c the R channel
had nothing due more often, rows held their space longer, and the rate fell
with it. The memory model draws latencies and R stalls from one generator as
the run goes, so moving any transfer by a cycle gives the run a different
sequence of latencies, much as another seed would. The banked store moves
the drain's store reads by a cycle. The RTL of b4c279c with the ``emb_bwd``
files of 6933cb8 gives the figures of 6933cb8 exactly (seeds 1 to 4, both
optimizers), so the registered RAM inputs of ``emb_opt``, ``emb_out``,
``emb_red`` and ``emb_idx`` do not change these runs at all.

Over more seeds the two RTLs cannot be told apart. The rows below ran
``tp_bwd_sgd`` and ``tp_bwd_adagrad`` with ``dv/run_tests.py --no-build`` and
a list of the same plusargs, seeds 1 to 8, and with ``+tp_window=100000``
for seeds 1 to 4.

.. list-table:: Small build, row write beats per cycle
   :header-rows: 1

   * - Run
     - 6933cb8
     - b4c279c
   * - SGD, seeds 1 to 8
     - 0.685, 0.631, 0.650, 0.647, 0.661, 0.660, 0.646, 0.676, mean 0.657
     - 0.639, 0.654, 0.654, 0.632, 0.672, 0.666, 0.613, 0.659, mean 0.649
   * - SGD over 100,000 cycles, seeds 1 to 4
     - 0.659, 0.636, 0.658, 0.663, mean 0.654
     - 0.655, 0.634, 0.659, 0.640, mean 0.647
   * - Adagrad, seeds 1 to 8
     - 0.613, 0.580, 0.618, 0.625, 0.641, 0.606, 0.610, 0.594, mean 0.611
     - 0.609, 0.576, 0.622, 0.628, 0.601, 0.602, 0.592, 0.618, mean 0.606
   * - Adagrad over 100,000 cycles, seeds 1 to 4
     - 0.613, 0.591, 0.608, 0.624, mean 0.609
     - 0.608, 0.590, 0.612, 0.617, mean 0.607

Seed 1 of 6933cb8 is the highest of the sixteen SGD windows of 20,000
cycles. The seeds scatter by about 0.02 (one standard deviation) on either
RTL, and the means differ by 0.008 and 0.007, less than the scatter of a
mean of four or eight seeds. A cost of the banked store below about 0.01 is
not ruled out by these runs. In every one of them ``emb_opt`` held ``bop``
only for buffer room (26% to 37% of the window), and the drain of
``emb_bwd`` never waited for a store word.

Adagrad has the same limit and less room. Each row also reads and writes its
state word, one more beat on the R channel and in the ROB, and the head of
the update order waits for its step size in 46% of the window. A row
holds its buffer space for 825 cycles against 768 with SGD (seed 1, RTL of
b4c279c). Its mean is about 0.61, and a quarter of the windows miss
0.6 on both RTLs. Seed 2 misses over 100,000 cycles as well (0.591 and
0.590). ``make throughput-bwd`` runs seed 1 only and passes. The miss is
listed in ``dv/tests/known_issues.list``.

We tried the plain remedy on a copy of b4c279c, not in the RTL: optimizer
buffers of 1,024 beats on the small build (``BUF_ADDR_W`` of 10 instead of 9
in ``emb_opt``). Admission then waits mostly for the port's read queue,
because the ROB fills with optimizer rows (503 of 512 beats at seed 1 of
SGD). SGD rises by about 0.03, and Adagrad does not rise at all.

.. list-table:: Small build with 1,024-beat optimizer buffers, copy of b4c279c
   :header-rows: 1

   * - Run
     - Row write beats per cycle
   * - SGD, seeds 1 to 8
     - 0.686, 0.659, 0.676, 0.663, 0.680, 0.686, 0.691, 0.684, mean 0.678
   * - SGD over 100,000 cycles, seeds 1 to 3
     - 0.678, 0.674, 0.669
   * - Adagrad, seeds 1 to 8
     - 0.642, 0.585, 0.600, 0.602, 0.591, 0.603, 0.587, 0.602, mean 0.601
   * - Adagrad over 100,000 cycles, seeds 1 and 2
     - 0.614, 0.590

The larger buffers would add 32 KB to the small build for 0.03 on SGD
alone, so we do not propose them on their own. The ROB delivers optimizer
rows in read order and ``emb_opt`` updates them in that order (on the copy,
every row delivered was the head of the update order), so
both the ROB and the buffers hold a row until every older row of the port
has arrived. At seed 1 a row's beats stay in the ROB for about 730 cycles
on b4c279c and on the copy,
against a memory latency of 150 to 400 cycles. An Adagrad row is two reads,
its state word and the row, and it waits for the later of the two.

The change we propose takes that wait out:

* write an optimizer row's beats into the row buffer of ``emb_opt`` as they
  land, at the buffer address of its entry, so that they take no ROB space;
* pick rows for update as their reads complete instead of in read order.
  The hazard table already keeps the updates of one row in admission order,
  and rows of different entries need no order between them.

A row would then hold its buffer space for about its own round trip, and
the R channel becomes the limit, at about 0.75 row write beats per cycle
for SGD and 0.71 for Adagrad (0.8 beats per cycle with 20% stalls, of which
control reads take about 6% and state words another 6%). Neither part has
been built or measured. Both change the slice and ``emb_opt`` around the
reorder buffer, the invalidation order and the row fence, so they need a
design review before any RTL work.

Earlier figures of the Adagrad run were 0.636 before the backward expander
read the next job ahead and the control read arbiter changed, 0.610 on the
RTL of 39d6c5b, 0.628 with the combining store in banks (RTL of 568e678) and
0.613 on the registered slice (6933cb8), all at seed 1. They lie within the
scatter above.

Rows of one line
~~~~~~~~~~~~~~~~

The write invalidation registers the broadcast of ``emb_inv``, so every
walk of ``emb_opt`` takes one more cycle (design review, W3). A row of one
256-byte line has one walk for fewer write beats than a row of dimension 128,
so we measured backward SGD and Adagrad on FP32 rows of dimension 64 (one
line) and 16 (one 64-byte sector). The runs are ``tp_bwd_sgd_d64``,
``tp_bwd_adagrad_d64``, ``tp_bwd_sgd_d16`` and ``tp_bwd_adagrad_d16`` of
``make throughput``, seeds 1 to 3, with the plusargs of ``tp_bwd_sgd`` and
``+tp_dim``. They are reported without a target, because the backward target
is measured on rows of dimension 128. We ran them on the RTL of 0bdc70b and,
with the same testbench change and list, on 2bb9f56, the last RTL before the
write invalidation. Every run that we made on two builds of one RTL gave
the same figure.

.. list-table:: Row write beats per cycle, seeds 1 to 3
   :header-rows: 1

   * - Run
     - Build
     - 2bb9f56
     - 0bdc70b
     - 27f25f5
     - 4d79b1c
   * - SGD, dimension 64 (``tp_bwd_sgd_d64``)
     - large
     - 0.613, 0.626, 0.627, mean 0.622
     - 0.547, 0.561, 0.570, mean 0.559
     - 0.547, 0.561, 0.570, mean 0.559
     - 0.617, 0.627, 0.631, mean 0.625
   * - Adagrad, dimension 64 (``tp_bwd_adagrad_d64``)
     - large
     - 0.574, 0.573, 0.574, mean 0.574
     - 0.570, 0.569, 0.572, mean 0.570
     - 0.477, 0.483, 0.490, mean 0.483
     - 0.578, 0.573, 0.574, mean 0.575
   * - SGD, dimension 16 (``tp_bwd_sgd_d16``)
     - large
     - 0.165, 0.166, 0.165, mean 0.165
     - 0.137, 0.142, 0.143, mean 0.141
     - 0.137, 0.142, 0.143, mean 0.141
     - 0.167, 0.167, 0.167, mean 0.167
   * - Adagrad, dimension 16 (``tp_bwd_adagrad_d16``)
     - large
     - 0.149, 0.149, 0.148, mean 0.149
     - 0.143, 0.143, 0.143, mean 0.143
     - 0.121, 0.123, 0.123, mean 0.122
     - 0.149, 0.148, 0.148, mean 0.148
   * - SGD, dimension 64 (``tp_bwd_sgd_d64``)
     - small
     - 0.635, 0.663, 0.663, mean 0.654
     - 0.648, 0.669, 0.673, mean 0.663
     - 0.648, 0.669, 0.673, mean 0.663
     - 0.648, 0.669, 0.673, mean 0.663
   * - Adagrad, dimension 64 (``tp_bwd_adagrad_d64``)
     - small
     - 0.582, 0.589, 0.551, mean 0.574
     - 0.567, 0.584, 0.565, mean 0.572
     - 0.573, 0.590, 0.566, mean 0.576
     - 0.573, 0.590, 0.573, mean 0.579
   * - SGD, dimension 16 (``tp_bwd_sgd_d16``)
     - small
     - 0.282, 0.298, 0.298, mean 0.293
     - 0.272, 0.286, 0.285, mean 0.281
     - 0.272, 0.286, 0.285, mean 0.281
     - 0.286, 0.301, 0.298, mean 0.295
   * - Adagrad, dimension 16 (``tp_bwd_adagrad_d16``)
     - small
     - 0.266, 0.269, 0.270, mean 0.268
     - 0.265, 0.269, 0.271, mean 0.268
     - 0.241, 0.246, 0.246, mean 0.244
     - 0.267, 0.270, 0.270, mean 0.269

On the large build these rows are limited per row, not per beat. A row of
dimension 64 is four beats and one of dimension 16 is one, and both give
about 0.14 rows per cycle on 0bdc70b, one row per 7.1 cycles with SGD and
7.0 with Adagrad. On 2bb9f56 SGD took 6.4 cycles per row at dimension 64
and 6.1 at dimension 16, so the extra cycle of W3 costs SGD 10% at
dimension 64 and 15% at dimension 16. Adagrad, which was already near 7
cycles per row, loses 1% and 4%. On 27f25f5 the walk of an Adagrad row
also takes its state word's line (design review, W7), and Adagrad falls
to one row per 8.3 cycles at dimension 64 and 8.2 at dimension 16 on the
large build, with SGD unchanged. The small build's Adagrad falls at
dimension 16 (0.122 rows per cycle) and not at dimension 64.

On 4d79b1c every walk is two cycles shorter. A slice answers in the cycle
in which its C stage clears the last line, and ``emb_opt_addr`` sends its
next walk in the cycle after a completion, where it used to wait a cycle
more. A walk of a one-line row then takes five cycles from broadcast to
broadcast, six with an Adagrad row's state word line. On the large build
Adagrad runs at one row per 7.0 cycles at dimension 64 and 6.8 at
dimension 16, and SGD at 6.4 and 6.0, which is at or above the rates of
2bb9f56, before the write invalidation. The walks are then shorter than a
row's time, so something else sets these rates, which we did not trace. The
Adagrad rows of dimension 64 and 16 and the small build's dimension-128
row of ``make throughput`` hold floors at the lowest seed of 0bdc70b, and
all of them fail on 27f25f5 except the small build's dimension 64.

The small build reaches the same per-row rate at dimension 16 (two beats per
row, 0.140 rows per cycle with SGD on 0bdc70b against 0.146 on 2bb9f56).
At dimension 64 it is limited by the optimizer buffers, as at dimension 128
(Backward throughput, above), and the two RTLs cannot be told apart.

The limit is the same on one port and on four, which fits one walk at a time
for all ports (design review, W4). We did not count the cycles of the walks
or of the hazard table, so the cause is not shown.

Against 0.6 row write beats per cycle, which the backward target sets at
dimension 128, the large build at dimension 64 now falls below it with both
optimizers (SGD reached it on 2bb9f56), the small build falls below it with
Adagrad on both RTLs, and every run at dimension 16 is far below it.

Memory output of small bags
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A bag written to memory is done only after the walk of its lines, and one
walk is out at a time for all ports (design review, W4). We compared forward
jobs of FP32 rows of dimension 16, 64 bags per job, written at a stride of
4 KB, with the same jobs on the stream, in bags per cycle (``make
throughput``, seed 1, reported without a target). The rate counts whole jobs
from one completion record to another over at least 20,000 cycles.

.. list-table:: Bags per cycle, seed 1
   :header-rows: 1

   * - Jobs
     - Build
     - 2bb9f56 stream, memory
     - 0bdc70b stream, memory
   * - four-row bags, memory model of the throughput target (``tp_fwd_r4_stream``, ``tp_fwd_r4_mem``)
     - large
     - 0.0731, 0.0744
     - 0.0732, 0.0734
   * - one-row bags, indices below row 256, same memory model (``tp_fwd_hit_r1_stream``, ``tp_fwd_hit_r1_mem``)
     - large
     - 0.0831, 0.0804
     - 0.0831, 0.0758
   * - one-row bags, latency 20 to 40 cycles, no R stalls (``tp_fwd_fast_r1_stream``, ``tp_fwd_fast_r1_mem``)
     - large
     - 0.467, 0.468
     - 0.467, 0.195
   * - four-row bags, memory model of the throughput target
     - small
     - 0.0198, 0.0201
     - 0.0198, 0.0200
   * - one-row bags, indices below row 256, same memory model
     - small
     - 0.0378, 0.0342
     - 0.0378, 0.0348
   * - one-row bags, latency 20 to 40 cycles, no R stalls
     - small
     - 0.129, 0.129
     - 0.129, 0.129

With the memory latency of the throughput target the forward path itself
gives fewer than 0.1 bags per cycle on these jobs, on either build and RTL.
With indices over four million rows memory output costs nothing. With
indices below row 256 it gives 3% fewer bags than the stream on 2bb9f56 and
9% fewer on 0bdc70b on the large build, and 10% and 8% fewer on the small
one. The bags in flight at the two ends of the window make these rates
uncertain by a few percent, so the difference between the RTLs is only a
hint.

The walks bind only when bags complete faster. With 20 to 40 cycles of
latency the large build streams 0.467 bags per cycle, and memory output is
held to 0.195, one bag per 5.1 cycles, as W4 expects. On 2bb9f56 memory
output kept up with the stream (0.468 against 0.467), so the loss is the
walks'. The small build gives 0.129 bags per cycle either way, below the
walk limit.

Latency
~~~~~~~

A reducer finish one cycle earlier gave 46 cycles of latency on the large
build, and it was taken out in f7c4d82 because it lowered the small build's
short throughput run from 0.91 to 0.83. The run before f7c4d82 that gave
these figures has no recorded commit. The short run's 3,000-cycle window is
noisier still than the 20,000-cycle one, and the earlier finish has not
been measured with ``tp_d128_long``.

Other checks
------------

The rows below ran on the RTL of 39d6c5b (that of fcaa27e), except where
a row names another commit. ``make crosscheck`` and ``make model`` do not
simulate the RTL. The ``make test-unit-bwd`` rows were measured again on
the RTL of 568e678. The latency row and the ``make test-unit-opt`` and
``make test-unit-bwd`` rows were measured again on b4c279c and gave the
same figures. The ``make formal`` row was first reported with the RTL of
bcf3799, and the run's exact RTL is not recorded. On b4c279c all ten proofs
of ``make formal`` pass (Formal proofs in the design notes).

.. list-table::
   :header-rows: 1

   * - Check
     - Result
     - Target
   * - cache-hit bag latency, ``make latency`` (also in ``make test``)
     - 48 cycles large, 58 small
     - 48 (large)
   * - 48 hot rows reused over six passes, ``rc_hot`` in ``make test``
     - last pass 6.44 hits and 0.50 row reads per bag (large), 6.94 and 0.00 (small), bags of 4 to 12 rows
     - reported
   * - ``make crosscheck``
     - C numerics equal to NumPy with ml-dtypes, rsqrt within 1.73 ulp
     - 2 ulp
   * - ``make model``
     - both Murphi models pass (2,864,976 and 1,026,060 states) and all seventeen planted bugs are found
     - all
   * - ``make test-unit-opt``, optimizer alone
     - 0.695 (SGD) and 0.649 (Adagrad) row write beats per cycle (large), 0.790 and 0.795 (small)
     - 0.6
   * - backward job of 4 bags beside endless forward traffic with ``BWD_READ_LIMIT`` at 0, ``bwd_least_share`` in ``make test``
     - finished in 23,840 cycles (large) and 61,952 (small)
     - within 262,144
   * - ``make test-unit-bwd``, backward scatter alone
     - 0.803 row beats per cycle for one job, 0.838 for four jobs back to back (large), 0.873 and 0.891 (small)
     - 0.6 for the whole backward path
   * - scatter idle cycles between back-to-back backward jobs, ``bwd_throughput_jobs`` in ``make test-unit-bwd``
     - 27 over three job boundaries on both builds (1,732 large and 1,993 small on earlier RTL that read the next job only after the current one ended)
     - reported
   * - ``make coverage`` without toggle points (``dv/coverage.py``, report in ``doc/coverage_report.txt``), seed 1
     - every unit at 96.6% of its line points and 93.5% of its branch points or more, and 263 of 263 functional bins, on both builds, the large build on the RTL of 570bdc6 and the small one on the RTL of fcaa27e
     - 90% of lines and of branches per unit, every bin
   * - ``make formal``
     - all ten proofs pass, nine of them full proofs at reduced sizes (the hazard table with at most 4 of its 64 entries live) and one bounded (the reorder buffer to 6 cycles), in 598 s on the shared machine at a load of about 35
     - all

Continuous integration runs
---------------------------

.. list-table::
   :header-rows: 1

   * - Check
     - Result
     - Target
   * - ``.ci/run`` from a clean clone of ee3cfbe (RTL of 4d79b1c) with an empty HOME on the eight-core machine, nothing else running
     - passed, 640 passed and 0 failed, in 1,855 s: ``make lint`` 38 s, ``make elab`` 56 s, ``make test`` 679 s (3,178 processor seconds), ``make mutants`` 1,075 s (7,215 processor seconds, 251 rows, 217 killed, 31 proved, M060 and M425 waived, M434 a listed survivor), ``make test-macros-short`` 420 s (726), ``make model`` 648 s (492) and ``make formal`` 88 s (220)
     - none on eight cores
   * - ``.ci/run`` from a clean clone of 3cc85db (RTL of 0bdc70b) with an empty HOME on the eight-core machine, beside two timing runs and top-level simulations
     - passed, 582 passed and 0 failed, in 2,055 s: ``make lint`` 50 s, ``make elab`` 72 s, ``make test`` 658 s (3,259 processor seconds), ``make mutants`` 1,270 s (7,509 processor seconds, 252 rows, 218 killed, 32 proved, M060 and M425 waived, no survivor), ``make test-macros-short`` 528 s (858), ``make model`` 974 s (592) and ``make formal`` 146 s (329)
     - none on eight cores
   * - ``.ci/run`` from a clean clone of 1bfbf49 (RTL of 0bdc70b) on two cores (``taskset -c 6,7``) with an empty HOME, the machine at a load of 10 to 16 that also ran on those two cores
     - passed, 565 passed and 0 failed, in 6,864 s (114 minutes): ``make lint`` 39 s, ``make elab`` 64 s, ``make test`` 3,033 s (3,016 processor seconds), ``make mutants`` 3,724 s (6,632 processor seconds, 217 killed, 32 proved, M060 and M425 waived, M074 a listed survivor), ``make test-macros-short`` 1,453 s (813 processor seconds), ``make model`` 1,011 s (412) and ``make formal`` 229 s (328). The processor time of all targets, 11,343 s, is 95 minutes on two free cores at best
     - under 90 minutes on two cores (the requirements aim at half an hour)
   * - ``.ci/run`` from a clean clone of f89a22d (RTL of b4c279c) with an empty HOME on the eight-core machine, beside one synthesis run
     - passed, 504 passed and 0 failed, in 2,364 s: ``make lint`` 40 s, ``make elab`` 56 s, ``make test`` 1,069 s (3,511 processor seconds), ``make mutants`` 1,195 s (6,242 processor seconds, 252 rows, 218 killed, 32 proved, M060 and M425 waived), ``make test-macros-short`` 1,048 s (1,305 processor seconds), ``make model`` 876 s and ``make formal`` 113 s. Processor seconds on the shared machine run up to twice those of the two-core run for the same work
     - none on eight cores
   * - ``.ci/run`` from a clean clone of 819438b (RTL of b4c279c) on two cores (``taskset -c 0,1``) with an empty HOME, the other six cores at a load of about 25
     - passed, 446 passed and 0 failed, in 4,805 s (80 minutes): ``make lint`` 41 s, ``make elab`` 61 s, ``make test`` 1,584 s (2,085 processor seconds), ``make mutants`` 3,116 s (6,083 processor seconds, 252 rows, 218 killed, 32 proved, M060 and M425 waived), ``make test-macros-short`` 918 s, ``make model`` 360 s and ``make formal`` 160 s
     - under 90 minutes on two cores (the requirements aim at half an hour)
   * - ``.ci/run`` from a clean clone of 969adbe on two cores (``taskset -c 0,1``), the other cores busy
     - passed in 4,456 s (74 minutes), the ``make test`` and ``make mutants`` lane 4,244 s of it, not measured again since 26 mutant rows joined ``make mutants``
     - under 90 minutes on two cores (the requirements aim at half an hour)
   * - ``.ci/run`` from a clean clone of 6285baa (RTL of fcaa27e) with an empty HOME on the shared eight-core machine
     - passed, 431 passed and 0 failed, in 2,963 s (49 minutes), with ``make mutants`` running its 56 rows
     - none on eight cores
   * - ``.ci/run`` from a clean clone of 3a35b4a (registered slice and banked backward store, before the registered RAM inputs and the reworked ``rings`` and ``commit_swap_short``) with an empty HOME on the shared eight-core machine
     - ``make lint`` 42 s, ``make elab`` 61 s, ``make test`` 893 s (2,203 processor seconds), ``make mutants`` 1,597 s (7,254 s of processor time, 220 killed, 38 proved, M060 and M425 waived, no survivor), ``make test-macros-short`` 863 s, ``make model`` 641 s and ``make formal`` 108 s; 436 passed and 2 failed, the small build's ``rings`` and ``commit_swap_short``, since reworked and passing on b4c279c (design review, S1)
     - none on eight cores
   * - ``.ci/run`` from a clean clone of 795e30b (RTL of fcaa27e, the whole mutant table) with an empty HOME on the shared eight-core machine at a load of 20 to 35
     - ``make lint`` 77 s, ``make elab`` 132 s, ``make test`` 1,923 s (3,992 processor seconds), ``make test-macros-short`` 1,836 s, ``make model`` 1,723 s and ``make formal`` 243 s, all passed. ``make mutants`` (one row per core) started after ``make test`` and had run 162 of the 258 rows (135 killed, 26 proved, M060 waived), with no other survivor, when these notes were written
     - none on eight cores

On two cores the ``make test`` and ``make mutants`` lane sets the wall time,
with ``make mutants`` starting 1,686 s in, and the margin under 90 minutes
is about 10 minutes. Eleven short tests joined ``make test`` after that
run (nine where requests meet, ``rc_cancel_merge`` and ``cov_offs_cut``), and
the two-core run was not repeated with them. The eight rows of
``dv/mutants/slow.tsv`` run in ``make mutants-slow``, not in CI: M067 and
M110, the only small-build rows, each need a schema build of their own, and
M208, M412, M055, M134, M121 and M039 survive their tests and need proofs of
over 100 processor seconds. On the loaded machine M067 and M110 were killed
(372 processor seconds), five of the proofs passed, and the M208 proof
reached the 1,200 s wall-clock limit of its script, so ``make
mutants-slow`` fails there. Run alone (``dv/mutants/run.sh M208``) on b4c279c
with the machine nearly idle, M208 was proved equivalent in 320 s. The design notes (Continuous integration) give
the details. The macro tiles have no mutant rows.

The M208 proof on the full ``emb_opt`` took 602 processor seconds and 912 s
of wall time on the loaded machine, against the 1,200 s wall-clock limit
of ``dv/mutants/proof/prove.sh``, so a slower or busier machine may stop it
before it closes, and the row then fails ``make mutants``.

CI runs ``make test-macros-short`` on the large build only. Every array
that the small build takes from macros is taken from macros on the large
build too, but the small build's tilings run with the macro models only
outside CI. Arrays of 4,096 bits or less stay in flops with the macros too,
so a unit that relies on their read hold would not be shown by it or by
``make test-macros``.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds 260 deliberate one-line
faults, and ``make mutants`` runs all of them in CI from a mutant schema.
One copy of the RTL under ``build/`` holds every fault behind a run-time
select (``+EMB_MUTANT=N``), each testbench is built from it once, and each
row is a run of that build. ``rtl/`` itself never holds a fault. The target
prints a line per row and the counts of killed, proved, surviving, waived
and known rows, and fails on any other survivor.

The latest result of every row gives 220 killed, 38 proved equivalent and
M060 and M425 waived, with no survivor. M020 is killed by
``fwd_page_cross`` and M182 by ``regs`` in the mutant lane of a clean-clone
``.ci/run`` of 3a35b4a. Most rows ran on the RTL of eb9c840 (that of
fcaa27e), the 29 rows of the ``emb_bwd`` files again on 568e678, which
built the combining store in banks, and the 38 rows of the slice's files on
6933cb8, which registered the slice's unit boundaries. The mutant lane of
the clean-clone CI run of 3a35b4a (RTL of 19f6fb0) ran the whole table and
gave the same verdicts. On the release RTL b4c279c the mutant lanes of the
clean-clone ``.ci/run`` of 819438b and of f89a22d each ran the 252 rows of
``make mutants`` (218 killed, 32 proved equivalent, M060 and M425 waived),
and ``make mutants-slow`` beside the first killed M067 and M110 and proved
five of its six proof rows. The sixth, M208, reached the proof's time limit
there and was proved alone with ``dv/mutants/run.sh M208``. That gives the
same 220 killed and 38 proved on b4c279c. The design notes (Mutants) give
which run each result comes from, the counts per unit, the tests added for
some rows, the proofs and the sizes they hold at, the waivers and the run
times.

Thirty-one rows have left the table, eighteen whose lines were rewritten
and thirteen that do not build. The last six (M089, M107, M108, M112, M120
and M197) left with the registered slice boundaries, all with results, and
M430 to M433 were drawn in their files. Five of the first had never run,
and their faults are back as M420 to M424 on the lines that now do the same
job. On the RTL of eb9c840 all five are killed, M424 by the job table
testbench and M420 to M423 by the top-level tests of their units. M185,
also never run, is the same fault as M415, and the other six were killed
before they left. The twelve that do not build, and six faults dropped
before their draws were committed (M183, M184, M190, M201, M213 and M216),
still fail the build checks of ``dv/mutants/run.sh`` on that RTL. The
thirteenth, M429 (the bank loop of ``emb_bwd_cam`` run one past its end),
was drawn on 568e678 and rejected by slang there.

Waivers and proof sizes
~~~~~~~~~~~~~~~~~~~~~~~

M060 (``emb_bwd_drain``, one read credit fewer for the drain's row
information) is waived by argument, one of the two waivers of the table,
and it is not proved. It delays only reads of an internal RAM, and the
miter gives both copies the same read data in the same cycle, so it cannot
compare them. With the fault every ``bwd_tb`` test ends in the same cycle
as without it. M039, the other waiver before, is now proved.

M425 (``emb_bwd_store``, the reset value of a bank's read enable set
instead of clear) survives ``make test-unit-bwd`` and is the second and
last waiver, argued and not proved. It reads word 0 of every bank once
after reset, and no reader takes that word. Every ``bwd_tb`` test ends in
the same cycle as without it, but the proof flow compares the RAM requests
of both copies and cannot show it equivalent.

``a_slot_read_ahead``, an assertion of the optimizer's bound checker,
kills M264 in ``make test-unit-opt`` (the row names the large build). The
top-level tests bind the same checker and pass with it, but M264 was not
run against them.

The row cache mutants M033, M035 and M038 are proved equivalent on the
small build with 4 MSHRs and 4 merge entries instead of 64, and M055 with a
segment capacity of 128 rows instead of 512, so these proofs do not cover
the full size. Where a proof compares an output only while its valid is
high (M015, M023, M047, M061, M210, M219, M222), or ``dlv_data`` only for
ROW items (M120), that its reader does the same was read in the RTL, not
proved. The same holds for M134, whose epoch tree is compared from the
fourth cycle after reset because no register read reaches ``emb_tdt``
before the initialization sweep ends, and M135, whose BF16 NaNs are
compared only as NaNs because every reader of the conversion gives the
canonical NaN for any NaN. The M239 proof assumes that a record's write
response comes only while its write is outstanding, which AXI4 requires of
the memory. The M127 and M129 proofs compare the reorder buffer's row flags
only for rows allocated since reset, and that ``emb_rob`` uses them only
for such rows was read in the RTL, not proved. M179 is proved for an
arbiter of four requesters, as in ``emb_crd_arb``, while its other
instances have 4 to 16, and M167 for 8 IDs, as in its instances, but with
2 context bits instead of theirs.

Formal proofs
-------------

``make formal`` bounds the reorder buffer proof to 6 cycles after reset, so
it cannot reach a pointer wrap. The reorder buffer is proved for all time
only at reduced sizes (16 beats, 2 rows), by the depth 1 k-induction
``rob_kind`` of ``make formal-release``, which passed with bitwuzla in 140 s
on the RTL of b4c279c (``make formal-release FORMAL_JOBS=1``). With the RTL
and wrapper before 6933cb8 that step did not finish in 900 s with yices,
1,200 s with bitwuzla or 3,000 s with abc pdr. The bounded run
``rob_small`` at the reduced sizes reaches 10 cycles. The hazard table is
proved by induction with at most 4 live entries in ``make formal`` and 6 in
``make formal-release``. With 8 or with no limit it did not finish in
2,400 s. ``emb_rd`` is proved on a port without control reads, and
``emb_tdt`` with 4 tags and 2 tables, assuming that dispatch stamps the
current version, which a bound checker asserts in simulation. The hazard
table proof assumes one completion per started entry, and the bound checker
of ``emb_opt`` asserts in simulation that every completion names a live
entry that is neither done nor leaving. That assertion has not been shown
to fire on a planted fault.

On the RTL of 6933cb8 the release proof ``rob_kind`` (``make
formal-release``), whose row then used yices, did not finish within its
2,400 s at a machine load of about 28, so it is undecided. The proofs ``rd`` and ``rob`` of ``make
formal`` and ``rob_small`` pass on that RTL.

At the sizes of ``make formal`` (the ``rob`` row: 32 beats, 4 rows, pieces
of up to 4 beats, rows of up to 15 beats) we ran the depth 1 k-induction of
the same wrapper with bitwuzla once on the RTL of b4c279c. The row was a
copy of ``rob`` with mode ``kind:bitwuzla``, depth 1 and no cover task, run
alone through ``dv/formal/run_formal.py -j 1 --timeout 6000``. The base
case passed within a second. The step was still open when the 6,000 s
limit stopped it, so the proof is undecided at these sizes and no
counterexample was found. The load average was 4 to 18 on 8 cores during
the run. The earlier step at these sizes, open after 2,100 s, also used
bitwuzla (design notes, Formal proofs). No invariant was added, and the
release set has no row at these sizes.

The Murphi models of ``make model`` run at small sizes (one slice in the
life-cycle model, one set of two ways in the pipeline model). The design
notes (Models) list what each leaves out.

Coverage
--------

``doc/coverage_report.txt`` gives both builds on the RTL of b4c279c, with
line, branch and toggle points, over the unit testbenches and 71 top-level
runs per build (the seeds of ``dv/tests/tests.list`` before
``rc_cancel_merge``, the nine tests where requests meet and
``cov_offs_cut`` joined it, which now holds 100 runs per build). Every
unit has 96.8% of its line points and 93.5% of its branch points or more on
the large build and 97.1% and 93.5% on the small one (``emb_red`` lowest in
lines), and both builds hit 263 of 263 functional bins. Toggle points, which have no
target, are 94.1% of 295,978 on the large build (``emb_csr`` lowest at
75.6%) and 96.5% of 301,876 on the small one (``emb_tdt`` lowest at 87.6%).
The only top-level failures were the listed ``bwd_b2_slow_fill`` and
``bwd_fwd_barrier``.

Five line points have a written reason in ``dv/coverage_reasons.txt``
instead of a test. Four are defensive or cannot be reached with one build's
parameters. The fifth, the cut arm of the offset reader's idle state in
``emb_idx_offs`` (a job whose bags are cut before the reader reaches it),
can be reached. In that run ``corners`` reached it on the small build, and
no test reached it on the large build. ``cov_offs_cut`` was added after the
run to aim at it. Each of its two rounds holds the offsets of one job for
3,000 to 3,500 cycles, aborts the ring once three later jobs are
dispatched, and counts the cycles in which the reader's idle state meets a
cut job with bags. Every round counted one or two such cycles on both
builds at seeds 1 to 3 (``dv/run_tests.py``). A coverage build of the
large build that ran this test alone (``dv/coverage.py --build large
--only cov_offs_cut``) counts the arm 3 times at seed 1, as the test's own
count does. The full ``make coverage`` has not been rerun with the test.

The steps of ``make coverage`` were run one at a time on the loaded
machine: the large coverage build took 12 minutes (2.0 GB), the small one 5
minutes, the unit testbenches of both builds 66 minutes, the large build's
top-level runs 72 minutes and the small build's 12 minutes. ``make
coverage`` is not in CI.

Synthesis
---------

Synthesis and timing come from ``make synth`` (ASAP7 flow synthesis,
OpenSTA at 2,500 ps at the slow corner, no wires and no buffering of nets
yet). Both builds are synthesized unit by unit and their port slices whole.
The small build is not synthesized as one design, because a run of the
whole design never finished, and its unit and slice runs take its place. A
flat run maps the whole unit in one ABC call. A hierarchical run
(``SYNTH_HIER`` in ``syn/synth.mk``) keeps the unit's modules and maps each
one alone, which we use for the units whose flat mapping did not finish in
over an hour. ``syn/report.py`` fails unless every run it is given is on
one RTL commit.

Release RTL
~~~~~~~~~~~

The README tables began as the 30 runs of ``make synth-<build>/<unit>`` on
b4c279c, made in a clone of 6f46d6a over two working days, two at a time at
most and the runs over 400,000 cells one at a time (``syn/synth.mk`` holds a
lock for them). Every run met, and ``syn/report.py`` passed on the 30
together, but those run folders were not kept. The runs that are kept were
made again on 2bb9f56, whose RTL differs from b4c279c in one comment of
``emb_rd.v``: the fifteen runs of the small build and nine of the large
build, every large unit but ``emb_red``, ``emb_opt``, ``emb_bwd`` and the
port slice (the large ``emb_red`` run did not finish, and its log ends in
ABC). Each of the 24 gives the cells, macros, slack and worst path that the
README gave for b4c279c, and ``syn/report.py`` passes on the 24 together.
The large ``emb_red``, ``emb_opt``, ``emb_bwd`` and port slice figures and
the run times below were recorded with the b4c279c runs, and no kept report
shows them. Flat runs of the control units took seconds to seven minutes and
at most 1.9 GB. The large port slice took 1 h 53 min and 3.9 GB in synthesis
on a machine at a load of 12 to 27, 80% of it in ABC, which maps each of the
slice's 32 multipliers and 32 converters of the reducer as a module of its
own. On a quieter machine the other large runs took 22 to 34 minutes
(``emb_red`` 31 min and 3.5 GB, ``emb_opt`` 22 min, ``emb_bwd`` 34 min and
4.7 GB), and the small ones 17 to 24 minutes (``emb_opt`` 17 min,
``emb_bwd`` 19 min, the port slice 24 min and 4.3 GB). The small ``emb_opt``
was held stopped for five minutes of its run to leave memory to a layout.

Against the runs on earlier RTL, the large ``emb_out`` went from 51.0 to
802.8 ps with its registered RAM inputs (b4c279c), the large ``emb_idx``
from 52.5 to 187.2 ps and the large ``emb_opt`` from 289.1 to 331.3 ps
(b4c279c). With the write invalidation of 0bdc70b, ``emb_out`` has 200.9 ps
on the large build and 167.1 ps on the small one, both from the read pointer
of its output buffer to ``buf_rd_armed_q`` (``make synth-large/emb_out`` and
``make synth-small/emb_out``). The large ``emb_rd`` has 542.6 ps against
932.3 ps before, on a path from the ``rob_free_beats`` input through the
allocation decision to the ``fnc_next_addr`` output. It crosses the unit in
one cycle, as the design notes (Interfaces inside the port slice) say, and
in this run it takes the 500 ps budgets of both ports. The large slice keeps
104.5 ps in the reducer's finish stage, as on 6933cb8 (104.8 ps on 0bdc70b,
``make synth-large/emb_slice``), and the small slice
has 204.3 ps (212.6 ps on 6933cb8) on a path from the reorder buffer's head
queue into ``emb_rd``'s row counts. The small slice of 73530be, whose slice
files are those of 0bdc70b, has 231.7 ps on the same kind of path. The large
``emb_bwd`` gives 668,205 cells and 37.8 ps, the figures of 34e1581, whose
``emb_bwd`` files the release RTL took over. The small ``emb_opt`` and
``emb_bwd``, never synthesized before, meet with 394.9 and 359.3 ps.

The allocation decision of ``emb_rd`` still reaches the row tracker, the
row cache and the fence compare in the cycle it is made. On the large
slice's netlist of b4c279c we timed every path through those interfaces
with OpenSTA (``report_checks -through`` the pins named, same libraries
and SDC as ``make synth``):

.. list-table::
   :header-rows: 1

   * - Through
     - Worst slack (ps)
     - Start, end
   * - ``u_rd/alc_*`` (99 pins)
     - 718.2
     - ``bwd_read_limit[9]`` input, ``u_rob/u_track/g_row[21].done_q``
   * - ``u_rd/lkp_*`` (70 pins)
     - 423.4
     - ``bwd_read_limit[9]`` input, ``u_rc/c_qidx_q[0]``
   * - ``u_fence/fnc_next_addr`` (48 pins)
     - 745.7
     - ``bwd_read_limit[9]`` input, ``u_fence/fnc_stall``
   * - ``u_fence/fnc_stall``
     - 804.6
     - ``u_fence/fnc_stall``, ``u_rc/c_qidx_q[0]``
   * - ``u_rc/lkp_ready``
     - 1,364.3
     - ``u_rc/lkp_ready``, ``u_fence/fnc_stall``

The worst of them start at the ``bwd_read_limit`` input with its 500 ps
budget. Each row is the worst over all start points, so the paths that
start at flops inside the slice have at least that much slack. The large
slice netlist of b4c279c was not kept, so these figures are those recorded
at the time.

``make sta-paths-small/emb_slice`` times the same pin lists
(``syn/slice_paths.txt``) on the small slice of 73530be, whose slice files
are those of 0bdc70b, in 1 min 4 s and 4.0 GB:

.. list-table::
   :header-rows: 1

   * - Through
     - Worst slack (ps)
     - Arrival (ps)
     - Start, end
   * - ``u_rd/alc_*`` (99 pins)
     - 523.3
     - 1,939.9
     - ``bwd_read_limit[7]`` input, ``u_rob/u_track/g_row[213].done_q``
   * - ``u_rd/lkp_*`` (68 pins)
     - 286.8
     - 2,178.5
     - ``bwd_read_limit[7]`` input, ``u_rc/c_qidx_q[1]``
   * - ``u_fence/fnc_next_addr`` (48 pins)
     - 332.5
     - 2,153.1
     - ``bwd_read_limit[7]`` input, ``u_fence/fnc_stall``
   * - ``u_fence/fnc_stall``
     - 824.9
     - 1,640.4
     - ``u_fence/fnc_stall``, ``u_rc/c_qidx_q[1]``
   * - ``u_rc/lkp_ready``
     - 1,141.6
     - 1,343.9
     - ``u_rc/lkp_ready``, ``u_fence/fnc_stall``

The small slice has less slack on these paths than the large one had, from
the same start point. In the assembled design ``bwd_read_limit`` comes from
a flop of ``emb_csr`` instead of the 500 ps budget.

Earlier RTL
~~~~~~~~~~~

Before the release RTL, the units were synthesized on eight commits, and
the small build had only six runs. The port slice was a miss of 234.5 ps
(RTL of 6d6c6d9, whose slice RTL is that of fcaa27e) and of 44.1 ps in a
second attempt (570bdc6), on paths that ran from the row cache's lookup
through ``emb_rd`` into the row tracker and from ``emb_rd``'s intake
through the row fence into the MSHR match. With the unit boundaries
registered (RTL of 6933cb8) the large slice met with 104.5 ps and the small
one with 212.6 ps (``make synth-large/emb_slice``, ``make
synth-small/emb_slice``). ``emb_bwd`` missed by 279.5 ps on its store read
address before that address was registered. The run folders of these
commits were not kept. The design notes (Synthesis and
timing) give the constraints and the earlier figures.

Most worst paths of the flat runs start at input ports and use the 500 ps
port budget of ``syn/emb.sdc``. Small ``emb_cq`` has more cells than the
large one because arrays that are macros in the large build stay in flops
below 4,096 bits.

RTL of 4d79b1c
~~~~~~~~~~~~~~

The RTL changed in ``emb_rd``, ``emb_rc``, ``emb_fence``, ``emb_inv``,
``emb_opt``, ``emb_opt_addr``, ``emb_slice`` and ``emb_top`` on 27f25f5,
and in ``emb_rc``, ``emb_opt_addr``, ``emb_red_fin`` and ``emb_fp32_mul``
on 4d79b1c. ``emb_fp32_mul`` is in ``emb_bwd``, ``emb_opt`` and the port
slice. We ran, two syntheses at a time on one machine beside simulations,
the port slice, ``emb_bwd``, ``emb_opt``, ``emb_rc``, ``emb_red`` and the glue
of both builds on 4d79b1c, and ``emb_crd_arb``, ``emb_csr``, ``emb_tdt``,
``emb_cq``, ``emb_bxp``, ``emb_idx`` and ``emb_out`` of both builds on
27f25f5, whose files for those units are the same. Those seven gave the
cells and slack of their earlier runs. The large port slice took 56 min and
4.3 GB in synthesis, the small one 37 min, the large ``emb_bwd`` 26 min and
``emb_opt`` 16 min.

The large slice of 27f25f5 missed by 50.1 ps on the path from
``u_red/u_fin/f1_scaled`` through the mean scale mux into the first stage
of a lane multiplier, a path that met with 104.8 ps on 0bdc70b with the
same ``emb_red``. We synthesized ``emb_red_fin`` alone on 27f25f5
(``SYNTH_UNITS=emb_red_fin SYNTH_HIER=large/emb_red_fin``, 207,748 cells).
It meets there with 199.4 ps, and its worst path shows the cause. Each of
the 128 multipliers is a module of its own in the netlist, so the mux
output of each scale bit drives 193 pins (111.2 fF) of them on a net that
synthesis does not buffer. ABC sizes the mux gate without that load, here
a NAND2x1, whose output takes 735.4 ps with a slew of 1,583.9 ps, and the
multiplier's first stage adds about 1,200 ps. The slack of the path thus
rests on one gate choice and the slew it gives, which is how the same RTL
gave 104.8 ps in one slice run and -50.1 ps in the next. We did not have
the netlist of the failing run to compare. On 4d79b1c each multiplier
registers the scale itself (``B_REG``), taken from the mux at issue, so the
net ends at one flop per lane. ``emb_red_fin`` alone then meets with
738.1 ps (worst path from its ``acc_data`` input), the large slice with
15.5 ps and its ``u_red`` group with 308.5 ps. ``emb_bwd`` has the same
shape in ``u_comb/scale_s1`` and meets with 114.1 ps on 4d79b1c (37.8 ps
on 0bdc70b).

The large slice's worst path is now the fence's compare from the
``sreq_addr`` input, which carries its 500 ps budget, through the row's
last byte that ``emb_rd`` adds on intake (``fnc_next_last``) into
``fnc_stall``. ``make sta-paths-<build>/emb_slice`` on 4d79b1c:

.. list-table::
   :header-rows: 1

   * - Through
     - Large, slack (ps)
     - Small, slack (ps)
   * - ``alc_*``
     - 654.8
     - 593.3
   * - ``lkp_*``
     - 359.3
     - 253.9
   * - ``fnc_next_addr``
     - 245.6
     - 246.0
   * - ``fnc_next_last``
     - 15.5
     - 222.0
   * - ``fnc_stall``
     - 782.4
     - 695.9
   * - ``lkp_ready``
     - 1,004.5
     - 1,076.7

The assembled designs on 4d79b1c:

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Worst slack (ps)
     - OpenSTA
   * - ``make sta-top-small``, whole netlist
     - 1,735,165
     - 167.1 inside ``emb_out``, 242.2 across units (``emb_bxp`` through
       ``emb_bwd`` and back)
     - 6 min 12 s, 11.3 GB
   * - ``make sta-top-model-small``
     - 500,671
     - 167.1, 257.0 at a slice model pin (``bwd_busy[25]``)
     - 2 min 39 s, 3.5 GB, 12 min in all
   * - ``make sta-top-model-large``
     - 670,230
     - 178.4 at the ``bwd_busy[33]`` pin of every slice model, from
       ``commit_pending`` of ``emb_tdt`` through ``emb_cq`` and
       ``emb_tdt``, against the 10 ps margin
     - 3 min 38 s, 4.7 GB, 22 min in all

``make sta-top-compare-small`` passes: at every unit pin the model run's
slack lies from 52.3 ps below the full run's (``wfn_set_last[15]`` of
``emb_opt``) to 2.1 ps above it. The large slice model was not checked
against an exact slice on 4d79b1c. The largest model input slew of the
large run is 491.9 ps (``ver_dead[165]``), under the 560 ps the models are
written for. In the large run the paths from ``emb_idx`` into the slice
models through ``sreq_addr`` meet with 298.3 ps or more. The named paths:
``desc_rd_table`` 462.2 ps (large) and 627.9 ps (small), ``rd_tag_busy``
1,716.1 and 1,864.2 ps, output word handshake 1,566.2 and 1,913.8 ps, on
the large build through the slice models and on the small build in the
whole netlist.

Assembled small build
~~~~~~~~~~~~~~~~~~~~~

``make sta-top-small`` timed the assembled small build on the RTL of
0bdc70b. It linked the glue run (``make synth-small/emb_top``, with
``emb_inv`` inside the glue) and the ten unit runs that ``emb_top``
instantiates. ``emb_out`` and the glue were synthesized on 0bdc70b, the
port slice on 73530be, and the other eight units on 2bb9f56, whose files
for those units equal those of 0bdc70b (``syn/top_prepare.py`` checks
this). The design has 1,651,647 cells and meets:

.. list-table::
   :header-rows: 1

   * - Result
     - Value
   * - worst slack
     - 167.1 ps, inside ``emb_out`` (its own worst path in the README
       table)
   * - worst path that crosses a unit boundary
     - 242.2 ps, ``u_bxp/cur`` through ``btk_tag`` into ``emb_bwd``, whose
       ``btk_ready`` returns to ``u_bxp/u_walk.bag_closed``
   * - failing endpoints, TNS
     - 0, 0.0 ps
   * - OpenSTA
     - 4 min 23 s, 10.8 GB peak

The worst path through the boundary of each unit, from ``boundaries.txt``
(A, B, C: launched in A, through B, captured in C):

.. list-table::
   :header-rows: 1

   * - Unit
     - Into the unit (ps)
     - Out of the unit (ps)
   * - ``emb_bxp``, ``emb_bwd``
     - 242.2, ``emb_bxp``, ``emb_bwd``, ``emb_bxp``
     - 242.2, the same path
   * - ``emb_cq``, ``emb_tdt``
     - 244.0, ``emb_csr`` (``rb_addr[3]``), ``emb_cq`` and ``emb_tdt``,
       port slice (``u_rc/u_mshr``)
     - 244.0, the same path
   * - ``emb_csr``
     - 1,149.5, ``emb_bxp`` into the error log
     - 244.0, the same path as ``emb_cq``
   * - port slice
     - 244.0, the same path as ``emb_cq``
     - 803.9, port slice (``u_rd/r0_id[3]``), ``emb_crd_arb``, ``emb_cq``
       (``u_fetch.fch_ptr_q``)
   * - ``emb_crd_arb``
     - 803.9, the same path as the slice's
     - 803.9, the same path
   * - ``emb_idx``
     - 480.7, ``emb_idx``, ``emb_out``, ``emb_idx`` (``u_bag.bo_bag``)
     - 308.1, ``emb_idx`` (``ex_ctx[0]``) into ``emb_out``
       (``res_seq_q``)
   * - ``emb_out``
     - 308.1, the same path as ``emb_idx``'s
     - 480.7, the same path as ``emb_idx``'s
   * - ``emb_opt``
     - 1,236.9, ``emb_cq``, ``emb_opt``, ``emb_bwd``
     - 690.8, ``emb_opt`` (``u_haz/hdr_tag_q[0]``) into ``emb_bwd``'s
       chunk FIFO

The paths that cross two units and leave the slice are the lines of
``syn/top_paths.txt``, which both assembled targets time with
``report_checks -through`` the pins named, one ``-through`` per pin list
(``through.txt``). The figures below are from ``make sta-top-model-small
STA_TOP_EXACT='g_slice[0].u_slice'`` on 0bdc70b, which keeps the interface
logic of the slice exact instead of its model. That run gave 746,717 cells,
3 min 32 s and 5.2 GB in OpenSTA after 9 min 35 s of preparation, met with
167.1 ps, and ``make sta-top-compare-small`` found every unit pin equal to
the full run above.

.. list-table::
   :header-rows: 1

   * - Through
     - Slack (ps)
     - Arrival (ps)
     - Start, end
   * - ``desc_rd_table`` of ``emb_cq``
     - 627.9
     - 1,863.7
     - ``u_ctl.u_csr/rb_addr[3]``, ``u_ctl.u_tdt/u_desc_ram.rd_data[100]``
   * - the ``sreq_*`` inputs of the slice, then its ``rd_tag_busy``
     - 1,844.4
     - 642.7
     - ``u_idx/u_row.o_ctx[0]``, ``u_ctl.u_cq/u_job.job_active_q[9]``
   * - ``ow_valid`` of the slice, then ``ow_ready``
     - 1,913.8
     - 575.1
     - ``u_red/u_fin/u_word_queue/level[2]`` of the slice, the same queue's
       ``level[3]``

Interface models
~~~~~~~~~~~~~~~~

We checked ``make sta-top-model-<build>`` (design notes, Interface logic and
timing models) against the full run of the same netlists, pin by pin with
``syn/top_compare.py``, on the small build of 2bb9f56. The full run has
16,391 unit pins, 14,303 of them with a path. The folders of the runs in
this table were not kept, and the figures are those recorded at the time.
The full run of 2bb9f56 that is kept gave the same 1,632,512 cells in 4 min
4 s and 10.7 GB, beside two syntheses.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - OpenSTA
     - Against the full run
   * - full (``make sta-top-small``)
     - 1,632,512
     - 4 min 35 s, 11.2 GB
     - the same
   * - interface logic alone (``STA_TOP_MODELS=``)
     - 730,165
     - 2 min 54 s, 5.3 GB
     - every pin equal, every boundary path and route the same
   * - slice model at 0 ps input slew
     - 488,084
     - 1 min 53 s, 3.6 GB
     - up to 33.6 ps optimistic
   * - slice model at 80 ps
     - 488,084
     - about 2 min
     - up to 11.1 ps optimistic
   * - slice model at 160 ps (the setting)
     - 488,084
     - about 2 min
     - from 47.0 ps pessimistic to 2.1 ps optimistic (``odl_valid``)

A model holds one value per arc at its input slew, and the slice inputs
see slews of up to 147.6 ps (``cq_cancel[4]``), so a model written at a
smaller slew is optimistic. At 160 ps every input is below the model's
slew, and the 2.1 ps left come from the load tables of the outputs. We set
``STA_TOP_MARGIN`` to 10 ps, about five times that, for the other loads of
the large slice. The margin has not been checked on the large build, where
the run with ``STA_TOP_EXACT='g_slice[0].u_slice'`` would compare the exact
slice 0 with its model. Writing the slice model took 3.5 to 5 minutes and
4.0 GB.

On the RTL of 0bdc70b, ``make sta-top-model-small`` meets with 500,189
cells in 1 min 48 s and 3.5 GB after 5 min 42 s of preparation (3.9 GB
peak), and ``make sta-top-compare-small`` passes. The slice pins lie from 52.2 ps
pessimistic to 2.1 ps optimistic against the full run, and the largest
model input slew is 155.8 ps, close to the 160 ps of the model.

Assembled large build
~~~~~~~~~~~~~~~~~~~~~

``make sta-top-model-large`` timed the assembled large build on the RTL of
0bdc70b. It linked the glue run (``make synth-large/emb_top``) and the ten
unit runs. The port slice, ``emb_bwd``, ``emb_opt``, ``emb_out`` and the
glue were synthesized on 0bdc70b, and the other six units on 2bb9f56, whose
files for those units equal those of 0bdc70b. Every unit is cut to its
interface logic and the four slices are timing models of the slice netlist.
The full run (``make sta-top-large``) was not made, because by the small
build's figures it needs about 38 GB and the machine has 24 GB.

The design meets:

.. list-table::
   :header-rows: 1

   * - Result
     - Value
   * - worst slack
     - 187.2 ps, inside ``emb_idx`` (its own worst path in the README table)
   * - worst path that crosses a unit boundary
     - 199.8 ps, ``u_idx/ex_ctx[0]`` through ``emb_out`` back into
       ``u_idx/u_bag/steer_slice[1]``
   * - worst path into a slice model
     - 202.3 ps, ``commit_pending`` of ``emb_tdt`` through ``emb_cq`` into
       ``bwd_busy[65]`` of every slice, against the 10 ps margin
   * - failing endpoints, TNS
     - 0, 0.0 ps
   * - cells, OpenSTA
     - 669,715, 3 min 16 s and 4.6 GB after 13 min 30 s of preparation
       (6.6 GB)

The models are written for an input slew of 560 ps. A first run with the
160 ps of the small build gave the same worst figures but failed its slew
check: 968 of the 6,644 model inputs see more than 160 ps, up to 525.4 ps
at ``ver_dead[65]``. These are the broadcasts into the four slices
(``ver_dead``, ``bwd_busy``, ``inv_addr``, ``wfn_set_addr``,
``cq_cancel``), which synthesis leaves unbuffered. A model written at
560 ps is pessimistic for every input below it, and the run still meets.

We checked the model against the exact interface logic of one slice with
``make sta-top-model-large STA_TOP_EXACT='g_slice[0].u_slice'``, which
keeps slice 0 exact beside the models of the other three (1,006,879 cells,
9 min 3 s and 6.9 GB in OpenSTA after 27 min of preparation at 9.4 GB
peak). It meets with the same 187.2 ps. Over the 3,563 pins of slice 0 with
a path in both runs, the model's slack lies from 159.7 ps below the exact
one (``sreq_valid``) to 2.1 ps above it (``odl_valid``), inside the 10 ps
margin, and ``make sta-top-compare-large STA_TOP_REFERENCE=<folder of the
run with slice 0 exact>`` passes on the two runs. Only slice 0 was checked,
and its paths through port 0's control reads differ from those of the
other slices.

The paths of ``syn/top_paths.txt`` in the same run:

.. list-table::
   :header-rows: 1

   * - Through
     - Slack (ps)
     - Arrival (ps)
     - Timed on
     - Start, end
   * - ``desc_rd_table`` of ``emb_cq``
     - 462.2
     - 1,987.8
     - netlist
     - ``u_ctl.u_csr/init_count_q[4]``, the read address of the
       descriptor RAM of ``emb_tdt``
   * - the ``sreq_*`` inputs of a slice, then its ``rd_tag_busy``
     - 1,733.2
     - 753.0
     - model
     - ``u_idx/u_row/g_slice[3].o_ctx_q[1]``,
       ``u_ctl.u_cq/u_job.job_active_q[1]``
   * - ``ow_valid`` of a slice, then ``ow_ready``
     - 1,566.2
     - 618.1
     - model
     - ``ow_valid`` of slice 0 through the arbiter of ``emb_out`` into
       ``ow_ready`` of slice 1

Paths that cross two units
~~~~~~~~~~~~~~~~~~~~~~~~~~

The allocation decision of ``emb_rd`` still takes flops of ``emb_rob``,
``emb_rc`` and ``emb_fence`` and drives ``emb_rob``, ``emb_rc`` and the
fence's compare in the same cycle, so those paths cross two unit
boundaries, and so do the handshake term of ``rd_tag_busy`` (from
``emb_idx`` through ``emb_rd`` into ``emb_cq``) and the output word
handshake (from ``emb_red`` through ``emb_out`` and back). The design notes
(Interfaces inside the port slice) list them. The paths inside the slice
meet on the small slice of 73530be with 286.8 ps or more (``make
sta-paths-small/emb_slice``, Release RTL above), and on the large slice of
0bdc70b with 377.4 ps or more (``make sta-paths-large/emb_slice``: 680.4 ps
through ``alc_*``, 377.4 ps through ``lkp_*``, 633.6 ps through
``fnc_next_addr``, 794.4 ps through ``fnc_stall`` and 1,339.6 ps through
``lkp_ready``, the first three from the ``bwd_read_limit`` input). The two
handshakes leave the slice. In the assembled small build of 0bdc70b they
meet with 1,844.4 ps (``rd_tag_busy``) and 1,913.8 ps (output word), and
``desc_rd_table`` between ``emb_cq`` and ``emb_tdt`` with 627.9 ps, and in
the assembled large build with 1,733.2, 1,566.2 and 462.2 ps (Assembled
small build and Assembled large build, above). Whether any of them meets after placement
is not known, because the slice has no layout.

The wrapper inputs that still come from logic in the port slice
(``emb_rc_data``, ``emb_rob_store``, ``emb_red``'s read) would each add a
cycle to the cache-hit latency of 48 cycles if registered, and those of the
control-plane units (``emb_cq``, ``emb_tdt``, ``emb_csr``, ``emb_bxp``)
were not changed (design notes, Registered RAM inputs).

Layout
------

Layout comes from ``make pnr`` (OpenROAD flow on ASAP7 through detailed
routing at 2,500 ps, then setup and hold at each corner from the routed
parasitics). Each unit of the large build is laid out alone, one at a time
with three threads (two for the second ``emb_cq`` run). Cells are counted
after layout without fill, decap and tap cells, and utilization is cell and
macro area over the core area. The cells of ``emb_tdt`` in the README table
are those of the flow's own synthesis, those of ``emb_rd`` come from the
flow's synthesis on eb9c840, and those of ``emb_bxp`` from the synthesis
table.

The run folders of the layouts below were not kept, so their figures are
those recorded when each run was made.

``emb_csr`` was laid out again on the release RTL (b4c279c, in a clone at
6f46d6a) with the current port constraint, which times a port against the
unit's own clock tree at each corner apart. It has 921.4 ps of setup at WC
and 1,228.5 ps at BC, 11.7 ps of hold at BC and 54.8 ps at WC, 0 unrouted
nets and no DRC violation, and ``syn/pnr_report.py`` passes it. Its worst
hold path runs from ``u_log.acc_tag[1]`` to a write data pin of the error
log macro. The run took 19 minutes and 3.3 GB beside two syntheses. The
earlier layout on c6a3930, under the first form of the port clock, gave
860.7 ps of setup at WC and 12.2 ps of hold at BC. Its detailed routing
(6,885 cells) took 54 minutes on the shared machine, where the router
averaged 1.3 of its three threads.
The report script does not check slew, capacitance, fanout or antenna
results. For that earlier ``emb_csr`` layout the flow's final report lists
no slew, capacitance or fanout violator and the router's antenna check
found none, which we read in the flow's reports. The same holds for the
new layout (``6_finish.rpt`` gives no slew, fanout, capacitance, setup or
hold violator, and the route log finds no antenna violation).

The first attempt at ``emb_tdt`` was stopped in the timing repair after
global routing. The second attempt ran with the current constraint and was
stopped in its first detailed-routing iteration (10% done) 1 h 45 min
after the start, to free the machine, so it has no DRC or slack after
routing. A third run on 02051f8 (``make pnr-emb_tdt``, RTL of ``emb_tdt``
unchanged since eb9c840) reached detailed routing after 29 minutes and was
killed by the kernel for lack of memory 64 minutes later, in the first
optimization iteration (half done, 7,795 violations left), when the router
held 15.0 GB and other builds shared the machine. So ``emb_tdt`` needs more
than 15 GB to route and must run with the machine otherwise nearly idle.
Its repairs after clock tree synthesis and after global routing found no
hold or setup violation, where the first attempt inserted 897 hold buffers.

``emb_cq`` was first started with the earlier constraint, and its repair
after clock tree synthesis inserted 9,241 hold buffers (7.2% more area),
which took it to 64,334 cells. Global routing then failed with a total
overflow of 56 after its 30 extra iterations, 1 h 37 min after the start.

The second attempt ran on the release RTL (b4c279c, in a clone at 13cb482)
with the current constraint and a core of 30% utilization in place of 40%
(``syn/pnr_config.mk``), because the first failed in congestion around its
17 register-file macros. The repair after clock tree synthesis inserted
2,976 hold buffers, global routing passed after extra iterations in 11
minutes, and detailed routing ended with no violation after 1 h 28 min,
at a peak of 20.8 GB with two threads. The layout has 58,392 cells and all
17 macros placed, 0 unrouted nets and no DRC or antenna violation. Setup
meets with 32.7 ps at WC (on the combinational path from ``rb_addr`` to
``desc_rd_table``) and 733.8 ps at BC, and hold meets at WC with 0.8 ps but
misses at BC by 36.2 ps (TNS -17,083.4 ps) on paths from the ``epoch_slot``
and ``epoch`` inputs into the job table's flops (``u_job.job_eslot_q`` and
``u_job.job_epoch_q``). The repair after global routing found no hold
violation, so the miss shows only with the routed parasitics and the timing
of each corner apart in ``syn/pnr_sta.tcl``, and we have not found why.
``syn/pnr_report.py`` fails the run on that hold slack. The
whole run took 2 h 19 min. It is the second attempt, so ``emb_cq`` stays a
miss with these figures. A hold repair at BC after routing would be the next
step.

``emb_rd`` (64,856 cells synthesized on b4c279c) was started once on
eb9c840 and stopped in the flow's synthesis with the ``emb_tdt`` run, and
``emb_bxp`` (54,924) was not started, so their routing, DRC and slack are
unknown. The pin access of global routing alone took 26 minutes on
``emb_tdt`` and 30 on ``emb_cq`` in the first attempts.

``make pnr`` covers only the units of 60,000 cells or fewer, and the other
units and the port slice have no layout. ``make gls`` simulates the
synthesized netlists (design notes, Gate-level simulation). The netlists
run so far (twelve units and the port slice of the small build, eleven
units of the large one) leave reset from X in Icarus with every control
output known, and ``latency``, ``regs``, ``smoke`` and ``commit`` pass on the small
top with five control units from their netlists, but the whole top has not
run at gate level.

Design points without a test
----------------------------

Row fence and the B2 case
~~~~~~~~~~~~~~~~~~~~~~~~~

``bwd_b2_slow_fill`` and ``bwd_fwd_barrier`` do not reach their B2 case on
either build, and both are listed as known issues. Reading ``emb_rd``,
``emb_opt_addr`` (its row fence) and the fence rule of the design notes
(Optimizer),
we find the case cannot arise. A forward read of the row that passed the
fence before it was set is in the fence's snapshot, and the backward write
waits until it is delivered, while a forward read after the set is held
until the write's response and reads the updated row. So the slow fills
have always returned before the barrier job looks the row up, also with
latencies of 6,000 cycles. This is an argument from the RTL, not a proof.
``bwd_fwd_barrier``'s data checks and its R1 case pass on both builds, and
the merge rule is checked by the row cache unit testbench
(``make test-unit-rc``).

Backward expander
~~~~~~~~~~~~~~~~~

``emb_bxp`` reads only the next backward job ahead, and a third backward
job waits in dispatch.

Bag numbers and flagged indices
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The per-tag bag numbering of ``emb_out`` has never met two jobs whose
reservations interleave, because the forward expander does not interleave
them. ``fwd_cut_write_errors`` runs cut jobs of two rings with failed
writes in flight together and checks every bag number.

The stream buffer stores a flagged index as all ones, so a valid INT64
index of exactly 2^32 - 1 reads back flagged. It is out of range in every
table either way, so the result is the same.

Rules where requests meet
~~~~~~~~~~~~~~~~~~~~~~~~~

We listed 52 rules of the specification where requests meet on one address
or resource and read the top-level tests against each. 37 were covered by
existing tests that reach the case and check the outcome. Nine tests were
added for the rest that the ports and the C model can show
(``rings_stop_order``, ``rings_stop_idle``, ``rings_stop_writes``,
``rings_disable_inflight``, ``rings_fetch_order``, ``rings_shared_cpl``,
``int_causes``, ``errlog_cpl_write`` and ``fwd_mem_bag_order``), and all pass
on both builds at seeds 1 to 3 on b4c279c. For them the C model now reads
each completion record from the written beat, so a record whose write
failed is still checked.

These rules have no targeted test:

* Backward jobs on one row from two rings, because the model applies them
  only in dispatch order and cannot accept either order.
* ``PI`` written more than the ring's size ahead, or moved back. The model
  does not track when each slot is fetched.
* Two jobs writing one output address, because the model checks each job's
  output alone.
* The queue of four completion-record errors filling up, which no sequence
  at the ports was found to back up.
* An ``INT_STATUS`` clear, an ``ERR_POP`` or an ``ERR_OVERFLOW`` write in
  the cycle of the event it meets. The ports do not show that cycle, so
  these need an assertion.

Two sentences of the specification were first written from the RTL, and
both now have tests. ``errlog_cpl_fail_irq`` fails the record writes of
ring 0 (``SLVERR``) and of the build's last ring (``DECERR``), for a command
with the IRQ flag and one without. Only the flagged record sets the ring's
``INT_STATUS`` bit and ``irq``, and the bit is already set when ``CPL_PI``
is read past the record. ``rings_base_refetch`` writes ``CMD_BASE`` on a
disabled ring with three jobs in flight, a barrier command fetched ahead and
the fetch behind it held 3,000 cycles in memory. It then writes ``SIZE``
with its own value after the commands behind a barrier were fetched, and
``CI`` with its own value once the ring is idle with three commands
fetched. Each time the copies that the engine fetched before the
write differ from the commands in memory, and a command taken from a
dropped fetch would show in its record. A ``CI`` write is refused while a
fetch is in flight, so only the base and size writes can meet one.

Two more rules of the same kind have tests. ``rings_cpl_move`` writes both
halves of ``CPL_BASE`` and a smaller ``SIZE`` on a disabled ring whose four
jobs retire only after the writes, and every record must land at the new
address, in its slot and with its phase bit for the new size.
``rc_class_inflight`` commits an empty ``CLASS_MASK`` while the fills of a
job are in flight and before the same job's later rows look up the cache.
The fills are installed and hit for the next job in every slice, and the
later rows are read without allocating.

These four tests pass on both builds at seeds 1 to 3 on b4c279c, run with
``dv/run_tests.py --only``, the runner of ``make test``.

Two rules are for software and are not enforced by the engine. ``CPL_BASE``
and ``SIZE`` are accepted on a disabled ring whose jobs are still in
flight, so a record sent around the write may go to the old or the new
address (``rings_cpl_move`` checks only records sent after the write), and
``PI`` is not checked against ``CI``, so a doorbell more than the ring's
size ahead runs stale slots again. ``cov_ring_stops`` stops rings after
timed waits and does not check the phase it stopped them in.
