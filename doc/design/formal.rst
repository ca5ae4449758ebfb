We prove the ordering, ownership and counting rules of the reorder buffer,
the read engine, the table descriptors, the hazard table and the credit and
queue modules of ``rtl/common`` with SymbiYosys. Each proof has its own
wrapper under ``dv/formal/``. The wrapper instantiates the unit unchanged,
drives its inputs under assumptions that stand for its neighbours, and
checks immediate assertions in every cycle after the first. Yosys reads the
wrappers and the RTL with ``read_slang``, whose proofs take immediate
assertions only, so each wrapper keeps its own reference model (a queue of
ROB rows, per-ID beat counts, a tag table of live jobs, the rank of each
live hazard entry within its row) in plain registers.
Reset is assumed in the first cycle, and nothing else is assumed about the
start state.

Running the proofs
~~~~~~~~~~~~~~~~~~

``make formal`` runs the ``ci`` rows of ``dv/formal/proofs.tsv`` through
``dv/formal/run_formal.py``, two at a time, and ``make formal-release`` runs
the ``release`` rows. For each row the script copies ``emb_defs.vh`` and the
build's ``emb_build.vh`` with the reduced localparams of the row, sets the
wrapper parameters of the row, and runs a proof task and, where the row
gives a cover depth, a cover task. The cover task must reach every cover
statement of the wrapper, which shows that the assumptions leave traces to
check. A row passes only when all its tasks pass. A failed, undecided or timed-out task, a Yosys error or a missing tool
fails the target. The script prints one line per proof (name, assertion
count, mode, depth, sizes, result, seconds) and then
``formal: N passed, M failed``.

The modes are:

* ``kind``, k-induction to the given depth, with yices unless the row
  names another solver (``kind:boolector``). A pass is a full proof at the
  stated sizes.
* ``pdr``, property-directed reachability with abc. A pass is a full proof
  at the stated sizes.
* ``bmc``, bounded model checking with abc ``bmc3``. A pass holds only for
  the given number of cycles after reset.

RAM wrappers stay behavioural at the reduced sizes, except the token intake
RAM of ``emb_rd``, which is replaced by ``dv/formal/emb_ram_free.v``. Its read
data are free, so the proof holds for any token the intake queue returns.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit
     - Assertions
     - Mode
     - Depth
     - Sizes
     - What it leaves out
   * - ``fifo``, ``fifo4``
     - ``emb_fifo``
     - 5
     - pdr
     - unbounded
     - 2-bit words, depth 3 and 4
     - nothing of the contract
   * - ``rr_arb3``, ``rr_arb4``
     - ``emb_rr_arb``
     - 4
     - pdr
     - unbounded
     - 3 and 4 requesters
     - nothing of the contract
   * - ``crd_issue``
     - ``emb_crd_issue`` with ``emb_crd_ret``
     - 8
     - pdr
     - unbounded
     - 4 IDs, bursts of up to 4 beats
     - the data path
   * - ``crd_ret``
     - ``emb_crd_ret``
     - 2
     - kind
     - 2
     - 2-bit ID and data
     - nothing of the contract
   * - ``rd``
     - ``emb_rd``
     - 20
     - kind
     - 3
     - 4 row IDs, 32 ROB beats, 4 rows, port 1
     - control reads (port 0), the cache and fence interfaces, which are
       left free
   * - ``tdt``
     - ``emb_tdt``
     - 11
     - kind
     - 2
     - 2 tables, 4 tags, 5 epoch counters
     - the oldest-epoch tree, register reads and descriptor contents
   * - ``rob``
     - ``emb_rob``
     - 41
     - bmc
     - 6
     - 32 beats, 4 rows, pieces of up to 4 beats, rows of up to 15 beats
     - every cycle past the sixth, beat data and the delivery queue contents
   * - ``rob_kind`` (release)
     - ``emb_rob``
     - 41
     - kind (bitwuzla)
     - 1
     - 16 beats, 2 rows, pieces of up to 2 beats, rows of up to 7 beats
     - beat data and the delivery queue contents
   * - ``rob_small`` (release)
     - ``emb_rob``
     - 41
     - bmc
     - 10
     - as ``rob_kind``
     - every cycle past the tenth, beat data and the delivery queue contents
   * - ``haz``
     - ``emb_opt_haz``
     - 24
     - kind
     - 1
     - 64 entries with at most 4 live (``LIVE_MAX``), small build, two rows
       and two tags
     - more than 4 live updates, and the read, step and invalidation
       events, which are tied low
   * - ``haz6`` (release)
     - ``emb_opt_haz``
     - 24
     - kind
     - 1
     - as ``haz`` with at most 6 live
     - more than 6 live updates, and the events that ``haz`` ties low

