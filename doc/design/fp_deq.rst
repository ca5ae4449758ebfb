FP32 blocks and row conversion
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The FP32 blocks in ``rtl/fp`` are shared by ``emb_deq``, ``emb_red`` and the
backward units. They implement the rules of the interface specification,
section Numerics: IEEE binary32 with subnormal inputs and outputs, round to
nearest even, the canonical quiet NaN for every NaN result and no fused
multiply-add. Pipelined blocks have a clock enable ``en`` and no reset. A
stage register loads only in a cycle with ``en`` high, so a caller can stall
the whole pipeline with one signal.

Latency
^^^^^^^

The latencies of the shared blocks are in the Leaf modules table, and those
of ``emb_deq`` are below.

.. list-table::
   :header-rows: 1

   * - Block
     - Latency
     - Notes
   * - ``emb_deq_qmul``
     - 2
     - FP32 times an unsigned 8-bit code
   * - ``emb_deq``, FP32, FP16, BF16, ZERO and END
     - 1
     - from the ``dlv`` handshake of the beat that completes the chunk to
       ``chk_valid``, with ``chk_ready`` high
   * - ``emb_deq``, INT8 and INT4
     - 7
     - as above, through the multiply and the add

Stage split
^^^^^^^^^^^

We size each stage from the slow-corner figures of the reference flow (a
32-bit add in about 1.1 ns, a 16x16 multiply in about 1.5 ns, of a 2.5 ns
cycle). The split was made before synthesis. In the runs of ``make synth``
on 2bb9f56 the worst path of every dequantizer lane of the large
``emb_deq`` has 863.8 ps of slack or more, and the worst path of the small
``emb_red`` (447.0 ps) starts at its input FIFO and ends in the first stage
of a weight multiplier.

* Adder stage 1 compares the magnitudes (31 bits), swaps the operands, and
  shifts the smaller mantissa right with a sticky bit. Both exponent
  differences are formed in parallel with the compare.
* Adder stage 2 adds or subtracts the 27-bit mantissas and counts the leading
  zeros of the result.
* Adder stage 3 shifts left by the count, limited so that the exponent stays
  at 1 for subnormal results, rounds and packs. The rounding increment runs
  over the exponent and fraction together, so a carry moves into the exponent
  and up to infinity without a separate path.
* Multiplier stage 1 forms two 24x12 partial products. In parallel it counts
  the leading zeros of both mantissas and computes one right-shift amount,
  the larger of the normal and the subnormal amount, and the exponent. It
  also decides whether the shift drops a non-zero bit, because the product
  has as many trailing zeros as the two mantissas together.
* With ``B_REG`` set, the multiplier takes ``b`` one cycle before ``a`` into
  a register of its own. An operand shared by many lanes (the mean scale of
  ``emb_red_fin``) then drives one flop per lane, and each lane's partial
  products are driven from its own flop. Synthesis keeps each multiplier as
  a module and buffers nothing across its ports, so a shared operand fed
  straight to the partial products of 128 lanes is one net of about 190
  pins and 110 fF whose driver is sized without seeing that load.
* Multiplier stage 2 adds the partial products (36 bits of carry), shifts
  right, takes one more bit when the product has its leading one one place
  higher, rounds and packs. We expect this to be the longest stage of the FP
  blocks.
* ``emb_recip_u32`` normalizes ``n`` in stage 1. The divisor then exceeds
  2\ :sup:`31`, so the leading quotient bit is always one and stage 2 only
  forms the first remainder. Stages 3 to 26 are a restoring shift and
  subtract, one quotient bit and one 33-bit subtract each. Stage 27 rounds,
  with the final remainder as the sticky bit. A power of two bypasses the
  quotient, and ``n`` = 0 gives +0.

A full 32-bit ``n`` needs the full 32-bit divisor for an exact rounding, so
each step subtracts 33 bits, not the 24 to 26 bits of the significand. One
step per stage keeps that within a cycle.

emb_deq
^^^^^^^

``emb_deq`` takes one delivery beat per cycle and sends at most one chunk per
cycle. It has an issue stage, a six-stage dequantization path, and a
two-entry output buffer.

* The issue stage decodes the token, selects the elements of the chunk from
  the beat, converts FP16 and BF16 exactly, and replaces FP32 NaNs by the
  canonical NaN. For INT8 and INT4 it selects the codes and attaches the
  row's decoded scale and its bias in FP32.
