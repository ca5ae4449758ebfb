Optimizer
~~~~~~~~~

``emb_opt`` applies SGD or row-wise Adagrad to the combined rows that
``emb_bwd`` sends, one read-modify-write per row. It holds each update in
an entry of a 64-entry hazard table from admission to release, reads the
row (and for Adagrad its FP32 state word) through one port slice, computes
the new row at one FP32 beat per cycle, and writes it back through
``emb_out_wr`` of the same port. ``emb_fence``, one per slice, keeps
forward reads away from a row while its write is pending.

Modules
^^^^^^^

``emb_opt`` holds the job fields of every tag, the error records and the
tag status, and connects one instance of each module below.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``emb_opt_haz``
     - header register, hazard table, admission, launch of waiting rows,
       buffer space, release
   * - ``emb_opt_addr``
     - address stages, read issue and update order queues, registered
       deliveries, invalidation, row fence
   * - ``emb_opt_rd``
     - read issue to one port slice
   * - ``emb_opt_wb``
     - state words, Adagrad step, update order, row and step records
   * - ``emb_opt_step``
     - step size pipeline
   * - ``emb_opt_upd``
     - update datapath, write beats and output queue

``emb_opt_haz`` carries the one-update-per-row rule and can be checked on
its own. A read-modify-write starts in a cycle with ``start_valid`` high,
for ``start_entry``, and ends when that entry is released, which is seen
one cycle later as ``wfn_clr_valid`` with ``wfn_clr_entry``. The rest of
the unit raises ``upd_done_valid`` and ``opt_b_final`` only for an entry
whose read-modify-write has started, so a proof of the module alone must
assume that.

Admission and the hazard table
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A header from ``emb_bwd`` waits in one register until it is admitted. A
row is admitted when an entry is free, its port has buffer room for the
whole gradient, and the port's read queue and the invalidation queue have
room. The lowest free entry is taken. The first gradient beat is accepted
in the admission cycle and the others follow one per cycle, so a row of
``n`` beats occupies the input for ``n + 1`` cycles.

The table and row of every entry are compared with the header in parallel.
A row that matches a live entry is still admitted, but it waits behind the
youngest update of that row (the entry with its ``tail`` bit set) and
does not start its read. Each entry holds a pointer to the update that
waits behind it. When an entry is released, its successor is marked for
launch, and launches enter the address stages in cycles without an
admission. So at most one read-modify-write of a row is in flight, the
updates of a row are applied in admission order, and a repeated row never
holds up the rows behind it.

The port is a fold of the row index (XOR of its 2-bit groups on the large
build, port 0 on the small one). A header whose tag has ``cq_cancel`` set
is not admitted, and its beats are dropped.

An entry is released at the final write response of its row, or when its
discarded row reaches the update path. Both mark the entry done, and one
done entry is released per cycle, the lowest first. The release clears the
fence entry, frees the tag count, launches the successor and queues the
error record, if any.

Reads and buffers
^^^^^^^^^^^^^^^^^

Two stages after an admission or launch the row address (``base + row x
stride``, as two 16-bit partial products) and the state address (``state
base + 4 x row``) are known. The entry then goes to the read queue of its
port, the invalidation queue, the fence and the update order queue of its
port. ``emb_opt_rd`` sends the Adagrad state read first, as one beat, then
the row as line pieces, so the slice delivers the state before the row.
Rows of one port are delivered in read order, so the update order queue
of a port (64 places) gives the order in which its rows are updated.

Each port has a gradient buffer and a row buffer of the same shape, 256
beats on the large build and 512 on the small one, reserved together at
admission (one beat per 16 or 8 FP32 gradient elements). A delivered row
shorter than a beat is shifted to byte 0 of the buffer, and a state word is
kept in the entry's flops. ``emb_opt_upd`` registers every buffer write
once more, so a beat lands in its buffer one cycle after it is taken. The
row's first read comes at least three cycles after its last write.

Space is freed in update order, which differs from admission order once a
row waits behind its predecessor. Every admission therefore takes one of
64 slots per port, which records the end of its space. The update path
marks a slot free when it has read the row, and the head pointer of the
buffer moves over freed slots in admission order. A waiting row keeps its
space until it is updated, and admission also needs a free slot.