The properties of each proof are:

* ``fifo``: the level matches a reference queue and never passes the depth,
  ready and valid follow the level, and the head word is the oldest word
  pushed.
* ``rr_arb``: the grant is one-hot or zero, is a subset of the requests and
  is zero only without requests, and a held request waits fewer than N
  takes.
* ``crd_issue``: an ID is issued only while free, the busy vector matches
  the IDs in flight, a request holds its fields until it is taken, and every
  returned beat carries the context of its ID and the next position.
* ``crd_ret``: every beat leaves one cycle later, unchanged.
* ``rd``: no row ID is issued again while a burst of it is in flight, the
  free list and the busy IDs together hold every filled ID exactly once, an
  AR names a busy ID not yet sent, each R beat is written at the next beat
  of its burst's ROB space, the optimizer beat count equals the optimizer
  beats in the ROB, and an allocation never asks for more beats or rows than
  are free.
* ``tdt``: every job counter, backward counter and epoch counter equals the
  live jobs that hold it and never exceeds the tag count, a live job's
  version slot is current or replaced and never dead, a dead slot has no
  jobs, and a commit moves a table only to a slot with no live job and an
  epoch counter only to one with no live job.
* ``rob``: allocation starts at the tail of the allocated run and takes a
  free row, the free beat and row counts equal the model, rows leave in
  allocation order with the start, beat count, kind, tag and optimizer flag
  they were allocated with, and a beat is read only after it was written
  and only inside its row.
* ``haz``: a read-modify-write starts only when no other update of the row
  is in flight, a waiting update is launched only after every older update
  of its row has left, entries leave in admission order within a row, and
  every completion (the done signal of a discarded update or a final write
  response) names a live entry that is not done and does not leave in that
  cycle.

The assumptions follow the neighbours' contracts. ``emb_rob`` gets
allocations that fit the free counts, writes only to allocated beats not
yet written or cancelled, and cancels only whole unwritten pieces. The read
slaves of ``crd_issue`` and ``rd`` return the beats of accepted bursts only,
with ``rlast`` on the last. ``tdt`` gets dispatches stamped with the current
version of their table, and retirements of live tags only.
``haz`` gets exactly one completion for each started update, and its
wrapper limits admission to ``LIVE_MAX`` live entries. Because the table
takes the lowest free entry, the entries above the limit stay unused.

The ``rob``, ``rd`` and ``haz`` wrappers also assert the induction
invariants that tie the RTL state to the model. They are counted among the
assertions above.

* ``haz``: the live count of each row equals its valid entries, and every
  live entry has a rank below that count and different from the ranks of
  the other entries of its row. A chained entry points at a live entry of
  the same row whose rank is one higher, the tail of a row holds its
  highest rank, and only an entry of rank 0 is in flight or about to
  launch. A done entry is in flight, and a free entry is neither in flight,
  done nor about to launch.
* ``rd``: the free ID list.
* ``rob``: the pointers, the row queue and head queue contents, the head
  queue level, which never exceeds the queue depth, and the per-row missing
  beat counts. Missing beats are counted over the beats that carry the
  row's label, and every beat inside a live row's range carries it.

With them the hazard table proof closes by k-induction at depth 1 when at
most 4 entries are live. The order within a row is kept as ranks rather
than as admission numbers, because a count of admissions wraps and would
need an assumption that bounds the admissions after reset. With at most 6
entries live the proof closes too, in 1,582 s, which is too long for CI, so
the ``release`` row ``haz6`` holds it and ``make formal-release`` allows
each proof 2,400 s. With at most 8 entries live, and with no limit, depth 1
did not finish within 2,400 s.

The reorder buffer closes at reduced sizes (16 beats, 2 rows, pieces of up
to 2 beats, rows of up to 7 beats, 2 tags, 2 bag slots and 2-bit bag and
position fields) in the ``release`` row ``rob_kind``. At depth 1 an earlier
wrapper found a head queue level of 7, which the wrapped row counts did not
exclude, and gave the level invariant above. With the invariants above the
step is closed, but yices does not finish it. We posed the step of the sby
model for one assertion at a time and gave it to yices directly. The step
was proved within 7 s for every assertion except the missing beat counts of
the two rows, which were still open after 60 s. The whole step was still
open after 639 s with yices and unsat after 363 s with bitwuzla, so
``rob_kind`` names bitwuzla. The delivery head register, the delivery queue
and the event queue need no invariant, because they only decide whether the
head row moves in a cycle, and every assertion holds either way.

On the RTL of b4c279c, ``make formal-release FORMAL_JOBS=1`` passed all
three release rows in 802 s: ``rob_kind`` in 140 s, ``rob_small`` in 70 s
and ``haz6`` in 591 s.

