Port slice read path
~~~~~~~~~~~~~~~~~~~~

A port slice is ``emb_slice``. It holds the read engine ``emb_rd``, the
reorder buffer ``emb_rob``, the converter ``emb_deq`` and the reducer
``emb_red``, and it has no logic of its own. This section covers ``emb_rd``
and ``emb_rob``, whose outer interfaces are given above.

Token flow
^^^^^^^^^^

We take one token per cycle from the slice request into a 32-entry intake
queue. The queue is a 1R1W RAM with a four-entry output buffer in flops, and a
token that finds the RAM path empty goes straight into the buffer, so it can
be allocated in the cycle after its handshake. The RAM's write enable, write
data and read enable come from flops: a token is written a cycle after its
handshake, and a read is decided a cycle ahead from the counts of the next
cycle. ``sreq_ready`` is a flop too, set from the next cycle's count, and is
low until ``init_done``. The queue holds a whole bag
of one-piece rows while the reorder buffer is full. Its depth was chosen
when ``emb_idx`` had one request register for all slices. ``emb_idx`` now
has a row queue and a request register per slice, so a slice that holds
``sreq_ready`` low holds up only its own bags at any depth. The token at the
head of the queue is given reorder buffer space in token order:

* A row piece takes ``sreq_beats`` consecutive beats of the 512-beat buffer.
  Pieces of one row follow each other, so a row always occupies one
  contiguous run of beats. The first piece of a row also takes a row entry.
* A ZERO or END token takes a row entry and no beats.

A row entry is one of 256 places in the row queue, which is kept in token
order. Allocation waits until the beats and the row entry are free, so
``rready`` stays high from ``init_done`` on. ``slc_free_beats`` is the free
beat count less the beats of pieces still in the intake queue, and it is
registered.

Allocated row pieces look up the row cache (next section), and hits never
reach the AXI port. Misses and non-allocating reads leave the cache's issue
register for a 12-entry issue queue (``RC_ISSQ``) in ``emb_rd``, whose room
the cache holds as credits. A read that finds the queue empty goes to the
AR arbiter in the cycle it arrives. The piece at the head takes
the oldest free ID from the free ID list and is sent as one INCR burst at
``sreq_addr`` with ``ARLEN`` = beats - 1. The address is used as given, so a
row of an 8, 16 or 32-byte stride that is read without allocating goes out at
its own address and its byte offset in the beat is delivered on
``dlv_offset``. The free ID list is filled
with IDs 0x00 to 0xBF on port 0, or 0x00 to 0xFF on the other ports, during
the initialization sweep, and an ID returns to it with the last beat of its
burst.

On port 0 a control read request is arbitrated round-robin with the row
pieces for the AR register, and goes out with ID ``CTRL_ID_BASE`` +
``crd_req_id``. R beats with IDs from 0xC0 up leave on ``crd_ret_*`` one cycle
after they are taken. On the other ports ``crd_req_ready`` and every
``crd_ret_*`` output are zero.

Read returns
^^^^^^^^^^^^

A row beat is registered at the port, looks up its ID in a 256-entry table of
next beat address and row entry, and is written one cycle later. The table
entry is written at issue and its beat address steps on every beat, so bursts
of different IDs may interleave freely. ``EXOKAY`` counts as ``OKAY``.

The beat storage is eight banks of 64 beats (``emb_ram_1p``), selected by the
low three bits of the beat address. A delivery read and an R beat write go to
the banks in the same cycle. When both want one bank, the read goes ahead and
the written beat waits in that bank's one-beat write buffer, which drains in
the next cycle that the bank is not read. Only when the buffer is still full
and another beat for the same bank arrives is the read held for one cycle. A
read of a beat that still sits in the buffer takes it from the buffer.

Row completion
^^^^^^^^^^^^^^

Every row entry has a counter of missing beats in flops. Allocation adds the
piece beats, each written beat takes one away and a cancelled piece takes its
beats away, all three possibly in the same cycle. A row is complete when its
counter is zero, which is registered per entry so that the head of the queue
only needs a 256-to-1 multiplexer. Each entry also records a read error (the
response of the first errored beat decides between SLVERR and DECERR), a cut
and whether the cut came from an abort. These flags are cleared when the
entry is reused.

