Row cache slice
~~~~~~~~~~~~~~~

Every port slice has its own row cache ``emb_rc``. It sits between the
reorder buffer allocation in ``emb_rd`` and the AR issue, so a row piece
already owns its ROB beats and row entry when it looks up the cache. The
ROB stays the only ordering point: hit beats, fill beats, replayed beats and
zero-row tokens all land in beats that were allocated in token order, and
rows leave in that order whatever the cache did with them.

The cache is 8-way set-associative with 256-byte lines of four 64-byte
sectors and a valid bit per sector.

.. list-table::
   :header-rows: 1

   * - Figure
     - Large build
     - Small build
   * - capacity per slice
     - 64 KB
     - 32 KB
   * - sets (``RC_SETS``)
     - 32
     - 16
   * - set index
     - address bits 12 to 8
     - address bits 11 to 8
   * - line tag (``RC_LTAG_W``)
     - address bits 47 to 13 (35 bits)
     - address bits 47 to 12 (36 bits)
   * - beats per line, per sector
     - 4, 1
     - 8, 2
   * - MSHRs, merge entries, hit queue, issue credits (``RC_ISSQ``)
     - 64, 64, 4, 12
     - 64, 64, 4, 12

A line is known by (table, version slot, line tag), so two versions of a
table never alias and neither do two tables that share memory. A piece never
crosses a line, so it touches one line and a contiguous run of its beats.
The sectors it touches are the sectors that hold any of those beats.

Tables
^^^^^^

.. list-table::
   :header-rows: 1

   * - Table
     - Entries
     - Contents
     - Kept in
   * - line tags
     - one per (set, way)
     - line tag
     - one ``emb_ram_1p`` per way, ``RC_SETS`` x ``RC_LTAG_W``, all eight
       read together
   * - line state
     - one per (set, way)
     - four sector valid bits, pending, table, version slot
     - flops
   * - replacement
     - one per set
     - 3-bit round-robin pointer
     - flops
   * - data
     - one per (set, way, beat)
     - the beat
     - four ``emb_ram_1p`` banks of 256 x ``DATA_W``, one per sector
   * - MSHRs
     - 64
     - state, stale, error and its response, table, version, line address,
       set, way, first and last line beat, merge list head and tail,
       install and replay flags
     - flops
   * - merge entries
     - 64
     - next entry, first line beat, beats, ROB beat, ROB row entry
     - flops
   * - hit queue
     - 4
     - set, way, first line beat, beats, ROB beat, ROB row entry
     - flops
   * - issue register
     - 1
     - address, beats, ROB beat, ROB row entry, tag, MSHR and its valid
       bit, first line beat
     - flops (the issue queue behind it is in ``emb_rd``)
   * - way masks
     - 8 classes
     - ``class_mask``, read live from the control plane
     - the control plane

A line is *present* for a piece when its tag, table and version match and
at least one of its sectors is valid. A line is *pending* while an MSHR
owns its way, from the allocation until the MSHR is freed. The tag RAM is
written only when a fill installs, so between allocation and install the
tag RAM still holds the way's previous tag, whose valid bits are already
clear.

Pipeline
^^^^^^^^

We number the cycles of one piece from its ROB allocation.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - 0
     - T (tag read)
     - The token at the head of the intake queue is given ROB space. For a
       row piece the eight tag RAMs are read at its set, and its (table,
       version, line address) is compared with every MSHR in state FILL
       that is not stale. The lowest matching MSHR is registered
   * - 1
     - C (compare)
     - The eight tags are compared, the line state of the set is read from
       the flops and the piece is decided (next section). A hit whose beat
       0 can be read in this cycle addresses the data bank directly
   * - 2
     - D (data read)
     - the data bank returns beat 0 of the hit, which is written into the
       ROB in the same cycle
   * - 2 + k
     - D
     - beat k of the hit is written into the ROB
   * - 2
     - I (issue)
     - a read decided in C (miss or bypass) sits in the issue register and
       reaches ``emb_rd``. With its issue queue empty, ``emb_rd`` offers it to
       the AR arbiter in this cycle, so ``ARVALID`` can rise in cycle 3

