Design review
=============

The architecture was reviewed before any RTL by reviewers who had only the
requirements and the plan. They worked concrete cases through it and
reported the faults they could show. A second reading of the plan added the
cases B1 to B4. The table keeps each fault, its severity, the fix that the
design carries, and the test or run that covers it. A test that does not
exist yet is marked as not yet written.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A backward write invalidates row R, and a forward miss on R issued
       just before the write lands installs the old row as a valid line.
       Later jobs behind a barrier hit it.
     - high
     - A fill installs only if no backward job on its (table, version) was
       in flight at any time since its read was issued (a per-version
       backward generation stamped on the MSHR). Misses on a version with a
       backward job in flight neither allocate nor merge.
     - ``bwd_fwd_barrier`` (cached rows updated while forward misses on
       them are issued, the write beats land one every eight cycles and
       the write responses take 1,500 to 2,000 cycles, with the counters
       read throughout the update, then a barrier job that must read the
       updated rows), which is listed as a known issue because its B2 part
       is not reached,
       ``bwd_r1_slow_write`` (forward misses looked up while the update
       is in flight must not allocate, with the counters read throughout
       the update, then a barrier job and two later jobs read the updated
       rows), ``rc_generations`` in ``make test-unit-rc`` (generation
       changes while fills are outstanding) and the life-cycle model of
       ``make model``. The entry of ``bwd_fwd_barrier`` excuses only its
       B2 case, so a failure of its R1 part fails the run, as one of
       ``bwd_r1_slow_write`` does
   * - R2
     - An aborted job retires while its miss fill is still in memory. Its
       version slot dies, is swept and reused, and the late fill installs
       old data under the new version.
     - high
     - A job retires only when every read it issued has returned, aborted
       and faulted jobs included.
     - ``commit_abort_reuse`` (abort with reads outstanding, then commits
       until the slot is reused, no bag mixes versions), ``rc_abort_reuse``
       (the same with the rows cached), and the life-cycle model of ``make
       model``
   * - R3
     - A commit of tables A and B is pending while software writes table
       C's shadow. The commit applies between two of those writes and C goes
       live half written.
     - high
     - The dirty set is captured at the ``COMMIT`` write and a shadow write
       while a commit is pending is refused with ``pslverr``.
     - ``commit_pending_pslverr``
   * - R4
     - A fill returns ``SLVERR`` on its third beat. The ROB zeroes the row,
       but the line is installed and a later hit reads garbage without an
       error record.
     - high
     - A fill with any beat not ``OKAY`` installs nothing, and every request
       merged into it takes the error.
     - ``corner_read_error`` (ROB side), ``rc_read_error`` (a failed fill
       with merged requests, the row read again later in the bag and in a
       later job), ``rc_error_fill`` in ``make test-unit-rc`` and a planted
       bug of ``make model``
   * - R5
     - A backward job is aborted with 40 rows admitted to the optimizer.
       Their hazard entries are never released, the job never retires, and
       commits of its table pend forever.
     - high
     - A hazard entry is released when the discarded read of an aborted row
       returns. An aborted backward job retires when every admitted row is
       written or discarded, and its open segment is dropped.
     - ``bwd_abort`` (abort in mid-segment with row reads of 600 to 1,000
       cycles, then a backward job on the same rows and a commit of the
       table, both of which must complete), ``bwd_cancel`` and ``bwd_reset``
       in ``make test-unit-bwd`` (the dropped segment), and ``abort_sgd``,
       ``abort_adagrad`` and ``cancel_mid_job`` in ``make test-unit-opt``
       (the hazard release)
   * - R6
     - Row R appears in two combining segments of one backward job and gets
       two updates, which for Adagrad is not the same as one update with the
       summed gradient.
     - high, partly accepted
     - Whole-batch combining needs a sort or an unbounded store, so segments
       stay. The segment rule is deterministic, ``SEGCAP`` gives the capacity
       per dimension, and a job that fits one segment is combined exactly as
       the whole batch. The reference model follows the same rule.
     - ``bwd_segments`` at the top level (a job that fits one segment, jobs
       whose duplicates straddle segment boundaries, and a full segment that
       still takes duplicates of its own rows, against the model) and
       ``bwd_segments`` in ``make test-unit-bwd``
   * - R7
     - Two rings stream at once, and a consumer that counts bags gives one
       job's vectors to the other, because the dispatch order depends on
       memory latency.
     - high
     - ``TID`` carries the ring and ``TUSER`` the job tag on every beat, and
       each completion record gives the stream sequence number of the job's
       first bag.
     - ``rings_two_stream``
   * - R8
     - A long backward job occupies the only expander and no forward bag of
       any ring is expanded meanwhile.
     - medium
     - Separate forward and backward expanders, and the arbiter skips rings
       whose head cannot dispatch. While a port has forward rows,
       ``BWD_READ_LIMIT`` caps the reorder buffer beats that optimizer reads
       hold in it. Command and forward control reads go ahead of backward
       control and gradient reads on port 0, which the same limit caps
       while slice 0 has forward rows waiting.
     - ``bwd_beside_fwd_short`` in ``make test`` and ``tp_bwd_beside`` in
       ``make throughput-bwd``, on the RTL of 39d6c5b. On the large build
       the long run passes on seeds 1 to 4 (0.964 to 0.992 of steady), and
       the short run passes on seeds 1, 3 and 4 and misses on seed 2
       (0.918). On the small build both miss 0.95 on seed 1 (0.924 and
       0.905) and are listed, as is the large build's seed 2. On the small
       build a forward row spends 2 cycles in the engine before its AR, and
       the loss is in the memory's R channel and in the in-order wait for
       older rows, which the engine cannot reorder. On the registered
       slice (RTL of 6933cb8) ``tp_bwd_beside`` gives 0.993 on the large
       build and 0.932 on the small one, still a miss. On b4c279c, seeds 1
       to 4 of ``tp_bwd_beside`` miss on seed 2 of the large build (0.938,
       not yet listed) and seed 3 of the small one (0.928), and
       ``bwd_beside_fwd_short`` misses on seed 4 of the small build (0.887)
       only (results notes, Throughput).
       ``bwd_least_share`` in ``make test`` runs a backward job beside
       endless forward traffic with the limit at 0 and checks that it
       finishes.
   * - R9
     - FP16 rows of dimension 64 on the large build are two chunks, too few
       for the three-stage add loop, and the slice runs at two thirds.
     - medium
     - Up to four bags are kept open per slice and their rows are issued
       round-robin whenever a row occupies the reducer for fewer than three
       cycles.
     - ``tp_d64`` and ``tp_d16`` in ``make throughput``, reported beside the
       dimension-128 figures. Over 100,000 cycles ``tp_d16`` can settle in a
       slower operating point (seeds 9, 10 and 22 of 36 on the large build,
       RTL of 02051f8, found with monitors that are not in the repository), which is a known
       issue
   * - R10
     - Jobs stamped when they took a tag lived far longer than the four
       version slots and the epoch window allowed, so commits every 2,000
       cycles could not keep up.
     - high
     - Jobs are stamped when the expander takes them, and per-version job
       counts decide slot reuse.
     - ``commit_swap_short`` in ``make test`` and ``commit_swap`` in ``make
       throughput`` (every commit applied within 2,000 cycles)
   * - R11
     - Adagrad needs a sum-of-squares pass before the update pass and misses
       the backward target.
     - high
     - The sum of squares is formed in ``emb_bwd`` as each combined row
       leaves the store, so ``emb_opt`` makes one pass.
     - ``tp_bwd_adagrad`` in ``make throughput-bwd`` (the whole path, with
       ``tp_bwd_sgd`` beside it for comparison), which reaches 0.858 of one
       port's write beats on the large build and 0.610 on the small one (RTL
       of 39d6c5b). The small build gives 0.628 with the banked store of
       568e678 and 0.613 on the registered slice (6933cb8). On the release
       RTL b4c279c it gives 0.858 on the large build and 0.609 on the small
       one. ``bwd_throughput`` in ``make test-unit-bwd`` (the scatter alone)
   * - R12
     - The latency budget for eight cache-hit rows adds up to 50 or more
       cycles against 48.
     - high
     - Weight-stage bypass in unweighted modes, a narrow address multiply,
       one register on the dequantizer's short path, and a head-bag
       cut-through straight into the stream FIFO. The index bypass of an
       empty stream buffer is not built. The design document keeps the
       cycle table.
     - ``latency`` in ``make test`` and ``make latency``, 48 cycles on the
       large build on b4c279c
   * - R13
     - With no R stalls and weighted INT64 jobs, control bursts queue behind
       row bursts, and buffers sized for exactly 400 cycles leave no margin.
     - medium
     - Stream buffers cover at least 800 cycles at one index per cycle, and
       the target counts row-data beats only.
     - ``tp_wsum_int64`` in ``make throughput``. Seed 3 of the large build
       gives 0.846 over 20,000 cycles (RTL of 02051f8), a known issue, and
       seeds 1 to 4 give 0.857 to 0.872 over 100,000 cycles. On b4c279c
       seeds 1 to 4 give 0.853 to 0.882 over 20,000 cycles
   * - B1
     - A row read of a backward update returns ``SLVERR``. The ROB zeroes
       the row and the optimizer writes back a value computed from zero,
       destroying a trained row. An error on the Adagrad state word resets
       the state.
     - high
     - The ROB carries the error flag to the optimizer. When the row or the
       state read fails, neither is written, the hazard entry is released
       after both reads return, and the error is logged or faults the job as
       the table's policy says.
     - ``make test-unit-opt`` (``read_error_row``, ``read_error_state``,
       ``read_error_fault``) for the optimizer side. At the top level
       ``bwd_read_error`` (row and state read errors under both policies,
       row and state unchanged in memory) and ``bwd_read_error_release``
       (more failed updates than hazard entries with the other read of
       each pair slow, then a job on the same rows that must complete)
   * - B2
     - A forward miss merges into an MSHR whose read was issued before a
       backward update completed, and so returns the old row to a job that
       was dispatched behind the update with a barrier.
     - high
     - A miss merges only when the MSHR's stamped backward generation equals
       the version's current generation. Otherwise it is issued as a
       separate non-allocating read.
     - ``bwd_fwd_barrier`` and ``bwd_b2_slow_fill`` (a slow forward
       miss, an update of its rows, then a barrier job on the same rows
       that must look them up while a read issued before the update is
       still outstanding, and none of whose lookups merges). The row fence
       holds every backward write until the forward rows that passed it
       earlier have been delivered, so on both builds the update retires
       only after the slow fills and the case is not reached. A forward
       read after the fence is set is held until the write's response, so
       by our reading of the RTL the case cannot arise at all (not proved).
       Both tests are listed as known issues. The merge rule itself is
       checked by ``rc_generations`` in ``make test-unit-rc`` (a miss after
       the backward job has retired must not merge into the fill issued
       before it) and by a planted bug of the life-cycle model in
       ``make model``
   * - B3
     - Finished forward jobs queued behind a long backward job of the same
       ring keep their tags until its completion record is written, so all
       16 tags are held and every ring stops.
     - high
     - A job frees its tag and its epoch and version counts when its work
       is done. Its record waits in the ring's completion queue, reserved at
       dispatch, and only that ring stops when its queue is full.
     - ``rings_tag_release`` (a long job on one ring, short jobs behind it,
       and another ring that must keep dispatching)
   * - B4
     - One long job keeps its dispatch epoch live while another table is
       committed every 2,000 cycles, and a 16-epoch window fills and stops
       the commits.
     - high
     - Seventeen retire counters, each tagged with a full epoch number, are
       reused as they drain, so the number of live epochs is not limited.
       With 16 job tags they cannot run out.
     - ``commit_long_job`` (commits to one table every 2,000 cycles while a
       long job on another runs, each applied within 2,000 cycles)

