Control units (emb_ctl)
~~~~~~~~~~~~~~~~~~~~~~~

``emb_ctl`` holds three units of the control plane. ``emb_csr`` owns
the APB port, the global registers, the interrupt, the initialization sweep
and the error log. ``emb_tdt`` owns the descriptors, the commit, the version
slots and the epochs. ``emb_cq`` owns the rings, command prefetch, dispatch,
the job table and the completion records. The units share a small register
bus, so each one decodes its own addresses.

Register access
^^^^^^^^^^^^^^^

Every APB access takes exactly one wait state. The setup cycle captures the
request, the first access cycle decides it and the second completes it. In the
deciding cycle ``emb_csr`` drives ``rb_valid`` with the captured address, and
each unit answers with a hit, a refusal and, one cycle later, its read data.
Writes act at the end of the deciding cycle. Table windows are read from the
descriptor RAM in the deciding cycle and muxed into the completion cycle.

Each unit refuses the writes to its own registers that the interface
specification lists (section APB4 subordinate), and an address that no unit
decodes is refused as undefined. For ``CI`` a ring counts as idle when its
completion queue is empty, no command fetch is in flight and no command of
it is in the dispatch stages. An access that starts during the sweep is
decided in its last cycle and reads ``STATUS.init_done`` as 1.

Descriptors and commit
^^^^^^^^^^^^^^^^^^^^^^

Each table has two descriptor entries in one 1R1W RAM and a pointer to the
active one. The first shadow write after a commit reads the active entry,
merges the written bytes and writes the other entry, so that entry holds the
whole shadow from then on. A commit flips the pointers of the captured tables
in one cycle, so no descriptor is copied. Validity is computed on each shadow
write and copied with the flip. The RAM is cleared during the sweep.

The read port is shared. An APB access to a table window takes it in its
deciding cycle, and dispatch takes it in any other cycle.

Every table has four version slots with a job count each (+1 at dispatch of a
forward or backward job, -1 at its retirement) and a second count of its
backward jobs. A slot is in one of four states:

* current, the slot that new jobs are stamped with;
* replaced, left by a commit while jobs stamped with it are in flight;
* dead, replaced with no job left, while the slices sweep its lines away;
* free.

A replaced slot turns dead in the cycle after its count reaches zero, and
``ver_dead`` tells the slices to stop hitting on it. The slot is freed after
three sweep rounds. A round ends in the first cycle in which every slice has
pulsed ``sweep_wrap`` since the end of the previous round. The round in
progress at the death may have started before it, so the two rounds after it
give every slice two wraps after the death, and the second of those closes a
whole pass that started after the slice saw the slot dead. One round counter
of two bits per slot replaces a wrap counter per slot and slice, at the cost
of freeing a slot up to one round later. A slice wraps at least once every
4,096 cycles, so a dead slot is free within 3 x 4,096 cycles.

Free flags and the next free slot are registered per table, which is safe
because a slot leaves the free state only by a commit. The only count that can
rise outside the current slot is that of a job offered in the commit cycle,
which is stamped with the old slot. The replaced flag is set at the commit
edge, so from the next cycle on the count already includes that job. The
commit applies when every captured table has a free slot.

Cache control
^^^^^^^^^^^^^

``emb_tdt`` drives the slices' cache controls. The active class masks go out
as they are and act on the next allocation. ``bwd_busy`` is high for a
(table, slot) from the dispatch cycle of a backward job stamped with it until
the job retires, and ``bwd_start`` pulses in that dispatch cycle.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Direction
     - Meaning
   * - ``class_mask``
     - 8 x 8
     - to every slice
     - active way mask of class ``c`` in bits ``[8c +: 8]``
   * - ``bwd_busy``
     - tables x 4
     - to every slice
     - bit ``4t + v``: a backward job stamped with table ``t``, slot ``v`` is
       in flight
   * - ``bwd_start_valid``, ``bwd_start_table``, ``bwd_start_version``
     - 1, table bits, 2
     - to every slice
     - dispatch of a backward job, one cycle
   * - ``ver_dead``
     - tables x 4
     - to every slice
     - bit ``4t + v``: the slot is dead
   * - ``sweep_wrap``
     - one per slice
     - from the slices
     - the slice's sweep pointer has passed every set, one cycle
   * - ``rc_hits``, ``rc_misses``, ``rc_merges``, ``rc_bypass``
     - 32 per slice
     - from the slices
     - cache counters, read by ``emb_csr``

There are 17 epoch counters, each tagged with its epoch. A new epoch takes a
zero counter that is not current, or the current one when every other counter
holds jobs. That needs all 16 tags in flight, so no dispatch can add to it in
that cycle. ``OLDEST_EPOCH`` is a compare tree over the ages ``EPOCH - tag``
of the live counters, registered every two levels. It lags the counters by
four cycles and is never newer than the true oldest epoch.

Rings and prefetch
^^^^^^^^^^^^^^^^^^

