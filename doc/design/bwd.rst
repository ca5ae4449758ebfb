Backward expander and gradient scatter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The backward path starts with two units. The backward expander
(``emb_bxp``) turns each backward job into a stream of tokens, one per index,
and a stream of bag items, one per non-empty bag. ``emb_bwd`` fetches each
bag's pooled gradient, scales it per token and combines the tokens into
segments of distinct rows, which it hands to ``emb_opt`` one row at a time
with the row's sum of squares. The forward expander is not involved, so
forward jobs of every ring go on while a backward job runs.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``emb_bxp``
     - two job slots, index and weight limits, reciprocal pipeline, bag
       queue and bag items, error events, ``bxp_done``
   * - ``emb_bxp_fetch``
     - offset, index and weight bursts of both slots on control IDs 48 to 55,
       returns into the stream buffers
   * - ``emb_bxp_offs``
     - offset buffer and offset reader, first offset and index limit of each
       slot
   * - ``emb_bxp_walk``
     - index and weight buffers, index walker, bounds check, token register,
       skip tokens of a cut job, end token
   * - ``emb_crd_issue``
     - shared by the two fetchers: request register, lowest free ID, the
       context and next beat position of each ID, and ``emb_crd_ret``, the
       registered return beat
   * - ``emb_bwd``
     - token accept, tag CAM, slot and address stages, issue stage, store
       halves, segment control, error events, ``bwd_tag_busy``
   * - ``emb_bwd_grad``
     - gradient queue and bursts on control IDs 56 to 63, gradient buffer
   * - ``emb_bwd_comb``
     - scale and combine datapath, ``LANES`` multipliers and adders
   * - ``emb_bwd_drain``
     - segment drain to ``bop``, row, info and sum-of-squares readers
   * - ``emb_bwd_store``
     - one store half, its banks and their address and enable registers
   * - ``emb_bwd_sumsq``
     - square, add tree and chunk-order loop

Backward expander
^^^^^^^^^^^^^^^^^

The expander holds two jobs in two slots: the current job, whose tokens it
sends, and the next one, whose offsets, indices and weights it reads ahead.
``bdsp_ready`` is high while a slot is free, except in the cycle of
``bxp_done``. At ``bxp_done`` the next job becomes current and the freed slot
takes the job after it. A third backward job waits in dispatch.

The offsets, indices and weights are read in bursts of up to eight beats into
three ring buffers of 16, 32 and 16 beats per slot. The slot is the top
address bit of each buffer RAM, so the RAMs hold 32, 64 and 32 beats. A burst
never crosses a 4 KB boundary or the free space of its buffer, and index and
weight bursts never go past the beat that holds the last index of the latest
checked offset of their job. The current job's streams are served first, and
the next job's streams take the turns they leave, which is whenever the
current job's buffers are full or its bursts are all issued. Every beat is
fetched once and read as often as needed, so a beat shared by two bags is not
read twice. Beats of one ID return in order, and beats of different IDs may
interleave.

The offset reader takes one offset every two cycles and checks it as the
forward expander does. Each bag's length goes through ``emb_recip_u32``
(27 cycles) into a 16-entry bag queue together with the rounded reciprocal.
The reader stops when the bag queue and the reciprocal pipeline hold 16
bags. A non-empty bag also leaves a bag item (gradient address, dimension)
for ``emb_bwd``. The gradient address is a running sum of the stride, one
per slot. When the current job's offsets are all read, or the job is cut,
the reader moves on to the next job. Its bags then enter the queues behind
those of the current job, each entry marked with its slot, so the next job's
bag items reach ``emb_bwd`` and its gradients are fetched while the current
job is still walked.

The walker takes one index every two cycles, which is twice the rate that
``emb_bwd`` can use at dimension 128. Its token carries the tag, bag, index
position, row, scale (the weight, the reciprocal for the mean, or 1.0) and
the last-of-bag flag. An index out of range under the zero policy still
sends a token, with ``btk_skip`` set, so that ``emb_bwd`` releases the bag's
gradient in order. Under the fault policy it sends none.

