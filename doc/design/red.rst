Reducer
~~~~~~~

``emb_red`` pools the chunks of up to eight open bags of its slice. The
accumulators are a 1R1W RAM of ``BAG_SLOTS x ACC_SLOT_CHUNKS`` words of
``LANES x 32`` bits (4,096 FP32 values per slice in both builds), and chunk
``c`` of the bag in slot ``s`` is at word ``s x ACC_SLOT_CHUNKS + c``. A bag
of more than 512 elements has more chunks than its slot owns. It always
arrives in an even slot whose odd neighbour ``emb_idx`` keeps empty, so its
upper chunks run on into the odd slot's words.

Chunks pass an optional weight multiply, then the three-stage add loop,
which reads the accumulator, adds the chunk and writes the sum back. When a
bag's last chunk has been written, the finish reads its accumulators again,
scales them for the mean, rounds them to the output format and packs them
into stream words for ``emb_out``. The finish of one bag runs while the loop
accumulates the others. ``emb_red_fin`` holds the finish.

Pipeline
^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - input buffer
     - two entries, so ``chk_ready`` comes from a register. Lanes outside
       ``chk_mask`` and every lane of ZERO and END chunks are cleared here
   * - ``m1``, ``m2``
     - weighted sum only: ``mul(w, x)`` in 32 ``emb_fp32_mul`` blocks
       (16 in the small build)
   * - entry
     - scoreboard, forwarding and the accumulator read
   * - ``s0`` to ``s3``
     - ``emb_fp32_add`` (three stages) and ``emb_fp32_max`` followed by a
       three-register delay. ``s3`` writes the RAM
   * - finish
     - accumulator read, mean multiply (two stages, mean bags only),
       rounding, packing, a seven-word output queue

A chunk that needs no product enters the loop straight from the input
buffer, but only while ``m1`` and ``m2`` are empty. Otherwise it passes the
multiplier with a weight of 1.0, which returns every value unchanged, so
chunks never overtake each other. A ZERO chunk is never multiplied, so it
adds +0 whatever its weight. Only the entry point stalls. The loop stages
always advance, so every distance in the loop is a count of clock cycles.

Add loop and scoreboard
^^^^^^^^^^^^^^^^^^^^^^^

The loop's latency is three cycles, so one (slot, chunk) accumulator can
enter the adder only every third cycle. Consecutive chunks of one row and
chunks of different bags are independent, so the loop takes one of them in
every cycle. The scoreboard compares the (slot, chunk) key at the entry
point with the keys in ``s0`` and ``s1`` and holds the chunk for a match,
which inserts one or two bubbles. Under the pair rule every key maps to its
own RAM word, so the key comparison and the word comparison agree.

The value the chunk adds to comes from one of four places:

* the constant -0 for a bag's first row (-inf in max mode). The adder returns
  the chunk unchanged except that a NaN becomes canonical, so the first
  contribution is taken as it is without a separate path,
* the loop output in ``s3`` when the same key entered three cycles earlier,
* the register behind ``s3`` when it entered four cycles earlier, because
  the RAM write of that sum happens in the cycle of the read and the RAM
  returns the old word,
* the RAM otherwise.

With forwarding at exactly three cycles, eight rows of two chunks occupy
the loop for 1 + 7 x 3 + 1 = 23 cycles, and rows of three or more chunks or
interleaved bags enter at one chunk per cycle.

Max mode uses the same loop. ``emb_fp32_max`` compares the accumulator with
the chunk at ``s0`` and three registers carry the result to ``s3``, where it
replaces the adder output. Both kinds of chunk therefore write from the same
stage and stay in order.

Bag state
^^^^^^^^^