Pieces are checked against ``cq_cancel`` at the head of the issue queue. A
piece of a cancelled tag is dropped there without taking an ID. The drop is
registered, and ``cnl_*`` mark its row entry cut and take its beats away in
the next cycle. Pieces that already have their AR are read as usual.

Delivery
^^^^^^^^

Row entries are prefetched from the row queue RAM into a four-entry head
queue, so a new row can start in every cycle. The row RAM is written from
flops a cycle after the last piece of a row is allocated, and each fetch is
decided a cycle ahead, so its read enable is a flop as well. A row is in the
head queue four cycles after its allocation. A hit of ``b`` beats is seen
complete ``2 + b`` cycles after its allocation, so a two-beat hit is ready
in that same cycle and a longer hit later. A one-beat hit row and a ZERO or
END token are ready a cycle before they reach the head queue. On an idle
reorder buffer all of these reach ``dlv_valid`` six cycles after their
allocation. One-beat rows and tokens took five before the row RAM's write
and fetch were registered. A two-beat hit waits for its own completion, so
the latency bag, whose rows have two beats, does not see the change. The
head row is handled as follows.

.. list-table::
   :header-rows: 1

   * - Head row
     - Delivered as
   * - ZERO or END token
     - one cycle at once, with its own kind and flags
   * - Row, complete, no error, not cut
     - the meta beats (INT8, INT4), then every beat, one per cycle
   * - Row, complete, cut
     - one ZERO token, ``dlv_cut``, flag aborted (abort) or error (fault),
       no error event
   * - Row, complete, error, zero policy
     - one ZERO token with the error flag, event code 2 or 3 with ``ev_zero``
   * - Row, complete, error, fault policy
     - one ZERO token, ``dlv_cut`` and the error flag, event with ``ev_fault``

The meta beat of a quantized row is the beat that holds byte ``offset +
dim`` (INT8) or ``offset + ceil(dim / 2)`` (INT4) of the row. The next beat
is also sent as a meta beat when the scale and bias (4 or 8 bytes) run past
the end of the first. The descriptor and bag fields (``bag_len``,
``out_addr``, format, scale, dimension, pooling, output format) come from a
per-slot table written by each bag's first token, which is safe because a
slot is not reused before ``emb_red`` has taken the bag's last token. The
table has an entry for each of the eight slots, and a bag that holds a slot
pair uses only the entry of its even slot.

Optimizer reads
^^^^^^^^^^^^^^^

``emb_opt`` reads rows and Adagrad state words through the slice of the port
that will write them back. Its pieces arrive on ``orq_*``, are given ROB space
in the same allocation stage as forward tokens and are read from memory as
ordinary row bursts, but they leave the ROB on ``odl_*`` and never reach
``emb_deq``.

* A two-entry flop queue takes one piece per cycle. ``orq_ready`` is the
  queue's room and is low until ``init_done``.
* A read group is the pieces from ``orq_row_first`` to ``orq_row_last``. A row
  is one group of up to 17 pieces and a state word is a one-beat group of its
  own, so every group takes one row entry and a contiguous run of beats, just
  as a forward row does.
* Allocation alternates between the intake queue and the optimizer queue, one
  row or group at a time, within the optimizer's share below. Once a row or
  group has its first piece allocated, the same source keeps the port until
  its last piece. A forward row held by the fence never blocks a group,
  because the write that releases the fence may be waiting for that group.
* ``rd_opt_beats_q`` counts the ROB beats held by groups, from allocation
  until the group leaves the ROB (``rel_opt`` and ``rel_beats`` from
  ``emb_rob``). While the slice has forward work, a group may start only
  when that count is zero or below ``bwd_read_limit`` (the
  ``BWD_READ_LIMIT`` register). Forward work is a token at the head of the
  intake queue that the fence does not hold, or any ROB beat not held by a
  group. The second term matters because the forward tokens have gaps, and
  groups would otherwise fill the ROB space that forward rows free in them.
  With no forward work, groups start whenever the ROB has room.
