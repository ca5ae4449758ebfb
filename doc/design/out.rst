Output unit
~~~~~~~~~~~

``emb_out`` holds every finished bag until its turn, then sends it on the
stream or writes it to memory. It also owns the AXI write channels of every
port, and it writes the completion records through port 0. The unit is split
into ``emb_out`` (buffer, head, stream, record issue, tag status) and one
``emb_out_wr`` per port (bursts, write data, responses).

Output buffer
^^^^^^^^^^^^^

The buffer is one ``emb_ram_1r1w`` of 512 words. Each word holds 512 bits of
data and the three bag flags. Bags reserve consecutive words from the tail in
global bag order, and ``res_ready`` is high only while the free count covers
``res_words``. A word is freed as soon as the head reads it, so a bag's words
can be reserved again while the bag is still leaving.

The fields of each reserved bag (words, bytes in the last word, tag, ring,
memory flag, port, bag number, address) go into a second 512-entry RAM in
reservation order. They are written from a register one cycle after the
reservation, and the bag is counted in the queue from then on. A bag always
holds at least one word, so 512 entries cannot overflow. A four-entry prefetch FIFO in front of the head keeps the
next bag's fields in flops, so bags follow each other without a gap.

We number stream bags at reservation. ``out_first_seq[tag]`` takes the
number of a job's first bag when it is reserved (0 for a memory job). Stream
bags leave in reservation order and every reserved bag leaves, so this is
the ``STREAM_SEQ`` value at which the bag is sent. ``out_stream_seq`` counts
accepted ``TLAST`` beats.

Word writes
^^^^^^^^^^^

One slice word is written per cycle. The slice that reduces the head bag
wins when it has a word, and the others take turns in round-robin order, so
the head never waits behind words of later bags. The winner is registered
and written one cycle later, and its present bit is set in the same cycle.
The 512 present bits are flops, set by a write and cleared by the head's
read.

Head
^^^^

The head walks the buffer one word per cycle in bag order. It reads the word
at its pointer when the present bit is set and the word's sink has room.
The sink is the stream FIFO for a stream bag and the port's write-data FIFO
for a memory bag. Both are four entries deep, and the room check counts the
read still in flight, so the head never overruns them and still issues
every cycle while the sink drains every cycle.

A stream bag therefore cuts through as soon as its first word is present.
When the head of a stream bag waits on the very word that a slice delivers
and the stream FIFO has room, the word skips the buffer. It is not written
and its present bit is not set. It enters the stream FIFO in the cycle it is
accepted and is offered on the stream in the next cycle. When the second
stage pushes a stream word in that cycle, the word waits in the word
register and enters the FIFO from the second stage one cycle later. A word
that arrives ahead of the head takes the buffer and is offered four cycles
after it was accepted at the earliest.
The stream FIFO
drives the stream outputs, and ``TKEEP``, ``TLAST``, ``TID`` and ``TUSER``
are held at zero while ``TVALID`` is low.

.. list-table::
   :header-rows: 1

   * - Output
     - Value on a beat of bag word ``i``
   * - ``TKEEP``
     - all ones, except on the last word, where the low
       ``((res_bytes - 1) mod 64) + 1`` bytes
   * - ``TLAST``
     - ``i`` is the last word
   * - ``TID``
     - ``res_ring``
   * - ``TUSER``
     - ``{i == 0, ow_flags of the word, res_tag}``

Memory output
^^^^^^^^^^^^^

When a memory bag reaches the head, one entry goes into the address FIFO of
port ``res_port`` and one into that port's bag tracker. The address stage
splits the entry at the 4 KB boundary into at most two INCR bursts. The bag
address is 64-byte aligned, so the split always falls between words. The
words then follow into the write-data FIFO in order. On the large build a
word is one beat. On the small build it is two 256-bit beats, or one when
the last word holds 32 bytes or fewer, so a bag takes
``ceil(res_bytes / 32)`` beats. Strobes cover exactly the bag's bytes.

Write data of bags and records is queued in the order in which their
bursts were queued. A one-bit order FIFO (eight bursts) records the source
of every accepted AW, and W is taken from that source until its ``WLAST``,
so W never interleaves and never runs ahead of its AW. The AW stage waits
only when the order FIFO is full.

Optimizer writes
^^^^^^^^^^^^^^^^

``emb_opt`` writes rows and Adagrad state words through the engine of the
port that read them. Each write is one entry in a separate four-entry
address FIFO (address, beats before and after a 4 KB boundary, hazard entry,
and a flag for the last write of the entry), and its beats go into a
separate four-entry data FIFO of ``DATA_W`` bits with their own strobes and
``WLAST``. When both address FIFOs hold an entry, the bag or record side and
the optimizer side take turns. Optimizer bursts use their own ID, and a
64-entry tracker returns each response to ``emb_opt`` as ``opt_b_valid``
with the hazard entry, the final flag and ``opt_b_err``.