The reducer tracks bag starts itself. A chunk for a closed slot opens a new
bag there, and the chunks up to the first ``chk_row_last`` form the bag's
first row. The slot closes at the bag's end, which is the chunk with
``chk_bag_last`` and ``chk_row_last`` or a KIND_END chunk. ``emb_idx`` sends
nothing more to the slot until ``red_slot_free``. Per slot we keep the OR of
every token's ``chk_flags`` and ``chk_cut``, whether any ROW or ZERO chunk
arrived, and the end token's ``chk_dim``, ``chk_ofmt``, ``chk_pool`` and
``chk_out_addr``.

When a mean bag opens, ``emb_recip_u32`` starts on ``chk_bag_len`` and its
result is stored in the slot ``RECIP_LATENCY`` cycles later. The finish of a
mean bag waits for it. The bound checker compares the reducer's copy of
``RECIP_LATENCY`` with the one in ``emb_recip_u32``.

Finish
^^^^^^

A bag enters the finish queue when its end marker leaves ``s3``, one cycle
after its last RAM write. A bag of two chunks or more enters one cycle
earlier, from ``s2``, because the finish reads chunk 0 first, whose last
write is done by then, and reaches the last chunk only after its write.
When a bag leaves ``s3`` in the same cycle, it goes first and the other bag
enters from ``s3`` one cycle later. The finish reads chunk after chunk of the head
bag. It shares the RAM read port with the loop. The loop wins unless the
finish was refused in the previous cycle, so under contention the two
alternate and each read of the finish costs the loop at most one cycle.

Mean bags pass the multiplier with the stored reciprocal, which each lane's
multiplier registers at issue (``B_REG``, FP32 blocks and row conversion).
Other bags skip it, and they wait until no scaled chunk is in flight so
that words stay in order. Each lane is then rounded to FP16 or BF16 if needed, and lanes past
the bag's dimension are cleared, as is every lane of a bag that was cut,
empty or received no row. Words are packed in the stream layout:

.. list-table::
   :header-rows: 1

   * - Build and output
     - Chunk to words
   * - large, FP32
     - one chunk fills two words, the second waits one cycle in a hold
       register, and the next read is held back a cycle
   * - large, FP16 or BF16
     - one chunk, one word
   * - small, FP32
     - one chunk, one word
   * - small, FP16 or BF16
     - two chunks, one word. An odd last chunk leaves the upper half zero

A read is issued only when the output queue has room for the words it
completes, counting the words still in the pipeline, so ``ow_ready`` stalls
the finish and nothing else. The queue holds seven words, which keeps it in
flops (7 x 528 bits, under the 4,096-bit limit for arrays outside the RAM
wrappers). Seven are enough for full rate. The worst case is a mean bag
with FP32 output in the large build, whose reads come every other cycle and
hold their two words for six cycles from the read to the cycle after their
handshakes, so at most six words are counted while ``ow_ready`` stays high. ``ow_addr`` is ``chk_out_addr`` plus the word
number, modulo ``OUT_WORDS``. ``red_slot_free`` pulses one cycle after the
handshake of the bag's last word.

Reducer latency
^^^^^^^^^^^^^^^

Counted from the stage registers, with the loop idle, ``ow_ready`` high and
no contention on the read port.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - ``chk`` handshake, unweighted chunk
     - entry (accumulator read)
     - 1
   * - ``chk`` handshake, weighted chunk
     - entry
     - 3
   * - entry
     - RAM write in ``s3``
     - 4
   * - RAM write of the bag's last chunk
     - first finish read
     - 1, or 0 for a bag of two chunks or more
   * - finish read
     - word in the output queue (``ow_valid``)
     - 2, or 4 for a mean bag
   * - ``chk`` handshake of a bag's last chunk, unweighted
     - handshake of its last word
     - 7 plus the larger of its chunk count and its word count, or 9 plus
       that for a mean bag, one less for a bag of two chunks or more

The last chunk of a bag of eight two-chunk rows enters the loop 22 cycles
after the first, and with FP16 output (two words in the large build) the
handshake of the bag's last word comes 7 cycles after that entry. A mean
bag waits for its reciprocal when it closes less than 27 cycles after it
opened, and this eight-row bag waits one cycle.