The specification also promises that a forward read without a barrier sees
a row whole, before or after its update, never a mix. This is not a review
finding. ``bwd_fwd_nobarrier`` covers it with a memory model that applies
write beats one every three cycles, so an unfenced read would return a mix
that matches no version of the row. ``bwd_fwd_nobarrier_slow`` applies them
one every twelve cycles and fails unless some forward bag saw a version
between the first and the last update of its row, which shows that the
reads overlapped the updates.

Other cache and backward behaviour has no review finding and is covered by
these tests of ``make test``:

* hot rows reused over bags and jobs, with hits and row reads per bag
  (``rc_hot``), merges and more misses than miss entries (``rc_merge``),
  classes with disjoint masks and mask commits under traffic
  (``rc_class``), and a table swapped under traffic while its rows are
  cached (``rc_swap``)
* SGD and Adagrad on every backward format at dimensions 4, 100, 128 and
  1,024 (``bwd_sgd_formats``, ``bwd_adagrad_formats``), weighted and mean
  scaling (``bwd_scaling``), dispatch checks (``bwd_dispatch_checks``),
  out-of-range indices (``bwd_index_policy``), gradient and write errors
  (``bwd_grad_error``, ``bwd_write_error``) and the commit fences
  (``bwd_fences``)
* reads held before AR for up to 2,000 cycles at a time by the memory
  model's AR holds, with every row piece and row burst accounted per round
  (``rc_ar_hold``), an abort inside such a hold while another ring merges
  into the aborted job's fills (``rc_abort_ar_hold``), forward reads beside
  backward updates under holds (``bwd_fwd_ar_hold``), and commits made
  while misses of the old version are held (``commit_ar_hold``)