* An FP32, FP16 or BF16 chunk, and every ZERO and END chunk, goes from the
  issue stage straight into the output buffer, so it is on ``chk_valid`` in
  the cycle after its ``dlv`` handshake. The delivery beat comes from a
  register in ``emb_rob``, and the path is the beat shift, one conversion
  and two multiplexers.
* An INT8 or INT4 chunk is registered in ``s1`` and goes through
  ``emb_deq_qmul`` (scale times code, two stages) and ``emb_fp32_add`` (plus
  bias, three stages) in every lane. The chunk fields travel beside it in a
  delay line.
* Lanes outside ``chk_mask`` are forced to +0 before the output buffer.

Every stage moves on one enable, ``pipe_en``, which is the inverse of the
skid entry's valid bit. The skid entry can take the chunk leaving the
pipeline in any cycle that ``pipe_en`` is high, so ``chk_ready`` drives only
the output buffer. ``dlv_ready`` depends on registers and on the delivery
payload, never on ``chk_ready``.

A short-path chunk must not overtake a quantized chunk that is still in the
multiply or the add. The issue stage therefore holds a short-path chunk until
the long path is empty. This holds the issue for six cycles when a slice
switches from a quantized row to a row of another format, a ZERO or an END
token, and costs nothing otherwise.

Rows and beats
""""""""""""""

.. list-table::
   :header-rows: 1

   * - Format
     - Beats per chunk
     - Chunks per beat
     - Cycles per beat
   * - FP16, BF16
     - 1
     - 1
     - 1
   * - FP32
     - 2
     - 1/2
     - 1
   * - INT8
     - 1/2
     - 2
     - chunks in the beat, at least 1
   * - INT4
     - 1/4
     - 4
     - chunks in the beat, at least 1

* A beat that holds several chunks is kept at the input, with ``dlv_ready``
  low, until its last chunk has issued. A beat past the last chunk of the row
  (the scale bytes of a quantized row) is taken in one cycle without a chunk.
* An even FP32 beat is kept in a half-chunk register and issued with the odd
  beat. It is issued alone, with the upper lanes empty, when the row has no
  elements for the upper half or the beat is the row's last.
* Chunk numbers come from the data beat count and the format, and
  ``chk_row_last`` is set on chunk ``ceil(dim / LANES) - 1``. A ZERO token
  issues that many chunks of +0. An END token issues one chunk with
  ``chk_mask`` = 0, ``chk_index`` = 0 and both row flags set.
* A row of 8 to 32 bytes starts at ``dlv_offset`` in its beat. The first data
  beat of a row is shifted down by ``dlv_offset``, which is a multiple of 8.
  Rows of more than one beat have an offset of 0.

Scale and bias
""""""""""""""

The scale and bias (4 bytes in the FP16 layout, 8 in the FP32 layout) start
at byte ``dlv_offset + dim`` (INT8) or ``dlv_offset + ceil(dim / 2)`` (INT4)
of the row's beats, and may straddle two beats. Each byte is taken from its
lane of the first scale beat, and the bytes that wrapped past the end of the
beat are taken again from the second scale beat. This needs ``dlv_offset``
to be valid on the scale beats as well as on the data beats. FP16 values are
converted exactly as each data chunk issues.

Dequantization multiplier
"""""""""""""""""""""""""

``emb_deq_qmul`` computes ``mul(scale, q)`` with a 24x8 mantissa multiplier
instead of the 24x24 of ``emb_fp32_mul``. The FP32 value of a code has at
most eight significant bits, so both blocks form the same exact product and
round it by the same rule, and the results are identical.

The scale is the same in every lane. ``emb_deq_scale`` decodes it once in the
issue stage (sign, special cases, exponent, mantissa and leading zeros), so
the multiplier's first stage starts from registered fields and the wide
fan-out of the shared scale sits in front of the issue register. A code of at
least one never makes the product smaller than the scale, so the multiplier
needs no subnormal limit on its shift.

Checks
^^^^^^

The bound checker ``emb_deq_sva`` holds the payload of both handshakes stable
while valid is high and ready is low, checks chunk order, row flags, lane
masks and zero lanes within a row, and the shape of ZERO and END chunks. It
also checks the delivery assumptions above: scale beats only for INT8 and
INT4 rows, and a non-zero ``dlv_offset`` only on a row's only beat, in
multiples of 8 bytes.