Completion records
^^^^^^^^^^^^^^^^^^

A record is held in one register (``cpl_ready`` is low while it is full)
and is written on port 0 as one beat. On the large build the address is
rounded down to the 64-byte beat and the strobes select the record's half.
On the small build the record is one full beat. The record and a port 0 bag
contend for the next burst on port 0, and the winner alternates. A record
never enters while a port 0 bag has queued its bursts but not all its words,
because that would break the data order.

Responses
^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Kind
     - ``AWID``
     - On the last response
   * - Bag burst
     - 0x00
     - the bag's lines are walked, and once the walk has completed the bag
       is done and its tag's count drops. When any of its bursts returned
       ``SLVERR`` or ``DECERR``, an error event is raised instead, and the
       count drops when the event is accepted
   * - Completion record
     - 0x01
     - the record's line is walked, and once the walk has completed
       ``cpl_done`` pulses, with ``cpl_done_err`` for ``SLVERR`` or
       ``DECERR``, and an error event without the fault bit is raised
   * - Optimizer row or state write
     - 0x02
     - ``opt_b_valid`` with the entry, and ``opt_b_final`` on the entry's
       last write

Each kind keeps its own ID, so responses of one kind return in order and
match the trackers (32 bags per port, and on port 0 8 records waiting for
their responses and 4 more waiting for their walk). B is registered before
use, and ``bready`` is high from ``init_done`` on, because every burst
holds its tracking entries from its push and room in the port's event FIFO
is checked when a bag or record is released. ``EXOKAY`` counts as ``OKAY``.

Write walks
^^^^^^^^^^^

The lines of every bag and record write are removed from the row cache of
every slice after the write's last response (``winv_*`` to ``emb_inv``), so
that a barrier job of the same ring reads the written bytes. The answered
range of a bag (its address and beats) or record (its beat) becomes the
port's candidate, records first. With no request open or out it is
presented at once. Otherwise it joins the open request when it starts where
that request ends, or repeats its last range (two records in one beat), up
to 4,096 bytes, and a new request is opened when it cannot join. Each port
has one request out and one open, and a range never joins a request that
has been presented, because that walk may already have passed its line. A
completed request loads counters of the bags and records it covers, which
are released one per cycle, so ``bag_done`` and ``cpl_done`` keep their
one-per-cycle form. A record's ``cpl_done`` comes 8 cycles after its write
response when nothing else is walking. The checker bound to ``emb_out``
keeps its own model of the ranges and asserts that every bag and record is
released only after a request that was presented after its last response,
and holds all of its bytes, has completed.

Error events carry ``ERR_WRITE``. A bag event gives the tag and the bag
number within the job. It always faults and carries no ring, so
``emb_out`` drives the fault bit high and the ring field with zero, and the
log takes the ring from the job table. A record event gives the record's tag and
ring from its bytes 1 and 2, and its command index in the bag field. Events
of the ports are merged round-robin into one output register.

A bag's number is taken at reservation from a counter per tag. The job's
first bag (``res_first``) takes 0 and sets the counter to 1, and every later
reservation of the tag takes the counter and advances it. The expander
reserves a job's bags in offset order and skips none, so the number is the
bag's ``b`` even when the reservations of two jobs interleave or a job is
cut.

Tag status
^^^^^^^^^^

A counter per tag counts bags from reservation until the stream accepts
their ``TLAST``, or a memory bag's write walk has completed after its last
write response. ``out_tag_busy`` is the counter being non-zero.

A memory bag whose write failed stays counted until its error event has been
accepted. The event takes at least two more cycles to leave the port's queue and the
merge register, and without the hold the job could retire with ``OK`` before
its status took the write error. This matters once the bags of a job are
spread over the ports, because the failed bag can then be the job's last.

Initialization
^^^^^^^^^^^^^^

``res_ready``, ``cpl_ready`` and ``bready`` are low until ``init_done``.
Nothing can enter the buffer before then, so no ``TVALID``, ``AWVALID`` or
``WVALID`` is raised.

Bound checker
^^^^^^^^^^^^^

The bound checker (``dv/sva/emb_out_sva.sv``) asserts, among others, that a
word is written only into a reserved and empty slot, that the head reads
only present words and that ``ow_last`` agrees with the reservation, that no
internal FIFO is pushed when full, that tag counters never underflow, that
stream and AXI payloads hold while stalled, that bursts stay inside 4 KB and
that every burst gets exactly ``AWLEN + 1`` data beats. It also keeps its
own count of each tag's reservations and checks the bag number taken at
reservation against it, and that an error event names a bag that its job
has reserved.