* A group goes through the cache's lookup pipeline with ``lkp_nocache`` set,
  only to keep its place in the issue order. It never hits, merges or
  allocates, and it is not counted in the cache counters (see the row cache
  section).
* Its beats do not count in ``slc_free_beats`` while it waits, because
  ``emb_idx`` steers bags by that figure and the optimizer has reserved its own
  buffer.

The share cannot starve a backward job. A group may always start when the
count is zero, and the count falls as groups leave the ROB in order, so a
group at the head of the optimizer queue waits at most for the groups already
held to leave and for one forward row. Each slice therefore keeps at least one
group in flight, and the optimizer gets at least one row per slice per ROB
turnover beside forward traffic that never stops. Only timing depends on
the limit. The hazard table, the invalidation and the row fence decide what
each read returns, and none of them looks at the allocation order.

A group is delivered once every beat of it has landed, in ROB order with the
forward rows of the slice. ``odl_*`` has no ready, so a group at the head
never waits for room in the delivery queue. Its items pass the same read
stage as forward items, one cycle after the read.

.. list-table::
   :header-rows: 1

   * - Group at the head
     - Delivered on ``odl_*`` as
   * - complete, no error, not cut
     - every beat in order, one per cycle but for a one-cycle bank hold,
       ``odl_first`` on beat 0 and ``odl_last`` on the last beat,
       ``odl_offset`` the byte offset of the group start, ``odl_resp`` OKAY
   * - complete, error
     - one item with first and last set, no data, ``odl_resp`` the response
       (SLVERR or DECERR) of the first errored beat to land
   * - complete, cut by a cancel
     - one item with first and last set, no data, ``odl_resp`` SLVERR and
       ``odl_cut``

``odl_entry``, ``odl_state`` and ``odl_tag`` repeat the group's ``orq_entry``,
``orq_state`` and ``orq_tag`` on every item. A group raises no error event,
because ``emb_opt`` logs its own errors. A cancelled tag's pieces are dropped
or read exactly as forward pieces are, and the group then leaves as a cut item
once its issued beats have returned, which is when ``emb_opt`` may release its
hazard entry.

Row fence
^^^^^^^^^

``emb_fence`` sits in the slice beside the intake queue. In every cycle the
intake queue works out which token will be at its head in the next cycle,
and ``emb_rd`` sends that token's first byte on ``fnc_next_addr`` and the
last byte of its row's last beat on ``fnc_next_last``. The fence compares
the row's sectors with its entries as they will be in the next cycle (this
cycle's set and clear applied) and registers the answer as ``fnc_stall``.
The last byte is worked out as each token enters the intake queue, from its
address and the row's beat count ``sreq_row_beats``, and travels in the
token. It is exact because a row of a stride of 64 bytes or more starts on
a sector and one of a smaller stride lies in one beat.
The first piece of a forward row heeds ``fnc_stall`` in every cycle that it
waits at the head. While it is high the row is neither looked up nor
allocated, and allocation goes on with optimizer groups. ``wfn_*`` come
straight from ``emb_opt``'s registers, so an entry holds rows from the cycle
after its set and frees them in the cycle after its clear, exactly as the
unregistered compare of the earlier design did. The contract with
``emb_opt`` below is therefore unchanged, and the bound checkers assert
that the head's address and last byte equal those sent a cycle before and
that the registered answer follows the hold rule for that cycle's entries.

.. list-table::
   :header-rows: 1

   * - Counter
     - Steps by one
   * - ``fnc_passed``
     - in the cycle after the first piece of a forward row is allocated,
       so a row counts once it has passed the check
   * - ``fnc_delivered``
     - in the cycle after a forward row leaves the ROB, whether as data, a
       zero row after an error or a cut row

Both counters are 16 bits and free running, and optimizer groups, ZERO and
END tokens count in neither. Every row counted in ``fnc_passed`` is counted
in ``fnc_delivered`` once it leaves, in ROB order, so ``emb_opt`` can wait for
the rows that passed before a set.