Ring ``r`` uses control ID ``r``. Its bursts return in request order, so
returns fill the ring's four-command buffer in order. A burst holds up to the
free buffer room and stops at the end of the ring and at a 4 KB page. Room is
reserved when the request is loaded. A command that returns with an error is
buffered as failed and the ring fetches no further. When it reaches the head,
the ring stops, ``RSTATUS.fetch_error`` and ``INT_STATUS`` bit 8 + r are set,
a code 7 record is logged with the command index, and the buffer is dropped,
so ``CI`` equals the failed command. Abort, a fetch error, and writes to the
base, size and ``CI`` registers drop the buffer. Commands still in flight are
then counted and discarded as they return.

Dispatch
^^^^^^^^

Dispatch runs in three stages: select, check and offer. Select picks a ring
by weighted round-robin from the rings that can dispatch and reads the head
command and the descriptor of its table. Check decodes the command and
registers the status and a free tag. Offer raises ``dsp_valid`` for a forward
job and ``bdsp_valid`` for a backward job, or completes any other job at once.
A select waits while a job is in the stages.

Check applies the command checks in the order of the interface
specification (section Commands). Offer raises ``dsp_valid`` only while
``dsp_ready`` is high, so the offer cycle is the handshake and the stamp
cycle. A commit, or a drain or abort of the ring, empties the stages, and
the command is taken again. The stamps of a job offered in the cycle of a
commit are those from before it.

Backward jobs are fenced against commits in two places:

* A ring whose head command is a backward job on a table with a commit
  pending is not selected, and neither is one whose head is a backward job
  while the registered ``bdsp_ready`` is low. Other rings go on.
* A commit does not apply while a backward job on one of its captured tables
  is in flight. ``emb_tdt`` reads this from the backward counts of the
  table's slots.

A backward job that reached the offer stage before the commit was written,
or that finds ``bdsp_ready`` low there, is dropped from the stages and taken
again later, as after a commit, so the single offer stage never holds the
other rings back.

Jobs, retirement and completions
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The job table holds for each tag the ring, command index, table, version,
epoch, epoch counter, cookie, status, zero-row count, bag count and flags.
A tag is eligible to retire two cycles after ``idx_done`` (``bxp_done`` for a
backward job) when the registered OR of ``idx_tag_busy``, ``out_tag_busy``,
every ``rd_tag_busy``, ``bxp_tag_busy``, ``bwd_tag_busy`` and
``opt_tag_busy`` is clear.
The two cycles let a unit's registered busy bit catch up with its own done
pulse. Between units no such slack exists, and every hand-off follows the
rule of section "Job status between the control units" of the design notes.
One tag retires per cycle. The record is written into the ring's completion
queue entry, reserved at dispatch, and the queue sends records in command
order. An entry is freed at ``cpl_done``, which also advances ``CPL_PI`` and
raises ``INT_STATUS`` bit r for a command with the IRQ flag.

A backward job is marked done by ``bxp_done`` and retires as a forward job
does, once its registered busy OR, which then also covers ``bxp_tag_busy``,
``bwd_tag_busy`` and ``opt_tag_busy``, is clear. Its record gives the bag
count from ``bxp_done_bags``, and its retirement lowers both the job count and
the backward count of its version slot.

Accepted error events update the job by tag. ``ev_zero`` counts a zero row,
and ``ev_fault`` sets the status if it is still ``OK`` and raises
``cq_cancel``. A write error sets ``WRITE_ERROR`` without cancelling, so the
job's other bags are still written. Abort raises ``cq_cancel`` and
``cq_cancel_abort`` for the ring's jobs in flight and sets ``ABORTED`` where
the status is still ``OK``. Both stay high until the tag is dispatched again.

``INT_STATUS`` bit 16 + r is set once after a drain or abort, in the first
cycle the ring is stopped with no job in flight.

``make test-unit-cqjob`` runs ``emb_cq_job`` alone on both builds. Its
testbench dispatches jobs on random rings and tags, ends them through
``idx_done`` and ``bxp_done`` with the busy inputs held for a random time,
takes records under random ``cpl_ready``, and returns each write response 1
to 40 cycles after its handshake, in order, with pauses that fill the done
queue. It checks every record field and address, ``CPL_PI``, ``int_cpl``,
the write error fields and the queue flags, and it fails when a response
distance on the bypass or the RAM path is not reached. In
``cqjob_late_busy`` the busy inputs rise up to 24 cycles after dispatch,
as those of a unit that has taken the job but not yet issued its first read,
and every record must still wait for its job's done pulse.

Error log
^^^^^^^^^

The log arbiter is a round-robin over ``emb_cq`` and the external sources and
takes one event per cycle. The external sources are, by index: 0
``emb_idx``, 1 ``emb_out``, 2 + p slice ``p``, then 2 + ``NUM_PORTS`` the
backward expander, 3 + ``NUM_PORTS`` ``emb_bwd`` and 4 + ``NUM_PORTS``
``emb_opt``. Ring, table and cookie come from the job table one
cycle later. The log is a 64-entry 1R1W RAM whose head is read every cycle. A
record written to the head entry is kept aside for one cycle because the RAM
returns the old word. A record that meets a full log is dropped and counted.
The queue of four for completion write errors is inside ``emb_cq``, and it
keeps the ring, tag, table, cookie and command index of each record.