A row or state read that fails, and a cut read of a cancelled tag, set the
entry's error or cut flag. Neither the row nor the state of such an entry
is written.

Step size
^^^^^^^^^

``emb_opt_step`` computes the Adagrad step of one row per cycle as soon as
the row's state word has arrived: ``state + sumsq x (1/dim)``, ``+ eps``,
``emb_fp32_rsqrt`` and the product with ``-lr``, 27 cycles in all. The
step and the new state are kept per entry in a 64-word RAM. ``1/dim`` is
formed per tag by ``emb_recip_u32`` when the job is dispatched. SGD rows
use ``-lr`` and do not pass through this pipeline.

The seed table of ``emb_fp32_rsqrt`` (4,096 entries of 23 bits) is
generated by ``rtl/fp/emb_fp32_rsqrt_seed.py`` as 23 constants of 4,096
bits, one per fraction bit, each indexed by the seed index. Synthesis
builds that as logic. The same table written as a case statement was
turned into a 94,208-bit ROM, which the flow refuses.

Update
^^^^^^

The head row of a port goes to the update path when its row has been
delivered, its gradient is complete, its Adagrad step is ready, and its
invalidation and fence wait are complete. Ports are served round-robin,
one row per cycle at most. A row with a read error, a cut read or a tag
under ``cq_cancel`` is marked to be discarded at this point. A row that
passes this point is written whole.

``emb_opt_upd`` keeps the picked rows in an 8-slot queue. For each gradient
beat it reads both buffers, converts the row elements (FP32, or one half
of an FP16 or BF16 beat) and computes ``add(row, mul(step, G))`` in
``DATA_W / 32`` lanes, one beat per cycle. A row's first beat goes in the
cycle that queues its burst, and the slot RAM is read ahead at each pop, so
rows follow each other without a gap. An Adagrad row adds one cycle for
its state beat. FP16 and BF16 results are rounded to nearest even and two
cycles fill one write beat. Rows shorter than a beat are shifted back to
their byte offset with matching strobes, and the last beat of a row has
strobes for its bytes only. The row burst is split at 4 KB, and an Adagrad
row is followed by a one-beat state write with four strobes. A 16-word
output queue, held by a credit count, feeds the write engines. Its words
(579 bits on the large build) sit in a 1R1W RAM whose read address moves
on in the cycle of a pop, so a word written while the queue is empty is
seen one cycle later.

Invalidation
^^^^^^^^^^^^

One invalidation is broadcast at a time, in read order, with the table and
version of the job and the row's start and byte count. It stays valid until
every slice has raised ``inv_ready`` once and is then dropped for one
cycle, so that ``emb_inv`` does not take it twice. The invalidation of an Adagrad row also carries its state word's
address (``inv_state_valid``, ``inv_state_addr``), and every slice walks
that word's line after the row's own lines, because a table descriptor may
lie over the state words. A row is written only after its invalidation.

Row fence
^^^^^^^^^

A forward job without a barrier must see each row whole, before or after its
update, and no fill may install the old bytes of a row after its
invalidation has started. ``emb_opt`` sets a fence entry with the row's
first and last byte, and for Adagrad its state word's address, before the
row is invalidated or written, and clears it at the write's last B
response. Every slice holds a copy of the 64 entries in ``emb_fence`` and
checks each forward row once, at its first piece and before the cache
lookup. A row is held at the check until the entry is cleared when one of
its 64-byte sectors is a sector of the entry's row or holds the entry's
state word, whatever table the forward row is read through. A fill installs
whole sectors, so a row that only shares a sector with the updated row is
held too.

Rows that passed the check just before the set may still be reading the
row. Each slice counts forward rows that passed its check (``fnc_passed``)
and forward rows that its ROB delivered (``fnc_delivered``). Two cycles after
a set, ``emb_opt`` takes the ``fnc_passed`` value of every slice, and it
issues the row's write only when every slice's ``fnc_delivered`` has reached
that value (compared as a signed 16-bit difference).