``rd_tag_busy[t]`` is also set in the cycle that the first piece of an
optimizer group is taken, and falls when the group leaves the ROB.

A row's beats and its row entry are freed in the cycle its last item is read.
Items pass a one-cycle read stage into a four-entry delivery queue, and a new
item is read only while the queue and the read stage together have room. The
head of the delivery queue is a register, so ``dlv_*`` leave from flops. The
error events go through a two-entry queue, whose ``ev_valid`` is a flop. A
row that needs an event waits until it has room.

``rd_tag_busy[t]`` is also set in the cycle that a row's first token is
taken, so it covers pieces still queued, reads outstanding and rows waiting
in the buffer. Optimizer groups are counted the same way.

Interface between emb_rd and emb_rob
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Direction
     - Meaning
   * - ``slt_write``
     - 1
     - rd to rob
     - a bag's first token is taken, write the slot table from ``sreq_*``
   * - ``alc_valid``
     - 1
     - rd to rob
     - allocate the head token this cycle, no ready
   * - ``alc_kind``, ``alc_first``, ``alc_last``
     - 2, 1, 1
     - rd to rob
     - token kind, first and last token of its row
   * - ``alc_beats``, ``alc_offset``
     - 4, 6
     - rd to rob
     - piece beats (0 for tokens), byte offset of the piece in its beat
   * - ``alc_tag``, ``alc_slot``, ``alc_bag_first``, ``alc_bag_last``
     - 4, 3, 1, 1
     - rd to rob
     - as on the slice request
   * - ``alc_weight``, ``alc_pos``, ``alc_flags``
     - 32, 32, 3
     - rd to rob
     - as on the slice request
   * - ``alc_opt``, ``alc_entry``, ``alc_state``
     - 1, 6, 1
     - rd to rob
     - the piece belongs to an optimizer group, its hazard entry and state
       flag
   * - ``alc_start``, ``alc_row``
     - 9, 8
     - rob to rc
     - first beat and row entry given to the piece, flops, straight to the
       cache's C-stage registers
   * - ``rob_free_beats``, ``rob_free_rows``
     - 10, 9
     - rob to rd
     - free beats and row entries, registered
   * - ``cnl_valid``, ``cnl_row``, ``cnl_beats``, ``cnl_abort``
     - 1, 8, 4, 1
     - rd to rob
     - a piece was dropped by a cancel in the cycle before, flops
   * - ``rwr_valid``, ``rwr_addr``, ``rwr_row``, ``rwr_data``, ``rwr_resp``
     - 1, 9, 8, ``DATA_W``, 2
     - rd to rob
     - an R beat for a beat of a row, flops, no ready
   * - ``cwr_valid``, ``cwr_addr``, ``cwr_row``, ``cwr_data``, ``cwr_resp``
     - 1, 9, 8, ``DATA_W``, 2
     - rc to rob
     - a cache beat, only in cycles without an R beat. ``emb_rob`` muxes the
       two onto its write port
   * - ``rel_valid``, ``rel_tag``, ``rel_row``
     - 1, 4, 1
     - rob to rd
     - a row or group of the tag has left the ROB, and it was a forward row

``emb_rd`` checks ``alc_beats`` against ``rob_free_beats`` and a new row
against ``rob_free_rows`` itself. Both counts already include every earlier
allocation, so the check is exact.

Timing and rates
^^^^^^^^^^^^^^^^

A piece that misses the cache, with every queue empty, goes through the
slice as follows. Cycle 0 is the cycle it heads the intake queue.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Unit
     - Event
   * - -1
     - ``emb_rd``, ``emb_fence``
     - the piece is the next head, its first and last byte go out on
       ``fnc_next_addr`` and ``fnc_next_last`` and the answer is registered
   * - 0
     - ``emb_rd``, ``emb_rob``, ``emb_rc``
     - ROB allocation and tag read (T)
   * - 1
     - ``emb_rc``
     - decision in C, loaded into the issue register
   * - 2
     - ``emb_rd``
     - the read reaches the empty issue queue and the AR arbiter, the AR
       register loads
   * - 3
     - ``emb_rd``
     - ``ARVALID``
   * - 3
     - ``emb_rc``
     - the credit is back (``iss_credit``), usable by a lookup in cycle 4