At the ``ci`` sizes, k-induction at depth 2 did not finish within 1,100 s
with yices, before the head queue level and the labelled beat counts were
added. On the RTL of b4c279c the depth 1 step at the ``ci`` sizes was not
decided within 2,100 s with bitwuzla, and a later run of the same step
with bitwuzla was still open at its 6,000 s limit. Posed one assertion at a
time, 317 of its 322 assertions were proved within 4 s with yices and the
read property within 17 s with bitwuzla, while the missing beat counts of
the four rows were still open after 300 s with bitwuzla. So the ``ci`` row
``rob`` stays bounded at depth 6, and the missing beat count is the
invariant to make cheaper.
The ``release`` row ``rob_small`` is a bounded proof at the reduced sizes
to depth 10 (325 s). In 10 cycles the allocation can fill all 16 beats,
while in 6 cycles at the ``ci`` sizes it reaches at most 20 of the 32. At
the ``ci`` sizes the seventh cycle did not finish within 900 s.

These times were measured while the machine ran two syntheses and several
simulation builds (load average 33 to 43 on 8 cores), and those on the RTL
of b4c279c at a load average of 21 to 30. The times that do not name
b4c279c (1,582 s for ``haz6``, 325 s for ``rob_small`` and the attempts
that did not finish) were first reported with the RTL of bcf3799 or
earlier, and the exact commit of each run was not recorded.

Each proof was also run once against a deliberate fault in a copy of its
unit, and none of them passed. These runs were made by hand with SymbiYosys
on copies of the RTL, and no make target runs them. The rows from ``fifo``
to ``rob`` were written down with the RTL of 7658106, ``haz`` with bcf3799
and ``rob_kind`` with b4c279c, and the exact commit of each run was not
recorded. The faults and results are:

.. list-table::
   :header-rows: 1

   * - Proof
     - Fault in the copy
     - Result
   * - ``fifo``
     - the count is not decremented on a pop
     - FAIL
   * - ``rr_arb4``
     - the priority mask is never updated
     - FAIL
   * - ``crd_issue``
     - ID 0 is picked even while busy
     - FAIL
   * - ``tdt``
     - a new epoch counter is picked even when it holds jobs
     - UNKNOWN (induction fails)
   * - ``rd``
     - every R beat, not only the last, returns its ID to the free list
     - UNKNOWN (induction fails)
   * - ``rob``
     - the free beat count is not raised when a row leaves
     - FAIL
   * - ``rob_kind``
     - the free beat count is not raised when a row leaves
     - UNKNOWN (induction fails)
   * - ``rob_kind``
     - a cancel lowers its row's missing beat count by one, whatever the
       piece length
     - UNKNOWN (induction fails)
   * - ``haz``
     - an update of a row in flight is started at admission
     - UNKNOWN (induction fails)

Concurrent checkers
~~~~~~~~~~~~~~~~~~~

Every proved property also has a concurrent SVA twin in a bound checker,
which runs at full size: ``emb_rob_sva.sv``, ``emb_rd_sva.sv``,
``emb_tdt_sva.sv``, ``emb_opt_haz_sva.sv`` and ``emb_common_sva.sv``
(``emb_fifo``, ``emb_rr_arb``, ``emb_crd_issue`` and ``emb_crd_ret``). The
top-level tests compile every checker in ``dv/sva``, the ROB unit test
compiles the ROB and read engine checkers, and the optimizer unit test
compiles the optimizer and hazard table checkers. Where a wrapper's model needs
what the unit does not see, such as the tags of the live jobs in
``emb_tdt``, the twin checks what the unit does see: no counter wraps, and a
retiring job's slot is current or replaced. The completion check of ``haz``
has its twin in ``emb_opt_sva.sv`` (``a_done_names_live`` and
``a_final_names_live``), bound to ``emb_opt``, where the completions come
from the real update path and write responses. In the proof the check
follows from the assumption on completions, so only the twin tests it
against the neighbours. The induction invariants of
the wrappers, which only tie the RTL state to the model, have no twin.

Run time
~~~~~~~~

``make formal`` took 598 s of wall time (first reported with the RTL of
bcf3799, the run's exact commit not recorded), two proofs at a time, on a
machine shared with two syntheses, several simulation builds and three
other proof runs (load average about 35 on 8 cores). The ``rob``,
``tdt``, ``rd`` and ``haz`` rows took 271, 119, 403 and 317 s, and the rows
of the common modules under 10 s each. That is above the few minutes
we aim at for CI, and the target has not been timed on an idle machine.
On the RTL of b4c279c, ``make formal FORMAL_JOBS=1`` (one proof at a time,
so at most two solver processes) took 272 s at a load average of about 27,
with 64, 28, 86 and 85 s for the same four rows.