.. list-table:: ``emb_fence`` ports
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Meaning
   * - ``wfn_set_valid``
     - 1
     - in
     - set entry ``wfn_set_entry`` from the other ``wfn_set_*`` ports
   * - ``wfn_set_entry``
     - 6
     - in
     - hazard entry of the row
   * - ``wfn_set_addr``
     - 48
     - in
     - first byte address of the row
   * - ``wfn_set_last``
     - 48
     - in
     - last byte address of the row
   * - ``wfn_set_state_valid``
     - 1
     - in
     - the row has an Adagrad state word
   * - ``wfn_set_state``
     - 48
     - in
     - byte address of the state word
   * - ``wfn_clr_valid``
     - 1
     - in
     - clear entry ``wfn_clr_entry``
   * - ``wfn_clr_entry``
     - 6
     - in
     - hazard entry of the row
   * - ``fnc_next_addr``
     - 48
     - in
     - start byte address of the token that heads the slice's intake queue
       in the next cycle
   * - ``fnc_next_last``
     - 48
     - in
     - last byte address of that token's row, to the end of its last beat
   * - ``fnc_stall``
     - 1
     - out
     - hold the row, a flop set from ``fnc_next_*`` and the entries as they
       will be in the next cycle

The rules for the slice side are:

* ``wfn_*`` come from ``emb_opt`` registers and reach ``emb_fence`` without
  a further register, so an entry acts from the cycle after its set.
* ``fnc_passed`` is a 16-bit register, reset to 0, that counts a row in the
  cycle after it passed the check. A held row is checked again every cycle
  and counts once.
* ``fnc_delivered`` counts every row counted in ``fnc_passed`` once the ROB
  has delivered it, including rows with a read error and rows of a cut job.
  A row that is never delivered would hold every later write.
* A set and a clear of one entry never fall in the same cycle.

The fence is set at the address stage, long before the write, so the wait
overlaps the row read. ``emb_opt`` takes one ``fnc_passed`` snapshot at a
time. Entries set while a snapshot is being waited on join the next one, so
an entry waits for at most two rounds of forward reads.

Errors and tag status
^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Event
     - Record (source ``4 + NUM_PORTS``)
   * - Row or state read ``SLVERR`` or ``DECERR``
     - code 2 or 3 from the first failed read, with the bag and position
       of the row's first occurrence, fault bit from the table's policy,
       zero flag (``ev_zero``) under the zero policy
   * - Write response not ``OKAY``
     - code 6 with fault bit, once per row
   * - Read of a cancelled tag, cut or not
     - none

``opt_tag_busy`` is high for a tag while one of its items is in the
``bop`` handshake, its header waits or its beats are dropped, an entry of
it is live (waiting entries included), or one of its records is queued.

Throughput
^^^^^^^^^^

An entry lives from admission to the final write response, which is two
memory round trips plus the time in the unit. With 64 entries and rows of
eight beats, a lifetime of about 700 cycles allows about 0.73 write beats
per cycle, so the unit must add little to the two round trips and must
keep every entry busy.

The first version reached 0.566 (SGD) and 0.592 (Adagrad) on the large
build. We added a probe to the throughput runs of the unit testbench that
prints the mean time from admission to each step of an entry and the
cycles in which a header waits, by cause. Run on the throughput tests
alone (seed 1), it showed three causes:

* A header that matched a live entry waited in the header register, and
  every row behind it waited too. With 30% of the rows repeated from the
  previous segment, the input stood still for 818 cycles of 8,718 (SGD)
  and 1,708 of 9,811 (Adagrad), often for a whole row lifetime.
* The single update path took 10 cycles per SGD row and 11 per Adagrad row
  of eight beats (a start cycle and a slot RAM bubble per row). At 0.7
  write beats per cycle it would be busy 88% of the time, and rows queue
  in front of it.
* Every row, SGD rows included, passed the 27-cycle step pipeline after it
  was picked for update, so the step added to every lifetime.

The changes, each at its cause:

* A repeated row is admitted behind its predecessor and launched at the
  predecessor's release (described above). This needed the buffer slots,
  since space is no longer freed in admission order.
* The first gradient beat is taken in the admission cycle, the first write
  beat goes in the row's start cycle, and the slot RAM is read ahead. A row
  of eight beats now takes eight cycles of the update path (nine for
  Adagrad).