A dropped piece leaves the queue in cycle 2, and its row entry is cut in
cycle 3. A hit writes its first beat into the ROB in cycle 2 (see the row
cache section).

A row beat reaches the write stage two cycles after its R handshake, its row
can be seen as complete one cycle later, and the read stage and delivery
queue add two more, so the last beat of a row at the head can be on
``dlv_valid`` five cycles after its R handshake.

A group on ``odl_*`` leaves at the same pace as a forward row on
``dlv_*``.

The cycle that a miss spends in the cache's issue register costs no forward
throughput, although the short windows of ``make throughput`` move when it
is added. The earlier attempt, which sent every read through the cache's
issue queue, lowered ``tp_d16`` from 0.541 to 0.481 and ``tp_wsum_int64``
from 0.891 to 0.853 on the large build, and these are the causes:

* Any change of a cycle reshuffles the memory model's random stream, and
  the 20,000-cycle window of a run scatters by about 0.02 over seeds. Over
  100,000 cycles ``tp_wsum_int64`` gives 0.872, 0.865, 0.857 and 0.868 on
  seeds 1 to 4 with the RTL of fcaa27e and 0.863, 0.876, 0.859 and 0.871 with
  the added cycle, both in the earlier attempt and in this design, so the
  means (0.866 and 0.867) are equal.
* ``tp_d16`` has two operating points, near 0.54 and near 0.43, on the
  RTL of fcaa27e as well, and the seed decides which one a run settles in.
  Rows of dimension 16 are one chunk, so consecutive rows of one bag use the
  same accumulator, which the reducer's add loop takes only every third
  cycle. When all eight bag slots of a slice are busy, ``emb_idx`` admits
  one new bag per released slot, the slice sees rows of one bag at a time,
  the reducer runs at a third of a row per cycle, bags hold their slots
  longer and the state sustains itself. The read path is not the limit in
  either state (the intake queue is empty in over half of the cycles, and
  no read waits for the issue queue, a free ID or the AR register).

On the small build ``rings`` and ``commit_swap_short`` failed on seed 1
with the added cycle, as they did with the earlier attempt (10:20 against
a share of at least 2.5, and 0.947 against 0.95). Both checks were decided
outside the slice:

* In ``rings`` every job of the weighted part was one bag of 16 rows, so
  the expander finished a ring's jobs faster than its next commands, which
  are control reads on port 0, came back. The weighted round-robin then
  skips that ring, as the specification allows. The check counts from the
  fifth bag until one ring has 20, so one or two dispatches moved by that
  race decided it, and the RTL of fcaa27e shows the late command too. The
  weighted part now uses jobs of 64 rows, which take longer to expand than
  a command fetch, and prints the turns whose length is not the ring's
  weight (none in any run since).
* ``commit_swap_short`` divided two 6,000-cycle windows, the first inside
  a warm-up drift of table 0 (about 0.90 for the first 15,000 to 20,000
  cycles, about 0.875 after), and one window scatters by about 0.026. The
  RTL of fcaa27e failed it on seed 6 (0.926). It now starts after 20,000
  cycles and sums four pairs of windows, which passes every seed run,
  before and after this change.

At one R beat per cycle the 512 beats of the buffer are the limit, because a
beat is held from allocation until every older row has been delivered, which
is about the longest read latency plus the queueing in the memory. Quantized
rows add one or two meta beats per row to the delivery, so short INT8 and
INT4 rows are limited by delivery at one item per cycle.

RAM requests
^^^^^^^^^^^^

A RAM input that fans out to more than one macro tile is driven from a flop
wherever a register costs no cycle of the hit latency. The table lists every
RAM input of the slice's read path that is driven by logic on some build.

