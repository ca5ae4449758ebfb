Optimizer
~~~~~~~~~

``emb_opt`` applies SGD or row-wise Adagrad to the combined rows that
``emb_bwd`` sends, one read-modify-write per row. It admits a row only when
no update of the same row is in flight, reads the row (and for Adagrad its
FP32 state word) through one port slice, computes the new row at one FP32
beat per cycle, and writes it back through ``emb_out_wr`` of the same port.
``emb_fence``, one per slice, keeps forward reads away from a row while its
write is pending.

Admission and the hazard table
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A header from ``emb_bwd`` waits in one register until it can be admitted.
The hazard table holds 64 entries of flops, each with the table and row of
an update in flight, and the header's key is compared with every valid
entry in parallel. A row is admitted when no entry matches, an entry is
free, its port has buffer room for the whole row, and the port's read queue
and the invalidation queue have room. Otherwise it waits, and so do the rows
behind it, because rows of one segment are distinct and a match can only
come from the segment before. The lowest free entry is taken, and the
gradient beats that follow are written into the port's gradient buffer.

The port is a fold of the row index (XOR of its 2-bit groups on the large
build, port 0 on the small one). A header whose tag has ``cq_cancel`` set
is not admitted, and its beats are dropped.

An entry is released at the final write response of its row, or when its
discarded row reaches the update path. Both mark the entry done, and one
done entry is released per cycle, the lowest first. The release clears the
fence entry, frees the tag count and queues the error record, if any.

Reads and buffers
^^^^^^^^^^^^^^^^^

Two stages after admission the row address (``base + row x stride``, as two
16-bit partial products) and the state address (``state base + 4 x row``)
are known. The entry then goes to the read queue of its port, the
invalidation queue and the fence. ``emb_opt_rd`` sends the Adagrad state
read first, as one beat, then the row as line pieces, so the slice delivers
the state before the row.

Each port has a gradient buffer and a row buffer of the same shape, 256
beats on the large build and 512 on the small one, reserved together at
admission (one beat per 16 or 8 FP32 gradient elements) and freed in order
when the update path has read the row. Rows of one port are read and
delivered in admission order, so a 64-entry queue per port gives the order
of updates. A delivered row shorter than a beat is shifted to byte 0 of the
buffer, and a state word is kept in the entry's flops.

A row or state read that fails, and a cut read of a cancelled tag, set the
entry's error or cut flag. Neither the row nor the state of such an entry
is written.

Update
^^^^^^

The head row of a port goes to the update path when its reads, its
gradient, its invalidation and its fence wait are complete. Ports are
served round-robin, one row per cycle at most. A row with a read error, a
cut read or a tag under ``cq_cancel`` is marked to be discarded at this
point. A row that passes this point is written whole.

``emb_opt_upd`` gives each row one of 32 slots. The step size of every row
goes through one scalar pipeline of 27 cycles: ``state + sumsq x (1/dim)``,
``+ eps``, ``emb_fp32_rsqrt`` and the product with ``-lr``. SGD rows take
``-lr`` at the end. ``1/dim`` is formed per tag by ``emb_recip_u32`` when
the job is dispatched.

The beat path takes slots in order. For each gradient beat it reads both
buffers, converts the row elements (FP32, or one half of an FP16 or BF16
beat) and computes ``add(row, mul(step, G))`` in ``DATA_W / 32`` lanes, one
beat per cycle. FP16 and BF16 results are rounded to nearest even and two
cycles fill one write beat. Rows shorter than a beat are shifted back to
their byte offset with matching strobes, and the last beat of a row has
strobes for its bytes only. The row burst is queued when the row starts,
split at 4 KB, and an Adagrad row is followed by a one-beat state write with
four strobes. A 16-entry output queue, held by a credit count, feeds the
write engines.

Invalidation
^^^^^^^^^^^^

One invalidation is broadcast at a time, in admission order, with the
table and version of the job and the row's start and byte count. It stays
valid until every slice has raised ``inv_ready`` once and is then dropped
for two cycles. A row is written only after its invalidation.

Row fence
^^^^^^^^^

A forward job without a barrier must see each row whole, before or after its
update. ``emb_opt`` sets a fence entry with the row's start address before
the row is invalidated or written, and clears it at the write's B response.
Every slice holds a copy of the 64 entries in ``emb_fence`` and checks each
forward row once, at its first piece and before the cache lookup. A row whose
start address matches a set entry is held at the check until the entry is
cleared.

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
     - set entry ``wfn_set_entry`` to ``wfn_set_addr``
   * - ``wfn_set_entry``
     - 6
     - in
     - hazard entry of the row
   * - ``wfn_set_addr``
     - 48
     - in
     - start byte address of the row
   * - ``wfn_clr_valid``
     - 1
     - in
     - clear entry ``wfn_clr_entry``
   * - ``wfn_clr_entry``
     - 6
     - in
     - hazard entry of the row
   * - ``fnc_check_valid``
     - 1
     - in
     - a forward row is at the check
   * - ``fnc_check_addr``
     - 48
     - in
     - start byte address of the forward row
   * - ``fnc_stall``
     - 1
     - out
     - hold the row, combinational from the check inputs and the entries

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
       of the row's first occurrence, fault bit from the table's policy
   * - Write response not ``OKAY``
     - code 6 with fault bit, once per row
   * - Read of a cancelled tag, cut or not
     - none

``opt_tag_busy`` is high for a tag while one of its items is in the
``bop`` handshake, its header waits or its beats are dropped, an entry of
it is live, or one of its records is queued.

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
