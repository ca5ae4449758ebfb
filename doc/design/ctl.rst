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
forward job, -1 at its retirement). Free flags and the next free slot are
registered per table, which is safe because only the current slot is ever
counted up. The commit applies when every captured table has a free slot.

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
job, or completes any other job at once. A select waits while a job is in the
stages.

Check applies the command checks in the order of the interface
specification (section Commands). Offer raises ``dsp_valid`` only while
``dsp_ready`` is high, so the offer cycle is the handshake and the stamp
cycle. A commit, or a drain or abort of the ring, empties the stages, and
the command is taken again. The stamps of a job offered in the cycle of a
commit are those from before it.

Jobs, retirement and completions
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The job table holds for each tag the ring, command index, table, version,
epoch, epoch counter, cookie, status, zero-row count, bag count and flags.
A tag is eligible to retire two cycles after ``idx_done`` when the registered
OR of ``idx_tag_busy``, ``out_tag_busy`` and every ``rd_tag_busy`` is clear.
The two cycles let a unit's registered busy bit catch up with its own done
pulse. Between units no such slack exists, and every hand-off follows the
rule of section "Job status between the control units" of the design notes.
One tag retires per cycle. The record is written into the ring's completion
queue entry, reserved at dispatch, and the queue sends records in command
order. An entry is freed at ``cpl_done``, which also advances ``CPL_PI`` and
raises ``INT_STATUS`` bit r for a command with the IRQ flag.

Accepted error events update the job by tag. ``ev_zero`` counts a zero row,
and ``ev_fault`` sets the status if it is still ``OK`` and raises
``cq_cancel``. A write error sets ``WRITE_ERROR`` without cancelling, so the
job's other bags are still written. Abort raises ``cq_cancel`` and
``cq_cancel_abort`` for the ring's jobs in flight and sets ``ABORTED`` where
the status is still ``OK``. Both stay high until the tag is dispatched again.

``INT_STATUS`` bit 16 + r is set once after a drain or abort, in the first
cycle the ring is stopped with no job in flight.

Error log
^^^^^^^^^

The log arbiter is a round-robin over ``emb_cq`` and the external sources and
takes one event per cycle. Ring, table and cookie come from the job table one
cycle later. The log is a 64-entry 1R1W RAM whose head is read every cycle. A
record written to the head entry is kept aside for one cycle because the RAM
returns the old word. A record that meets a full log is dropped and counted.
The queue of four for completion write errors is inside ``emb_cq``, and it
keeps the ring, tag, table, cookie and command index of each record.