A job is cut by ``cq_cancel`` of its tag or by its own fault (index, bad
offset or control read error). After the cut the expander issues no more
bursts and no more tokens for it. It then sends one skip token with the last-of-bag
flag for every bag item that ``emb_bwd`` took and whose last token was not
sent, waits for its bursts to return, and sends the end token with
``btk_cut``. An ordinary job ends with an end token without ``btk_cut``.
``bxp_done`` follows the end token once the job's bursts and its entries in
the reciprocal pipeline are gone and the event queue is empty. Entries of a
cut job left in the bag queue are dropped at ``bxp_done``. ``bxp_tag_busy`` is
high for both slots' tags, from the dispatch handshake through the cycle of
``bxp_done``.

The next job's tokens wait for the current job's end token, so ``emb_bwd``
sees the tokens of one job at a time, in dispatch order, as before. The next
job can be cut by ``cq_cancel`` while it waits, which stops its bursts and its
offset reader. A control read error of the next job cuts it at once, and
its record (code 4 or 5) is held in the slot and logged when the job becomes
current. The event queue is empty at that point, so the records of the two
jobs are not mixed and every event carries the current job's tag. A cut next
job is closed like any cut job once it is current: skip tokens for the bag
items ``emb_bwd`` already took, then the end token with ``btk_cut``.

``bwd_tb`` runs batches of jobs back to back with index faults, bad offsets,
cancels at random times, and a read error on the first offset beat of the
second job. Each batch reports how often the reader started a job ahead, a
waiting job was cancelled and a waiting job's read failed
(``bwd_next_job_paths``), and each of these is reached on both builds.

Interface between the two units
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``bbg_valid``, ``bbg_ready``
     - 1
     - bag item handshake, one per non-empty bag in bag order
   * - ``bbg_tag``, ``bbg_ring``
     - 4, 3
     - job
   * - ``bbg_addr``, ``bbg_dim``
     - 48, 11
     - gradient address and dimension
   * - ``btk_valid``, ``btk_ready``
     - 1
     - token handshake
   * - ``btk_tag``, ``btk_bag``, ``btk_pos``
     - 4, 32, 32
     - job, bag and index position
   * - ``btk_row``, ``btk_scale``
     - 32, 32
     - row and FP32 scale
   * - ``btk_skip``
     - 1
     - no contribution (index out of range under the zero policy, or a
       flushed bag)
   * - ``btk_bag_last``
     - 1
     - last token of its bag, releases the bag's gradient
   * - ``btk_end``, ``btk_cut``
     - 1
     - end of the job's tokens, and whether the job was cut

Every token of a bag comes after its bag item. Tokens never wait for a bag
item that the expander has not offered, so the two streams cannot block each
other.

Gradient fetch
^^^^^^^^^^^^^^

Both fetchers issue through ``emb_crd_issue``. It holds one request
register, gives each burst the lowest free ID of its range, and keeps per ID
a context (the stream in ``emb_bxp_fetch``, the queue entry in
``emb_bwd_grad``) and the buffer position of the next beat, which counts up
as beats return. Return beats are registered once in ``emb_crd_ret`` before
they are placed, and an ID is free again in the cycle after its last beat
is placed. ``emb_bwd_grad`` registers each placed beat with its write
enable and chunk address and writes it into the buffer a cycle later.

``emb_bwd_grad`` keeps a 16-entry queue of bag items. An item is taken only
when the gradient buffer has room for its ``ceil(dim / LANES)`` chunks, and
its bursts (up to 16 beats, not crossing 4 KB) are issued in queue order on
the eight IDs 56 to 63. The buffer holds 128 chunks in two banks of
``DATA_W`` bits, even beats in one and odd beats in the other, so one chunk
of ``LANES`` FP32 elements is read per cycle. A queue entry counts its beats
down as they return and is ready at zero. A read error marks the entry and
logs one event (code 4 or 5) per job, which faults the job.

Combining store
^^^^^^^^^^^^^^^

The store has two halves, each a 1R1W RAM of ``16384 / LANES`` words of one
chunk, and a row-information RAM of 512 words (row, bag, position) per half.
One half fills while the other drains. Slot ``j`` of a segment holds its
row's chunks at words ``j x K`` to ``j x K + K - 1``, with ``K`` the chunks
per row, so slots are in order of first occurrence and the drain reads the
words in address order.

Each half is built of banks of 128 words, one row of ``fakeregfile_128x64``
macros each, so the large build has four banks per half and the small build
eight. Every store access is requested a cycle ahead. Each bank registers its
own read and write enables and word addresses from the request, and loads an
address only for an access to itself. An address register thus drives the
16 macros of one bank on the large build and 8 on the small, and no
multiplier or multiplexer sits between a register and the macro pins. A read
word comes back two cycles after its request, and the bank of each read is
registered for the select of the word.