Registered port slice
---------------------

Registering the unit boundaries of the port slice changed the architecture,
so it was reviewed the same way, by a reviewer who had no part in it and
worked from the requirements and the slice's design notes, reading the RTL
only where the notes left a case open. No case of lost, duplicated or
corrupted data or of a hang was found. The credit loop between ``emb_rc``
and ``emb_rd``, the registered drop and cut, and the registered fence answer
held in every case worked through, and a probe of the rob unit testbench
held the credit sum at 12 in every one of 204,554 cycles with the queue
full.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - On the small build ``rings`` (weights 1:3 gave 10:20) and
       ``commit_swap_short`` (0.947 of steady against 0.95) fail at seed 1
       after the change, although they passed before.
     - medium
     - Both checks measured races that any change of a cycle redraws: the
       dispatcher against a ring's command fetch, and two short throughput
       windows inside the warm-up drift. The RTL before the change fails
       ``commit_swap_short`` on seed 6 of the small build. ``rings`` now
       counts the share over 64-row jobs, so that both rings keep a fetched
       command, and prints the turns whose length is not the ring's weight.
       ``commit_swap_short`` starts after the warm-up and sums four pairs of
       windows.
     - ``rings`` and ``commit_swap_short``, seeds 1 to 8 on the small build
       and 1 to 4 on the large one, before and after the change
   * - S2
     - The release proof ``rob_kind`` of the reorder buffer is undecided
       after 2,400 s on the new RTL, which added state that the induction
       has to carry.
     - medium
     - The wrapper's invariants already close the induction step, and the
       delivery head register and the event queue need none, since they only
       decide whether the head row moves and every assertion holds either
       way. Posed one assertion at a time, the step is decided by yices in
       seconds except for the per-row missing beat counts. The whole step is
       left open by yices after 639 s and is unsat with bitwuzla, so
       ``rob_kind`` runs its induction with bitwuzla and passes in 140 s on
       the RTL of b4c279c. Yices had left the step open before the change
       too (Formal proofs in the design notes).
     - ``make formal-release`` (``rob_kind``)
   * - S3
     - A one-beat hit row and a ZERO or END token reach ``dlv_valid`` of an
       idle reorder buffer six cycles after allocation instead of five,
       while the notes said a row reaches the head queue before any hit
       completes it.
     - low
     - The notes give the cycle counts, and the RTL meets them: six cycles
       on both builds for a one-beat hit, a ZERO and an END token, and six
       for a two-beat hit as well. The latency bag has two-beat rows and
       keeps 48 cycles.
     - ``make latency`` and ``idle_timing`` of ``make test-unit-rob``
   * - S4
     - The fence compare's input, the intake queue's next head, is chosen by
       the allocation decision, which itself takes flops of ``emb_rob``,
       ``emb_rc`` and ``emb_fence``. The same holds for ``alc_*`` into the
       row tracker and ``lkp_*`` into the MSHR match, so these paths cross
       two unit boundaries.
     - low
     - Not changed. The notes (Interfaces inside the port slice) say so.
     - ``make synth-large/emb_slice`` and ``make synth-small/emb_slice``,
       which meet with 104.5 ps and 212.6 ps on the RTL of 6933cb8 before
       wires. On the large slice of b4c279c (104.5 ps) every path through
       ``alc_*``, ``lkp_*`` and ``fnc_next_addr`` has 423.4 ps or more
       (OpenSTA ``-through`` those pins, results notes, Synthesis). The
       slice has no layout, so the paths after placement are not known
   * - S5
     - The bound of the issue queue rests on a credit sum across ``emb_rc``
       and ``emb_rd``, which no assertion checks, so a lost credit would
       show only as a cycle watchdog far from its cause.
     - low
     - ``a_credit_sum`` in the checker bound to ``emb_slice`` asserts in every
       cycle that the credits held by ``emb_rc``, the lookup in C, the spare
       credit after C, the read in the issue register, the issue queue
       entries and ``iss_credit`` add up to ``RC_ISSQ``. On a copy of the
       RTL whose ``emb_rd`` returns no credit for a dropped read, it fires
       in ``fwd_abort_pair`` and ``rc_abort_ar_hold`` of the large build in
       the cycle after the first drop.
     - every top-level test
   * - S6
     - The real drop check of ``emb_rd`` against the real merge flags of
       ``emb_rc`` meets only in top-level tests, and none sends a cancel in
       the cycle that a merge lands.
     - low
     - none needed, because the merge and the drop read the same
       ``cq_cancel`` flop in the same cycle. ``rc_cancel_merge`` reaches a
       landed and a turned-away merge with the read waiting on both builds,
       and its data checks pass.
     - ``rc_cancel_merge``, which fails unless a cancel rises in the cycle
       that a merge into one of the tag's MSHRs lands or is turned away
       while the MSHR's read waits in ``emb_rd``. On b4c279c seeds 1 to 4
       reach it in rounds 1, 3, 6 and 1 of the six on the large build and
       3, 3, 2 and 5 on the small one. Also ``fwd_abort_pair``,
       ``rc_abort_reuse`` and ``commit_abort_reuse``
   * - S7
     - The notes disagreed on which units receive ``cq_cancel``.
     - low
     - The job status table now names ``emb_rc`` and ``emb_opt``.
     - none needed
   * - S8
     - The port slice notes give the intake queue's depth a reason (one
       request register for all slices) that the notes of ``emb_idx``
       contradict (one per slice). This predates the change.
     - low
     - The port slice notes were wrong. ``emb_idx`` has a row queue and a
       request register per slice, and its issue stage skips a slice whose
       row queue is full, so a full slice holds up only its own bags. The
       notes now say so. The comment at the intake queue in ``emb_rd`` still
       gives the old reason.
     - none needed (read from the RTL)

