Forward expander (emb_idx)
~~~~~~~~~~~~~~~~~~~~~~~~~~

The forward expander turns each dispatched forward job into a stream of slice
tokens, one index per cycle. It reads the offsets, indices and weights of the
job through the control read port, opens bags on the port slices and sends
every row as one or more line pieces. The unit is split into seven modules.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``emb_idx``
     - job contexts, dispatch, cancel and fault handling, error event queue,
       ``idx_done``
   * - ``emb_idx_fetch``
     - offset and index fetchers, control read IDs, in-order commit of
       bursts
   * - ``emb_idx_ret``
     - return register, beat placement per control ID, control read errors
   * - ``emb_idx_offs``
     - offset beat buffer, offset reader and checks, bag queue
   * - ``emb_idx_sbuf``
     - index and weight stream buffer
   * - ``emb_idx_bag``
     - bag walker, slice steering, output reservation, open bags and index
       issue
   * - ``emb_idx_row``
     - bounds check, row address, line pieces, slice request register

Jobs
^^^^

The unit holds two job contexts. The expanding job owns one and the next
dispatched job the other, so the next job's offsets and indices are fetched
while the current one is still expanding. ``dsp_ready`` is high when the
context that the next dispatch will use is free. Each stage (offset fetch,
offset reader, index fetch, expansion) works on the jobs in dispatch order
and marks its own progress in the context. A context is freed when the
expansion of its job ends, which is also the cycle in which ``idx_done`` is
pulsed. The bags of one job are expanded only after the previous job's
``idx_done``, so every token in flight belongs to one job.

A job with no bags fetches nothing and reports ``idx_done`` with zero bags,
so ``offsets[0]`` is then neither read nor checked.

Fetch
^^^^^

Offsets are fetched into a 32-beat buffer in bursts of up to 16 beats. The
offset reader takes them in order, one element per cycle, and checks each
one. An offset that is negative (INT32), at or above 2\ :sup:`32` (INT64) or
below its predecessor ends the job's offset stream with a bad marker. The
reader pushes the checked offsets into a 32-entry bag queue, and its latest
good offset is the limit up to which indices may be fetched.

Indices and weights are fetched in chunks that follow this limit. A chunk is
one index burst and, in the weighted-sum mode only, one weight burst over the
same index positions. A chunk ends at the first of these edges: 16 beats of
either stream, a 4 KB boundary of either stream, the free space of the stream
buffer, and the offset limit. Chunks under 64 indices are sent only at a
burst edge, at the end of the job or when none of the job's chunks is in
flight. The beat that holds a chunk edge is read by both neighbouring chunks,
and each writes only its own elements.

Control IDs 8 to 15 carry offset bursts and IDs 16 to 63 carry index and
weight bursts. An ID is held from its allocation until its burst commits.
The chunk fetcher looks up its free IDs one cycle before it allocates them,
so an ID freed in that cycle is used from the next chunk on.
Every return beat is registered, then written to its buffer. Bursts commit in
issue order, an index chunk when both of its bursts are complete. The
committed index position of the job is the point up to which indices may be
issued. A returned beat that completes the oldest chunk is readable by the
issue stage two cycles after it arrives, so an empty buffer adds only the
RAM write and read to the latency.

``idx_tag_busy`` is the OR over all held IDs of their tags, registered. It
stays high for a cancelled job until its last burst has returned. Beats of a
cancelled job are still written to the positions reserved for them, and the
positions are released only after the job's last chunk has committed.

Stream buffer
^^^^^^^^^^^^^

The index and weight buffer holds 1,024 positions. Positions are allocated
in order across jobs, and the issue stage frees them from the oldest open
bag's cursor. Each position is one word in one of ``BEAT_BYTES / 4`` banks
(16 in the large build, 8 in the small), so a returning beat is rotated onto
the banks and written in one cycle, and any position can be read in any
cycle. The index word is 33 bits: the low 32 bits of the index and a flag
that is set for a negative INT32 or an INT64 with non-zero upper half. Weight
words are 32 bits. At one index per cycle the buffer covers 1,024 cycles of
round trip.

Bags
^^^^

