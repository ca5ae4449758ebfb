Forward expander (emb_idx)
~~~~~~~~~~~~~~~~~~~~~~~~~~

The forward expander turns each dispatched forward job into a stream of slice
tokens. It reads the offsets, indices and weights of the job through the
control read port, opens bags on the port slices and sends every row as one
or more line pieces. On the large build it issues up to two rows per cycle
(``IDX_LANES`` = 2), on the small build one. Each slice has its own row queue
and request register, so a slice that holds ``sreq_ready`` low holds up only
its own bags. The unit is split into seven modules.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``emb_idx``
     - job contexts, dispatch, cancel and fault handling, error event queue,
       ``idx_done``, job fields of the tokens in the request registers
   * - ``emb_idx_fetch``
     - offset and index fetchers, control read IDs, in-order commit of
       bursts
   * - ``emb_idx_ret``
     - return register, beat placement per control ID, control read errors
   * - ``emb_idx_offs``
     - offset beat buffer, offset reader and checks, bag queue
   * - ``emb_idx_sbuf``
     - index and weight stream buffer, one read port per lane
   * - ``emb_idx_bag``
     - bag walker, slice steering, output reservation, open bags and issue
       on the lanes
   * - ``emb_idx_row``
     - bounds check and row address per lane, row queue, line pieces and
       request register per slice

Jobs
^^^^

The unit holds four job contexts (``IDX_JOBS``), used in dispatch order.
Each stage (offset fetch, offset reader, index fetch, bag walker, done) works
on the jobs in that order and marks its own progress in the context.
``dsp_ready`` is high when the context that the next dispatch will use is
free and fewer than three jobs (``IDX_AHEAD``) are waiting for or in the
walker. The offsets and indices of the next two jobs are then fetched while
one job expands, which covers the two memory round trips (offsets, then
indices) of a job of 512 rows. A fourth job ahead would only let short jobs
be dispatched faster than the command fetch of a heavily weighted ring can
follow, and the ring weights would no longer set the order.

The walker moves on to the next job as soon as it has reserved the last bag
of the current one, so the next job's bags open while the previous job's
rows are still in the row pipeline. Every token carries its context number,
and the pipeline reads the job fields (table base, stride, rows, format,
policy, cut and abort flags) by that number. Two or more jobs can therefore
be in flight between the issue stage and the slices at once.

A job is done, ``idx_done`` is pulsed and its context is freed, when the
walker has finished it, none of its bags is open, none of its tokens is in
the lanes, the row queues or the request registers, its fetches have ended
and the event queue is empty. Jobs are done in dispatch order. The last token
of a job has been taken by its slice at least one cycle before ``idx_done``,
and ``rd_tag_busy`` is set combinationally by that handshake, so the job's
tag is busy without a gap.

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

Control IDs 8 to 15 carry offset bursts and IDs 16 to 47 carry index and
weight bursts (IDs 48 to 63 belong to the backward units). An ID is held
from its allocation until its burst commits. The chunk fetcher looks up its
free IDs one cycle before it allocates them, so an ID freed in that cycle is
used from the next chunk on. Every return beat is registered in the shared
control read return register (``emb_crd_ret``, also used by the backward
units), then written to its buffer. The beat's placement (context, buffer
position and lanes) is looked up by its ID in the same cycle and registered
beside it. Bursts commit in issue order, an index chunk when both of its
bursts are complete. The committed index position of the job is the point up
to which indices may be issued. A returned beat that completes the oldest
chunk is readable by the issue stage two cycles after it arrives.

``idx_tag_busy`` is the OR over all held IDs of their tags, registered. It
stays high for a cancelled job until its last burst has returned. Beats of a
cancelled job are still written to the positions reserved for them, so the
buffer tail does not move while any live job is cut, and the positions are
released once the cut job is done.

Stream buffer
^^^^^^^^^^^^^

The index and weight buffer holds 1,024 positions. Positions are allocated
in order across jobs, and the tail follows the oldest open bag's cursor. Each
position is one word in one of ``BEAT_BYTES / 4`` banks (16 in the large
build, 8 in the small), so a returning beat is rotated onto the banks and
written in one cycle. Each lane reads one position per cycle, and the issue
stage never gives two lanes the same bank in one cycle.

A position holds its index in the upper 32 bits of a 64-bit word and its
weight in the lower 32 bits. Index and weight beats arrive in separate
bursts, so each write is masked to its own half. Every bank is one register
file macro behind ``emb_ram_1r1w_mask`` (``fakeregfile_64x64`` on the large
build, ``fakeregfile_128x64`` on the small one). The large build's banks hold
exactly 4,096 bits and would stay in flops under the usual mapping rule, so
the buffer sets ``FLOP_BITS`` to 0. The row stage takes the read word in the
cycle after the read, and no ``HOLD`` is set.

The return path hands over a 33-bit index: the low 32 bits and a flag that
is set for a negative INT32 or an INT64 with a non-zero upper half. We store
a flagged index as 0xFFFFFFFF, which is out of range for every table because
``rows`` is at most 2\ :sup:`32` - 1, and the read sets the flag again when
the stored index is all ones. An INT64 index of exactly 2\ :sup:`32` - 1 is
therefore read back flagged, and it is out of range either way.

Bags
^^^^