.. list-table::
   :header-rows: 1

   * - RAM
     - Inputs
     - Tiles (large, small)
     - Driven by
   * - intake queue (``emb_rc_intake``)
     - write enable, write data, read enable
     - 4, 4
     - flops: the write register and the read decided a cycle ahead
   * - row queue (``emb_rob``)
     - write enable, write data, read enable
     - 4 (write data 2), 4 (write data 2)
     - flops: the write register and the fetch decided a cycle ahead
   * - beat storage banks (``emb_rob_store``)
     - enable, write enable, address
     - 2, 1
     - logic: the head row's beat address and the write buffer's choice
   * - row cache data banks (``emb_rc_data``)
     - enable, write enable, address
     - 2, 1
     - logic: the hit decided in C and the fill write

The last two stay logic on the large build. A register in front of the beat
storage would read a complete row a cycle later, and one in front of the
data banks would read a hit a cycle later, and either would make the
cache-hit bag take 49 cycles against the 48 of the requirement.

Unit test
^^^^^^^^^

``make test-unit-rob`` runs ``emb_rd``, ``emb_rc`` (no way enabled),
``emb_rob`` and ``emb_fence`` against a memory model with random latency,
return order, R gaps and error beats, on both builds. Forward rows and
optimizer groups are checked against the testbench's own expectation of every
item, and the AR stream against the pieces in order. The fence tests set
entries over forward rows, and check that no row with a sector in an
entry's row or holding its state word is allocated from two cycles after
the set to one cycle after the clear, that a row is held only in those
cycles of such an entry, and that the counters follow allocation and
release exactly.

.. list-table::
   :header-rows: 1

   * - Test
     - What it adds
   * - ``opt_reads``
     - 300 optimizer rows, half with a state word, mixed into forward traffic
   * - ``opt_read_errors``
     - SLVERR and DECERR beats on 15% of bursts of both kinds
   * - ``opt_cancel``
     - four cancels, half of them on a tag with optimizer pieces still to
       issue, so cut groups are seen
   * - ``fence_opt``
     - fenced forward rows released only after an optimizer group queued
       behind them is delivered
   * - ``fence_counters``
     - fences without optimizer traffic, with errors and cancels
   * - ``fence_ranges``
     - entries that end inside the row, start inside it, contain it, end
       or start one sector outside it, or hold a state word inside it with
       and without the state flag, each of which must meet its row at the
       check at least once, held or passed as the rule says
   * - ``fence_ranges_opt``
     - the same beside optimizer reads, with each entry cleared after an
       optimizer group queued behind its row is delivered
   * - ``idle_timing``
     - single tokens on an idle buffer, with the cache's class 0 allowed
       every way: a one-beat hit row, a ZERO token and an END token must
       reach ``dlv_valid`` six cycles after their allocation, and a two-beat
       hit is reported
   * - ``opt_stream_rate``
     - optimizer rows alone at 150 to 400 cycles of latency, delivery of at
       least 0.85 beats per cycle
   * - ``mixed_rate``
     - the forward rate stream with Adagrad-like groups beside it, at least
       0.85 beats per cycle in all

We ran the two rate tests one at a time with ``make test-unit-rob`` and
``UNIT_PLUSARGS=+test=<name>`` on the RTL of b4c279c, seed 1. Each figure is
taken from the test's ``METRIC`` line (``odl_beats_per_cycle``,
``r_beats_per_cycle`` and ``dlv_beats_per_cycle``), which the target prints
and ``build/unit/rob-<build>/run.log`` keeps.

.. list-table::
   :header-rows: 1

   * - Test
     - Figure
     - Large
     - Small
   * - ``opt_stream_rate``
     - ``odl`` beats per cycle
     - 0.974
     - 0.948
   * - ``mixed_rate``
     - R beats per cycle (forward delivery, optimizer delivery)
     - 0.853 (0.819, 0.032)
     - 0.881 (0.849, 0.030)

The groups of ``mixed_rate`` get little of the port while forward rows wait,
because the test runs with ``bwd_read_limit`` at its reset value of 16 beats.
With the share open (``+bwd_read_limit=1023`` added to ``UNIT_PLUSARGS``) the
same test gave 0.990 (0.468, 0.525) on the large build and 0.967 (0.467,
0.495) on the small build.