Write invalidation
------------------

Memory-output bags written over rows that the row cache held were read back
old by a later barrier job, because only the optimizer's writes reached the
cache. The change walks the lines of every bag and completion record write
in every slice after its write response, matches walked lines whatever
table and version filled them, and adds ``emb_inv`` to broadcast both
kinds of walk. It was reviewed by a reviewer who had no part in it and
worked from the requirements, the change's plan and the design notes. No
deadlock was found. Among the cases that held: a fill in flight or waiting
to install when the walk starts, an install just before the walk, a lookup
in C in the walk's first cycle, two ports writing one line, a record
response while a bag's walk is out, an abort while bag writes wait for
their walks, an errored write response, a reset in mid-walk, and the sweep
in the cycle of a walk. The life-cycle model of ``make model`` was extended
with memory-output writes over cached lines before the RTL was merged.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - A way that is being sector-filled keeps its older valid sectors. If
       the walk left a pending way alone, those sectors would survive the
       write and a barrier job would hit them.
     - high
     - The walk clears the valid bits of every way that holds the line,
       pending or not, and an install ORs its sectors into the current
       valid bits. An install in the cycle of a walk's last clear keeps
       that clear.
     - ``rc_addr_invalidate`` and ``rc_addr_inv_random`` of ``make
       test-unit-rc`` (lines of three tables and versions on the walked
       lines, misses in flight across the walk), and the pipeline model of
       ``make model``, whose planted bug of a walk that skips pending ways
       is found in a copy with two sectors (a sector fill allocated in the
       walk's T cycle next to an older valid sector). That copy without the
       bug runs past five minutes, so it is not in ``make model`` and was
       checked once by hand without its liveness property (20,234,020
       states, no error). No walk reaches an install in the cycle of its
       clear at the RTL's timing, because the MSHRs of the line are stale
       by then, so the same-cycle rule is not checked for walks. A sector
       fill held across a walk has no targeted test yet
   * - W2
     - A response that joins a walk request already presented is answered
       by a walk that may have passed its line before a fill of the old
       bytes was allocated.
     - high
     - A response joins only the request that is still open in
       ``emb_out_wr``, never one that has been presented.
     - the checker bound to ``emb_out``, which asserts that a bag or record
       is counted done only after a request presented after its response,
       and holding all of its bytes, has completed, in every top-level test,
       and the pipeline model of ``make model``, where a write that lands
       after its walk has started is walked again. Its planted bug joins
       such a write to the started walk, and a miss allocated in the walk's
       T cycle then installs the old row
   * - W3
     - Registering the broadcast in ``emb_inv`` adds a cycle to every
       optimizer invalidation, which could cost backward throughput on rows
       of one 256-byte line.
     - medium
     - A slice answers in the cycle in which its C stage clears the last
       line, and the optimizer sends its next walk in the cycle after a
       completion, so a walk is two cycles shorter than with the register
       alone.
     - ``tp_bwd_sgd`` and ``tp_bwd_adagrad`` (FP32 rows of dimension 128,
       two lines) meet 0.6. ``tp_bwd_sgd_d64``, ``tp_bwd_adagrad_d64``,
       ``tp_bwd_sgd_d16`` and ``tp_bwd_adagrad_d16`` of ``make throughput``
       (rows of one line and of 64 bytes) show the cost, and the Adagrad
       rows hold floors at the figures before the state word's walk. On
       the large build SGD gives one row per 6.4 cycles at dimension 64 and
       6.0 at dimension 16, as on 2bb9f56 (results notes, Rows of one line)
   * - W4
     - One walk is out at a time for all ports, so memory-output jobs of
       small bags at a large stride are limited to about one bag per five
       cycles, and every slice loses a lookup cycle per line walked.
     - low
     - Contiguous bags of one port are joined into one request of up to
       4,096 bytes. No target covers memory output of small bags.
     - ``tp_fwd_fast_r1_stream`` and ``tp_fwd_fast_r1_mem`` of ``make
       throughput`` (one-row FP32 bags of dimension 16 at a 4 KB stride,
       latency 20 to 40 cycles, reported): 0.467 bags per cycle on the
       stream and 0.195 to memory on the large build. With the memory model
       of the throughput target both give about 0.07 (``tp_fwd_r4_stream``
       and ``tp_fwd_r4_mem``), and the walks do not bind (results notes,
       Memory output of small bags)
   * - W5
     - A response held in its register while its walk waits would stop
       ``BREADY`` and delay the optimizer's responses on the same port.
     - medium
     - Every burst holds its tracking entries from its push, so ``BREADY``
       never waits for a walk.
     - the checker bound to ``emb_out``
   * - W6
     - A fill of a line by another table over the same bytes as a row that
       a backward job is updating can read the old bytes after the
       optimizer's walk and before the write lands, and install them.
       A later barrier job through that table hits the old row.
     - medium
     - The row fence holds a forward row, whatever table it is read
       through, when one of its 64-byte sectors is a sector of a row being
       written, from before the optimizer's walk until the write's last
       response. It used to hold only rows that started at the updated
       row's address. Fills install whole sectors, so rows that only share
       a sector with the updated row are held too.
     - ``rc_write_alias_bwd`` covers the sequential case (rows cached
       through the other descriptor before the update).
       ``rc_write_bwd_race`` runs the race with a row of the other
       descriptor that starts 64 bytes below the updated row and covers
       it, and its variants the other ways of sharing bytes or a sector
       (``rc_write_bwd_race_below``, ``_above``, ``_inside``,
       ``_sector32`` and ``_sector16``). All failed with stale rows on the
       earlier RTL except the sector variants on the small build, which
       reads such rows without allocating. The race counts as reached
       when ring 1 dispatches bags on the row while the write is in
       flight, which shows that reads were due, not that they were held The sector rules of the fence are tested
       in ``make test-unit-rob`` (``fence_ranges``, ``fence_ranges_opt``)
   * - W7
     - A table descriptor over the Adagrad state words keeps old state
       words cached after a backward job has written them, because the
       optimizer walks only the row's lines. A barrier job through that
       descriptor reads the old words. The race of W6 applies to the state
       word as well.
     - medium
     - The invalidation of an Adagrad row carries its state word's
       address, and every slice walks that line after the row's lines in
       the same walk, at the cost of one cycle. A fence entry also holds
       forward rows whose sectors hold the state word. A walk of its own
       adds the fixed cost of a walk to every Adagrad row, and when it was
       tried it took ``tp_bwd_adagrad`` on the large build to 0.533, below
       its target.
     - ``rc_write_state_alias`` (state words cached through a table over
       them before an Adagrad update, then a barrier job through that
       table) and ``rc_write_state_race`` (reads of the state word through
       that table while its write is slowed), both failing on the earlier
       RTL. The walk of the state line is tested in ``make test-unit-rc``
       (``rc_state_walk``, ``rc_state_unset``, ``rc_state_inv_random``)