The accept stage takes a token when its bag's gradient is complete. It
compares the row with the 512-entry tag CAM of the open segment in the same
cycle and, on a miss, writes the CAM entry at the next free slot, so the
next token already sees it. The row information of the slot is registered
and written in the following cycle. The CAM's 512 tags of 32 bits are flops,
since every tag is compared in every cycle. Two stages follow: the match
vector is encoded to a slot, and the slot is multiplied by ``K``. The issue
stage sends one chunk operation per cycle. A token that is skipped, belongs
to a cut job or whose gradient had an error only releases its bag.

Each chunk operation reads the gradient chunk, multiplies it by the scale in
``LANES`` multipliers, reads the store word two cycles after issue and adds,
and writes the word six cycles after issue. The gradient chunk number is a
register that counts up with the operations of a token. A new row adds -0 in
place of the stored word, which leaves every value as it is, so its first
contribution is taken as is. Lanes past the dimension write +0. An operation
waits at issue while an earlier operation to the same word is in the four
stages before its write, because the RAM returns the old word on a read of
the word being written. With ``K`` of four or more, duplicates one token
apart stall at most one cycle.

A segment holds up to ``SEGCAP`` rows for the dimension (a table in the
RTL). A full segment stays open, so later duplicates of its rows still
combine into it. It closes when a token with a new row finds it full, and
that token waits at accept until the next segment is open. The end token
closes the last segment. A close waits for the other half to finish
draining, then swaps halves and clears the CAM. The drain of the closed half
starts when its last operation has written.

Drain and sum of squares
^^^^^^^^^^^^^^^^^^^^^^^^

The drained half has one read port. Odd cycles serve the sum-of-squares
reader and even cycles the row reader, so each gets one chunk every two
cycles. The requests are made on these cycles and the words return two
cycles later. The number of words in the segment (rows times ``K``) is
registered when the drain starts. The row reader fills a four-chunk queue,
from which the emitter sends one ``bop`` beat per cycle. A row takes one
header cycle and ``ceil(dim / (DATA_W / 32))`` beat cycles.

The sum-of-squares reader takes rows in pairs and alternates between them,
chunk 0 of both rows, then chunk 1 of both, and so on. Each chunk is
squared in ``LANES`` multipliers and summed in the fixed add tree (five
levels on the large build, four on the small), 17 or 14 cycles. Chunk sums
of one row then go through one three-stage adder in chunk order. A loop's
rate is its latency over its delays, so one row alone could use the adder
only every third cycle. With two rows interleaved and one slot every two
cycles, a row's chunk sums are four cycles apart and the adder never waits.
The next pair starts in the slot after the last slot of the previous one.
Results enter an eight-entry queue, reserved when the pair starts, and the
emitter sends a header only when its sum and row information are there.

At the header the emitter checks whether the job is cut (``cq_cancel``, a
gradient error of the tag, or ``btk_cut`` on the end token that closed the
segment). A cut row is read and discarded without a ``bop`` item, and a row
whose header has gone out is sent whole. The last segment of a job ends with
the ``bop_end`` item, which waits until the error event queue is empty.

Job status
^^^^^^^^^^

``bwd_tag_busy`` is high for a tag from the handshake of its first bag item
or token until the cycle of its ``bop_end`` handshake, and while a gradient
burst of the tag is outstanding. Together with ``bxp_tag_busy`` this covers
a backward job from dispatch to its last row without a gap. ``emb_opt``
must raise its own busy from the ``bop_end`` handshake.

Throughput
^^^^^^^^^^

The drain sends at most one beat per cycle, less one header cycle per row,
so FP32 rows of dimension 128 leave at 8/9 of a beat per cycle on the large
build and 16/17 on the small. The accept side needs ``K`` cycles per token
and the expander two, so at dimension 128 with 30% duplicates the store
fills faster than it drains and the drain sets the rate.

Because the next job's offsets, indices and first gradients are read while
the current job is walked, its first tokens follow the current job's end
token without a control read round trip.

``make test-unit-bwd`` measures ``bop`` data beats per cycle with control
reads returning after 150 to 400 cycles and ``bop_ready`` always high,
FP32 dimension 128, bags of 32 indices and 30% duplicates (seed 1). The
table and the idle cycles below are from the RTL of b4c279c.