The hit path therefore has no register between the tag compare and the data
bank address, and a hit writes its first beat into the ROB two cycles after
its allocation. The tag compare, the set's line state and the MSHR match
are all ready at the start of C, so nothing after the compare waits.

Allocation of a row piece in cycle 0 waits (a stall before the lookup,
never after it) while ``lkp_ready`` is low or ``fnc_stall`` is high for the
first piece of a forward row (optimizer groups may go ahead meanwhile).
``lkp_ready`` is a flop, set from the state of the next cycle. It is low in
a cycle when:

* an invalidation walks its lines;
* eight or more installs wait (``inst_urgent``), so an install takes the tag
  port;
* the hit queue has fewer free entries than pieces in T and C plus one,
  because the flop decides a cycle before the piece it admits is looked up;
* no issue credit is left.

``emb_rc`` holds ``RC_ISSQ`` (12) credits, one for each entry of the issue
queue in ``emb_rd``. Every lookup takes one in T. A piece that issues no
read (hit, merge) gives it back one cycle after C, and a read gives it back
when ``emb_rd`` returns it on ``iss_credit``, one cycle after the read
leaves the queue. A credit is held for at least four cycles (T, C, I and
the return), so four credits keep one lookup a cycle going. The earlier
design admitted up to eight pieces between T and the AR register. The issue
register and the credit return each hold a piece one cycle longer, so ten
credits match it, and we keep two more for AR stalls.

The checker bound to ``emb_slice`` (``emb_slice_sva.sv``) asserts in every
cycle that the credits add up to ``RC_ISSQ``. They are counted in these
places:

* ``cred_q``, the credits that ``emb_rc`` holds;
* a lookup in C;
* a lookup that issued no read, whose credit returns in the next cycle
  (``c_spare_q``);
* the read in the issue register;
* every entry of the issue queue in ``emb_rd``;
* a credit on ``iss_credit``.

It also asserts that no lookup is made while ``cred_q`` is zero. Both
assertions run in the top-level tests, where the two units meet in
``emb_slice``.

ZERO and END tokens take no lookup and allocate as before.

Pieces of optimizer reads come through the same pipeline with
``lkp_nocache`` set. They need the same queue room, but their tag read is
skipped, so an install may take the tag port in their cycle. In C they are
always a bypass and go to the issue queue without an MSHR, behind every read
decided before them. They never hit, merge or allocate, and no counter
counts them. A row being updated is therefore always read from memory, and a
line is never filled by an optimizer read.

Decision in C
^^^^^^^^^^^^^

The piece's needed sectors are the sectors holding its beats. Exactly one
outcome is taken, in this order:

#. **Hit**: a way whose line is present and has every needed sector valid.
   With two such ways the lowest is used. The piece becomes a read job
   (next sections).
#. **Merge**: the registered MSHR match, checked again in C (still FILL,
   not stale, its tag not cancelled), or the MSHR allocated by the piece one cycle ahead when it is
   for the same line, covers every beat of the piece, a merge entry is
   free, ``bwd_busy`` of the piece's (table, version) is low and
   ``bwd_start`` does not name it in this cycle. The piece is appended to
   the MSHR's merge list.
#. **Miss**: no live MSHR for the line exists (as in rule 2, ignoring
   coverage), ``bwd_busy`` is low and ``bwd_start`` does not name the
   piece's (table, version) in this cycle, the piece covers at least one
   whole sector, an MSHR is free, and a victim is found. The lowest free
   MSHR is taken. The read is sent to the issue queue with the MSHR.
#. **Bypass**: otherwise. The read is sent to the issue queue without an
   MSHR (a non-allocating read).