The walker pops one offset per bag from the bag queue and can open a bag in
every cycle. For each bag it picks, among the slices that have a usable slot,
the slice with the fewest open bags, and of those the one with the most
``slc_free_beats`` (the lowest slice number wins a tie). The count includes
the bag opened in the same cycle, so bags opened back to back spread over
the slices. The slice is chosen one cycle ahead and the slot from the current
slot state, so a bag waits a cycle when the chosen slice has filled up in
between. The lowest usable slot is taken and the reservation is presented to
``emb_out``. The output memory address is kept as a running sum of the
output stride. When the reservation is accepted the bag becomes an open bag
with its own cursor and its job's context number.

Each slice has eight bag slots. A job whose rows have more than
``ACC_SLOT_CHUNKS`` chunks (a dimension above 512) needs two slots' worth of
accumulators in ``emb_red``, so each of its bags takes an aligned pair of
free slots and its tokens carry the even slot. We mark the pair at
allocation and free both slots when ``red_slot_free`` names the even one.
Other bags take any single free slot.

Up to eight bags are open (``IDX_BAGS``), retired in bag order. Whether rows
are short is decided per job, as ``max(ceil(dim / LANES), row beats) < 3``.
The issue stage finds one candidate bag per slice:

* Rows that are not short: the oldest open bag of the slice that still has
  tokens to send. Bags of one slice are sent one after the other.
* Short rows: round-robin over the bags of the slice whose next index has
  arrived, up to the first bag of the slice whose rows are not short. Rows of
  different bags interleave, and rows of one bag keep their index order.

The lanes then take up to two candidates of different slices in rotating
slice order, when the slice's row queue has room. A second element read that
falls in the same buffer bank as the first waits a cycle. An empty bag issues
one ``KIND_END`` token with the empty flag, first and last.

Rows
^^^^

Each lane of the large build is a three-stage pipeline. In stage R the
stream buffer reads the position that the issue stage picked, from a
registered copy of the lane's read request, because the picks of two lanes
over four slices take most of a cycle and leave no room for the bank read
behind them. The small build has one lane and reads the buffer in the issue
cycle, so its lane has only stages A and B. In stage A the buffer word arrives and
goes straight into the bounds check (negative or at least ``rows``) and two
16 by 14 bit partial products of the index and ``stride / 64`` (or of the
index and 1 for strides of 8, 16 and 32). Stage B adds the table base and the
shifted products. The row then enters the eight-entry row queue of the bag's
slice, or passes it in the same cycle when the queue is empty and the
splitter takes it. The issue stage sends to a slice only while its queue and
the lane stages hold fewer than eight of its rows.

Each slice has its own splitter, which takes one row from its queue and
loads one piece per cycle into the slice's request register. A row of a
table with a stride of 64 or more is cut at 256-byte line boundaries, and
each piece is one burst of at most ``PIECE_BEATS`` beats. A row of a table
with a stride of 8, 16 or 32 bytes is one one-beat piece at its own byte
address. The pieces of a row are loaded back to back. ``sreq_row_beats`` is
``ceil(row bytes / BEAT_BYTES)`` (1 for the short strides).

The token fields that do not come from the row (slot, bag, length and output
word address) are read from the open bag when the token is loaded. The job
fields (``sreq_tag``, format, dimension, pooling, output format,
``sreq_table``, ``sreq_version``, ``sreq_class``) are read from the job
context of the token held in the register. ``sreq_pos`` is the index
position and 0 on ``KIND_END`` tokens. ``sreq_weight`` is 0x3F800000 on every
token of a job that is not in the weighted-sum mode and on ``KIND_END``
tokens.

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

The splitters of the slices offer their index events round-robin. A job is
cut by ``cq_cancel`` of its tag or by one of its own faults. The first cause
decides the flag: aborted when ``cq_cancel_abort`` is set with the cancel,
error otherwise. From the cycle after the cut no new bag is opened and no
further token of the job is loaded, except that a row whose first piece has
been loaded finishes its pieces. Every open bag of the job whose last token
has not been loaded is sent one close token, which leaves as a ``KIND_END``
token with the flag and ``bag_last``, and ``bag_first`` when none of its
tokens was sent. A close token whose bag has meanwhile sent its last token
is dropped, and the bag is freed only when its close token has left, so no
token is ever read against a reused bag entry. A reservation already
presented to ``emb_out`` is completed and then closed the same way. The rest
of the job's offsets and indices are discarded once their bursts have
returned, and ``idx_done`` reports the bags reserved.

Error events leave through a four-entry queue. Control read errors take it
first, then bad offsets, then index events. A token that needs an event
waits for room in the queue. ``idx_done`` waits until the queue is empty.

Known limits
^^^^^^^^^^^^

* The issue stage finds its candidates by scanning the eight open bags once
  per slice and the job fields are read through four-way multiplexers by
  context number. In synthesis (``make synth-large/emb_idx`` on 2bb9f56) the
  issue stage ends at 2,275.7 ps of the 2,500 ps cycle (the job's cut flag
  through the candidate scan and the lane picks), so everything it feeds is
  registered first: the stream buffer's read request, stage R and the copy
  of the issued tokens that the per-job token counters add.
* The row queues (eight rows of 122 bits per slice) and the job contexts are
  flops.
* An index is always written to the stream buffer and read back, even when
  the buffer is empty, so a returned index reaches the slice request
  handshake five cycles after the return register on the large build and
  four on the small one (the latency table in the design notes counts it).
* The row queue bypass puts the three-operand address add and the piece
  split in one cycle, and stage A puts the buffer output and the partial
  products in one cycle.