The walker pops one offset per bag from the bag queue. For each bag it picks
the slice with the most ``slc_free_beats`` among the slices that can take the
bag (the lowest slice number wins a tie), takes the lowest usable slot there
and presents the reservation to ``emb_out``. The slice is chosen one cycle
ahead and the slot from the current slot state, so a bag waits a cycle when
the chosen slice has filled up in between. The output memory address is
kept as a running sum of the output stride. When the reservation is accepted
the bag becomes an open bag with its own cursor. A walker can open one bag
every two cycles.

Each slice has eight bag slots. A job whose rows have more than
``ACC_SLOT_CHUNKS`` chunks (a dimension above 512) needs two slots' worth of
accumulators in ``emb_red``, so each of its bags takes an aligned pair of
free slots and its tokens carry the even slot. We mark the pair at
allocation and free both slots when ``red_slot_free`` names the even one.
Other bags take any single free slot.

Up to four bags are open, retired in bag order. Whether rows are short is
decided per job, as ``max(ceil(dim / LANES), row beats) < 3``.

* Rows that are not short: at most two bags are open, and only the oldest
  bag that still has indices issues. The second bag is reserved in advance so
  that its first row follows the last row of the previous bag.
* Short rows: up to four bags are open and issue round-robin, skipping a bag
  whose next index has not arrived. Rows of different bags interleave, and
  rows of one bag keep their index order.

An empty bag issues one ``KIND_END`` token with the empty flag, first and
last.

Rows
^^^^

The issue stage reads one position per cycle. A three-stage pipeline then
does the bounds check (negative or at least ``rows``), two 16 by 14 bit
partial products of the index and ``stride / 64`` (or of the index and 1 for
strides of 8, 16 and 32), and a three-operand add of the table base and the
shifted products. The result enters an eight-entry row queue. The issue
stage sends only while the queue and the pipeline hold fewer than eight rows.

The splitter takes one row from the queue and loads one piece per cycle into
the slice request register. A row of a table with a stride of 64 or more is
cut at 256-byte line boundaries, and each piece is one burst of at most
``PIECE_BEATS`` beats. A row of a table with a stride of 8, 16 or 32 bytes is
one one-beat piece at its own byte address. The pieces of a row are loaded
back to back and go to the bag's slice. ``sreq_row_beats`` is
``ceil(row bytes / BEAT_BYTES)`` (1 for the short strides).

The token fields that do not come from the row (slot, slice, bag, length and
output word address) are read from the open bag when the token is loaded.
``sreq_pos`` is the index position and 0 on ``KIND_END`` tokens.
``sreq_weight`` is 0x3F800000 on every token of a job that is not in the
weighted-sum mode and on ``KIND_END`` tokens.

Errors and cancel
^^^^^^^^^^^^^^^^^

* An index out of range under the zero policy becomes a ``KIND_ZERO`` token
  with the error flag, loaded together with an error event (code 1,
  ``ev_zero``, the bag and the index position).
* Under the fault policy it becomes an event with ``ev_fault`` and faults the
  job. No token is sent for it.
* A bad offset faults the job when the walker reaches it, with an event of
  code 8 whose bag is the bag that the offset would have ended (bag 0 for
  ``offsets[0]``) and whose position is 0.
* A control read with ``SLVERR`` or ``DECERR`` faults its job with an event
  of code 4 or 5, bag and position 0, when the beat is written. Errors of a
  job that is already cut are dropped.

A job is cut by ``cq_cancel`` of its tag or by one of its own faults. The
first cause decides the flag: aborted when ``cq_cancel_abort`` is set with
the cancel, error otherwise. From the cycle after the cut no new bag is
opened and no further token of the job is loaded, except that a row whose
first piece has been loaded finishes its pieces. Every open bag whose last
token has not been loaded is closed with one ``KIND_END`` token that carries
the flag and ``bag_last``, and ``bag_first`` when none of its tokens was
sent. A reservation already presented to ``emb_out`` is completed and then
closed the same way. The rest of the job's offsets and indices are discarded
once their bursts have returned, and ``idx_done`` reports the bags reserved.

Error events leave through a four-entry queue. Control read errors take it
first, then bad offsets, then index events. A token that needs an event
waits for room in the queue. ``idx_done`` waits until the queue is empty.