The victim is found as follows. When the line is present in a way (some
sectors valid, not the needed ones), the victim is that way, which keeps its
valid sectors (a sector fill), and it must be permitted by the class mask
and not pending. Otherwise the eligible ways are those permitted by
``class_mask`` of the piece's class, not pending, and not named by a hit job
(the hit queue, the sequencer's current job). Among them the first way
without valid sectors, searched from the set's pointer upwards, is taken,
else the first eligible way from the pointer. The pointer moves past the
victim. A fresh victim has its four valid bits cleared in C. In both cases
the way becomes pending. An empty mask, or a mask that permits no eligible
way, gives a bypass.

Misses and merges look at lines only through the MSHRs, so at most one live
(FILL, not stale) MSHR exists per line. A piece that finds one it cannot
merge into is a bypass.

Issue and fill
^^^^^^^^^^^^^^

A read decided in C is loaded into the issue register and goes from there
to the issue queue of ``emb_rd``, which feeds its AR arbiter in order. When
the queue is empty, ``emb_rd`` offers the arriving read to the arbiter in
the same cycle, so a miss loads the AR register one cycle after its C
stage, one cycle later than with the direct path of the earlier design. An
MSHR read
is sent at the address of the piece rounded down to its beat, so the first
beat holds a whole beat of the line.

A piece of a cancelled tag is dropped at the queue head without an AXI
read, as a non-allocating read is, unless it owns an MSHR that already has
merged pieces, which is read because they wait for its fill. ``emb_rd``
reads the merged flags straight from the MSHR flops (``mshr_merged``), and
``drp_valid`` reaches the MSHR from a flop in the next cycle. A dropped MSHR
goes to DONE as stale with nothing to install or replay. Each MSHR keeps the
tag of the piece that allocated it, and nothing merges into an MSHR whose
tag is cancelled, so from the cycle a tag is cancelled its MSHRs gain no
merges and the drop has seen every merge. A piece in C also does not merge
into an MSHR named by ``drp_valid`` in that cycle. An MSHR allocated in C
is already FILL when its read reaches the queue head, because the issue
register lies between them, so a cancelled piece needs no detour through
the queue.

This is an exception to the rule of the specification that a cut job issues
no further row reads. While the cache allocates, an MSHR of a cancelled tag
with merges made before the cancel is still read, because the merged pieces,
which may belong to other jobs, wait for its fill. Such a read goes out after
the cancel, at most one per MSHR, and only for merges made before the cancel.
The job still retires only after the read has returned, so nothing of it
outlives its tag. The AXI ID table records, per ID, the
MSHR and the next line beat as well as the next ROB beat.

Each R beat of an MSHR read, two cycles after its handshake (the write stage
of ``emb_rd``), is written into the piece's ROB beat as before and, in the
same cycle, into the data bank of its sector at (set, way, beat), unless that
sector of the line is valid. A sector fill fetches every beat of its piece,
and skipping the valid sectors keeps an errored beat from replacing good
data. Fill writes never wait. The MSHR records the first response that is not
``OKAY`` or ``EXOKAY``. With the last beat (``RLAST``) the MSHR moves from
FILL to DONE, and from then on nothing merges into it.

In DONE the MSHR has up to two tasks:

* **Install**, when the fill had no error and the MSHR is not stale. The tag
  RAM of the way is written with the line tag, the line state takes the
  table and version, and every sector wholly inside the fetched beats
  becomes valid (added to the valid sectors of a sector fill). An install
  uses the tag port for one cycle.
* **Replay**, when its merge list is not empty. Each merge entry in turn
  becomes a read job on the data array, whose beats were all written by the
  fill, or, after an errored fill, an error job that writes each of the
  entry's beats into the ROB with the MSHR's error response and no data.

Replays are walked one MSHR at a time, the lowest MSHR in DONE with
replays first. The walker starts on an MSHR in the cycle after it has
finished the previous one and offers one merge entry per cycle to the
sequencer. The MSHR is freed, and its way stops being pending, when both
tasks are done. One MSHR is freed per cycle, the lowest first. An errored or stale MSHR therefore installs nothing, and every
request merged into it gets either the fill data (stale) or the error
(errored), which the ROB turns into a zero row or a fault under the table's
policy.

Tag port
^^^^^^^^

The tag RAMs have one port. In each cycle the port goes, in this order of
priority, to an invalidation line, to an install when eight or more MSHRs
wait to install, to the row piece at allocation, and to an install. The
install chosen is the lowest MSHR waiting. The count of waiting installs is
registered, so it acts one cycle late. No install is made while an
invalidation walks its lines. An install and a lookup never
overlap on one set in a way that matters: the install's way is pending, so a
piece in C does not choose it, and a piece whose tags were read before the
install compares against the old tag and the old line state together.

Data array, read jobs and ROB writes
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The data array has four one-port banks, one per sector. A bank entry is (set,
way) on the large build and (set, way, beat in sector) on the small one, 256
entries in both. A hit, a fill and a replay therefore collide only when they
need the same sector of some line in the same cycle, and the sweep and the
invalidation never touch the data array.

A sequencer reads one beat per cycle for read jobs. It takes its next job
from, in this order, the replay of the lowest MSHR with replays pending, the
hit queue, and the piece in C when it hits and the hit queue is empty. A hit
that the sequencer does not take in C enters the hit queue, whose space was
reserved at allocation. In each cycle the sequencer reads the next beat of
its job unless:

* a fill writes the same bank in this cycle (the fill goes first), or
* an R beat of a row read will be written into the ROB in the next cycle
  (the R beat goes first, because R has no ready).

A beat read in cycle t is written into the ROB in cycle t + 1 through the
ROB's single write port, which it shares with R beats. Error jobs need no
bank but still one ROB write per beat.

A way named by a hit job is not chosen as a victim, and the way of an MSHR
with replays stays pending, so a queued read always finds the data it was
decided on. A fill writes only sectors that are not valid, so it never
changes a beat that a hit reads.

Versions and the sweep
^^^^^^^^^^^^^^^^^^^^^^

A sweep pointer visits one set per cycle in every cycle, whatever the
traffic, and clears the valid bits of every way whose (table, version) has
``ver_dead`` set. ``sweep_wrap`` pulses in the cycle the pointer returns to
set 0, every 32 cycles on the large build and 16 on the small one. The sweep
uses only the line state flops. When the sweep and an allocation or install
write the same line state in one cycle, the allocation or install wins,
which is safe because its own version is live.

Every MSHR whose (table, version) has ``ver_dead`` set in any cycle becomes
stale, so a fill that returns after its job has retired never installs into
a slot that the control plane may free.

Backward generation
^^^^^^^^^^^^^^^^^^^

Each MSHR carries a stale bit, which marks it as of an older backward
generation than the current one of its (table, version). It is set in any
cycle in which:

* ``bwd_start_valid`` names the MSHR's (table, version);
* ``bwd_busy`` of its (table, version) is high;
* ``ver_dead`` of its (table, version) is high;
* an optimizer invalidation names its (table, version);
* an invalidation walks its line, whatever its table and version.

A stale MSHR installs nothing and takes no merge. Because ``bwd_busy`` is
high from the dispatch cycle of a backward job to its retire, a fill
installs only if no backward job on its version was in flight at any time
since its MSHR was allocated, which is before its read was issued. A piece
of a version with ``bwd_busy`` high, or named by ``bwd_start`` in its C
cycle, neither allocates nor merges.

Invalidation
^^^^^^^^^^^^

While ``inv_valid`` is high and not yet answered, the slice walks the lines
from the line of ``inv_addr`` to the line of ``inv_addr + inv_bytes - 1``,
one per cycle, each taking the tag port in T ahead of any piece. In C every
way whose tag matches the line has all its valid bits cleared, whatever
table and version filled it, because the walk stands for a write to those
bytes. In T every MSHR whose line is the walked line is marked stale, so it
is stale before installs are allowed again. An optimizer invalidation
(``inv_any`` low) also marks every MSHR of its (table, version) stale from
its first line. When ``inv_state_valid`` is high, which only the optimizer's
walk of an Adagrad row sets, the line of ``inv_state_addr`` is walked in the
same way in the cycle after the last line of the range. It is walked even
when the range holds it. In the cycle of the C of the last line walked,
``inv_ready`` of the slice is high for one cycle, and the slice then
ignores ``inv_valid`` until it has been low for a cycle. The clears of that
C take effect at the end of the cycle, before anything the answer starts.

A lookup that is already in C when a walk starts can still merge into an
MSHR of a walked line, or allocate one, before the walk marks it. This is
allowed, because such a lookup is not ordered after the write, and a new
MSHR's read leaves after the write response that started the walk.

``emb_inv`` drives ``inv_*`` for the optimizer and for the output writers
(Invalidation broadcast, below). It holds ``inv_valid`` and
the range until every slice has answered and then drops it for a cycle or
more, which this rule accepts. The unit test
``rc_opt_invalidate`` (``make test-unit-rc``) drives 24 row invalidations that
way, rows of 4 to 1,024 FP32 elements, some starting inside a line, with
lookups of other lines in between. It checks one answer per request, and
the testbench then changes memory under every line of the ranges, so a line
left behind is caught by its data. ``rc_nocache`` checks that optimizer
pieces read memory in lookup order, never count and leave no line.
``rc_addr_invalidate`` walks 17 lines after a write, with lines of three
tables and versions on them and misses in flight across the walk (one of
them slower than the walk), and checks that nothing merges into the stale
fill, that every walked line misses afterwards and that the lines on either
side and elsewhere still hit. ``rc_opt_walk_misses`` checks that an
optimizer walk clears other tables' lines over its bytes and still stales
every miss of its own (table, version). ``rc_addr_inv_random`` mixes writes
and both kinds of walk into random traffic with errors and stalls.
``rc_state_walk`` puts a whole line of one table and two sectors of another
on the line of an optimizer walk's state word, with misses of two more
tables in flight on it (one slower than the walk), and checks that the line
misses afterwards, that nothing merges into the stale fill and that the
lines beside it still hit. ``rc_state_unset`` checks that with
``inv_state_valid`` low the line of ``inv_state_addr`` keeps its sectors and
its fill, on both kinds of walk. ``rc_state_inv_random`` is
``rc_addr_inv_random`` with twice as many walks, half of them optimizer
walks, and a state word written and walked on three quarters of those. In
these tests, and in ``rc_addr_invalidate``, ``rc_opt_walk_misses`` and
``rc_addr_inv_random``, the testbench also checks that the walk takes the
lines of the range in order, then the state word's line, and answers no
earlier than the C of the last of them.

Invalidation broadcast
^^^^^^^^^^^^^^^^^^^^^^

``emb_inv`` is the one source of ``inv_*``. It serves the optimizer and one
request stream per port from ``emb_out`` (``winv_*``) by round-robin, one
request at a time, and registers the broadcast. The optimizer keeps its own
protocol: it holds ``inv_valid`` until it has seen every slice's ready, and
``emb_inv`` passes the slices' readies to it only while its request is out.
A write request is held by its port until ``winv_done``, a one-cycle pulse
sent once every slice has answered, and it goes out with ``inv_any`` high,
so the slices match lines alone and leave the optimizer's (table, version)
staling out. A request of n lines takes n + 3 cycles from its grant to its
done pulse, and the broadcast drops for at least a cycle between two
requests. The checker bound to ``emb_inv`` asserts one owner at a time,
stable fields, one answer per slice, the low cycle after completion, and
that every request is broadcast and answered exactly once.

Row fence hook
^^^^^^^^^^^^^^

The first piece of every forward row holds its allocation, and so its
lookup, while ``fnc_stall`` is high. ``fnc_stall`` is registered by
``emb_fence`` from the row's first and last byte that ``emb_rd`` sent on
``fnc_next_addr`` and ``fnc_next_last`` in the cycle before, so the fence's
compare never reaches the lookup.
``emb_fence`` and the two counters are described with the port slice.

Counters
^^^^^^^^

Each forward row piece that looks up the cache counts once, in its C cycle,
in exactly one of ``rc_hits``, ``rc_misses`` (allocated an MSHR),
``rc_merges`` and ``rc_bypass``. Optimizer pieces count in none. The counters
are 32 bits and wrap.

RAM mapping
^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Array
     - Large build
     - Small build
     - Reference flow
   * - data, per sector bank
     - 256 x 512
     - 256 x 256
     - two ``fakeram7_256x256`` side by side (large), one (small)
   * - line tags, per way
     - 32 x 35
     - 16 x 36
     - flops, below the 4,096-bit limit for macros
   * - intake queue
     - 32 x 142
     - 32 x 140
     - ``emb_ram_1r1w``, four ``fakeregfile`` 32 x 46 side by side

The data array of a large slice is eight macros and of a small slice four.

Hit latency
^^^^^^^^^^^

Counted from the ROB allocation of a hit piece (cycle 0): tag read in
cycle 0, compare and data bank read of beat 0 in cycle 1, ROB write of beat
k in cycle 2 + k. A piece of ``b`` beats is complete in the ROB's row
counters at the end of cycle 1 + b and seen complete in cycle 2 + b. The
intake queue adds no cycle when it is empty, so allocation stays one cycle
after the ``sreq`` handshake. For the two-beat rows of the latency bag the
ROB sees the row complete four cycles after allocation, two cycles earlier
than the figures planned for the cache in the latency table. The unit test
``rc_hits`` (``make test-unit-rc``) measures the first and last beat of a
lone hit at two and ``b + 1`` cycles after the edge that takes the lookup.

Interfaces of emb_rc
^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Direction
     - Meaning
   * - ``lkp_valid``, ``lkp_ready``
     - 1, 1
     - rd to rc, rc to rd
     - a row piece is allocated in this cycle. ``lkp_ready`` is a flop and
       must be high for the allocation
   * - ``lkp_addr``, ``lkp_beats``, ``lkp_tag``
     - 48, 4, 4
     - rd to rc
     - the piece
   * - ``lkp_start``, ``lkp_row``
     - 9, 8
     - rob to rc
     - its ROB beat and row entry, ``alc_start`` and ``alc_row`` of
       ``emb_rob``
   * - ``lkp_table``, ``lkp_version``, ``lkp_class``
     - ``TABLE_W``, 2, 3
     - rd to rc
     - from the job's dispatch snapshot
   * - ``lkp_nocache``
     - 1
     - rd to rc
     - the piece is an optimizer read, a bypass that is not counted
   * - ``iss_valid``
     - 1
     - rc to rd
     - the issue register holds a read for the issue queue, no ready
   * - ``iss_addr``, ``iss_beats``, ``iss_start``, ``iss_row``, ``iss_tag``
     - 48, 4, 9, 8, 4
     - rc to rd
     - the read
   * - ``iss_mshr_valid``, ``iss_mshr``, ``iss_lbeat``
     - 1, 6, 3
     - rc to rd
     - the read fills this MSHR, starting at this line beat
   * - ``iss_credit``
     - 1
     - rd to rc
     - a read left the issue queue (AR taken or piece dropped) in the cycle
       before
   * - ``mshr_merged``
     - 64
     - rc to rd
     - the merge flag of every MSHR
   * - ``drp_valid``, ``drp_mshr``
     - 1, 6
     - rd to rc
     - the read of this MSHR was dropped by a cancel in the cycle before
   * - ``fil_valid``, ``fil_mshr``, ``fil_lbeat``, ``fil_last``
     - 1, 6, 3, 1
     - rd to rc
     - the ROB write stage holds a beat of an MSHR read, with
       ``rwr_data`` and ``rwr_resp``
   * - ``rwr_next``
     - 1
     - rd to rc
     - an R beat will be written into the ROB in the next cycle
   * - ``cwr_valid``, ``cwr_addr``, ``cwr_row``, ``cwr_data``, ``cwr_resp``
     - 1, 9, 8, ``DATA_W``, 2
     - rc to rob
     - a beat of a read job for the ROB write port, no ready