* The Adagrad step is computed when the state word arrives, in parallel
  with the row read, and SGD rows skip it.

The probe now shows headers waiting only for a free entry, so the table
size and the two round trips set the rate. Figures are from ``make
test-unit-opt`` (seed 1) on the RTL of 27f25f5, FP32 rows of dimension 128,
30% repeated rows, 150 to 400 cycles of read and write response latency,
and slices that answer a walk within 6 cycles plus 1 or 2 for an Adagrad
row's state word line.

.. list-table:: Row write beats per cycle, one port's rate is 1
   :header-rows: 1

   * - Run
     - Target
     - Large
     - Small
   * - ``throughput_sgd``
     - 0.6
     - 0.715
     - 0.793
   * - ``throughput_adagrad``
     - 0.6
     - 0.660
     - 0.806

Seeds 1 to 8 of the throughput runs alone (``+test=throughput``) gave 0.679
to 0.701 (SGD) and 0.637 to 0.661 (Adagrad) on the large build, on the RTL
of a5c23be. The top-level backward
throughput run depends on ``emb_bwd`` and the slices as well and is not
covered by these figures.

Verification
^^^^^^^^^^^^

``make test-unit-opt`` runs two testbenches in both builds. ``rsqrt_tb``
compares ``emb_fp32_rsqrt`` with the C model on 200,000 values, specials and
subnormals included. ``opt_tb`` drives ``emb_opt`` with ``emb_out_wr``, a
fence copy, slice and memory models, random latency and stalls, and checks
every row and state word against serial application of the updates from
the C numerics, untouched bytes between rows, the order of invalidation,
fence and write, one read-modify-write per row, the error records and the
tag status.
A test fails after 50,000 cycles without a transfer on any of its
interfaces. A whole run of the testbench takes about 163,000 cycles on
either build (seed 1), so a hang is reported
well before the wall-clock limit of the unit tests, which the cycle
watchdog of 20,000,000 cycles cannot do on a loaded machine.

The bound checker ``emb_opt_sva`` runs in ``opt_tb`` and in the top-level
testbench. It follows every entry from admission to release with its own
flags and checks:

* an admission takes a free entry, and no read-modify-write starts (by
  admission or launch) while another one of the same row is live;
* a waiting row has a live predecessor, and only a waiting entry launches;
* reads, deliveries, the update, the row write and the write responses of
  an entry come in that order, and deliveries arrive only for entries with
  a read issued;
* every walk is the one walk of a live entry's row over the row's bytes,
  an Adagrad row's walk names its state word (``inv_state_valid`` high,
  ``inv_state_addr`` the word's address) and an SGD row's walk names none,
  and a fence set carries the row's first and last byte and, for Adagrad,
  the state word;
* a row write, and the state write after it, is issued only after the
  row's walk completed in every slice and after every slice delivered the
  forward rows counted two cycles after its fence set;
* an entry is released once, after its final write response or its
  discard, and lives at most 100,000 cycles;
* ``bop``, ``orq``, ``inv`` (``inv_state_*`` included) and the error
  records hold their payload until taken, pushes into ``emb_out_wr`` find
  room, and a fence entry is never set and cleared in one cycle.

The slice model of ``opt_tb`` answers a walk after a random delay for the
row's lines and, when ``inv_state_valid`` is high, a further delay for the
state word's line. Three runs make the walk (up to 600 cycles for the row's
lines and 600 for the state word's line), the state word's line alone
(``slow_state_line``, an Adagrad and an SGD job side by side) and the
forward rows ahead of a fence (up to 1,500 cycles) slower than the row
reads, so a write that does not wait for any of them is seen by the
testbench and by the checker.

Mutants M046 to M051 are drawn in the ``emb_opt*`` files and run in ``make
mutants`` against ``make test-unit-opt`` on the large build. Five are
killed, four of them by the checker. M047 changes the reset value of ``seq_first_q`` in
``emb_opt_rd``. Every pop of the request queue sets ``seq_first_q`` and
raises ``orq_valid``, so the reset value shows only on ``orq_row_first``
while ``orq_valid`` is low, and no test can see it. It is proved equivalent
on ``emb_opt_rd`` with ``orq_row_first`` compared while ``orq_valid`` is
high (Mutants, below).