.. list-table::
   :header-rows: 1

   * - Case
     - Large build
     - Small build
   * - one job of 3,200 indices, whole run
     - 0.803
     - 0.873
   * - same, first to last data beat
     - 0.858
     - 0.919
   * - four jobs of 2,048 indices back to back, whole run
     - 0.838
     - 0.891
   * - same, first to last data beat
     - 0.858
     - 0.909

In the back-to-back case the testbench also counts the cycles without a
chunk operation from each job's end token to the first operation of the
next job (``bwd_scatter_idle_between_jobs``). Over the three job boundaries
they come to 27 cycles on both builds, at most 9 per boundary, which is the
close of the last segment and the half swap. When the next job was read only
after ``bxp_done`` (RTL before 0dd2707), the same run gave 1,732 cycles
(large) and 1,993 (small), up to 696 per boundary. From first to last data
beat the back-to-back case equals one long job on the large build and is
1.1% below it on the small build, which we have not broken down further.

Every figure is above the 0.6 that the backward target needs of the whole
path, so neither the job handling, the gradient fetch nor the scatter limits
it. The gradient fetch needs a quarter of a beat per index on the
large build and half a beat on the small one at these sizes, and it has 16
bags of lead in its queue and buffer.

Control read share
^^^^^^^^^^^^^^^^^^

Port 0's control reads are shared by four requesters in ``emb_crd_arb``:
``emb_cq``, the forward expander, ``emb_bxp`` and ``emb_bwd``. The arbiter
is a round robin that gives each requester one burst per turn. A burst that
waits for ``req_ready`` keeps its grant, and while it waits it is the only
request the round robin sees, so the turn always moves past the requester
that was served. A forward index read therefore waits for at most three
other bursts, and for at most two from the backward units, whatever they
request. The share is fixed by the arbitration and has no register. After
reset the round robin starts at ``emb_cq``, and the first backward turn goes
to ``emb_bxp``.

The arbiter does not set the share of port 0's read beats. The backward
units have 16 control IDs between them, bursts of at most 8 beats
(``emb_bxp``) and 16 beats (``emb_bwd``), and they issue a burst only into
buffer space reserved for it, so their read rate follows the rate at which
``emb_bwd`` consumes tokens. At dimension 128 with bags of 32 indices that
is about 0.06 beats per cycle on the large build.

``make test-unit-bwd`` runs a testbench of the arbiter alone
(``crd_arb_tb``). Its test ``crd_arb_rr`` has four random requesters that hold their requests until
served, ``req_ready`` at 40% and random returns, for 200,000 cycles. It checks
that every new decision serves the next waiting requester in round-robin
order, that no requester waits for more than three other bursts, and that
returns go to the owner of their ID range. In every test a decision is
checked in the cycle it is made, also when the burst then waits for
``req_ready``, and a cycle without a grant is checked to have no eligible
request.
``crd_arb_reset`` in the same testbench resets the arbiter 600 times in
mid-traffic, at any point of a cycle, and raises requests for the first
cycle after each reset, every fourth time from the two backward requesters
alone. It checks that the requests are offered in that cycle and that the
decisions follow the order from reset. ``crd_arb_limit`` moves the forward
rows input at random and steps ``BWD_READ_LIMIT`` through eight values from
0 to 1,023 over 64,000 cycles, with returns that follow the backward bursts
and at most eight bursts in flight per backward requester, as their IDs
allow. Its order model holds a backward burst back while forward rows
waited in the previous cycle and the backward beats in flight are neither
zero nor below the limit. ``bwd_tb`` makes the same
round-robin check in every case, and it raises forward index reads beside
the back-to-back case and checks that none waits for more than two backward
bursts.

Limits
^^^^^^

* Only the next backward job is read ahead. A third job waits in dispatch,
  so jobs much shorter than a control read round trip still leave gaps.
* The next job's offsets are fetched at once, but its offset reader, and so
  its index reads and bag items, advance only as the current job's bags
  leave the 16-entry bag queue.
* Bags of one index at dimension 128 need eight gradient beats per token,
  so such a job can take a large part of port 0's read beats while it
  runs. The arbiter bounds the wait of forward requests but not the share
  of read beats.
* Segments of consecutive jobs do not share a half, so a short job costs a
  half swap.
* The gradients of a cut job's bags already in the gradient queue are still
  fetched.
