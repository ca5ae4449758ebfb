Euclase-EMB design
==================

The engine is a control plane shared by all ports and one port slice per AXI
port. The control plane (``emb_csr``, ``emb_tdt`` and ``emb_cq`` in
``emb_ctl``, then ``emb_idx`` and ``emb_out``) fetches commands, stamps jobs
and expands bags. A bag is fetched and reduced entirely inside one slice
(``emb_rd``, ``emb_rob``, ``emb_deq``, ``emb_red``), so each slice is an
independent in-order pipeline of ``LANES`` FP32 lanes, and only ``emb_out``
merges the slices.

Backward jobs leave ``emb_cq`` on their own dispatch port to the backward
expander ``emb_bxp``. It feeds ``emb_bwd``, which reads the pooled gradients
and combines duplicate rows, and ``emb_opt`` applies each combined row by
read-modify-write. The row and state reads go through the ROB of a slice, and
the writes through the write engine of ``emb_out`` on the same port.

.. code-block:: text

   APB --> emb_csr <--> emb_tdt (descriptors, versions, epochs)
              |             |
   rings --> emb_cq ---> emb_idx --(tokens, steered by bag)--> slice p = 0..P-1
   (control reads via   |   |                                  emb_rd, emb_rc --> AXI AR/R
    port 0)             |   |                                    |
                        |   |                                  emb_rob (512 beats, in order)
                        |   |                                    |            \
                        |   |                                  emb_deq --> emb_red   \ rows, state
                        |   |                                                 |       |
                        |   +--(bag reservations)--> emb_out <--(words)-------+       |
                        |                            stream, AXI AW/W/B, completions  |
                        |                               ^ row and state writes        |
                        |                               |                             |
                        +--> emb_bxp --> emb_bwd --> emb_opt <------------------------+
                             (tokens)    (gradients,  (hazard table, SGD, Adagrad,
                                          combining)   invalidation, row fence)

The row cache ``emb_rc`` of each slice sits between the ROB allocation and
the AR issue of ``emb_rd``. Every write of the engine removes its lines from
every slice through ``emb_inv``: ``emb_opt`` invalidates a row's lines before
it writes the row, and ``emb_out`` invalidates the lines of each bag and
completion record after its write response. The row fence ``emb_fence`` in
each slice holds a forward row whose update is being written.

Conventions
-----------

* One clock ``clk`` and one active-low asynchronous reset ``rst_n``, released
  through ``emb_rst_sync`` in ``emb_top``. Every unit gets the synchronized
  reset and ``init_done``, which ``emb_csr`` raises 1,024 cycles after reset.
  A unit neither accepts nor issues a transfer at the top-level ports while
  ``init_done`` is low, and may use those cycles to clear its RAMs.
* Handshakes are valid/ready. A payload is held stable while valid is high
  and ready is low. Interfaces marked *no ready* must always be accepted,
  because the receiver reserved space before the request was made.
* Shared widths and encodings come from ``rtl/include/emb_defs.vh``, which
  includes the build's ``emb_build.vh`` (selected by the ``+incdir+`` of the
  file list).
* RAMs are instances of ``emb_ram_1p`` or ``emb_ram_1r1w``. Both read with
  one cycle of latency and have no reset. The word read is defined in the
  cycle after the read only. An instance whose unit uses the word later sets
  the parameter ``HOLD``, and the word then stays until the next read.
  Arrays over 4,096 bits map to ASAP7 fakeram or fakeregfile macros in
  synthesis (RAM mapping, below).
* Per-slice signals of the control plane are flat vectors, slice ``p`` in
  bits ``[p*w +: w]``.

Leaf modules
------------

Latency is counted in cycles with ``en`` high where a block has ``en``. With
``en`` held high, the result of inputs presented in cycle *t* is on the
output in cycle *t* + latency.

.. list-table::
   :header-rows: 1

   * - Module
     - Parameters
     - Ports
     - Latency
   * - ``emb_ram_1p``
     - ``WIDTH``, ``DEPTH``, ``ADDR_W``
     - ``clk``, ``en``, ``we``, ``addr``, ``wdata``, ``rdata``
     - 1
   * - ``emb_ram_1r1w``
     - ``WIDTH``, ``DEPTH``, ``ADDR_W``
     - ``clk``, ``wr_en``, ``wr_addr``, ``wr_data``, ``rd_en``, ``rd_addr``,
       ``rd_data``. A read of the address written in the same cycle returns
       the old data
     - 1
   * - ``emb_fifo``
     - ``WIDTH``, ``DEPTH`` (power of two), ``ADDR_W``
     - ``clk``, ``rst_n``, ``in_valid``, ``in_ready``, ``in_data``,
       ``out_valid``, ``out_ready``, ``out_data``, ``level``. Flops, first
       word out combinationally
     - 1
   * - ``emb_rst_sync``
     - none
     - ``clk``, ``rst_n_in``, ``rst_n_out``
     - \-
   * - ``emb_rr_arb``
     - ``N``
     - ``clk``, ``rst_n``, ``req``, ``take``, ``grant``. ``grant`` is
       one-hot. The priority moves past the granted requester when ``take``
       is high
     - 0
   * - ``emb_crd_ret``
     - ``ID_W``, ``DATA_W``
     - ``clk``, ``rst_n``, ``crd_ret_valid``, ``crd_ret_id``,
       ``crd_ret_data``, ``crd_ret_resp``, ``crd_ret_last``, ``ret_valid``,
       ``ret_id``, ``ret_data``, ``ret_resp``, ``ret_last``. The fields load
       only with a valid beat
     - 1
   * - ``emb_crd_issue``
     - ``ADDR_W``, ``LEN_W``, ``REQ_ID_W``, ``ID_BASE``, ``IDS``, ``ID_W``,
       ``CTX_W``, ``POS_W``, ``DATA_W``
     - ``issue_*``, ``crd_req_*``, ``crd_ret_*``, ``ret_valid``, ``ret_ctx``,
       ``ret_pos``, ``ret_data``, ``ret_resp``, ``ret_last``, ``id_busy``,
       ``id_ctx_all``. Takes the lowest free ID, keeps a context and a beat
       position per ID, and frees the ID after its last beat
     - 1 (return)
   * - ``emb_fp32_add``
     - none
     - ``clk``, ``en``, ``a``, ``b``, ``sum``
     - 3
   * - ``emb_fp32_mul``
     - none
     - ``clk``, ``en``, ``a``, ``b``, ``prod``
     - 2
   * - ``emb_fp32_max``
     - none
     - ``a``, ``b``, ``max``
     - 0
   * - ``emb_fp16_to_fp32``, ``emb_bf16_to_fp32``
     - none
     - ``in``, ``out``
     - 0
   * - ``emb_fp32_to_fp16``, ``emb_fp32_to_bf16``
     - none
     - ``in``, ``out``. Round to nearest even
     - 0
   * - ``emb_recip_u32``
     - none
     - ``clk``, ``en``, ``n``, ``recip``. ``1 / n`` rounded to FP32, and
       ``n`` = 0 gives +0
     - 27 (``RECIP_LATENCY``)

RAM mapping
-----------

With the define ``EMB_MACROS`` set, ``emb_ram_1p`` and ``emb_ram_1r1w``
build every array of more than 4,096 bits from the SRAM macros of the ASAP7
platform (``emb_ram_1p_tiles``, ``emb_ram_1r1w_tiles``). Arrays of 4,096 bits
or less stay behavioural arrays, which synthesis turns into flops. Without
the define every array is behavioural, which is how ``make test`` and
``make elab`` run. The macros are black boxes in synthesis, read from their
LEF and Liberty files. ``emb_ram_1r1w_mask`` is ``emb_ram_1r1w`` with a bit
write mask, and its ``FLOP_BITS`` parameter (4,096 by default) sets the size
above which an array is built from macros.

.. list-table::
   :header-rows: 1

   * - Macro
     - Ports
     - Words x bits
     - Area (um\ :sup:`2`)
   * - ``fakeram7_256x256``
     - one port
     - 256 x 256
     - 2,752
   * - ``fakeram7_64x256``
     - one port
     - 64 x 256
     - 1,517
   * - ``fakeram7_2048x39``
     - one port
     - 2,048 x 39
     - 3,354
   * - ``fakeram_256x128``
     - one port
     - 256 x 128
     - 1,376
   * - ``fakeram_256x64``
     - one port
     - 256 x 64
     - 688
   * - ``fakeregfile_128x64``
     - 1R1W
     - 128 x 64
     - 275
   * - ``fakeregfile_64x64``
     - 1R1W
     - 64 x 64
     - 229
   * - ``fakeregfile_32x46``
     - 1R1W
     - 32 x 46
     - 82

Tiling
~~~~~~

* A one-port array is built from fakeram macros (``clk``, ``ce_in``,
  ``we_in``, ``addr_in``, ``wd_in``, ``rd_out``), which have no write mask.
  A 1R1W array is built from fakeregfile macros, whose ``wclk`` and
  ``rclk`` both take ``clk``. Their ``wmask_in`` takes the write mask of
  ``emb_ram_1r1w_mask`` and is tied high behind ``emb_ram_1r1w``.
* For each shape the wrapper takes the macro with the least total area
  (areas above, from the Liberty files) and, on a tie, the one that needs
  fewer macros. It places ``ceil(WIDTH / bits)`` macros side by side and
  ``ceil(DEPTH / words)`` rows of them. The unused bits of the last column
  are masked off in writes and never read.
* The address bits above the macro's word address select the row, and only
  the macros of that row are enabled. The read row is registered with the
  read and selects the row's data after the macro output, so the read
  latency stays one cycle.
* Macro read data is defined only in the cycle after a read. With ``HOLD``
  set, the wrapper keeps the last word read in flops and returns it until
  the next read, at a cost of ``WIDTH`` flops and a 2:1 multiplexer. The row
  select and the hold are in ``emb_ram_tile_read``, which both tilings share.
  The behavioural arrays hold their word whatever ``HOLD`` says.
* A 1R1W read of the word written in the same cycle returns the old word.
  The Liberty files give no rule for this collision. Our models return the
  old word, and a real register file in place of the fake macro must do the
  same.

The simulation models in ``dv/macros`` have the platform's module and pin
names. They are compiled only with the define, and their read data is
undefined (``x``, random in Verilator) after any cycle without a read, so a
design that relied on the macro output holding would fail in simulation.

Arrays
~~~~~~

Shapes are ``WIDTH x DEPTH`` (bits x words) per instance, and tiles are
columns x rows. A dash means that the array stays in flops.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instance
     - Port
     - Shape, large (small)
     - Macro
     - Tiles, large (small)
     - Macros, large
     - Macros, small
   * - ``emb_rc``
     - ``u_data`` sector banks, 4 per slice
     - 1P
     - 512 x 256 (256 x 256)
     - ``fakeram7_256x256``
     - 2 x 1 (1 x 1)
     - 32
     - 4
   * - ``emb_rc``
     - ``g_tag`` ways, 8 per slice
     - 1P
     - 35 x 32 (36 x 16)
     - \-
     - \-
     - 0
     - 0
   * - ``emb_rob``
     - ``u_store`` banks, 8 per slice
     - 1P
     - 512 x 64 (256 x 64)
     - ``fakeram7_64x256``
     - 2 x 1 (1 x 1)
     - 64
     - 8
   * - ``emb_rob``
     - ``u_row_ram``, 1 per slice
     - 1R1W
     - 119 x 256
     - ``fakeregfile_128x64``
     - 2 x 2
     - 16
     - 4
   * - ``emb_rd``
     - ``u_tok_fifo``, 1 per slice
     - 1R1W
     - 142 x 32 (140 x 32)
     - ``fakeregfile_32x46``
     - 4 x 1
     - 16
     - 4
   * - ``emb_red``
     - ``u_acc_ram``, 1 per slice
     - 1R1W
     - 1024 x 128 (512 x 256)
     - ``fakeregfile_128x64``
     - 16 x 1 (8 x 2)
     - 64
     - 16
   * - ``emb_out``
     - ``u_buffer``
     - 1R1W
     - 515 x 512
     - ``fakeregfile_128x64``
     - 9 x 4
     - 36
     - 36
   * - ``emb_out``
     - ``u_bag_ram``
     - 1R1W
     - 98 x 512 (97 x 512)
     - ``fakeregfile_128x64``
     - 2 x 4
     - 8
     - 8
   * - ``emb_cq``
     - ``u_fetch`` command banks, 1 (2)
     - 1R1W
     - 512 x 32 (256 x 16)
     - ``fakeregfile_32x46`` (\-)
     - 12 x 1 (\-)
     - 12
     - 0
   * - ``emb_cq``
     - ``u_cq_ram``
     - 1R1W
     - 225 x 128 (225 x 64)
     - ``fakeregfile_128x64`` (``fakeregfile_32x46``)
     - 4 x 1 (5 x 2)
     - 4
     - 10
   * - ``emb_cq``
     - ``u_done_ram``
     - 1R1W
     - 64 x 128 (63 x 64)
     - ``fakeregfile_128x64`` (\-)
     - 1 x 1 (\-)
     - 1
     - 0
   * - ``emb_tdt``
     - ``u_desc_ram``
     - 1R1W
     - 119 x 128 (119 x 32)
     - ``fakeregfile_128x64`` (\-)
     - 2 x 1 (\-)
     - 2
     - 0
   * - ``emb_csr``
     - ``u_log_ram``
     - 1R1W
     - 128 x 64
     - ``fakeregfile_64x64``
     - 2 x 1
     - 2
     - 2
   * - ``emb_idx``
     - ``u_off_ram``
     - 1R1W
     - 512 x 32 (256 x 32)
     - ``fakeregfile_32x46``
     - 12 x 1 (6 x 1)
     - 12
     - 6
   * - ``emb_idx``
     - ``u_sbuf`` banks, 16 (8), masked
     - 1R1W
     - 64 x 64 (64 x 128)
     - ``fakeregfile_64x64`` (``fakeregfile_128x64``)
     - 1 x 1
     - 16
     - 8
   * - ``emb_bxp``
     - ``u_walk.u_ix_ram``
     - 1R1W
     - 512 x 64 (256 x 64)
     - ``fakeregfile_64x64``
     - 8 x 1 (4 x 1)
     - 8
     - 4
   * - ``emb_bxp``
     - ``u_offs.u_of_ram``, ``u_walk.u_wt_ram``
     - 1R1W
     - 512 x 32 (256 x 32)
     - ``fakeregfile_32x46``
     - 12 x 1 (6 x 1)
     - 24
     - 12
   * - ``emb_bwd_store``
     - ``u_bank``, 4 (8) per half, 2 halves
     - 1R1W
     - 1024 x 128 (512 x 128)
     - ``fakeregfile_128x64``
     - 16 x 1 (8 x 1)
     - 128
     - 128
   * - ``emb_bwd``
     - ``u_info``, 2 halves
     - 1R1W
     - 96 x 512
     - ``fakeregfile_128x64``
     - 2 x 4
     - 16
     - 16
   * - ``emb_bwd_grad``
     - ``u_gb_even``, ``u_gb_odd``
     - 1R1W
     - 512 x 128 (256 x 128)
     - ``fakeregfile_128x64``
     - 8 x 1 (4 x 1)
     - 16
     - 8
   * - ``emb_opt_wb``
     - ``u_records``
     - 1R1W
     - 96 x 64
     - ``fakeregfile_64x64``
     - 2 x 1
     - 2
     - 2
   * - ``emb_opt``
     - ``u_log_fields``
     - 1R1W
     - 64 x 64
     - \-
     - \-
     - 0
     - 0
   * - ``emb_opt_wb``
     - ``u_steps``, ``u_sumsq``
     - 1R1W
     - 64 x 64, 32 x 64
     - \-
     - \-
     - 0
     - 0
   * - ``emb_opt_upd``
     - ``u_grad``, ``u_row``, 1 each per port
     - 1R1W
     - 512 x 256 (256 x 512)
     - ``fakeregfile_128x64``
     - 8 x 2 (4 x 4)
     - 128
     - 32
   * - ``emb_opt_upd``
     - ``u_slots``
     - 1R1W
     - 202 x 8
     - \-
     - \-
     - 0
     - 0
   * - ``emb_opt_upd``
     - ``u_out_queue``
     - 1R1W
     - 579 x 16 (290 x 16)
     - ``fakeregfile_32x46``
     - 13 x 1 (7 x 1)
     - 13
     - 7

The shapes, tiles and counts were read from Yosys (``read_slang`` with the
define and the macros as black boxes) after elaboration of ``emb_top`` of
each build on the RTL of b4c279c. The backward units are ``emb_bxp``,
``emb_bwd`` and ``emb_opt``.

.. list-table::
   :header-rows: 1

   * - Macro
     - Large, forward units
     - Large, backward units
     - Small, forward units
     - Small, backward units
   * - ``fakeram7_256x256``
     - 32
     - 0
     - 4
     - 0
   * - ``fakeram7_64x256``
     - 64
     - 0
     - 8
     - 0
   * - ``fakeregfile_128x64``
     - 131
     - 288
     - 72
     - 184
   * - ``fakeregfile_64x64``
     - 18
     - 10
     - 2
     - 6
   * - ``fakeregfile_32x46``
     - 40
     - 37
     - 20
     - 19
   * - Total
     - 285
     - 335
     - 106
     - 209

Every other unit takes its read word in the cycle after the read, so three
instances set ``HOLD``:

* ``emb_cq_job`` ``u_done_ram``, whose read word is the head of the queue of
  records waiting for their write response (64 flops, large build only,
  because the small build's queue stays in flops);
* ``emb_bxp`` ``u_walk.u_ix_ram`` and ``u_walk.u_wt_ram``, because the walker keeps its
  index and weight words while an out-of-range index waits for room in the
  error queue (1,024 flops in the large build and 512 in the small one).

Checks
~~~~~~

* ``make test-unit-ram`` runs random reads, writes and idle cycles on every
  shape above and on shapes that reach the other macros and uneven tilings,
  against a reference array, with a quarter of the 1R1W reads on the word
  being written. Every shape runs with and without ``HOLD``. The read word
  is compared in every cycle with ``HOLD`` and in the cycle after each read
  without it. The same target runs ``emb_ram_1r1w_mask`` on the stream
  buffer's bank shapes and on one tiled shape, with writes masked to either
  half of the word, to all of it or to random bits. It is part of
  ``make test``.
* ``make test-macros`` lints both builds with the define and the models, and
  runs ``test-unit-ram``, the unit testbenches of ``emb_rob``, ``emb_rc``,
  ``emb_red``, ``emb_bwd``, ``emb_opt`` and ``emb_cq_job``, and the top-level
  tests of ``dv/tests/macros.list`` on both builds, all with the define. It
  is not part of CI, because it builds both top-level testbenches again.
* ``make test-macros-short`` is the CI share of it. It runs one test of each
  of those unit testbenches except ``emb_rc``, and the top-level tests of
  ``dv/tests/macros_short.list``, on both builds with the define. A unit
  that starts to rely on the hold without setting ``HOLD`` reads random
  data there. Arrays of 4,096 bits or less stay in flops with the define
  too, so reliance on the hold of one of those is not caught.

Registered RAM inputs
~~~~~~~~~~~~~~~~~~~~~

A wrapper input that reaches several macros carries the wire to all of them
on its path, so it must leave a flop and go to the macros with no logic in
between. Inside the tiles the word address and the enables go to every macro
of the array (columns x rows), and each write-data or mask bit goes to the
macros of its column (rows). The wrappers do not register requests. ``HOLD``
and the row register of ``emb_ram_tile_read`` sit behind the macros and do
not count.

We read every wrapper instance, with the tile counts taken from Yosys after
elaboration of both builds with ``EMB_MACROS``. The table lists each array
with an input that reaches more than one macro on either build. Arrays of
one macro (the ``emb_idx`` stream buffer banks and the large build's
``emb_cq_job`` ``u_done_ram``) and arrays in flops need no entry.

* A read enable that may be high in more cycles than the reads the unit
  takes is driven from a flop set a cycle ahead (``bq_rd_armed_q``,
  ``buf_rd_armed_q``) or tied high. The read data is still used only in the
  cycle after a read that the unit asked for.
* A write that cannot be computed a cycle earlier goes through one more
  register and lands a cycle later. Its reader is held off for that cycle by
  the count or flag that already guards it.

.. list-table::
   :header-rows: 1

   * - Instance
     - Tiles, large (small)
     - Inputs from a flop
     - Inputs still driven by logic
   * - ``emb_out`` ``u_bag_ram``
     - 2 x 4
     - all: ``bq_wr_valid_q``, ``bq_wr_ptr_q``, ``bq_wr_info_q``,
       ``bq_rd_armed_q``, ``bq_rd_ptr_q``
     - none
   * - ``emb_out`` ``u_buffer``
     - 9 x 4
     - all: ``ow_s1_valid``, ``ow_s1_addr``, ``ow_s1_word``,
       ``buf_rd_armed_q``, ``rd_ptr_q``
     - none
   * - ``emb_red`` ``u_acc_ram``
     - 16 x 1 (8 x 2)
     - write enable and address (``red_acc_wr_en_s3``,
       ``red_acc_wr_addr_s3``)
     - read enable and address, and on the small build the write data
   * - ``emb_idx`` ``u_off_ram``
     - 12 x 1 (6 x 1)
     - all: ``r_off_wr`` and ``r_slot`` in ``emb_idx_ret``, ``off_rd_ptr``.
       The read enable is tied high
     - none
   * - ``emb_opt_wb`` ``u_records``
     - 2 x 1
     - write port (``ad2_valid_q``, ``ad2_entry_q``). The read enable is
       tied high
     - read address (``sel_entry``)
   * - ``emb_opt_upd`` ``u_grad``, ``u_row``, per port
     - 8 x 2 (4 x 4)
     - write port (``grad_wr_en_q``, ``grad_wr_addr_q``, ``row_wr_en_q``,
       ``row_wr_addr_q``, ``row_wr_data_q``, one copy per port, and
       ``grad_wr_data_q``, shared by the ports). The read enables are tied
       high
     - read addresses
   * - ``emb_opt_upd`` ``u_out_queue``
     - 13 x 1 (7 x 1)
     - write enable (``bp_emit_s7``) and address (``out_wr_ptr_q``). The read
       enable is tied high
     - read address (``out_rd_addr``)
   * - ``emb_rc_data`` ``u_ram``, 4 per slice
     - 2 x 1 (1 x 1)
     - none
     - enable, write enable and address (large build)
   * - ``emb_rd`` ``u_tok_fifo``
     - 4 x 1
     - all, fixed in the slice: the write goes through a register and the
       read is decided a cycle ahead
     - none
   * - ``emb_rob`` ``u_row_ram``
     - 2 x 2
     - all, fixed in the slice: the write goes through a register and the
       fetch is decided a cycle ahead
     - none
   * - ``emb_rob_store`` ``u_ram``, 8 per slice
     - 2 x 1 (1 x 1)
     - none
     - enable, write enable and address (large build)
   * - ``emb_bwd`` store, 2 halves
     - 16 x 4 (8 x 8)
     - all, fixed in ``emb_bwd``: one register copy per bank of one macro
       row, loaded a cycle ahead. The write data comes from the adder flops
     - none
   * - ``emb_bwd`` ``u_info``, 2 halves
     - 2 x 4
     - write port and read address, fixed in ``emb_bwd``
     - read enable
   * - ``emb_bwd_grad`` ``u_gb_even``, ``u_gb_odd``
     - 8 x 1 (4 x 1)
     - write port and read address, fixed in ``emb_bwd``
     - read enable
   * - ``emb_cq_fetch`` ``u_buf``
     - 12 x 1 (flops)
     - none
     - write enable and address, read enable and address
   * - ``emb_cq_job`` ``u_cq_ram``
     - 4 x 1 (5 x 2)
     - write enable (``ret_valid_q``)
     - write address, read enable and address, and on the small build the
       write data
   * - ``emb_tdt`` ``u_desc_ram``
     - 2 x 1 (flops)
     - none
     - write enable and address, read enable and address
   * - ``emb_csr_log`` ``u_log_ram``
     - 2 x 1
     - write address (``log_wr_ptr_q``). The read enable is tied high
     - write enable, read address (``log_rd_next``)
   * - ``emb_bxp`` ``u_offs.u_of_ram``
     - 12 x 1 (6 x 1)
     - write port, read address
     - read enable
   * - ``emb_bxp`` ``u_walk.u_ix_ram``, ``u_walk.u_wt_ram``
     - 8 x 1 (4 x 1), 12 x 1 (6 x 1)
     - write port, read address
     - read enable

The inputs that are still driven by logic in ``emb_red`` and ``emb_opt``
stay so because a register would cost a cycle that a stated figure depends
on:

* ``emb_red`` reads an accumulator in the cycle in which its chunk enters
  the three-stage add loop, and the entry is decided in that cycle from the
  input buffer, the multiplier and the finish queue. A read address from a
  flop means deciding the entry a cycle earlier, which puts one more stage
  in front of the loop and needs a fifth forwarding case behind it. The
  count of a cache-hit bag has no cycle to spare (see Latency of a
  cache-hit bag), so the stage cannot be added. The small build's write
  data is the 2:1 choice between the adder and the max result, both from
  flops. A registered copy would move the write to ``s4`` and the finish
  reads with it, one more cycle on the same count.
* The buffer read addresses of ``emb_opt_upd`` start each row at a base that
  is read from the slot RAM in the cycle of the row's first beat, and
  ``u_out_queue`` reads one word ahead of a pop that depends on the word
  read. ``u_records`` is read with the row that the update order picks in
  the same cycle. A read address from a flop costs a cycle per row there,
  or per word in the output queue, on the path that the backward update
  throughput (``make throughput-bwd``) depends on.

The bank enables and addresses of ``emb_rc_data`` and ``emb_rob_store``
stay on logic for the same reason as the reducer's read. The cache hit
decided in the C stage addresses the data bank directly, and a complete row
is read from the store in the cycle after it is seen complete, so a register
on either adds a cycle to the cache-hit count.

The gradient buffer's read enable in ``emb_bwd`` is the operation decision
of its cycle, and a copy registered a cycle ahead would read during hazard
stalls. The row information read enable is the drain's read decision of its
cycle. The inputs still driven by logic in the other units are not changed
yet, and each of them is a timing risk at 400 MHz until it is.

With the registers of ``emb_out``, ``emb_red``, ``emb_idx`` and ``emb_opt``
in place (RTL of daddb90, before they were merged with the registered slice
and the banked store of ``emb_bwd`` in b4c279c), ``dv/tests/tests.list``
passes on both builds apart from its listed known issues, ``make latency``
gives 48 cycles on the large build and 58 on the small one, and the unit
testbenches of ``emb_red`` and ``emb_opt`` pass, also with ``EMB_MACROS``.
Every run of ``dv/tests/throughput.list`` (``make throughput`` and ``make
throughput-bwd``) gave the figures of the RTL of 39d6c5b (results notes,
RTL of fcaa27e), the listed miss of ``tp_bwd_beside`` on the small build
included. The top-level tests with ``EMB_MACROS`` were not run.

Dispatch: emb_cq to emb_idx
---------------------------

Forward jobs that passed the dispatch checks. Other commands complete inside
``emb_cq``. The handshake cycle is the dispatch cycle, in which the job is
stamped. ``dsp_valid`` is raised only in a cycle in which ``dsp_ready`` is
high, so ``emb_idx`` must drive ``dsp_ready`` without depending on
``dsp_valid``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``dsp_valid``, ``dsp_ready``
     - 1
     - handshake
   * - ``dsp_tag``
     - ``TAG_W``
     - job tag
   * - ``dsp_ring``
     - ``RING_W``
     - ring
   * - ``dsp_cmd``
     - 512
     - the command as read from memory
   * - ``dsp_base``, ``dsp_rows``, ``dsp_dim``, ``dsp_stride``
     - 48, 32, 11, 20
     - descriptor snapshot
   * - ``dsp_fmt``, ``dsp_scale``, ``dsp_policy``, ``dsp_class``
     - 3, 1, 1, 3
     - descriptor snapshot
   * - ``dsp_version``, ``dsp_epoch``
     - 2, 32
     - stamps

Backward jobs that passed the dispatch checks leave on ``bdsp_valid`` and
``bdsp_ready`` to the backward expander, with the payload of ``dsp_*`` under
the names ``bdsp_*``. The same rules hold: the handshake cycle is the
dispatch and stamp cycle, and ``bdsp_valid`` is raised only while
``bdsp_ready`` is high. ``emb_bwd`` and ``emb_opt`` snoop the handshake and
keep their own per-tag copy of the fields they need. At most one of
``dsp_valid`` and ``bdsp_valid`` is high in a cycle.

Job status between the control units
------------------------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - From, to
     - Meaning
   * - ``idx_done_valid``, ``idx_done_tag``, ``idx_done_bags``
     - 1, 4, 32
     - emb_idx to emb_cq, no ready
     - the expander has finished the job (every bag reserved and every token
       sent, or the job was cut) and reserved this many bags
   * - ``idx_tag_busy``
     - 16
     - emb_idx to emb_cq
     - the tag has control reads outstanding
   * - ``bxp_done_valid``, ``bxp_done_tag``, ``bxp_done_bags``
     - 1, 4, 32
     - backward expander to emb_cq, no ready
     - the backward expander has finished the job and taken the gradients
       of this many bags
   * - ``bxp_tag_busy``, ``bwd_tag_busy``, ``opt_tag_busy``
     - 16 each
     - backward expander, emb_bwd and emb_opt to emb_cq
     - the unit holds a read, an index, a gradient, a row or a write of the
       tag
   * - ``cq_cancel``, ``cq_cancel_abort``
     - 16, 16
     - emb_cq to emb_idx, emb_opt and every emb_rd and emb_rc
     - the tag is faulted or aborted (``cq_cancel_abort`` tells which).
       Held until the tag is dispatched again, and sampled from the cycle
       after dispatch
   * - ``rd_tag_busy``
     - 16 per slice
     - emb_rd to emb_cq
     - set from the first token of a row of the tag until that row has been
       delivered
   * - ``out_tag_busy``
     - 16
     - emb_out to emb_cq
     - the tag has reserved bags not yet streamed, memory writes
       without their write response or their lines' walk, or a failed
       write whose error event has not been accepted
   * - ``out_first_seq``
     - 16 x 32
     - emb_out to emb_cq
     - stream sequence number given to the first bag of the job
   * - ``out_stream_seq``
     - 32
     - emb_out to emb_csr
     - bags sent on the stream since reset

A forward job retires in ``emb_cq`` once ``idx_done`` has been seen for it
and its tag is clear in ``idx_tag_busy``, ``out_tag_busy`` and every slice's
``rd_tag_busy``. A backward job retires once ``bxp_done`` has been seen for it
and its tag is clear in the same vectors and in ``bxp_tag_busy``,
``bwd_tag_busy`` and ``opt_tag_busy``. Its row and state reads go through the
slices and its writes through ``emb_out``, so those units' vectors cover
them. The cache's version rules depend on this, so a job must never retire
while any read, token, bag or write of it is anywhere in the engine.

We keep that true with one rule for every unit:

* A unit holds the tag busy for as long as it holds anything of the job.
* A hand-off between two units leaves no gap. The consumer's busy bit for the
  tag is high from the handshake cycle itself, either combinationally from
  the handshake or because the producer keeps its own bit high for one cycle
  after it.
* A busy bit reports only the tags of what the unit holds. A tracking entry
  (a read ID, a slot, a counter) takes its new tag in the cycle it becomes
  busy, so a reused entry never reports its previous owner for a cycle.
* A unit that raises an error event for a tag keeps the tag busy until the
  event has been accepted, so a job never retires ahead of its own error
  records.

``emb_cq`` registers the OR of the busy inputs, and a tag retires in the
cycle after its registered OR was seen clear, two cycles after the inputs
themselves. The bound assertion ``a_retire_idle`` fails when a busy bit of
the tag was high in the cycle before the retire, which is how a gap in a
hand-off shows up in simulation, and ``a_busy_only_live`` fails when a busy
bit is high for a tag that has no job.

Control reads
-------------

Commands, offsets, indices, weights and gradients are read through port 0
with AXI IDs 0xC0 to 0xFF. ``emb_cq`` uses control IDs 0 to 7, ``emb_idx`` 8
to 47, ``emb_bxp`` 48 to 55 and ``emb_bwd`` 56 to 63. ``emb_crd_arb`` merges
the four requesters into ``emb_rd`` of port 0 and returns each beat to the
owner of its ID. The requester reserves room for
the whole burst before it asks, so returns have no ready.

The arbiter grants one burst per turn, round-robin, with two rules for the
backward requesters (``emb_bxp`` and the gradient fetch of ``emb_bwd``):

* While ``emb_cq`` or ``emb_idx`` has a burst waiting, a backward burst waits
  too, but only for up to ``CRD_YIELD_MAX`` (4) forward grants in a row.
* The arbiter counts the backward beats in flight (granted, not yet
  returned). While ``sreq_valid`` of slice 0 was high in the previous cycle,
  a backward burst is granted only when that count is below
  ``BWD_READ_LIMIT``, or zero.

With no backward beat in flight a backward burst waits only for the forward
bursts that it lets go first, so a backward job never starves.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``crd_req_valid``, ``crd_req_ready``
     - 1
     - request handshake
   * - ``crd_req_addr``
     - 48
     - beat-aligned address
   * - ``crd_req_len``
     - 8
     - beats minus one. No burst crosses 4 KB
   * - ``crd_req_id``
     - 6
     - control ID, AXI ID is 0xC0 + ID
   * - ``crd_ret_valid``
     - 1
     - return beat, no ready
   * - ``crd_ret_id``, ``crd_ret_data``, ``crd_ret_resp``, ``crd_ret_last``
     - 6, ``DATA_W``, 2, 1
     - return beat payload

Slice request: emb_idx to a slice
---------------------------------

``emb_idx`` has one request register per slice and can send a token to
every slice in the same cycle. Every signal below is a flat vector with slice
``p`` in ``[p*w +: w]``, and each slice takes its own part. ``sreq_ready`` of
a slice never depends on ``sreq_valid`` of another. A token is a row piece
(at most one 256-byte line of a row, one INCR burst), a zero row, or a bag
end. Every token carries the bag fields, which the slice keeps per bag slot
from the bag's first token, and the job's table, version slot and cache
class from its dispatch snapshot.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``sreq_valid``, ``sreq_ready``
     - ``NUM_PORTS`` each
     - handshake per slice
   * - ``sreq_kind``
     - 2
     - ``KIND_ROW``, ``KIND_ZERO`` (out-of-range index, zero policy) or
       ``KIND_END`` (bag end without a row, for an empty or cut bag)
   * - ``sreq_addr``
     - 48
     - byte address of the piece
   * - ``sreq_beats``
     - 4
     - beats of the piece, 1 to ``PIECE_BEATS``. 0 for ZERO and END
   * - ``sreq_row_last``
     - 1
     - last piece of the row. Set on ZERO and END
   * - ``sreq_row_beats``
     - 8
     - beats of the whole row
   * - ``sreq_tag``, ``sreq_slot``
     - 4, 3
     - job tag and bag slot
   * - ``sreq_bag_first``, ``sreq_bag_last``
     - 1, 1
     - first and last token of the bag
   * - ``sreq_weight``
     - 32
     - per-sample weight, 0x3F800000 when the mode has none
   * - ``sreq_pos``
     - 32
     - index position ``k``
   * - ``sreq_flags``
     - 3
     - END: empty, error or aborted. ZERO: error. ROW: zero
   * - ``sreq_bag``, ``sreq_bag_len``
     - 32, 32
     - bag number in the job and its number of indices ``n``
   * - ``sreq_out_addr``
     - 9
     - output buffer word address reserved for the bag
   * - ``sreq_fmt``, ``sreq_scale``, ``sreq_dim``, ``sreq_policy``
     - 3, 1, 11, 1
     - descriptor fields
   * - ``sreq_pool``, ``sreq_ofmt``
     - 2, 2
     - pooling mode and output format
   * - ``sreq_table``, ``sreq_version``, ``sreq_class``
     - ``TABLE_W``, ``VER_W``, ``CLASS_W``
     - table, version slot and cache class of the job

``sreq_valid`` and the token fields come from ``emb_idx``'s request
register, and the job fields (``sreq_tag``, ``sreq_fmt`` to ``sreq_ofmt``,
``sreq_table``, ``sreq_version``, ``sreq_class``) are read out of its job
table by the register's job index. ``emb_rd`` launches ``sreq_ready`` from a
flop that looks a cycle ahead at the room of its intake queue. The slice
captures the token in its intake queue and the bag fields in ``emb_rob``'s
slot table, both in the cycle of the handshake. ``slc_free_beats`` leaves
``emb_rd`` from a flop, and ``red_slot_free`` and ``red_slot_id`` leave
``emb_red``'s finish stage from flops.

Pieces of one row go to one slice back to back. ``emb_idx`` allocates bag
slots per slice, eight per slice. A slot is busy from its bag's first token
until ``emb_red`` frees it. A bag of more than 512 elements takes an aligned
pair of slots (2k and 2k + 1), because it needs the accumulators of both,
and is known by the even slot on every interface. The pair is allocated only
when both slots are free, and the one ``red_slot_free`` of slot 2k frees
both.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - From, to
     - Meaning
   * - ``slc_free_beats``
     - 10 per slice
     - emb_rob to emb_idx
     - free ROB beats less the beats of pieces queued before the ROB. Among
       the slices with the fewest open bags, a bag goes to the one with the
       most
   * - ``red_slot_free``, ``red_slot_id``
     - 1, 3 per slice
     - emb_red to emb_idx, no ready
     - the bag slot is free again

Delivery: emb_rob to emb_deq
----------------------------

``emb_rob`` launches ``dlv_valid`` and every ``dlv_*`` field from the head
register of its delivery queue. ``emb_deq`` computes ``dlv_ready`` from the
item it sees, and in ``emb_rob`` the ready only loads that head register and
pops the queue behind it.

One item per cycle, and a row's items back to back. For INT8 and INT4 rows
the beat or two beats that hold the scale and bias come first with
``dlv_meta`` set and both row flags low, then every beat of the row in
order. A ZERO or END token, and a row that had a read error or was cut, goes
out as one item with ``dlv_row_first`` and ``dlv_row_last`` set and
``dlv_offset`` 0. The tag, slot, ``bag_first``, ``bag_last`` and weight are
on every item of a row.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``dlv_valid``, ``dlv_ready``
     - 1
     - handshake
   * - ``dlv_data``
     - ``DATA_W``
     - the beat
   * - ``dlv_kind``
     - 2
     - ROW beat, ZERO token or END token (one cycle each, no data)
   * - ``dlv_meta``
     - 1
     - scale and bias beat of a quantized row, delivered first
   * - ``dlv_row_first``, ``dlv_row_last``
     - 1, 1
     - first and last data beat of the row (not counting meta beats)
   * - ``dlv_offset``
     - 6
     - byte offset of the row in its first beat (strides of 8 to 32 bytes)
   * - ``dlv_cut``, ``dlv_flags``
     - 1, 3
     - the bag must be closed as zeros, and the flags this token adds
   * - ``dlv_tag``, ``dlv_slot``, ``dlv_bag_first``, ``dlv_bag_last``
     - 4, 3, 1, 1
     - as on the slice request
   * - ``dlv_weight``, ``dlv_bag_len``, ``dlv_out_addr``
     - 32, 32, 9
     - as on the slice request
   * - ``dlv_fmt``, ``dlv_scale``, ``dlv_dim``, ``dlv_pool``, ``dlv_ofmt``
     - 3, 1, 11, 2, 2
     - as on the slice request

Chunks: emb_deq to emb_red
--------------------------

``emb_deq`` launches ``chk_valid`` and every ``chk_*`` field from its output
register. ``chk_ready`` is the not-full flag of ``emb_red``'s two-entry input
queue (one compare of its count), and in ``emb_deq`` it moves only the output
register and its skid entry, never a pipeline enable or ``dlv_ready``.
``emb_red`` captures the chunk in its input queue.

A chunk is ``LANES`` FP32 elements of one row. Chunk ``c`` holds elements
``c x LANES`` to ``c x LANES + LANES - 1``. ``emb_deq`` sends at most one
chunk per cycle, and the chunks of a row in order. A ZERO token becomes
``ceil(dim / LANES)`` chunks of +0 and an END token one chunk with
``chk_kind`` END. An END chunk carries valid bag fields (``chk_dim``,
``chk_pool``, ``chk_ofmt``, ``chk_out_addr``), because ``emb_red`` takes
them from the bag's end token.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``chk_valid``, ``chk_ready``
     - 1
     - handshake
   * - ``chk_data``
     - ``LANES x 32``
     - FP32 elements, lane ``l`` in bits ``[32l +: 32]``
   * - ``chk_mask``
     - ``LANES``
     - lanes that hold elements of the row
   * - ``chk_index``
     - 6
     - chunk number ``c``
   * - ``chk_row_first``, ``chk_row_last``
     - 1, 1
     - first and last chunk of the row
   * - ``chk_kind``, ``chk_cut``, ``chk_flags``
     - 2, 1, 3
     - as on delivery
   * - ``chk_tag``, ``chk_slot``, ``chk_bag_first``, ``chk_bag_last``
     - 4, 3, 1, 1
     - as on delivery
   * - ``chk_weight``, ``chk_bag_len``, ``chk_out_addr``
     - 32, 32, 9
     - as on delivery
   * - ``chk_dim``, ``chk_pool``, ``chk_ofmt``
     - 11, 2, 2
     - as on delivery

Output words: emb_red to emb_out
--------------------------------

``ow_valid`` is the not-empty flag of ``emb_red``'s output queue and
``ow_data`` its head entry, and ``emb_out``'s slice arbiter forms ``ow_ready``
from every slice's ``ow_valid``. A path therefore runs from ``emb_red``'s
queue count through ``emb_out``'s arbiter back into ``emb_red``'s pop in one
cycle. It is one of the two paths at the slice's boundary that cross two
unit boundaries with logic on each side (Interfaces inside the port slice),
and it has not been cut. In the assembled small build of 0bdc70b it meets
with 1,913.8 ps (results notes, Assembled small build).

``emb_red`` packs the finished bag into 512-bit words in the stream layout
and writes them in order to the words reserved for the bag. Bags of one
slice leave in the order in which their end tokens arrived, which with
interleaved short rows need not be bag order. ``emb_out`` takes one slice
word per cycle in all, the slice of the head bag first.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``ow_valid``, ``ow_ready``
     - 1 per slice
     - handshake
   * - ``ow_addr``
     - 9 per slice
     - output buffer word, the bag's reserved address plus the word number,
       modulo 512
   * - ``ow_data``
     - 512 per slice
     - the word
   * - ``ow_last``
     - 1 per slice
     - last word of the bag
   * - ``ow_flags``
     - 3 per slice
     - bag flags (empty, error, aborted), the same on every word

Interfaces inside the port slice
--------------------------------

Each unit of the slice hands its decisions to the next from flops, except
the allocation decision of ``emb_rd``, so a path between flops has logic in
at most two units: the sender's logic that ends in its output flop, or the
receiver's logic that starts at a flop of the sender. The allocation logic
of ``emb_rd`` takes flops of ``emb_rob`` (``rob_free_*``), ``emb_rc``
(``lkp_ready``) and ``emb_fence`` (``fnc_stall``), and its decision goes
on, in the same cycle, into ``emb_rob`` (``alc_*``), ``emb_rc``
(``lkp_*``) and, through the choice of the intake queue's next head, into
the compare of ``emb_fence`` (``fnc_next_addr`` and ``fnc_next_last``).
Those paths have logic in two units but cross two unit boundaries. Keeping them from doing so would
need local copies of the free counts and the ready terms in ``emb_rd``, and
they were left as they are. ``emb_slice`` itself only wires the units together. No signal passes
through a unit as a bare wire. The row cache's ROB beat and row entry
(``lkp_start``, ``lkp_row``) come straight from ``emb_rob``'s allocation
pointers for that reason, not through ``emb_rd``.

.. list-table::
   :header-rows: 1

   * - Signals
     - From, to
     - Launched from
     - Taken by
   * - ``lkp_valid``, ``lkp_addr``, ``lkp_beats``, ``lkp_tag``,
       ``lkp_table``, ``lkp_version``, ``lkp_class``, ``lkp_nocache``
     - emb_rd to emb_rc
     - ``emb_rd``'s allocation logic, whose inputs are its own flops,
       ``rob_free_*``, ``fnc_stall`` and ``lkp_ready``
     - the tag RAM address and the MSHR match, ending in the C-stage
       registers
   * - ``lkp_ready``
     - emb_rc to emb_rd
     - a flop set from the next cycle's invalidation, install, hit queue
       and credit state
     - the allocation logic
   * - ``lkp_start``, ``lkp_row``
     - emb_rob to emb_rc
     - ``rob_tail_q``, ``rob_closed_q``
     - the C-stage registers
   * - ``iss_valid``, ``iss_*``
     - emb_rc to emb_rd
     - the issue register, loaded from the decision in C
     - the issue queue, or the AR arbiter and the drop check when the queue
       is empty
   * - ``mshr_merged``
     - emb_rc to emb_rd
     - the MSHRs' merge flags
     - the drop check at the queue head
   * - ``iss_credit``, ``drp_valid``, ``drp_mshr``
     - emb_rd to emb_rc
     - flops loaded by the queue head's pop and drop
     - the credit counter, the MSHR state and the merge check
   * - ``fil_*``, ``rwr_data``, ``rwr_resp``
     - emb_rd to emb_rc
     - the ROB write register
     - the data bank write and the MSHR fill state
   * - ``rwr_next``
     - emb_rd to emb_rc
     - the R input register, through one ID compare
     - the read sequencer's bank choice
   * - ``cwr_*``
     - emb_rc to emb_rob
     - the sequencer's write register and the data bank
     - the ROB write port
   * - ``rwr_*``, ``cnl_*``
     - emb_rd to emb_rob
     - the ROB write register and the drop register
     - the ROB write port and the row tracker
   * - ``alc_*``, ``slt_write``
     - emb_rd to emb_rob
     - the allocation logic
     - the allocation pointers, the row tracker, the slot table and the row
       RAM's write register
   * - ``rob_free_beats``, ``rob_free_rows``
     - emb_rob to emb_rd
     - flops
     - the allocation logic
   * - ``rel_*``
     - emb_rob to emb_rd
     - the delivery sequencer's pop
     - counters in ``emb_rd`` (tag busy, optimizer beats, ``fnc_delivered``)
   * - ``fnc_next_addr``, ``fnc_next_last``
     - emb_rd to emb_fence
     - the intake queue's next head, chosen by the allocation logic's pop
     - the entry compare, ending in ``fnc_stall``
   * - ``fnc_stall``
     - emb_fence to emb_rd
     - a flop
     - the allocation logic
   * - ``wfn_*``
     - emb_opt to emb_fence
     - ``emb_opt``'s registers
     - the fence entries and the compare
   * - ``cq_cancel``, ``cq_cancel_abort``
     - emb_cq to emb_rd and emb_rc
     - ``emb_cq``'s job table flops
     - the drop check and ``cnl_abort`` in ``emb_rd``, the merge check in
       ``emb_rc``

Cancel and abort take these steps. A tag's ``cq_cancel`` rises from a flop
and stays high until the tag is dispatched again. In the cycle it is first
high, ``emb_rc`` stops merging into MSHRs allocated by that tag, and
``emb_rd`` drops every piece of the tag that reaches the head of its issue
queue, unless the piece owns an MSHR whose merge flag is set. The drop check
reads the merge flags straight from the MSHR flops, so it sees every merge
made before its cycle. One cycle after the drop, ``cnl_*`` cut the piece's
row entry in the row tracker and ``drp_*`` close its MSHR, which takes no
merge in that cycle either. A cut row then leaves the ROB in order as a
zero row with ``dlv_cut``, flagged aborted or error by ``cq_cancel_abort``.

Two paths at the slice's edge still have logic in three units. The
handshake term of ``rd_tag_busy`` compares ``sreq_tag``, which ``emb_idx``
reads out of its job table, and goes on into ``emb_cq``'s OR of the busy
inputs. The output word handshake runs from ``emb_red`` through ``emb_out``
and back (see Output words). Neither has been cut. In the assembled small
build of 0bdc70b they meet with 1,844.4 ps and 1,913.8 ps (``make
sta-top-model-small`` with the slice exact, results notes, Assembled small
build).

Bag reservation: emb_idx to emb_out
-----------------------------------

Before the first token of a bag, ``emb_idx`` reserves its words in the output
buffer. Reservations are in global bag order, which is the order of output.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``res_valid``, ``res_ready``
     - 1
     - handshake. Ready when the buffer has room for ``res_words``
   * - ``res_words``
     - 7
     - words of the bag, 1 to 64
   * - ``res_bytes``
     - 13
     - bytes of the bag, ``dim x osize``, for ``TKEEP`` and write strobes
   * - ``res_tag``, ``res_ring``, ``res_port``
     - 4, 3, ``PORT_W``
     - job, ring and the slice that reduces the bag
   * - ``res_mem``, ``res_mem_addr``
     - 1, 48
     - memory output and the bag's address
   * - ``res_first``
     - 1
     - first bag of the job
   * - ``res_addr``
     - 9
     - emb_out to emb_idx: word address given to the bag, valid with
       ``res_valid``

Completion records: emb_cq to emb_out
-------------------------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``cpl_valid``, ``cpl_ready``
     - 1
     - handshake
   * - ``cpl_addr``, ``cpl_data``
     - 48, 256
     - record address and contents
   * - ``cpl_done``, ``cpl_done_err``
     - 1, 1
     - emb_out to emb_cq, no ready: a record's write response returned and
       its line's walk completed, in the order the records were accepted

Error events
------------

Every source of an error record drives one event port into ``emb_csr``,
which adds the ring, table and cookie from the job table and keeps the log.
``emb_cq`` watches the same accepted events to count zero rows and to fault
jobs. Sources, in the order of the flat vectors: 0 ``emb_cq``, 1
``emb_idx``, 2 ``emb_out``, one per slice, then ``emb_bxp``, ``emb_bwd`` and
``emb_opt``. ``emb_top`` numbers the sources outside the control plane from
0, so ``emb_bxp`` is its source ``NUM_PORTS + 2``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``ev_valid``, ``ev_ready``
     - 1
     - handshake
   * - ``ev_code``
     - 8
     - error record code
   * - ``ev_tag``, ``ev_ring``
     - 4, 3
     - job tag, ring (used by command fetch errors, which have no tag)
   * - ``ev_bag``, ``ev_pos``
     - 32, 32
     - bag number (command index for a fetch error) and index position
   * - ``ev_fault``
     - 1
     - the error faults the job
   * - ``ev_zero``
     - 1
     - a row was replaced by zeros

Cache rules
-----------

These rules bind the row cache in every slice. The row cache section below
gives the pipeline that keeps them.

* A row piece looks up (table, version slot, line). A hit reads its sectors
  into the piece's ROB beats. A miss allocates a way allowed by its class
  mask and a free MSHR, and the fill writes the ROB beats and the line.
* A miss to a line being filled merges into that MSHR only when the MSHR
  covers its beats and is of the version's current backward generation.
  Otherwise, and when no MSHR or permitted way is free, the miss is a
  non-allocating read.
* A fill with any beat not ``OKAY`` installs nothing, and every request
  merged into it takes the error.
* A fill installs only if no backward job on its (table, version) was in
  flight at any time since its read was issued. Misses on a (table, version)
  with a backward job in flight neither allocate nor merge.
* A dead version slot stops hitting at once, and its lines are cleared by
  the sweep of each slice before the slot can be reused.
* Every write of the engine walks its lines in every slice: a backward row
  or state write before it is sent, a bag or completion record write after
  its write response. A walk clears every way that holds a walked line,
  whatever table and version filled it, and stales every MSHR of a walked
  line, which then neither installs nor takes merges. A bag or record write
  counts as done only after its walk.
* ROB space is reserved before the lookup, so delivery order and results do
  not depend on hits, misses or merges.

Backward path interfaces
------------------------

``emb_top`` connects the backward units as follows. The signal lists are in
the unit sections.

* ``emb_cq`` offers a backward job on ``bdsp_*`` to ``emb_bxp``, and
  ``emb_opt`` snoops the same handshake for the job's optimizer fields.
  ``emb_bxp`` reports the job's end on ``bxp_done_*``, and ``bxp_tag_busy``,
  ``bwd_tag_busy`` and ``opt_tag_busy`` join the other busy vectors of the
  retire rule.
* ``emb_bxp`` sends tokens (tag, bag, row index, weight or ``1 / n``) in
  batch order to ``emb_bwd`` on ``btk_*``, and each bag's gradient address on
  ``bbg_*``.
* ``emb_bwd`` reads each bag's pooled gradient through the control read port,
  combines duplicate rows in a CAM-indexed store, and sends each segment's
  distinct rows in first-occurrence order to ``emb_opt`` on ``bop_*`` with
  the combined gradient and its sum of squares.
* ``emb_opt`` admits a row through its 64-entry hazard table and reads the
  row, and the Adagrad state word, through the slice chosen by a hash of the
  row (``orq_*`` and ``odl_*``, one set per slice). It invalidates the row's
  lines in every slice, and for an Adagrad row its state word's line in the
  same walk (``inv_*`` through ``emb_inv``, ``inv_ready`` per slice), sets and clears
  the row fence (``wfn_*`` broadcast, ``fnc_passed`` and ``fnc_delivered``
  per slice), and writes through ``emb_out`` on the port that read the row
  (``opt_aw_*``, ``opt_w_*``, ``opt_b_*``). A row whose read had an error is
  not written.
* ``emb_tdt`` gives the slices ``bwd_busy`` and ``bwd_start_*`` from the
  backward dispatch, so that no fill of an older backward generation is
  installed.

Units
-----

We describe the units in dataflow order, from the control units to the
output unit.

.. include:: design/ctl.rst

.. include:: design/idx.rst

.. include:: design/bwd.rst

.. include:: design/slice.rst

.. include:: design/rc.rst

.. include:: design/fp_deq.rst

.. include:: design/red.rst

.. include:: design/out.rst

.. include:: design/opt.rst

Models
------

.. include:: design/model.rst

Formal proofs
-------------

.. include:: design/formal.rst

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds deliberate test bugs. Each
row is a one-line fault with its file, line, old text, new text and the test
that must catch it. ``dv/mutants/draw.sh`` draws the lines with shuf from a
named seed, half on control lines and half on datapath lines, and takes each
fault from a fixed list of operators. Rows are only added. A row leaves the
table only when its line is gone or the fault does not build, and a change
that moves a drawn line fixes the row's line number in the same commit. A
row whose line is gone and which has no result comes back under a new id on
the line that now does the same job (see Rows that left the table).

``dv/mutants/run.sh`` runs each row's test against its fault, on the build
that the row names. A mutant is killed when its test fails, an assertion or
the testbench's cycle watchdog included. A build error or a wall-clock
time-out is no kill. A mutant whose test passes or times out fails the run
unless it is proved equivalent or waived, or listed in
``dv/mutants/known_survivors.tsv`` as a known issue of the README, which
the run counts among the survivors without failing.

``make mutants`` runs every row of the table, unit and top-level rows on
both builds, except the rows of ``dv/mutants/slow.tsv``, and is part of
CI. It prints one line per row, the time of each unit's rows and of each
build, the counts of killed, proved, surviving and waived rows, and the
rows it left out. ``make mutants-slow`` runs the rows of
``dv/mutants/slow.tsv`` alone, under the same rules, and is not part of CI
(see Continuous integration). ``make mutants-top`` runs the top-level rows
of ``make mutants`` alone, and ``dv/mutants/run.sh ID...`` runs the rows
given.

The faults are applied to copies of ``rtl/`` under ``build/mutants/``, and
``rtl/`` itself is never changed. ``dv/mutants/schema.py`` writes one copy
that holds every selected row at once (a mutant schema), and a row is
switched on at run time by the plusarg ``+EMB_MUTANT=N``, where N is the
row's number (5 for M005). Every module with a row gets one added line
after its header, which declares the select ``emb_mutant_sel`` and reads it
from the plusarg in an initial block, 0 when the plusarg is absent. The
row's line stays one line, and it computes the new text when the select is
N and the old text otherwise. The first of these forms that fits is taken:

- the changed operand alone where it is one token, such as a constant,
- the innermost parenthesized or braced expression around the change, or
  the item of it between commas or semicolons,
- the right-hand side of an assignment that ends on the line,
- the whole statement as ``if (emb_mutant_sel == N) begin NEW end else
  begin OLD end``, when the next line does not start with ``else``.

The first three become ``((emb_mutant_sel == N) ? (NEW) : (OLD))``. Both
arms of the ?: take their width and signedness from the context of the
original expression, so the line computes exactly the old or the new value.
A row whose old and new text differ in signedness would break this and is
left out of the schema. None of the present rows does.

``schema.py`` checks each rewritten line by fixing the select both ways and
comparing the text that results with the row's old and new lines. It then
compiles the copy with slang on both builds and on the large build with
``EMB_MACROS``. A form that slang rejects, such as a select inside a
constant expression, gives way to the next wider one. M200 and M237 have
no form, because the changed operator's expression goes on past the line,
and slang rejects every form of M423, so these three are built on their own
as below.

Each testbench that the schema rows need is built from the schema once:
the testbenches of a row's ``make test-unit-<name>`` target whose sources
contain the mutated file, and the top-level testbench of each build that
a top-level row names. Every build first runs with no row selected
(``+EMB_MUTANT=0``), the whole unit testbench or every top-level test that
its rows use, and it must pass as the unchanged RTL does. Otherwise none of
its rows runs and the run fails, because a broken schema is never a kill.
Then each row is a run of that binary with its own plusarg,
``MUTANT_JOBS`` rows at a time. A unit row runs the testbenches in the
order of the target and stops at the first that fails. A top-level row runs
its unit's list in ``dv/mutants/top_tests.tsv``, which names the build and
the tests in order, and stops at the first failure.

Every row is still applied alone to a copy under ``build/mutants/<id>/``,
and that copy must pass the build checks before the row runs: Verilator lint
of the module, slang on the whole build and a Yosys read of the module. A
fault that does not build on its own is a build error, never a kill. A
survivor with a row in ``dv/mutants/proofs.tsv`` is proved on that copy.

The schema builds compile the testbench code at ``-O0``
(``MUTANT_UNIT_OPT``) for unit testbenches and at ``-O1`` for the design
code of the top-level testbench, as ``make test`` does. They take the
objects of every generated file that they leave unchanged from a finished
build of the unmutated RTL with the same testbench, where one is there
(``MUTANT_REFERENCE``, the checkout after ``make test`` in CI). They make
no reference of their own, because the schema changes most design files
and a reference would cost about as much as the build itself. The
top-level builds wait on ``build/mutants/top.lock``, so one runs at a time,
and on ``MUTANT_TOP_LOCK`` when that names a command such as a machine-wide
build lock.

A row without a schema form, or every row with ``dv/mutants/run.sh
--per-row``, is built from its own copy. A unit row builds only the
testbenches that hold the mutated file. A top-level row builds its copy with
the first test of its list and runs the rest on that build. These builds
verilate the whole testbench and compile only the generated files that
differ from a reference build of the unmutated RTL (``dv/mutants/reuse.sh``
and ``dv/run_tests.py --reuse``), which the first such row makes in
``build/mutants/reference`` when ``MUTANT_REFERENCE`` is not set. A change
to the testbench changes its class header, which every object includes
through the precompiled header, so the reference must be built again after
the tests change.

Rows are drawn so that every unit and every leaf file with candidate lines
has at least four. Files with fewer candidate lines have all of them drawn:
``emb_bf16_to_fp32.v``, ``emb_fp32_to_bf16.v``, ``emb_rst_sync.v``,
``emb_bwd_cam.v`` (two lines, one of which slang rejects) and the RAM
wrappers ``emb_ram_1p.v``, ``emb_ram_1r1w.v`` and ``emb_ram_1r1w_mask.v``.
The line of M248 in ``emb_ram_1r1w_mask.v`` is free again since that row
left the table, and no row has been drawn on it since. ``emb_ctl.v`` and
``emb_slice.v`` contain only instances and have no candidate lines, and the
generated seed table ``emb_fp32_rsqrt_seed.v`` has none. The macro tiles
(``emb_ram_1p_tiles.v``, ``emb_ram_1r1w_tiles.v`` and
``emb_ram_tile_read.v``) are compiled only with ``EMB_MACROS``, and no row
has been drawn in them.

M412 to M416 were drawn with the seed ``after-merge``: one each in
``emb_opt_wb.v``, ``emb_bxp_fetch.v`` and ``emb_idx_ret.v``, which were left
with three rows when M217, M230 and M260 did not build, and two in
``emb_fence.v``, which then had four rows (five since M090 left). Each of
the five new rows passes the build check of ``dv/mutants/run.sh``. M414 is
a top-level row of ``emb_idx``.

M434 was drawn with the seed ``fence-range`` in ``emb_opt_addr.v``, which
was left with three rows when M219 left, and it passes the build check. It
sets every bit of ``fn_pending_q`` at reset, so the fence wait starts a
round in the first cycle after reset, with a snapshot of slice counters
that are still zero, ends it in the next cycle and marks every entry
drained. No entry is live then, because an admission waits for the job's
ready bit, which is reset and rises only at the end of the 27-stage
reciprocal pipeline that the job's dispatch starts, and an admission clears the entry's drained bit. By this argument the
fault is equivalent while the slices reset their counters with the
engine. It survives ``make test-unit-opt``, and it has no proof row yet,
so it counts as a survivor.

A row names the testbench that instantiates its file where one exists, even
when its unit is otherwise tested at the top level. The rows of
``emb_cq_job`` run against the job table testbench, those of ``emb_out_wr``
against the optimizer testbench, those of ``emb_rc_intake`` against the
reorder buffer testbench, and those of the RAM wrappers against the reducer
(``emb_ram_1r1w``) and reorder buffer (``emb_ram_1p``) testbenches. M245,
whose line is in the macro branch of ``emb_ram_1r1w``, runs against the RAM
wrapper testbench (``make test-unit-ram``), the only one built with
``EMB_MACROS``. M110 runs on the small build of the reorder buffer
testbench, whose port is port 0 with the control read path. M026 stays at
the top level, because the job table testbench ties the completion index
load low.

Results
~~~~~~~

The table gives the result of every row of this commit. It comes from runs
of ``dv/mutants/run.sh`` and ``dv/mutants/proof/prove.sh`` on the RTL of
eb9c840, which the later commits leave unchanged but for the files named in
the last item, and the latest result of a row counts:

- one schema run of the 253 rows of eb9c840, stopped after 221 had
  finished,
- a schema run of the rows that run did not reach, the rows brought back
  (M420 to M424) and the survivors that new tests target, and the mutant
  lane of a clean-clone ``.ci/run`` of 795e30b, neither finished when this
  table was made,
- M423 built on its own (it has no schema form), killed by the tests of
  ``emb_csr``, and M262 proved with ``dv/mutants/proof/prove.sh`` alone,
- ``dv/mutants/proof/prove.sh`` alone for M015, M023, M072, M078, M082 and
  M134, whose tests had passed in the schema run before their proof rows
  were written,
- for the ``emb_bwd`` row, a schema run of its 29 rows with
  ``dv/mutants/run.sh`` on the RTL of 568e678, which built the combining
  store in banks, with the proofs of M039, M055, M058, M061 and M065 run
  again,
- for M020 and M182, the mutant lane of a clean-clone ``.ci/run`` of
  3a35b4a, where ``fwd_page_cross`` kills M020 (``a_aw_align``) and the
  watchdog of ``regs`` kills M182,
- for the ``emb_rc``, ``emb_rd``, ``emb_rob`` and ``emb_fence`` rows, a
  schema run of the 38 rows of their files with ``dv/mutants/run.sh`` on
  the RTL of 6933cb8, which registered the port slice's unit boundaries,
  with the proofs of M033, M035, M038, M121, M127, M129 and M196 run
  again,
- for the rows of ``emb_fence.v`` and ``emb_rd.v``, a schema run of their
  nine rows with ``dv/mutants/run.sh`` on the RTL of a04f05d, which
  compares sector ranges in the fence and walks the Adagrad state word
  (8 killed, M196 proved again),
- for the ``emb_opt`` rows and the other rows of ``make test-unit-opt``,
  schema runs with ``dv/mutants/run.sh`` on the RTL of a04f05d. On that
  RTL ``throughput_adagrad`` of the large build gives 0.439 against its
  target of 0.6 (seed 1), so the schema build fails its run with no row selected and
  ``dv/mutants/run.sh`` runs none of these rows. Their results come from
  the same script in a copy of the tree whose
  ``dv/unit/opt/known_issues.list`` lists that test, a list that is not
  committed. M434 survives (see below).

The RAM inputs of ``emb_out.v``, ``emb_red.v``, ``emb_idx_offs.v``,
``emb_idx_ret.v`` and ``emb_opt_upd.v`` were registered after eb9c840 (see
Registered RAM inputs), and none of their rows' lines was rewritten. Their
20 rows were run again with ``dv/mutants/run.sh`` on the RTL of daddb90,
with the unit rows on the unit testbenches and the top-level rows on the
large build. 19 were killed and M210 was proved again by its row of
``dv/mutants/proofs.tsv``, so the counts below hold for that RTL too.

On the release RTL b4c279c the totals were 220 killed, 38 proved and two
waived, over 260 rows. The 252 rows of ``make mutants`` ran in the clean-clone
``.ci/run`` of 819438b and again in that of f89a22d, and the eight rows of
``make mutants-slow`` ran beside the first (Continuous integration), with
M208 proved alone afterwards. We did not compare the verdict of each row
with the table below.

.. list-table::
   :header-rows: 1

   * - Unit
     - Test
     - Rows
     - Killed
     - Proved
     - Waived
     - Survived
     - Not run
   * - ``emb_bf16_to_fp32``
     - top-level
     - 1
     - 0
     - 1
     - 0
     - 0
     - 0
   * - ``emb_bwd``
     - ``make test-unit-bwd``
     - 29
     - 22
     - 5
     - 2
     - 0
     - 0
   * - ``emb_bxp``
     - ``make test-unit-bwd``
     - 16
     - 14
     - 2
     - 0
     - 0
     - 0
   * - ``emb_cq``
     - ``make test-unit-cqjob``, top-level
     - 13
     - 11
     - 2
     - 0
     - 0
     - 0
   * - ``emb_crd_arb``
     - ``make test-unit-bwd``
     - 4
     - 4
     - 0
     - 0
     - 0
     - 0
   * - ``emb_crd_issue``
     - ``make test-unit-bwd``
     - 4
     - 3
     - 1
     - 0
     - 0
     - 0
   * - ``emb_crd_ret``
     - ``make test-unit-bwd``
     - 4
     - 3
     - 1
     - 0
     - 0
     - 0
   * - ``emb_csr``
     - top-level
     - 9
     - 7
     - 2
     - 0
     - 0
     - 0
   * - ``emb_deq``
     - top-level
     - 12
     - 10
     - 2
     - 0
     - 0
     - 0
   * - ``emb_fence``
     - ``make test-unit-rob``
     - 5
     - 4
     - 1
     - 0
     - 0
     - 0
   * - ``emb_fifo``
     - ``make test-unit-red``
     - 4
     - 4
     - 0
     - 0
     - 0
     - 0
   * - ``emb_fp16_to_fp32``
     - top-level
     - 4
     - 4
     - 0
     - 0
     - 0
     - 0
   * - ``emb_fp32_add``
     - ``make test-unit-red``
     - 4
     - 4
     - 0
     - 0
     - 0
     - 0
   * - ``emb_fp32_max``
     - ``make test-unit-red``
     - 4
     - 4
     - 0
     - 0
     - 0
     - 0
   * - ``emb_fp32_mul``
     - ``make test-unit-red``
     - 4
     - 2
     - 2
     - 0
     - 0
     - 0
   * - ``emb_fp32_rsqrt``
     - ``make test-unit-opt``
     - 4
     - 4
     - 0
     - 0
     - 0
     - 0
   * - ``emb_fp32_to_bf16``
     - ``make test-unit-red``
     - 2
     - 2
     - 0
     - 0
     - 0
     - 0
   * - ``emb_fp32_to_fp16``
     - ``make test-unit-red``
     - 4
     - 3
     - 1
     - 0
     - 0
     - 0
   * - ``emb_idx``
     - top-level
     - 30
     - 28
     - 2
     - 0
     - 0
     - 0
   * - ``emb_opt``
     - ``make test-unit-opt``
     - 28
     - 21
     - 6
     - 0
     - 1
     - 0
   * - ``emb_out``
     - ``make test-unit-opt``, top-level
     - 8
     - 7
     - 1
     - 0
     - 0
     - 0
   * - ``emb_ram_1p``
     - ``make test-unit-rob``
     - 2
     - 2
     - 0
     - 0
     - 0
     - 0
   * - ``emb_ram_1r1w``
     - ``make test-unit-red``, ``make test-unit-ram``
     - 3
     - 3
     - 0
     - 0
     - 0
     - 0
   * - ``emb_ram_1r1w_mask``
     - top-level
     - 2
     - 2
     - 0
     - 0
     - 0
     - 0
   * - ``emb_rc``
     - ``make test-unit-rc``, ``make test-unit-rob``
     - 16
     - 13
     - 3
     - 0
     - 0
     - 0
   * - ``emb_rd``
     - ``make test-unit-rob``
     - 4
     - 4
     - 0
     - 0
     - 0
     - 0
   * - ``emb_recip_u32``
     - ``make test-unit-red``
     - 4
     - 4
     - 0
     - 0
     - 0
     - 0
   * - ``emb_red``
     - ``make test-unit-red``
     - 8
     - 8
     - 0
     - 0
     - 0
     - 0
   * - ``emb_rob``
     - ``make test-unit-rob``
     - 12
     - 9
     - 3
     - 0
     - 0
     - 0
   * - ``emb_rr_arb``
     - ``make test-unit-bwd``
     - 4
     - 3
     - 1
     - 0
     - 0
     - 0
   * - ``emb_rst_sync``
     - top-level
     - 2
     - 2
     - 0
     - 0
     - 0
     - 0
   * - ``emb_tdt``
     - top-level
     - 9
     - 8
     - 1
     - 0
     - 0
     - 0
   * - all
     - 
     - 259
     - 219
     - 37
     - 2
     - 1
     - 0

The proved rows are M005, M015, M023, M033, M035, M038, M039, M047, M055,
M058, M061, M065, M072, M078, M082, M121, M127, M129, M134, M135,
M148, M157, M167, M169, M179, M188, M196, M208, M210, M222, M224,
M228, M239, M253, M262, M407 and M412. M120 and M219, also proved, left
the table with the registered slice boundaries and the state word walk.
M060 and M425 are waived. M020,
which survived the ``emb_out`` list before ``fwd_page_cross`` was added to
it, is killed by that test and has left ``dv/mutants/known_survivors.tsv``.
M425 (reset value of a store bank's
read enable set instead of clear) survives ``make test-unit-bwd``. Its
only effect is one read of word 0 of every bank in the first cycle after
reset, whose word no reader takes, and every ``bwd_tb`` test ends in the
same cycle as without it. The proof flow compares the RAM requests of both
copies, so it cannot show this, and M425 is waived (Waivers, below).
M182, which had not run before, is killed by the watchdog of ``regs``.

M074 clears the slow-path busy flag of ``emb_deq`` in cycles where only one
of ``deq_slow_a1`` and ``deq_slow_a2`` is set, so a chunk of an FP32, FP16
or BF16 row can leave ahead of a quantized chunk that is still in the
pipeline. On 0bdc70b the first five tests of the ``emb_deq`` list do not
meet such a cycle with a row behind it, and ``deq_slow_fast_mix``, at the
end of the list, does. Each of its 48 rounds runs four to ten short forward jobs on ring 0
that alternate between one of four quantized tables (INT8 and INT4, both
scale layouts) and one of four plain tables, with bags of one to five rows,
random pooling and output format, and every bag is checked against the C
model. Six of the eight tables have rows of one chunk, so quantized chunks
enter the pipeline with gaps between them. The rounds change the bag sizes,
the memory latency (1 to 4 cycles up to 150 to 400) and the R stalls (0 to
30%). The rows come from 48 hot rows per table, which hit in the cache
after the first rounds, and in a third of the later rounds the quantized
jobs read cold rows while the plain jobs behind them hit. Some jobs have
empty bags, and every eighth round adds out-of-range indices to the
quantized jobs.

``dv/mutants/run.sh M074`` on 0bdc70b ran the row from the schema. The
first five tests of the list passed, and ``deq_slow_fast_mix`` failed on
seeds 1 to 3 by the bound checkers, ``a_row_first`` of ``emb_deq`` on
seeds 1 and 3 and ``a_chk_slot_closed`` of ``emb_red`` on seed 2, so M074
is killed and has left ``dv/mutants/known_survivors.tsv``. Built with the
fault and without the bound checkers (``dv/run_tests.py --no-sva``), the
test fails on seeds 1 and 2 by bags that differ from the C model and
passes on seed 3. The test passes on both builds at seeds 1 to 3 without
the fault.

On the small build a monitor that is not in the repository counted 168 to
218 cycles per seed (seeds 1 to 3) in which a plain row was offered to
``emb_deq`` while only one of the two add stages was full, which are the
cycles where M074 acts. It also counted the cycles from each quantized item
to the next plain one. About four in five were 1 cycle, every gap from 2 to
8 cycles occurred on some seed, and the rest were longer.

Every row that the schema ran and that had a result from an earlier run
built on its own gave the same verdict, apart from M208, whose proof then
ran past the limit of ``dv/mutants/proof/prove.sh`` before it was made
faster (see Equivalence proofs). Eleven rows had never run before the
schema run and survived it: M003, M012, M015, M020, M023, M070, M072, M078,
M082, M134 and M135. M003 and M012 are killed by ``rings_reset_state``,
which reads the ring registers after reset and runs ring 0 from its reset
bases, and M070 by ``errlog_fetch_error``, which reads a fetch error record
from the log field by field. M015, M023, M072, M078, M082, M134 and M135
are proved (see Equivalence proofs), and M020 is now killed by
``fwd_page_cross``.

M110, M145 and M155 needed tests of their own. M110 (a control read
requested whenever the initialization is done) is seen only on port 0,
which the reorder buffer testbench builds on the small build, where
``plain_rows`` stops on the first unrequested AR. M145 and M155 miss NaN
operands of ``emb_fp32_max`` and ``emb_fp32_to_bf16`` unless their fraction
is all ones. Inside the reducer every NaN is already the canonical one, for
which both faults give the right result, so ``leaf_special`` in the reducer
testbench drives the two leaves and ``emb_fp32_to_fp16`` on their own, with
NaNs of both signs and every kind of fraction, against the C model.

On the RTL of eb9c840 we ran these rows again with ``dv/mutants/run.sh``.
``plain_rows`` on the small build still kills M110, and ``leaf_special``
kills M145 and M155. M120 passes the reorder buffer testbench, as before,
and is proved (its row in ``dv/mutants/proofs.tsv``), so it counts among
the proved rows and not the killed ones. ``make mutants-top`` kills M067 on
the small build with ``reset_sweep``, the first test of its list, where an
access started in the sweep completes at edge 1,028 instead of 1,027 (398
processor seconds with the reference build of the small testbench).

M067 starts the initialization sweep counter at 2,047, so the sweep takes
1,025 cycles. The top-level test ``reset_sweep`` posts a ``STATUS`` read in
the cycle in which ``rst_n`` rises and requires it to complete at exactly
edge 1,027, with edges counted as in the interface specification (section
Reset and initialization). These are the two edges of the reset
synchronizer, the 1,024 of the sweep and the edge at which ``pready`` is
sampled high. The test runs once after a reset from idle and once after a
reset that falls in the sweep of the one before. The small build gives
1,027, and 1,028 with the fault. On the large build M067 passes the eight
tests of the ``emb_csr`` list and ``reset_sweep`` fails it in the same way,
so ``reset_sweep`` is on the large list too.

M086 sets every fence entry valid at reset. It survived the reorder buffer
testbench until ``fence_reset`` was added, which sets fence entries while
the reset is held and then sends rows at their addresses. The sector flops
of an entry have no reset and keep those rows' sectors, so with the fault
every row stalls and the watchdog stops the test. M086 was run against
``fence_reset`` alone. The fence checker now keeps its own entries, clear
at reset, and in ``dv/mutants/run.sh`` on the RTL of 27f25f5 it stopped the
first test of the reorder buffer testbench on ``a_stall_matches_entries``.

M194 marks every job done at allocation, so a job whose tag no unit holds
busy retires two cycles after dispatch. ``idx_tag_busy`` stands for control
reads outstanding, so an expander that has taken a job but not yet issued
its first read leaves the bit low. ``cqjob_late_busy`` raises the busy
inputs up to 24 cycles after dispatch and sends the done pulse only once
they are up. With the fault, records leave before their jobs are done.

M245 clears the write mask of the macro tiles. ``make test-unit-ram`` has
the form of the other unit testbenches, so ``dv/mutants/run.sh`` can run
it, and with the fault no macro word is written.

Under a load of about 30 on eight cores the optimizer testbench ran for
over 600 s with some faults, and the rows reached the wall-clock limit of
the unit tests. Its per-test verdict lines carry the build and seed, as
those of the other unit testbenches do, and its output is flushed after
every test, so ``dv/mutants/run.sh`` counts a test that failed before the
limit as a kill. A stall watchdog fails a test after 50,000 cycles without
a transfer, which catches M227, where the cycle watchdog of 20,000,000
cycles would have come hours after the limit.

M241 inverts the beat count of the second burst of a bag or record write in
``emb_out_wr``. The optimizer testbench ties the bag and record inputs of
``emb_out_wr`` low, so only the top-level tests, which write bags and
completion records to memory, can catch it, and its row names them.

M409 keeps the index beats of slot 1 valid when the job there ends. The
last index beat of a job is often read only in part, so it stays valid
until the end of the job clears its half. ``bxp_slot_reuse`` runs four jobs
back to back, so the second and the fourth take slot 1. The second stops
on a bad offset after reading part of an index beat, and the first offset
and index beats of the fourth fall on the same buffer places. The memory
answers after 150 to 400 cycles, so with the fault the fourth job reads
the index beat of the second. The test also fails M405, which does the same
to the offset buffer and which ``bwd_b2b_ctrl_error`` already kills.

M404 frees an offset beat only at the last offset of a job. No earlier test
has a job with more than 16 beats of offsets, so the buffer never wrapped.
``bxp_offset_wrap`` runs one job of 400 bags with INT64 offsets, empty but
for one bag in 128, against a memory that answers after 300 to 600 cycles.
After each of those bags the reader passes 16 beats faster than the buffer
refills, so with the fault it reads a beat left from 16 beats before, whose
offsets are lower by one, and the job faults on bad offsets.

M264 keeps the read address of the slot RAM of ``emb_opt_upd`` on the head
slot in the cycle of a pop, instead of moving it to the next slot. The
sequencer starts a row only once the RAM holds the head slot's fields, so
every row waits one cycle more and no value changes, and the optimizer
testbench passed. The design notes of the optimizer specify the read-ahead
so that rows follow each other without a gap. The bound checker of
``emb_opt`` now asserts it (``a_slot_read_ahead``: in the cycle after a
pop the RAM holds the new head slot), and with the fault ``opt_tb`` stops
on it. Without the fault the assertion holds in
``make test-unit-opt`` on both builds. The top-level tests, which bind the
same checker, were not run with it.

M412 sets the port of an update issue to all ones in the cycles where no
row is taken, instead of zero. The port is registered in every cycle but
written to the slot RAM only with a taken row, so no output changes, and
``make test-unit-opt`` passes. It is proved on ``emb_opt_wb`` at full size
with the registered port compared while an issue is valid (see Equivalence
proofs).

The top-level rows drawn with M194 to M266, M414 and M067 on the large
build were run with ``dv/mutants/run.sh`` on the RTL of b54b198, each
against its unit's list in ``dv/mutants/top_tests.tsv``. Two runs went side
by side, one row at a time each, so that one row's later tests ran while
the other row built. Only one mutant build ran at a time, and every build,
the reference build included, waited for a machine-wide build slot
(``MUTANT_TOP_LOCK``). The stream buffer is the only user of
``emb_ram_1r1w_mask``, so that wrapper's rows run against the list of
``emb_idx``. The row of M067 names the small build, so its run on the large
build took a copy of the table that names the large one.

The reference build of the large testbench took 419 s (109 s to verilate,
310 s to compile). In the table below, the time of a row is its wall time
from the start of its run to its result, with the wait for a build slot,
followed by its build time (verilation and compilation) and its processor
time (user and system). The build slots were held by other work for most
of the pass, so the wall times say more about the wait than about the rows.
From the start of the reference build to the result of M252, the last row
to finish, the pass took 8,288 s. The 14 rows with a verdict took 4,274
processor seconds together, their builds included.

.. list-table::
   :header-rows: 1

   * - Row
     - Unit
     - Tests run
     - Result
     - Time
   * - M026
     - ``emb_cq`` (``emb_cq_job``)
     - all nine of the list
     - killed by ``rings_ci_write``
     - 1,982 s, build 269 s, processor 285 s
   * - M067
     - ``emb_csr``, large build
     - all nine of the list
     - killed by ``reset_sweep``
     - 598 s, build 264 s, processor 278 s
   * - M241
     - ``emb_out`` (``emb_out_wr``)
     - ``smoke``
     - killed by ``smoke`` (assertion ``a_aw_page``)
     - 1,658 s, build 802 s, processor 228 s
   * - M247
     - ``emb_idx`` (``emb_ram_1r1w_mask``)
     - ``smoke``
     - killed by ``smoke``
     - 564 s, build 322 s, processor 339 s
   * - M250
     - ``emb_cq``
     - ``smoke``
     - killed by ``smoke`` (assertion ``a_pop_filled``)
     - 506 s, build 249 s, processor 226 s
   * - M251
     - ``emb_cq``
     - ``smoke``, ``rings``, ``rings_two_stream``, ``rings_tag_release``
     - killed by ``rings_tag_release``
     - 541 s, build 253 s, processor 279 s
   * - M252
     - ``emb_cq``
     - ``smoke``
     - killed by ``smoke`` (assertion ``a_pop_filled``)
     - 617 s, build 244 s, processor 225 s
   * - M253
     - ``emb_cq`` (``emb_cq_fetch``)
     - all nine of the list
     - passed its list, proved
     - 1,265 s, build 719 s, processor 348 s
   * - M254
     - ``emb_cq`` (``emb_cq_fetch``)
     - ``smoke``
     - killed by ``smoke``
     - 862 s, build 264 s, processor 312 s
   * - M255
     - ``emb_out``
     - ``smoke``
     - killed by ``smoke`` (assertion ``a_w_room``)
     - 443 s, build 222 s, processor 208 s
   * - M256
     - ``emb_out``
     - none
     - no verdict, the run was stopped by signal 15 after the build
     - 716 s, build 487 s, processor not recorded
   * - M258
     - ``emb_idx`` (``emb_idx_ret``)
     - ``smoke``, ``fwd_one_row``
     - killed by ``fwd_one_row``
     - 2,309 s, build 554 s, processor 778 s
   * - M259
     - ``emb_idx`` (``emb_idx_ret``)
     - ``smoke``
     - killed by ``smoke``
     - 575 s, build 252 s, processor 222 s
   * - M262
     - ``emb_idx`` (``emb_idx_sbuf``)
     - all ten of the list
     - passed its list, proved
     - 2,657 s, build 230 s, processor 314 s
   * - M414
     - ``emb_idx`` (``emb_idx_ret``)
     - ``smoke``, ``fwd_one_row``
     - killed by ``fwd_one_row``
     - 516 s, build 297 s, processor 232 s

A row waited up to half an hour for a build slot, so M249, M257, M261, M263
and M266 had not run when the pass ended. They are still to be run with
``make mutants-top``.

M026 inverts the value that a write to ``CI`` loads into ``CPL_PI``. It
passed the other eight tests of the ``emb_cq`` list, none of which writes
``CI``. ``rings_ci_write`` writes ``CI`` on a disabled, idle ring, once just
below the 16-bit wrap (0xFFFA) and twice from other indices, checks that
``CI`` and ``CPL_PI`` read back the written index and that a ``CI`` write
is refused while the ring is enabled, and runs up to 13 jobs through an
eight-entry ring from there. The model follows the ``CI`` write, so every
completion record is checked for its command index, slot and phase bit, and
``CPL_PI`` must reach the index after the last job. With the fault
``CPL_PI`` reads 0x0005 after the write of 0xFFFA.

M067 resets the initialization sweep counter to all ones, so the sweep
takes one cycle more. On the large build it passed the other eight tests of
the ``emb_csr`` list, and ``reset_sweep`` saw an access posted in the sweep
complete at edge 1,028 instead of 1,027, as on the small build.

M003 resets the fetch pointer of every command ring to all ones, and M012
sets the enable bit of every ring's shadow ``CTRL`` at reset. Both passed
their lists, because every test writes a ring's bases before it uses the
ring, and a base write drops the ring's fetch state and reloads the pointer
from ``CI``, and no test read a shadow ``CTRL`` before writing it.
``rings_reset_state`` reads every ring register after reset and expects
zero, as reset clears every control register and ring pointer. It then
enables ring 0 alone, without writing its bases or size, and runs five jobs
on it one at a time, so that commands and records share the two slots at
address 0. The other rings are given bases of their own and stay disabled.
We ran M003 and M012 again with ``rings_reset_state`` second in the lists
of ``emb_cq`` and ``emb_tdt``, with the test's own build of the unmutated
RTL as the reference. With M003 ring 0 fetched slot 1 as soon as the commit
enabled it, and the model saw a completion record for command 0 in cycle
1,559, before the command was submitted. The test then stopped on the
cycle watchdog. With M012 the shadow ``CTRL`` of ring 0 read 1 after reset.
Both are killed by ``rings_reset_state``.

M070 sets the index position of the log's own events, command fetch errors
and completion record write errors, to all ones instead of zero. It passed
the nine tests of the ``emb_csr`` list, because the model takes a fetch
error record by its ring and command index alone. ``errlog_fetch_error``
logs records of out-of-range indices first, then makes a command fetch
fail, reads the log itself and checks every field of the fetch error
record: ring 1, command index in ``ERR_DATA2``, and tag, table, cookie and
``ERR_DATA3`` zero. With M070 ``ERR_DATA3`` read 0xFFFFFFFF, and the row
is killed by ``errlog_fetch_error``, second in the list.

M241 inverts the beat count of the second burst of a bag or record write,
so a write that needs one burst gets a second, long one. In ``smoke`` that
burst crosses a 4 KB page, and the writer's bound checker stops the test on
``a_aw_page``.

M253 takes the smaller of two counts with ``<=`` instead of ``<``, which
gives the same value when they are equal. It passed the nine tests of its
list and its proof passed (see Equivalence proofs).

M262 sets the read request register of the stream buffer at reset. The
banks are then read at address 0 while the reset is held and in the first
cycle after it, and each lane's bank select takes bank 0. A read changes
nothing in the array, and the row stage of ``emb_idx_row`` takes a lane's
word only in the cycle after a read of that lane (``a_valid`` with
``a_elem``), so no test can see the fault. It passed the ten tests of its
list. Its proof on ``emb_idx_sbuf`` uses a ghost register that holds the
original's read requests of the cycle before, compares each lane's word in
the cycle after a read of that lane and the bank read requests from the
second cycle after reset, and compares the bank writes in every cycle. The
bank arrays are replaced by stubs, as the other RAM wrappers are. With the
64 Kbit of arrays in the miter the proof did not finish in 1,200 s, and
with the stubs it passed at k-induction depth 3 in under a minute
(``dv/mutants/proof/prove.sh`` run on its own). As a check of the row, the
same proof of M266, which inverts the register's input, fails its induction
and is not proved.

In most rows the fault changed three or four of the generated files, and
compilation took 61 to 131 s. In M258 157 files differed from the
reference, among them files of modules the fault does not touch
(``emb_red``, ``emb_deq``), whose temporaries Verilator numbered
differently, and compilation took 383 s. M253 compiled four files in 412 s
on a heavily loaded machine.

M256 built, but its run was stopped by signal 15 from outside the run
before ``smoke`` started, so it has no verdict and must be run again. A
run stopped this way is no kill.

Rows that slang rejects (a constant index or range out of bounds, or a
generate loop that does not end) do not build and leave the table, even when
Verilator builds them with a warning. ``dv/mutants/run.sh`` checks every
mutant with slang before its test. It then reads the mutated module with
Yosys's slang front end, as ``make elab`` and synthesis do, which unrolls
procedural loops and stops at its limit of 4,000 iterations when a loop does
not end. Verilator builds such a loop, and with a 32-bit loop variable that
counts down from 0 every evaluation runs about 2\ :sup:`31` times before
the variable wraps, so no test finishes. The check counts only when the
unmutated module passes it. M248 (the bit loop of the write in
``emb_ram_1r1w_mask``) and M260 (the bank loop of the write enables in
``emb_idx_ret``) count their loops down instead of up. Both stop at the
limit, so they do not build and have left the table. M217 counts the port
loop of ``emb_opt_wb`` down in the same way and stops there too (Yosys
reports the unroll limit at its line), so it has left the table as well.
Before this check its Verilator build passed slang and reached the
wall-clock limit of the optimizer testbench.

M230 made the stream loop of
``emb_bxp_fetch`` count down from zero. Slang accepts it, but Yosys
elaboration (as in ``make elab``) stops at its unroll limit of 4,000, so
the row does not build and has left the table. The Verilator build of it
never leaves the loop and hits the wall-clock limit before its first cycle.

M057 sets every valid bit of the combine pipe at reset, so the store is
written at word 0 of half 0 while the reset is held and in the first six
cycles after it, with no operation. A row's first operation on a word does
not use the stored word, so no port shows it. The bound checker of ``emb_bwd`` now asserts
that a store write comes six cycles after an issued chunk operation, as
the combining store is specified (``a_write_has_op``), and the simulation
of ``bwd_basic`` stops on it within two cycles of the end of its reset.
Without the fault the assertion holds in ``make test-unit-bwd`` on both
builds and in the 22 backward and reset tests of the top-level testbench
on the small build, where the three listed known issues among them fail
as before (RTL of 2d2b1de).

The control read arbiter testbench checks every decision in the cycle it
is made. Before, a decision whose burst waited for ``req_ready`` was not
checked, and in ``crd_arb_rr`` the first backward decision after reset
waited, so M234, which gives the first backward turn to the gradient fetch,
passed. ``crd_arb_reset`` resets the arbiter 600 times in mid-traffic and raises
requests in the first cycle after each reset, and fails M234 at every
reset that starts with both backward requesters. ``crd_arb_limit`` drives
the forward rows input and ``BWD_READ_LIMIT`` (0, 1, 8, 16, 24, 40, 100 and
1,023) with returns that follow the backward bursts, which no unit test did
before. M237, which grants a backward burst beside forward rows only with
no backward beat in flight, fails it. ``bwd_tb`` now ends a test at its
first cycle watchdog, so the verdict of M231, whose bursts stall, comes
before the wall-clock limit. Before, the test went on job by job and the
run hit the limit first.

Rows that left the table
~~~~~~~~~~~~~~~~~~~~~~~~

Thirty-three rows have left the table since the first draw. We read every
version of ``dv/mutants/mutants.tsv``, the commit that removed each row and
the design notes and README of the time. Twenty left because their line
was rewritten or reformatted, and thirteen because the fault did not build.

A row whose line is gone keeps its fault when the logic it faulted is still
in the design and the row had no recorded result. It comes back at the end
of the table under a new id, with the same operator on the same signal or
expression, on the line that now does that job. Rows that were killed
before their line went are not brought back. A row that did not build stays
out while its fault still fails the build checks of ``dv/mutants/run.sh``.

.. list-table::
   :header-rows: 1

   * - Row
     - File
     - Fault
     - Left in
     - Result before it left
     - Now
   * - M007
     - ``emb_idx_bag.v``
     - ``ent_count != 0`` to ``==`` in the select of the buffer tail
     - 5192c2c
     - no recorded run
     - M420, on the ``tail_p`` update
   * - M025
     - ``emb_idx_row.v``
     - upper fill of the low row offset ``1'b0`` to ``1'b1``
     - 5192c2c
     - no recorded run
     - M421, on ``b_off_lo``
   * - M018
     - ``emb_tdt.v``
     - fill of the increment one-hot ``1'b0`` to ``1'b1``
     - 28c0b82
     - no recorded run
     - M422, on ``inc_onehot``
   * - M021
     - ``emb_csr.v``
     - ``dec_segcap_dim ||`` to ``&&`` in ``csr_hit``
     - 28c0b82
     - no recorded run
     - M423
   * - M011
     - ``emb_cq_job.v``
     - ``cpl_done && cpl_done_err`` to ``||`` in ``cerr_valid``
     - 4108a0d
     - no recorded run
     - M424, against the job table testbench
   * - M185
     - ``emb_fence.v``
     - ``wfn_set_entry ==`` to ``!=`` in the set of an entry
     - 4108a0d
     - no recorded run
     - the same fault on the same line is M415, killed
   * - M037
     - ``emb_rc.v``
     - ``c_look_q && c_hit`` to ``||`` in ``o_hit``
     - 20c816f
     - killed
     - out
   * - M041
     - ``emb_bwd_grad.v``
     - ``crd_req_len`` inverted
     - 37d0355
     - killed
     - out
   * - M085, M087
     - ``emb_fence.v``
     - reset and set values of ``fence_valid_q``
     - 4108a0d
     - killed
     - out
   * - M113, M114
     - ``emb_red.v``
     - ``red_slot_first_row_q`` and ``red_slot_flags_q``
     - 4108a0d
     - killed
     - out
   * - M043, M056, M088, M115, M118, M147, M151, M162
     - several
     - index or range out of bounds, or a generate loop that does not end
     - f771c87
     - M043 killed, the others no recorded run
     - do not build
   * - M230
     - ``emb_bxp_fetch.v``
     - procedural loop counted down
     - 498adab
     - wall-clock limit, no kill
     - does not build
   * - M248, M260
     - ``emb_ram_1r1w_mask.v``, ``emb_idx_ret.v``
     - procedural loop counted down
     - 336e914
     - no recorded run
     - do not build
   * - M217
     - ``emb_opt_wb.v``
     - procedural loop counted down
     - e56b166
     - wall-clock limit, no kill
     - does not build
   * - M429
     - ``emb_bwd_cam.v``
     - bank loop run one past its end
     - d8bc1af
     - slang rejects the bank's ``match`` select
     - does not build
   * - M089, M197
     - ``emb_fence.v``
     - ``==`` to ``!=`` in the entry compare, ``|`` to ``&`` over the
       matches
     - 7d23f9a
     - killed
     - out, the compare and the answer were rewritten when the answer was
       registered
   * - M107, M108
     - ``emb_rc_intake.v``
     - ``DEPTH[ADDR_W+1:0]`` to ``DEPTH[ADDR_W-1:0]`` in ``in_ready``, a
       zero pad set to ones in the count
     - 7d23f9a
     - killed
     - out, ``in_ready`` became a flop set from the next cycle's count
   * - M112
     - ``emb_rd.v``
     - ROB write address register inverted
     - 7d23f9a
     - killed
     - out, the register became the output ``rwr_addr``
   * - M120
     - ``emb_rob.v``
     - zero data of a token item set to ones at the delivery queue input
     - 7d23f9a
     - proved
     - out, the input moved to ``out_in_data`` of the delivery head
       register, and its proof row went with it
   * - M090
     - ``emb_fence.v``
     - set value of an entry's address flops inverted
     - 3de11cf
     - killed
     - out, the address flops became sector flops when the fence began to
       compare sector ranges
   * - M219
     - ``emb_opt_addr.v``
     - reset value of ``inv_entry_q`` inverted
     - 3de11cf
     - proved
     - out, the line was realigned when the state word walk was added, and
       its proof row went with it

M041 was drawn as M033 of the backward units and renumbered when they were
merged beside the row cache rows. It left without a word in its commit when
the control read request moved to ``emb_crd_issue``. Before that, the
README gave ``make mutants`` as ten kills and the waived M039 over its
eleven rows, among them M041 and M043, without naming the kills. The
results of M037, M085, M087, M113 and M114 come from the design notes of
the time. M007, M018, M021 and M025 are top-level rows that left before
``make mutants-top`` existed, and M011 left when only M067 and M075 of the
top-level rows had run.

M183, M184 and M190 were never in a committed table. They were drawn in
place of M043, M056 and M162 with the seed ``units4b`` and dropped before
f771c87 was committed, because slang rejects them, as it rejects the rows
they replaced. ``dv/mutants/draw.sh`` with that seed, one call per file on
the RTL of 28c0b82, draws them again, together with M185 to M189 exactly
as committed:

- M183 turns ``loop_last[LOOP_LAT-1]`` into ``loop_last[LOOP_LAT+1]`` in
  ``emb_bwd_sumsq.v``,
- M184 turns ``pipe_valid[h+1]`` into ``pipe_valid[h-1]`` in
  ``emb_bwd_comb.v``,
- M190 turns the generate condition ``step + 1 < STEPS`` into
  ``step - 1 < STEPS`` in ``emb_recip_u32.v``.

M201, M213 and M216 went the same way before 4108a0d and 945f192 were
committed. Drawn again with the seeds of those commits, M201 counts the
bank loop of ``emb_bwd_cam.v`` down, and M213 and M216 run the lane loop of
``emb_opt_upd.v`` and the port loop of ``emb_opt_wb.v`` one past their ends.

The six rows that left in 7d23f9a had results, so none comes back. On the
RTL of 6933cb8 ``dv/mutants/run.sh`` (``MUTANT_JOBS=3``) ran the 38 rows of
``emb_rc.v``, ``emb_rc_data.v``, ``emb_rc_intake.v``, ``emb_rc_mshr.v``,
``emb_rd.v``, ``emb_rob.v``, ``emb_rob_store.v``, ``emb_rob_track.v`` and
``emb_fence.v`` from one schema: 31 killed, and M033, M035, M038, M121,
M127, M129 and M196 proved equivalent again by their proofs, with no
survivor. In the
same commit M416's line number was set by hand, because its text
(``: {ENTRIES{1'b0}};``) now occurs twice in ``emb_fence.v`` and the runner
finds a moved line only by a text that occurs once. M430 to M433 were drawn
with the seed ``registered-slice``, two in ``emb_rc_intake.v`` and one each
in ``emb_rd.v`` and ``emb_rob.v``, so that each of those files keeps four
rows. The two intake rows run against the reorder buffer testbench, which
is the one that instantiates the intake queue.

On the RTL of eb9c840 the build checks of ``dv/mutants/run.sh`` still fail
all eighteen faults that did not build. M115 and M201 fail the Verilator
lint at their generate loops, M217, M230, M248 and M260 stop at the Yosys
unroll limit, and slang rejects the other twelve.

The five rows that came back were run with ``dv/mutants/run.sh`` on the RTL
of eb9c840. M424 is killed by ``cqjob_delays`` in the job table testbench,
and M415, which stands for M185, by ``fence_opt`` in the reorder buffer
testbench.
The four top-level rows ran on the large build, one after the other. M420
fails ``fwd_mixed_len`` after passing ``smoke`` and ``fwd_one_row``, M421
and M422 fail ``smoke`` (M422 on the ``a_free_idle`` assertion of the
``emb_tdt`` checker), and M423 fails ``regs``, whose write of
``SEGCAP_DIM`` gets PSLVERR. They took 218, 850, 231 and 197 processor
seconds, the 850 of M421 including the reference build of the testbench.
No new test was needed.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

A surviving mutant with a row in ``dv/mutants/proofs.tsv`` goes to
``dv/mutants/proof/prove.sh``. Yosys reads the original and the mutated unit,
with the RAM wrappers replaced by stubs whose read data are free inputs and
whose requests are compared, and ``miter.py`` joins the two. Every register
that the fault does not touch is held once and read by both copies, and the
miter asserts that both compute the same next and reset value for it, so
the sharing holds in every reachable state. The mutated register is kept
per copy and must agree wherever the row's guard is false. Outputs are
compared in every cycle, unless the row names an output with the condition
under which it is compared. A condition names an output of the original
as ``{name}`` and, where a reader cannot tell two values apart, an output
of the mutant as ``{mutant:name}``. A condition may also name a bit range of an
output (``busy_addr[9:9] when {busy_valid}[0]``), and the bits that no
condition names are compared in every cycle. A relaxed register with no
guard is never compared, and the proof then rests on the outputs alone.
Yosys reads, flattens and optimizes the miter once, and SymbiYosys proves
it by k-induction with yices, or with the engine that the row's engine
column names (smtbmc with another solver, or PDR in ABC, which needs no
induction depth). A bounded engine is refused, because a bounded check is
no proof. A cover task on smtbmc with yices shows that the reset assumption
leaves traces to check. A module without registers, such as a format
conversion, is compared as it is, with no clock or reset of its own. A
proof that fails or does not finish within ``PROOF_TIMEOUT`` (1,200 s by
default, for the miter's optimization and both tasks together) counts as a
survivor.

Where the plain comparison cannot state why a fault is not seen, a row can
add the following:

* a map, which relates the mutated register to the original's one to one
  (an inversion of some bits, for example) instead of equating them. A
  mutated register without a reset then starts from the map of the
  original's power-up value, which loses nothing, because both copies power
  up to any value.
* an assumption, a rule of the unit's inputs from the end of reset on. It
  must follow from the protocol at those inputs, and the table below names
  the rule.
* an invariant of the original, asserted from the end of reset on, so it is
  proved together with the comparison and strengthens the induction.
* a split, which cuts the registers of the nets that a pattern names in two
  at one bit, so that the guard can leave one part of a word free.
* a ghost, a register of the miter alone that is cleared in reset and then
  loads an expression of the inputs, the original's registers and itself.
  Guards, rules and output conditions can name it, so that a proof can rest
  on a fact about the past that no register of the unit holds, such as the
  rows allocated since reset.
* a guard per group of relaxed registers, written as ``PATTERN => GUARD``
  items separated by semicolons, where one guard cannot serve them all.

.. list-table::
   :header-rows: 1

   * - Mutant
     - Fault
     - Proved on
     - Why the fault is not seen
   * - M033
     - reset value of ``la_valid_q`` in ``emb_rc``
     - ``emb_rc``, small build, 4 MSHRs and 4 merge entries
     - ``la_valid_q`` is read only together with ``c_look_q``, which is low
       in the first cycle after reset
   * - M035, M038
     - reset values of an MSHR's ``b0_q`` and ``table_q`` in
       ``emb_rc_mshr``
     - ``emb_rc``, small build, 4 MSHRs and 4 merge entries
     - both fields are written when the MSHR is allocated, and every reader
       requires the fill or done state
   * - M047
     - reset value of ``seq_first_q`` in ``emb_opt_rd``
     - ``emb_opt_rd``, large build, full size, ``orq_row_first`` compared
       while ``orq_valid`` is high
     - every pop of the request queue sets ``seq_first_q`` and raises
       ``orq_valid``, so the reset value shows only on ``orq_row_first``
       while ``orq_valid`` is low
   * - M005
     - reset value of ``of_hold`` in ``emb_idx_fetch`` (not in CI)
     - ``emb_idx_fetch``, small build, full size
     - ``of_hold`` follows ``of_issue`` every cycle and is read only in the
       run state, which the offset fetcher reaches only cycles after reset
   * - M148
     - ``>`` for ``>=`` in ``shift_max`` of ``emb_fp32_mul``
     - ``emb_fp32_mul``, large build, full size
     - when the two shifts are equal both choices give the same value
   * - M157
     - ``>`` for ``>=`` in the subnormal shift limit of
       ``emb_fp32_to_fp16``
     - ``emb_fp32_to_fp16``, large build
     - at a shift of exactly 25 both choices give 25
   * - M188
     - ``>`` for ``>=`` in the shift limit of ``emb_fp32_mul``
     - ``emb_fp32_mul``, large build, full size
     - at a shift of exactly 63 both choices give 63
   * - M169
     - reset value 1 of ``ret_last`` in ``emb_crd_ret``
     - ``emb_crd_ret``, large build, full size, ``ret_last`` compared while
       ``ret_valid`` is high
     - ``ret_last`` loads with every beat that raises ``ret_valid``
   * - M179
     - mask of ``emb_rr_arb`` reset to zero instead of all ones
     - ``emb_rr_arb`` with ``N`` = 4, the mutated mask equal to the
       original's with all ones taken to zero
     - with a mask of zero the arbiter grants the lowest request, as it does
       with all ones, and after the first grant both masks are the same
   * - M167
     - reset value of the ID contexts of ``emb_crd_issue`` inverted
     - ``emb_crd_issue`` with 8 IDs and 2 context bits, each context compared
       while its ID is busy, ``id_ctx_all`` likewise per ID and ``ret_ctx``
       while ``ret_valid`` is high, assuming that a return beat names a busy
       ID that its previous beat did not end, with the invariant that a
       registered return names a busy ID
     - a context is written when its ID is issued, and it is read only for
       busy IDs
   * - M196
     - one more leading zero in the constant of the set decode of
       ``emb_fence``
     - ``emb_fence``, large build, full size
     - the extra bit lies above the entries and is cut off
   * - M121
     - reset value of ``s1_opt_sideband_q`` in ``emb_rob``
     - ``emb_rob``, large build, full size, the ``odl_*`` fields compared
       while ``odl_valid`` is high
     - the register loads with every optimizer item, so the reset value
       shows only on the ``odl_*`` fields while ``odl_valid`` is low
   * - M055
     - reset value of ``a1_match`` in ``emb_bwd``
     - ``emb_bwd``, large build, segment capacity 128 rows instead of 512
     - the register loads with ``a1_valid`` and is read only while
       ``a1_valid`` is high
   * - M061
     - reset value of ``bop_head`` in ``emb_bwd_drain``
     - ``emb_bwd_drain``, large build, full size, ``bop_head`` compared
       while ``bop_valid`` is high
     - every cycle that raises ``bop_valid`` also loads ``bop_head``, so the
       reset value shows only while ``bop_valid`` is low
   * - M210
     - reset value of ``free_entry`` in ``emb_opt_upd``
     - ``emb_opt_upd``, large build, full size, ``free_entry`` compared
       while ``free_valid`` is high
     - the register loads in every cycle, so the reset value shows only in
       the first cycle after reset, in which ``free_valid`` is low
   * - M222
     - reset value of ``seq_entry_q`` in ``emb_opt_rd``
     - ``emb_opt_rd``, large build, full size, ``orq_entry`` compared while
       ``orq_valid`` is high
     - as for M047, every pop of the request queue loads the register and
       raises ``orq_valid``
   * - M219
     - reset value of ``inv_entry_q`` in ``emb_opt_addr``
     - ``emb_opt_addr``, large build, full size, ``inv_entry_q`` compared
       while ``inv_valid`` is high
     - every cycle that raises ``inv_valid`` also loads ``inv_entry_q``
   * - M253
     - ``<=`` for ``<`` in the command count of a fetch burst in
       ``emb_cq_fetch``
     - ``emb_cq_fetch``, large build, full size
     - when the two counts are equal both choices give the same value
   * - M407
     - reset value of ``or_lane_q`` in ``emb_bxp_offs``
     - ``emb_bxp_offs``, large build, full size
     - every offset read raises ``or_rd_q`` and loads ``or_lane_q`` in the
       same cycle, and the register is read only while ``or_rd_q`` is high
   * - M058
     - reset value of ``pipe_half`` in ``emb_bwd_comb``
     - ``emb_bwd_comb``, large build, full size, ``st_rd_half``,
       ``st_wr_half`` and ``done_half`` compared while their valid is high,
       and the half bit of each hazard stage in ``busy_addr`` while its bit
       of ``busy_valid`` is high
     - the half bits shift along with the valid bits, so a reset value
       reaches an output only beside a low valid bit
   * - M065
     - reset value of ``loop_slot`` in ``emb_bwd_sumsq``
     - ``emb_bwd_sumsq``, large build, full size, k-induction depth 4
     - the register is never compared, and every output agrees, because
       the slot bits are read only with their valid bits and are shifted
       out three cycles after reset
   * - M228
     - reset value of ``err_valid`` in ``emb_bxp_fetch``
     - ``emb_bxp``, large build, full size, the register compared while a
       job slot is live
     - every user of the error pulse in ``emb_bxp`` requires a live job
       slot, and no slot is live during the reset or in the cycle after it
   * - M120
     - ones for zeros as the data of an item without a read, at the input
       of the delivery queue of ``emb_rob``
     - ``emb_rob``, large build, full size, each queue word split into its
       item fields and its data, the data free while the word holds no ROW
       item, ``dlv_data`` compared while ``dlv_valid`` is high and
       ``dlv_kind`` is ROW
     - an item is read from the beat store exactly when it leaves as a ROW
       item, so only the data of other items change, and those are not
       compared
   * - M224
     - the state delay line of ``emb_opt_step`` inverted at every stage
     - ``emb_opt_step``, large build, full size, the mutated line equal to
       the original's with its lower word inverted
     - the line has no reset, and the mutated line always holds the lower
       word inverted and the upper word as it is, so the adder reads the
       same word
   * - M127, M129
     - reset value 1 of a row's ``cut_q`` (M127) or ``error_q`` (M129) in
       ``emb_rob_track``
     - ``emb_rob_track``, large build, full size, with a ghost of the rows
       allocated with ``alc_first`` since reset, each row's flags compared
       once the row is in the ghost, and ``qry_cut`` (M127) or
       ``qry_error`` and ``qry_decerr`` (M129) while the queried row is
     - the first allocation of a row clears all of its flags, so the reset
       value shows only in rows that have not been allocated since reset
   * - M208
     - the job table loop of ``emb_opt`` run once more, with the index equal
       to ``NUM_TAGS``
     - ``emb_opt``, large build, full size
     - the extra pass matches tag 0, but each of its writes falls beyond the
       end of the job vectors, and Verilog drops such writes
   * - M412
     - the port of an update issue set to all ones instead of zero in the
       cycles where no row is taken, in ``emb_opt_wb``
     - ``emb_opt_wb``, large build, full size, ``is_port_q`` compared while
       ``is_valid_q`` is high
     - the port is registered in every cycle, but the slot RAM of
       ``emb_opt_upd`` takes it only with a valid issue
   * - M239
     - all ones for zero in the record count compare of ``emb_out_wr``
     - ``emb_out_wr``, large build, full size, assuming that a write
       response with the record ID comes only while the count exceeds the
       record responses already taken, with the invariant that the count is
       at most 8
     - the two compares differ only at a count of 0 or 15. A response at 0
       would answer a record write that was never issued, and the count
       never passes the 8 records of the tracker
   * - M039
     - reset value of the loop valid pipe ``loop_valid`` in
       ``emb_bwd_sumsq`` set instead of clear
     - ``emb_bwd_sumsq``, large build, full size, k-induction depth 4, with
       a ghost and an invariant (see below), assuming that a chunk that is
       not the first of its row comes only for a slot whose row has started
       with a first chunk since reset
     - the three adds after reset write only slot 0's running sum, which
       the row's first chunk overwrites before an add reads it, and the
       adder stages that carry the stale sum are never written back or sent
       out
   * - M015
     - reset value of ``req_len_q`` in ``emb_cq_fetch``
     - ``emb_cq_fetch``, large build, full size, ``crd_req_len`` compared
       while ``crd_req_valid`` is high
     - the length loads in the same cycle that raises the request, so the
       reset value shows only while no request is valid
   * - M023
     - reset value of ``ev_tag_s1`` in ``emb_csr_log``
     - ``emb_csr_log``, large build, full size, ``lk_tag`` and ``acc_tag``
       compared while ``acc_valid`` is high
     - the tag loads with every accepted event, and the log record that
       holds it is written only while an event is valid
   * - M072
     - reset value of ``log_byp_q`` in ``emb_csr_log``
     - ``emb_csr_log``, large build, full size, the register compared while
       ``log_byp_sel_q`` is high
     - the bypass word loads with every log push, and the head reads it only
       in the cycle after a push that set ``log_byp_sel_q``
   * - M078
     - ``>=`` for ``>`` in the shift limit of ``emb_deq_qmul``
     - ``emb_deq_qmul``, large build, full size
     - at a leading zero sum of exactly 7 both choices give a shift of 0
   * - M082
     - bit 5 of the leading zero count set in ``emb_deq_scale``
     - ``emb_deq_scale``, large build
     - only the lower five bits of the count reach the scale fields
   * - M134
     - reset value of the leaf register ``old_leaf_q`` of the oldest epoch
       tree in ``emb_tdt_epoch``
     - ``emb_tdt_epoch``, large build, full size, k-induction depth 5, with
       a ghost that counts the cycles since reset up to 7, the tree
       registers and ``oldest`` compared from the fourth cycle on
     - the leaves load in every cycle, so the reset value passes down the
       tree and leaves ``oldest`` in the third cycle after reset, long
       before any register read
   * - M135
     - ``&`` for ``|`` over the fraction in the NaN test of
       ``emb_bf16_to_fp32``
     - ``emb_bf16_to_fp32``, large build, the sign and fraction compared
       except where both sides give a NaN, the exponent always
     - a BF16 NaN whose fraction is not all ones passes as a NaN with its
       own sign and payload instead of the canonical NaN, and every reader
       makes any NaN operand the canonical NaN

Note that the row cache proofs hold for 4 MSHRs and 4 merge entries, not for
the 64 of both builds, because the full-size miter was not run. The M047
proof leaves ``orq_row_first`` free while ``orq_valid`` is low. Its only
reader, ``emb_rd``, takes it only together with ``orq_valid`` and
``orq_ready`` and does not store it, which we read in the RTL but did not
prove.

The M047 proof was also run against two controls, and both fail as they
must: the same row without its output condition, and a fault that clears
``seq_first_q`` at the pop. The M121, M061, M222 and M058 proofs fail without
their output conditions, and the flow fails on M155 and M159, which change the
result of a conversion. The M055 proof holds for a segment capacity of 128
rows, not the 512 of both builds.

The assumption of M239 follows from AXI4, under which a write response
comes only after the address handshake of its write and each write gets
one response. The count rises when a record enters the address queue,
before its address is sent, so it always exceeds the responses still to be
taken. Its induction step fails, as it must, without the assumption,
without the invariant, and on a control fault that compares the count
with 1. The M224 proof finds a counterexample without its map and with the
upper word inverted instead of the lower one, and the induction step of the
M120 proof fails without its output condition.

The M208 proof shares every register and compares every output. Most of
its time goes to reading and optimizing the miter of two copies of the full
``emb_opt`` (352 of its 602 processor seconds in the run below), and the
two SymbiYosys tasks take about 240. It now passes within the default limit
of 1,200 s, but on the loaded machine the part that the limit covers took
912 s of wall time, so a slower or busier machine may need a higher
``PROOF_TIMEOUT``.

The M412 proof fails when ``is_port_q`` is compared in every cycle. The
proofs of M005, M047, M061, M148, M157, M196, M210, M219, M222 and M253
were run again with ``dv/mutants/proof/prove.sh`` after the ghost was
added to the flow, and all pass.

M167, M169 and M179 are leaf rows that had not run before.
Their proofs fail without their output conditions (M167, M169) or without
the map (M179), and the M167 induction does not close without its
invariant. The M179 proof holds for four requesters, as in ``emb_crd_arb``, and the
other instances of the arbiter have 4 to 16, for which the argument is the
same but not proved. The M167
proof holds for 8 IDs, as in both of its instances, with 2 context bits
instead of theirs. The assumption of M167 follows from AXI4, under which
read data comes only for an outstanding ID and no beat follows the last
one of a burst. Both instances of ``emb_crd_issue`` read ``id_ctx_all``
only for busy IDs and take ``ret_ctx`` and ``ret_last`` only with
``ret_valid``, which we read in the RTL.

The M127 proof fails without its output condition. Its condition rests on
the use of the tracker, which we read in the RTL but did not prove:
``emb_rob`` queries only the row at the head of its row queue and uses the
answer only while that row is valid, every row reaches the queue after its
allocation, and ``emb_rd`` marks the first piece of every row with
``alc_first``.

The M039 proof keeps apart the loop valid pipe, slot 0's running sum
(``loop_acc[32+:32]`` after flattening), the first two stages of the loop
adder and its result ``loop_sum``, each with its own guard. The ghost
(24 bits) counts the first three cycles after reset, records at the inputs
which slots have started a row of more than one chunk, delays slot 0's flag
by the 17 stages of the flag pipe and one cycle more, so that it rises in
the cycle the first such chunk writes the running sum, and marks each adder
stage whose operand came from slot 1 or from a written slot 0. The loop
valid pipe is compared from the third cycle after reset on, the running sum
once the delayed flag is set, and each adder stage once it is marked. The
assumption follows from the drain's sumsq reader, which reads chunk 0 of
every row first. The invariant, proved with the comparison, ties the delayed
flag to the flag pipe stage by stage: where the flag has just risen, that
stage holds the first chunk of a slot 0 row, and a later chunk of slot 0 in
any stage has the flag set. Without it PDR had not closed when we stopped
it after 4 minutes of search, and by our reckoning k-induction would need a
depth of about 18, which we did not run. With it the row also passes with
``abc pdr`` in 208 processor seconds. Without the
assumption the invariant fails three cycles after reset, and a control
fault that also sends first chunks through the loop is not proved (its
induction fails on ``loop_valid``).

M015, M023, M072, M078 and M082 are top-level rows. We ran their proofs
with ``dv/mutants/proof/prove.sh`` on its own, on the RTL of eb9c840, and
each passed at k-induction depth 1 in under 10 processor seconds. Each also
has a control that fails in the base case, as it must: the M015 and M023
rows without their output conditions, the M072 row with the bypass word
compared in every cycle, and the faults that set the shift limit of
``emb_deq_qmul`` to 6 and clear bit 0 of the count of ``emb_deq_scale``.

The M134 proof, run the same way, took 138 and 200 processor seconds in
two runs. With ``oldest`` and the tree compared from the third cycle after
reset it fails, and at depth 7 its base case shows ``oldest`` differing in
that cycle.

The M135 proof passed in about 2 processor seconds. It fails in the base
case when the whole output is compared, and the same row fails on M137,
which turns an FP16 NaN into an infinity, so a NaN of the original must be
a NaN of the mutant for the row to pass.

Where a proof compares an output only under a condition, its reader was
read in the RTL but not proved to keep to it:

- ``emb_opt_addr`` registers the ``odl_*`` fields in every cycle, and the
  hazard table and the row buffer write use the registered fields only
  where the registered ``odl_valid`` is high (M121).
- ``emb_opt_haz`` takes ``bop_head`` only with a ``bop_valid`` handshake
  (M061) and the released row's entry only with ``free_valid`` (M210).
- ``emb_rd`` stores ``orq_entry`` in its request queue only on an
  ``orq_valid`` handshake (M222).
- ``emb_bwd`` enables a store half only with ``st_rd_en`` or ``st_wr_en``,
  compares the hazard addresses only with ``busy_valid`` and counts
  ``done_half`` only with ``done_valid``. It registers ``st_rd_half`` in
  every cycle to pick the read word, and the adder takes that word into a
  stage that is written only when it is valid (M058).
- ``emb_opt_haz`` takes ``inv_entry_q`` only with ``inv_complete``, which
  requires ``inv_valid`` (M219).
- ``emb_deq`` uses ``dlv_data`` only for ROW items: the scale and bias
  bytes and the FP32 half are taken only on ROW beats, and the lane values
  of other items are forced to zero (M120).
- ``emb_crd_arb`` puts ``cq_req_len`` on the request only under its grant
  of the command fetch, which it gives while ``cq_req_valid`` is high or
  holds from such a cycle while the burst waits for ``req_ready``, and the
  request stays valid until that handshake (M015).
- ``emb_cq_job`` uses ``acc_tag`` only with ``acc_valid``, and it looks
  ``lk_tag`` up without a register, so the ring, table and cookie that come
  back reach the log record only where ``acc_valid`` is high (M023).
- ``emb_tdt`` reads ``oldest`` only into the read data of an ``OLDEST``
  register read, and ``emb_csr`` raises ``rb_valid`` only in the last cycle
  of the initialization sweep or after it, more than 1,000 cycles after
  reset (M134).
- Both users of ``emb_bf16_to_fp32`` send its result only into FP32 adds,
  multiplies and maxima, which give the canonical NaN for any NaN
  operand. ``emb_deq`` passes a BF16 lane unchanged to ``emb_red``, where
  every lane enters ``emb_fp32_mul``, ``emb_fp32_add`` or
  ``emb_fp32_max``, and ``emb_opt_upd`` adds the converted row element to
  the step in ``emb_fp32_add`` (M135).

Proof times
^^^^^^^^^^^

``dv/mutants/proof/prove_all.sh`` proves the rows of ``dv/mutants/proofs.tsv``
without their tests. It makes each row's single-fault copy of ``rtl/`` as
``dv/mutants/run.sh`` does, runs ``prove.sh`` on it and prints the verdict
with the row's wall and processor seconds, which count every process of the
row (both Yosys reads, the miter, SymbiYosys and its solvers). We ran the
32 unit rows with it, three at a time under ``nice``, on the shared 8-core
machine while other builds held its load average between 19 and 25, and
then the seven top-level rows M015, M023, M072, M078, M082, M134 and M135
the same way at a load of 25 to 31 (RTL of fcaa27e). All 39 rows pass, in
2,589 processor seconds in all. The wall times add up to 5,189 s, so they
run about twice the processor times on that load. M033 was run again on its
own after its engine was changed to bitwuzla, and its figures are from that
run.

.. list-table::
   :header-rows: 1

   * - Mutant
     - Unit
     - Engine
     - Depth
     - Processor s
     - Wall s
   * - M208
     - ``emb_opt``
     - smtbmc yices
     - 1
     - 602
     - 1,132
   * - M412
     - ``emb_opt_wb``
     - smtbmc yices
     - 1
     - 261
     - 578
   * - M120
     - ``emb_rob``
     - smtbmc yices
     - 2
     - 204
     - 371
   * - M055
     - ``emb_bwd``
     - smtbmc yices
     - 2
     - 199
     - 325
   * - M134
     - ``emb_tdt_epoch``
     - smtbmc yices
     - 5
     - 189
     - 207
   * - M121
     - ``emb_rob``
     - smtbmc yices
     - 2
     - 132
     - 217
   * - M039
     - ``emb_bwd_sumsq``
     - smtbmc yices
     - 4
     - 109
     - 300
   * - M065
     - ``emb_bwd_sumsq``
     - smtbmc yices
     - 4
     - 84
     - 170
   * - M035
     - ``emb_rc``
     - smtbmc yices
     - 2
     - 81
     - 159
   * - M033
     - ``emb_rc``
     - smtbmc bitwuzla
     - 2
     - 79
     - 58
   * - M228
     - ``emb_bxp``
     - smtbmc yices
     - 2
     - 73
     - 139
   * - M224
     - ``emb_opt_step``
     - smtbmc yices
     - 2
     - 71
     - 181
   * - M129
     - ``emb_rob_track``
     - smtbmc yices
     - 1
     - 67
     - 214
   * - M210
     - ``emb_opt_upd``
     - smtbmc yices
     - 2
     - 65
     - 140
   * - M038
     - ``emb_rc``
     - smtbmc yices
     - 2
     - 64
     - 150
   * - M127
     - ``emb_rob_track``
     - smtbmc yices
     - 1
     - 55
     - 157
   * - M061
     - ``emb_bwd_drain``
     - smtbmc yices
     - 2
     - 49
     - 139
   * - M058
     - ``emb_bwd_comb``
     - smtbmc yices
     - 2
     - 35
     - 129
   * - M219
     - ``emb_opt_addr``
     - smtbmc yices
     - 2
     - 27
     - 75
   * - M005
     - ``emb_idx_fetch``
     - smtbmc yices
     - 2
     - 26
     - 64
   * - M239
     - ``emb_out_wr``
     - smtbmc yices
     - 2
     - 23
     - 62
   * - M262
     - ``emb_idx_sbuf``
     - smtbmc yices
     - 3
     - 21
     - 48
   * - M222
     - ``emb_opt_rd``
     - smtbmc yices
     - 2
     - 8
     - 23
   * - M047
     - ``emb_opt_rd``
     - smtbmc yices
     - 2
     - 8
     - 22
   * - M253
     - ``emb_cq_fetch``
     - smtbmc yices
     - 1
     - 8
     - 20
   * - M407
     - ``emb_bxp_offs``
     - smtbmc yices
     - 2
     - 7
     - 19
   * - M015
     - ``emb_cq_fetch``
     - smtbmc yices
     - 1
     - 6
     - 11
   * - M196
     - ``emb_fence``
     - smtbmc yices
     - 1
     - 4
     - 9
   * - M167
     - ``emb_crd_issue``
     - smtbmc yices
     - 1
     - 4
     - 9
   * - M023
     - ``emb_csr_log``
     - smtbmc yices
     - 1
     - 4
     - 7
   * - M072
     - ``emb_csr_log``
     - smtbmc yices
     - 1
     - 4
     - 6
   * - M148
     - ``emb_fp32_mul``
     - smtbmc yices
     - 1
     - 3
     - 8
   * - M157
     - ``emb_fp32_to_fp16``
     - smtbmc yices
     - 1
     - 3
     - 7
   * - M169
     - ``emb_crd_ret``
     - smtbmc yices
     - 1
     - 3
     - 7
   * - M188
     - ``emb_fp32_mul``
     - smtbmc yices
     - 1
     - 3
     - 6
   * - M179
     - ``emb_rr_arb``
     - smtbmc yices
     - 1
     - 2
     - 7
   * - M078
     - ``emb_deq_qmul``
     - smtbmc yices
     - 1
     - 2
     - 4
   * - M082
     - ``emb_deq_scale``
     - smtbmc yices
     - 1
     - 2
     - 5
   * - M135
     - ``emb_bf16_to_fp32``
     - smtbmc yices
     - 1
     - 2
     - 4

Reading and optimizing the miter, not the solver, takes most of the time of
the large rows. Each SymbiYosys task used to read and optimize its own copy,
and the miter is now read once for both. ``miter.py`` also looked up the
aliases of every register in the whole net list, and an index of the nets
by their bits cut its run on M208 from about 9 minutes to 1.5 minutes of
wall time. Together these took M412 from 409 to 261 processor seconds in
our runs, and M208 from the 1,209 recorded before to 602.

We tried other engines where the solver takes a large share:

- M033: bitwuzla took 65 and 79 processor seconds in two runs, against 125
  for yices, so the row names bitwuzla.
- M035, M038, M055 and M120: bitwuzla took 76, 65, 212 and 187 s against
  81, 64, 199 and 204 s for yices, which is within the spread between runs,
  so these rows keep yices.
- M208: ``abc pdr`` took 573 s against 593 s for yices on the same build of
  the flow, and the row keeps yices.
- M120: ``abc pdr`` was still in its second frame after 10 minutes, and we
  stopped it.
- M039: ``abc pdr`` took 208 s against 93 s for yices.

A plain flatten and ``opt -fast`` in place of ``prep`` and ``opt -full``
read M412's miter in 75 instead of 132 processor seconds, but it leaves
undefined constants in the model, which the PDR engine refuses (M033) and
which smtbmc would treat differently from before, so we kept the
optimization as it was.

Waivers
~~~~~~~

``dv/mutants/waivers.tsv`` allows two waivers and holds both, argued and
not proved. M039, which was waived before, now has a proof (see Equivalence
proofs).

- M060, three credits instead of four for the row information reads of
  ``emb_bwd_drain``. The emitter takes at most one information entry every
  two cycles (a header and at least one beat per row), and a credit comes
  back three cycles after its read, so with three credits the information
  queue is never empty at a header. Every ``bop`` item leaves in the same
  cycle as without the fault, and only the reads of the information RAM
  come later. The miter gives both copies the same RAM read data in the same
  cycle, so it cannot compare reads made at different times, and no port of
  the unit shows the fault. With the fault every one of the 17 tests of
  ``bwd_tb`` (large build, seed 1) ends in the same cycle as on the
  unchanged RTL, which supports the argument but does not prove it.

- M425, the reset value of every store bank's read enable in
  ``emb_bwd_store`` set instead of clear. The banks then read word 0 once in
  the first cycle after reset. The read stage flags of ``emb_bwd_drain``
  that hand a store word to the sum of squares or to the chunk queue are
  clear after reset, so nothing takes that word, and every ``bwd_tb`` test
  ends in the same cycle as without the fault. The miter puts each copy's
  RAM requests on its outputs, so the extra read differs there and the
  proof flow cannot show the equivalence.

A proof of M060 would need the information RAM inside the miter, read by
each copy at its own times from one shared array whose contents hold still
while the drain runs. That rests on the half buffering of ``emb_bwd``, which
we read in the RTL as never writing a half while the drain reads it, but did
not prove. The stubs give each read one
free word for both copies in the same cycle, so the flow cannot state this,
and we did not add such a model.

Run time
~~~~~~~~

A run of the table builds the schema once per testbench and top-level
build, and each row then costs its build checks, the runs of its tests and,
where it survives, its proof. The two tables below come from the schema
run of the 253 rows of eb9c840 that stopped after 221 rows (Results). We ran
its unit rows with ``dv/mutants/run.sh``, as ``make mutants`` does, at three
rows at a time (``MUTANT_JOBS=3``,
``UNIT_JOBS=1``, ``nice``) and the top-level rows at two and then four at a
time, with the top-level builds at ``MUTANT_TOP_JOBS=3``. No reference builds were there,
so every schema build compiled whole. The machine was shared with other
simulation, synthesis and layout runs at a load average of 19 to 25 on eight
cores, and the top-level builds waited for a machine-wide build slot, so only
processor time (user and system, which ``dv/mutants/run.sh`` reports per
build and per row) is given.

.. list-table::
   :header-rows: 1

   * - Schema build, with its run with no row selected
     - Processor time
   * - ``red_tb``, ``rsqrt_tb``, ``crd_arb_tb``, ``cqjob_tb``, ``ram_tb``
       (large)
     - 87, 20, 20, 42 and 73 s
   * - ``rc_tb``, ``bwd_tb``, ``opt_tb`` (large)
     - 106, 163 and 174 s
   * - ``rob_tb``, large and small
     - 193 and 214 s
   * - Top-level testbench, large build (30 tests with no row selected)
     - 917 s
   * - Top-level testbench, small build (9 tests with no row selected)
     - 377 s

.. list-table::
   :header-rows: 1

   * - Rows
     - Rows run
     - Processor time per row
     - Sum
   * - Unit rows without a proof
     - 139
     - 2 to 138 s
     - 3,159 s
   * - Unit rows with a proof
     - 27
     - 18 to 1,125 s
     - 4,065 s
   * - Top-level rows without a proof
     - 54
     - 2 to 231 s
     - 1,955 s
   * - Top-level rows with a proof
     - 1
     - 132 s
     - 132 s

A row that fails early in its first test costs 2 to 20 processor seconds,
its build checks included. A row that runs its tests to the end costs up to a few
minutes, and a proof adds its own time: M055 took 299 s with its proof on
the full backward unit, and M208 1,125 s until its proof reached its limit
(see Equivalence proofs). The ten unit schema builds took 1,092 processor
seconds together, and the two top-level builds 1,294 s, each with its run
with no row selected.

For CI on two cores this gives about 14,000 processor seconds for the whole
table: the builds, the 221 rows we ran (9,311 s) and 60 s for each of the 32
rows the run did not reach. With the reference builds of ``make test`` the
schema builds reuse the testbench objects and take less. At two rows at a
time that is about 113 minutes after ``make test``, which puts the lane of
``make test`` and ``make mutants`` at about 166 minutes, over the target of
90 minutes and the limit of 120 minutes, where ``make test`` took 3,161 s in
the two-core run below. The rows with a proof take about a third of it.

That estimate came from a loaded machine and was far too high. In the
two-core CI run of 819438b (Continuous integration) ``make mutants`` ran
252 rows in 3,116 s and 6,083 processor seconds, and each of its 32 proved
rows took 13 to 77 processor seconds with its tests and its proof.

We ran the eight rows of ``make mutants-slow`` in two parts beside that
run, on the other six cores at a load average of about 25, with
``MUTANT_JOBS=3`` and the top-level builds behind the machine's build slots.
``make mutants-slow``, while the list held only its six proved rows, took
3,079 s and 1,737 processor seconds. M412, M055, M134, M121 and M039 were
proved again, and M208 failed, because its proof reached the 1,200 s
wall-clock limit of ``prove.sh`` with no result (324 processor seconds for
the row). Run alone later (``dv/mutants/run.sh M208``) on b4c279c with the
machine nearly idle, M208 was proved equivalent in 320 s.
``dv/mutants/run.sh M067 M110`` took 1,485 s and 372 processor
seconds and killed both, M067 in 2 processor seconds after a small
top-level schema build of 211 s, and M110 in 37 s after a small ``rob_tb``
build of 120 s.

Continuous integration
----------------------

``.ci/run`` installs what the checks use and runs ``make lint`` and
``make elab``. It then runs three lanes side by side: ``make test`` and then
``make mutants``, ``make test-macros-short`` on the large build, and
``make model`` and then ``make formal``. Every target gets as many make jobs
as the machine has cores, and the run prints the wall time and the processor
time (user and system) of each. CI stops a run at 120 minutes, and we keep a
run under 90 minutes on a machine with two cores.

Most of the processor time goes to compiling the C++ that Verilator writes,
so the builds compile as little as they can:

* Each top-level configuration is verilated and compiled once per target,
  and all of its tests run on that binary. ``make test`` builds in
  ``build/large`` and ``build/small``, and the macro targets build in
  ``build/large-macros`` and ``build/small-macros``, so that they can run
  beside ``make test``.
* The top-level C++ is split into eight compile units on any machine
  (``--output-groups 8``). By default Verilator takes the number of build
  jobs, which on two cores gives one compile unit of about 70 MB per build.
* The design's evaluation code of ``make test`` stays at ``-O1``.
  ``make test-macros-short`` runs four short tests per build, so its design
  code is compiled at ``-O0``. Slow-path code is compiled at ``-O0``
  everywhere.
* The file that holds the initial block of ``emb_tb`` is compiled at
  ``-O0`` in every build. It is one coroutine of about 200,000 lines with
  the sequences of all tests.
* Unit testbenches are compiled at ``-O0``, because each one takes longer to
  build than to run, and with one object per generated file.
* ``make mutants`` builds each unit testbench and each top-level build
  that its rows need once, from the mutant schema, and every row is a run of
  that binary. A schema build compiles only the generated files that differ
  from the build of ``make test`` and copies the other objects from there
  (``dv/mutants/reuse.sh`` and ``dv/run_tests.py --reuse``). The two rows
  without a schema form build their own copy the same way.

Eight rows are held in ``dv/mutants/slow.tsv`` and run in ``make
mutants-slow``, which is not part of CI:

* M067 and M110 are the only rows on the small build (``top:small`` and
  ``unit-rob:small``). Each would need a schema build of its own, the small
  top-level testbench with its run of nine tests with no row selected, or
  the small ``rob_tb``. M067 took 774 processor seconds in ``make
  mutants-top`` and M110 192 s.
* M208, M412, M055, M134, M121 and M039 survive their tests and are then
  proved equivalent, so they run every test of their list to the end before
  the proof starts. Their proofs took over 100 processor seconds each
  (Proof times), and M208 took 602 s, close to the 1,200 s limit of
  ``prove.sh`` on a loaded machine.

A held row must still be killed, proved or waived in ``make mutants-slow``,
and a row of the list that is not in the table fails both targets.

We measured the processor time (user and system) of the parts on the shared
eight-core machine, loaded far beyond its cores, so wall times are not
given. The top-level figures of the earlier flow come from the eight-core CI
run of commit 7f95c8c, Verilator's own reports included.

.. list-table::
   :header-rows: 1

   * - Unit
     - Rows
     - Processor time
   * - ``emb_bwd``
     - 13
     - 2,432 s
   * - ``emb_rob``
     - 11
     - 1,928 s
   * - ``emb_rc``
     - 7
     - 1,064 s
   * - ``emb_rd``
     - 3
     - 519 s
   * - ``emb_red``
     - 6
     - 270 s
   * - ``emb_fp32_add``
     - 3
     - 228 s
   * - ``emb_bxp``
     - 1 (M229)
     - 386 s
   * - ``emb_crd_arb``
     - 4
     - 64 s

The ``emb_bxp`` and ``emb_crd_arb`` rows were timed later than the others,
with ``dv/mutants/run.sh`` and its own reference build on the RTL of
2d2b1de, and the rows of
``emb_bxp`` held out of CI took 164 s (M231) and 208 s with its proof
(M228). The small-build run of M110 took 192 processor seconds. The ``make
mutants-top`` run of M067 on the small build took 774 processor seconds and
4,305 s of wall time, most of it spent waiting for the machine-wide build
lock. The small top-level build of the unmutated RTL took 1,196 s.

.. list-table::
   :header-rows: 1

   * - Part
     - Processor time
   * - Verilating the large and the small build (``emb_tb``)
     - 146 s and 68 s
   * - Compiling the ``emb_tb`` initial block file of the large build
     - 474 s at ``-O1``, 54 s at ``-O0``
   * - Compiling one of the eight design compile units of the large build at
       ``-O0``, and its precompiled header
     - 19 s and 11 s
   * - 51 top-level tests at ``-O1``, large and small build
     - 326 s and 195 s
   * - ``make test-unit-<name>`` at ``-O0``, both builds, for ``ram``,
       ``cqjob``, ``red``, ``rc``, ``bwd``, ``rob`` and ``opt``
     - 109, 82, 159, 260, 330, 429 and 477 s
   * - One unit testbench run at ``-O0``
     - 1 to 70 s
   * - Mutant row with a full ``-O0`` build (25 rows of the eight-core run)
     - 94 to 400 s, 4,030 s in all
   * - Mutant row with reused objects (M016, M029, M032, M044)
     - 27 to 51 s, against 94 to 138 s before
   * - ``make lint``, ``make elab``, ``make model`` and ``make formal``
     - 108, 177, 316 and 608 s

The initial block file at ``-O0`` saves about 420 s per top-level build.
Its effect on the run time of the tests was not measured, and neither were
the tests with the design code at ``-O0``.

We ran ``.ci/run`` whole on two cores from a clean clone of commit 969adbe
with an empty home folder (``taskset -c 0,1``, so ``nproc`` gives 2). The
other six cores were busy with other work, which shares the memory and the
caches. The run passed in 4,456 s (74 minutes). The lane of ``make test``
and ``make mutants`` is the longest, and the other two lanes run beside it.

.. list-table::
   :header-rows: 1

   * - Target
     - Wall time
     - Processor time
   * - ``make lint``
     - 74 s
     - 101 s
   * - ``make elab``
     - 127 s
     - 182 s
   * - ``make test``
     - 3,161 s
     - 3,881 s
   * - ``make mutants``
     - 1,083 s
     - 2,023 s
   * - ``make test-macros-short``
     - 1,899 s
     - 1,311 s
   * - ``make model``
     - 770 s
     - 321 s
   * - ``make formal``
     - 488 s
     - 630 s

In that run ``make mutants`` ran 56 rows, each built on its own. It now runs
the table from the schema, apart from the eight rows of
``dv/mutants/slow.tsv``. We ran ``.ci/run`` on two cores again, in the same
way, from a clean clone of 819438b, with the other six cores at a load
average of about 25 from synthesis and other simulations. It passed, 446
passed and 0 failed, in 4,805 s (80 minutes). ``make mutants`` started
after ``make test``, 1,686 s into the run, and gave 218 killed, 32 proved
equivalent and M060 and M425 waived.

.. list-table::
   :header-rows: 1

   * - Target
     - Wall time
     - Processor time
   * - ``make lint``
     - 41 s
     - 55 s
   * - ``make elab``
     - 61 s
     - 84 s
   * - ``make test``
     - 1,584 s
     - 2,085 s
   * - ``make mutants``
     - 3,116 s
     - 6,083 s
   * - ``make test-macros-short``
     - 918 s
     - 635 s
   * - ``make model``
     - 360 s
     - 146 s
   * - ``make formal``
     - 160 s
     - 261 s

The lane of ``make test`` and ``make mutants`` sets the wall time, and the
other two lanes end while ``make test`` runs. In ``make mutants`` the
schema builds took 967 processor seconds, the top-level one 496 s of them
with its run of 30 tests. The top-level rows run last and take the most
wall time per row, because they run at ``-O1`` against lists of up to ten
tests. The eight held rows and their results are given under Mutants (Run
time).

We ran ``.ci/run`` from a clean clone of 795e30b, the first commit whose
``make mutants`` runs the whole table, with an empty home folder on the
shared eight-core machine, at a load of 20 to 35 from other runs. Its first
lanes passed: ``make lint`` in 77 s, ``make elab`` in 132 s, ``make test``
in 1,923 s (3,992 processor seconds), ``make test-macros-short`` in
1,836 s (1,390), ``make model`` in 1,723 s (311) and ``make formal`` in
243 s (590). ``make mutants`` started after ``make test``, with one row per
core, and its schema builds took the objects of ``make test`` where the
schema left a file unchanged:

.. list-table::
   :header-rows: 1

   * - Schema build
     - Wall time
     - Processor time
   * - top-level testbench, large build
     - 868 s
     - 1,077 s
   * - ``bwd_tb``, ``opt_tb``, ``rc_tb``, ``rob_tb`` (large and small)
     - 246 to 340 s each
     - 124 to 223 s each
   * - ``red_tb``, ``ram_tb``, ``cqjob_tb``, ``crd_arb_tb``, ``rsqrt_tb``
     - 26 to 119 s each
     - 10 to 90 s each

The lane had run 162 of the 258 rows (135 killed, 26 proved and M060
waived, no other survivor) 33 minutes after it started, when these notes
were written, so the wall time of the whole run is not known.

Coverage
--------

``make coverage`` measures code coverage of both builds and the functional
coverage of the testbench. ``dv/coverage.py`` builds the top-level
testbench of each build as ``make test`` does (the same Verilator flags,
the same eight compile units, and the file of the testbench's initial
block compiled at ``-O0``) with Verilator line and user coverage added and
``EMB_COVERAGE`` defined, which adds the covergroups of
``dv/tb/emb_cov.svh``. It runs every test of ``dv/tests/tests.list`` on
that build. It then runs the unit testbenches of ``make test``
(``unit-red``, ``unit-rob``, ``unit-rc``, ``unit-bwd``, ``unit-opt`` and
``unit-cqjob``) through their own make targets with line and toggle
coverage added (``COV_UNIT`` and ``COV_TOGGLE`` in ``dv/coverage.mk``). The
data of each build is merged with ``verilator_coverage``, in up to three
parts side by side and then the parts, and the report goes to
``doc/coverage_report.txt``, which the script writes and which is not
edited by hand. The target fails when a test that is not a listed known
issue fails, when a run leaves no data, when a unit is under 90% of its
line points or of its branch points, or when a functional bin is missed
without a written reason.

``make coverage`` collects toggle points too (``--toggle``). The report
gives them per unit beside the line and branch points, and they have no
target. Toggle counting adds code to every signal of the design, and each
run of the large build writes about 350,000 points. The testbench's own
files are left out of the coverage builds (``dv/coverage.vlt``), except
``emb_cov.svh``, whose covergroups must stay on.

We count Verilator's own points:

* A line point is one statement block, and the branch points are the line
  points of ``if``, ``else`` and ``case`` arms. Continuous assignments have
  no line point.
* A toggle point is one bit of a signal in one direction. Signals wider
  than 256 bits are not counted.
* A point of a module counts once, hit when any instance hit it, so the
  four slices of the large build count as one.
* A unit is the set of files named ``emb_<unit>*.v``. The shared leaves
  form the ``common`` and ``fp`` groups. ``emb_top``, ``emb_slice`` and
  ``emb_ctl`` contain only continuous assignments and instances, so they
  have toggle points and no line points.

A bin or a group of line points that no test reaches gets a written reason
in ``dv/coverage_reasons.txt``, one line each (``bin`` or ``line``, the
build or ``both``, the bin name or ``path:first-last``, the reason). The
report prints the reason beside the bin, marked ``WHY``, and lists the
missed line groups of every unit under the target with their reasons. A
reason does not count the bin as hit.

``unit-ram`` is left out because it builds the RAM wrappers with the macro
models, and lines under ``EMB_MACROS`` are not in the coverage builds.

Covergroups
~~~~~~~~~~~

Jobs are sampled as the C model decodes their completion records, error
records from the testbench's reads of ``ERR_DATA0``, and the other groups
from the design through hierarchical references.

.. list-table::
   :header-rows: 1

   * - Group
     - Sampled from
     - Bins
   * - ``cg_fwd_job``
     - forward completions
     - table format x pooling x output format, stream or memory
   * - ``cg_job_index``
     - completions
     - forward or backward x INT32 or INT64 x weights
   * - ``cg_table``, ``cg_stride``, ``cg_scale``
     - completions, the job's descriptor
     - dimension classes (4, a row under one beat, not a multiple of
       ``LANES``, 1,024), stride kinds (8, 16 and 32 bytes, the row size in
       64-byte steps, padded) and INT8 or INT4 x FP16 or FP32 scale
   * - ``cg_status``
     - completions
     - opcode class, every status
   * - ``cg_bwd_job``
     - backward completions
     - SGD or Adagrad x FP32, FP16, BF16 x sum, weighted sum, mean
   * - ``cg_error``
     - ``ERR_DATA0`` reads
     - every error code x the table's policy
   * - ``cg_interrupt``
     - ``emb_csr`` (``int_cpl``, ``int_fetch``, ``int_stop``,
       ``log_added``, ``log_dropped``, ``commit_apply``)
     - every cause as it sets its ``INT_STATUS`` bit
   * - ``cg_cache``
     - ``emb_rc`` decision stage (``o_hit``, ``o_alloc``, ``o_merge``,
       ``o_bypass``) and fills (``fil_resp``)
     - hit, miss, merge, bypass and errored fill x cache class
   * - ``cg_limits``
     - ``emb_rc``, ``emb_rob``, ``emb_rd``
     - a miss that finds no free MSHR, fewer free ROB beats than one line,
       a row read waiting for a free read ID
   * - ``cg_commit``
     - ``emb_tdt``, ``emb_cq``
     - commit while idle and under traffic, commit waiting for a free
       slot, a replaced slot that still had jobs, a slot that died and is
       swept, a slot freed after its sweep rounds, a new version in a slot
       used before
   * - ``cg_ring_stop``
     - the AXI, stream and APB ports at the edge that completes the ``CMD``
       write
     - drain or abort x the phase of the ring's jobs: command fetch,
       expansion, rows in flight, output writes
   * - ``cg_bwd_segments``
     - ``emb_bwd``
     - one, two, three or more segments per job
   * - ``cg_bwd_hazard``
     - ``emb_opt_haz`` ports (``admit``, ``free_entry``, ``hdr_table``,
       ``start_row``, ``wfn_clr_valid``, ``wfn_clr_entry``)
     - a row admitted while one or two earlier updates of it are in flight
   * - ``cg_bwd_fence``
     - ``emb_cq`` ring heads and ``commit_tables``, ``emb_tdt``,
       ``emb_fence``
     - a backward command at a ring's head while a commit of its table is
       pending, a commit held by a backward job, a forward row held by the
       row fence, a barrier command waiting

Sampling of stops, chains and fences
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These bins are sampled from what the design does at its ports or at the
ports of one unit, never from its own decision signals:

* The phase of a ring's jobs at a drain or abort is read at the edge that
  completes the ``CMD`` write. A read on port 0 with an ID of 0xC0 or above
  whose address lies in the ring's command area (``CMD_BASE`` to
  ``CMD_BASE + 64 x 2^SIZE``, as written on APB) is a command fetch, any
  other such read is expansion, a read with a lower ID or on another port
  is a row read, and a stream beat held by ``TREADY`` or a write with
  ``AWID`` 0x00 still waiting for its response is an output write. Reads
  are followed from AR to the last R beat, in order per port and ID.
* A hazard chain is counted at every admission of ``emb_opt_haz`` as one
  plus the number of entries of the same table and row that were admitted
  and not yet released (``wfn_clr_valid``).
* A backward job held by a pending commit is counted while a backward
  command of the table sits at a ring's head. The hold is applied at the
  head, so the dispatch stage that the earlier sampling watched never held
  such a command, and ``bwd_fences`` counted nothing there.

Only the command fetch is told apart by ring. The other three phases stand
for the stopped ring's jobs when no other ring has traffic, as in
``cov_ring_stops``. The earlier sampling of the phases read the job table
of ``emb_cq`` in the cycle of the ``CMD`` write and counted nothing in
``cov_ring_stops``, for a reason that was not isolated. Variables in the
sampling blocks are now declared ``automatic``, because a variable declared
with an initializer in an ``always`` block is static and takes that value
once.

``cov_ring_stops`` hits each of the eight drain and abort bins exactly once
on both builds, one per case it builds. ``cov_bwd_chains`` (rows in three
consecutive segments of a dimension-1,024 table under slow writes) builds
no chain on either build. A segment of that table lasts longer than one
slow write, so each update of a row has its response before the next
segment's update of the row is admitted. ``cov_bwd_repeat`` submits three
backward jobs over rows 0 to 7 of one table whose writes take 1,500 to
1,800 cycles, for SGD and for Adagrad, and counts 16 admissions with one
earlier update in flight and 16 with two, on both builds.

Results
~~~~~~~

``doc/coverage_report.txt`` holds the whole result, written by
``dv/coverage.py`` with toggle points on, for both builds on the RTL of
commit b4c279c. We ran the steps of ``make coverage`` one at a time on the
shared eight-core machine at a load of about 10 to 26, so the wall times
below are longer than on an idle machine. The coverage builds used ``-j 4``
and the runs ``-j 3``. Every test ran once, at the seed of
``dv/tests/tests.list``, on one binary per build.

.. list-table::
   :header-rows: 1

   * - Figure
     - Large build
     - Small build
   * - Coverage build (verilate and compile)
     - 112 s and 585 s, peak 2.0 GB
     - 131 s and 194 s, peak 1.8 GB
   * - Top-level runs
     - 71 runs, 4,339 s
     - 71 runs, 719 s
   * - Lowest line coverage of a unit
     - 96.8% (``emb_red``)
     - 97.1% (``emb_red``)
   * - Lowest branch coverage of a unit
     - 93.5% (``fp``)
     - 93.5% (``fp``)
   * - Lowest toggle coverage of a unit
     - 75.6% (``emb_csr``)
     - 87.6% (``emb_tdt``)
   * - Line, branch and toggle points, all units
     - 737 of 740, 2,184 of 2,220, 278,592 of 295,978
     - 740 of 743, 2,177 of 2,218, 291,281 of 301,876
   * - Functional bins hit
     - 263 of 263
     - 263 of 263
   * - Top-level tests that failed
     - none besides the known issues ``bwd_b2_slow_fill`` and
       ``bwd_fwd_barrier``
     - none besides those two

The unit testbenches ran once for both builds with toggle points on and
passed: ``unit-red`` 247 s, ``unit-rob`` 911 s, ``unit-rc`` 517 s,
``unit-bwd`` 1,034 s, ``unit-opt`` 909 s and ``unit-cqjob`` 126 s. Their
data is merged into both builds' figures. The merge and the report of both
builds took 108 s.

The ``cov_*`` tests (``dv/tests/emb_cov_tests.svh``) aim at bins that the
other tests leave open: errors on a fault-policy table, every cache outcome
in every class, drain and abort in each phase of a job, an error log
overflow, rows in three consecutive backward segments, chains of updates of
one row from back-to-back backward jobs, every optimizer, format and
pooling mode of a backward job, more one-beat row reads past the cache than
port 0 has read IDs, and a forward job without bags with a read of ``CMD``.

What is left open:

* Five line points have a written reason in ``dv/coverage_reasons.txt``: a
  defensive default arm of ``emb_cq_job``, three arms that one build's
  parameters leave unreachable (``emb_red_fin`` on each build,
  ``emb_opt_haz`` on the small build), and one reachable arm of
  ``emb_idx_offs`` that the large build did not reach at seed 1 in those
  runs. That arm takes a job with bags that was cut before the offset
  reader reached it. ``corners`` reaches it once on the small build.
  ``cov_offs_cut`` was added later to aim at it on both builds, and the
  full ``make coverage`` has not been rerun since.
* Toggle points have no target and no reasons. On the large build most
  missed points of ``emb_tdt`` are in the per-version job counters
  (``g_version``) and their increment and decrement strobes, and most of
  ``emb_csr`` are the upper bits of the 32-bit row cache event counters
  (``rc_hits``, ``rc_misses``, ``rc_merges``, ``rc_bypass``), which no test
  runs long enough to reach. We have not gone through the other missed
  toggle points.
* The tests ran with their listed seeds only.

Latency of a cache-hit bag
--------------------------

The requirement is that a bag of eight cache-hit FP16 rows of dimension 64
leaves the stream port within 48 cycles of its last index, on the large
build. We count from the R handshake on port 0 of the beat that holds the
bag's eight indices (cycle 0) to the handshake of the bag's last stream beat.
We assume that the bag is already open (offsets read, output words and bag
slot reserved), sum pooling, FP16 output (two words), ``TREADY`` high and no
other traffic. Each row is one line piece of two beats and two chunks.

The rows below are counted from the design, the row cache's hit path as
built included. ``make latency`` measures the same bag: 48 cycles on the
large build (RTL of 39d6c5b), which agrees with the count, and 48 again on
the RTL of 6933cb8, whose registered slice boundaries leave every row of
the table in its cycle, and 48 on the release RTL b4c279c, for which we
did not count the table again. A finish that started one cycle earlier (RTL
before f7c4d82, whose exact commit was not recorded) gave 46 cycles
(large) and 57 (small) but lowered
the small build's short throughput run from 0.91 to 0.83, so it was taken
out. That run's
3,000-cycle window is too noisy to settle the question, and the earlier
finish has not been measured with ``tp_d128_long``.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Unit
     - Register or event
   * - 0
     - ``emb_rd`` (port 0)
     - R handshake of the index beat
   * - 1
     - ``emb_rd``
     - R input register, beat on ``crd_ret``
   * - 2
     - ``emb_idx_ret``
     - return register, stream buffer write, the index chunk commits
   * - 3
     - ``emb_idx_bag``
     - issue stage picks the position of row 0
   * - 4
     - ``emb_idx_sbuf``
     - stage R, bank read from the registered read request
   * - 5
     - ``emb_idx_row``
     - stage A, buffer data, bounds check and partial products
   * - 6
     - ``emb_idx_row``
     - stage B, row address, the row passes the empty row queue and loads
       the slice request register
   * - 7
     - ``emb_rd``
     - ``sreq`` handshake into the intake queue
   * - 8
     - ``emb_rd``, ``emb_rob``
     - ROB allocation (``alc_valid``)
   * - 9
     - ``emb_rc``
     - tag read
   * - 10
     - ``emb_rc``
     - tag compare and way select
   * - 11
     - ``emb_rc``
     - data read of beat 0
   * - 12, 13
     - ``emb_rob``
     - write of beats 0 and 1, as a returning R beat is written
   * - 14
     - ``emb_rob``
     - row seen complete, store read of beat 0
   * - 15
     - ``emb_rob``
     - read stage
   * - 16
     - ``emb_rob``
     - beat 0 on ``dlv_valid`` and taken
   * - 17
     - ``emb_deq``
     - chunk 0 on ``chk_valid``, straight from the issue stage
   * - 18
     - ``emb_red``
     - chunk 0 of row 0 at the loop entry
   * - 40
     - ``emb_red``
     - chunk 1 of row 7 at the loop entry. The rows of one bag enter three
       cycles apart, so the last entry comes 7 x 3 + 1 = 22 cycles after the
       first
   * - 43
     - ``emb_red``
     - row 7 in ``s2``, the bag enters the finish queue
   * - 44, 45
     - ``emb_red``
     - finish reads of chunks 0 and 1, each in the cycle after its last
       write in ``s3``
   * - 47
     - ``emb_red``
     - handshake of the bag's last output word
   * - 48
     - ``emb_out``
     - last stream beat on ``TVALID`` with ``TLAST``, and its handshake (the
       word entered the stream FIFO in the cycle it was accepted)

The tokens of the eight rows leave ``emb_idx`` in cycles 7 to 14, and their
data reaches ``emb_red`` well before the loop can take it, so the add loop
sets the total. The count is 48 cycles against the 48 that the requirement
allows. Of the 48 cycles, 18 come before the first loop entry, 22 are spent
in the loop and 8 come after the last entry. With FP32 output the bag has
four words and the count is 50.

The index bypass of an empty stream buffer is not built. It would take one
more cycle off the count before the loop.

Synthesis and timing
--------------------

``make synth`` runs the synthesis step of the OpenROAD flow scripts on the
ASAP7 platform and times each netlist with OpenSTA at the slow corner (WC
libraries, 0.63 V, 100 C). Both builds are synthesized unit by unit, each
unit as the top of its own netlist with its build's parameters, from one
flow config (``syn/config.mk``) and one SDC (``syn/emb.sdc``). The port slice
is also synthesized whole in each build, with its row cache, read engine,
reorder buffer, dequantizer and reducer. The small build has the same unit
tops as the large build, and each of them elaborates with the small build's
include file. Each run is named ``<build>/<unit>`` and works in
``build/synth/<build>/<unit>``, where the target writes the run's own config,
which includes ``syn/config.mk``.

The small build is not synthesized as one design (``emb_top``), because a run
of the whole design never finished. Its unit runs and its slice cover the
same logic except the wiring of ``emb_ctl`` and ``emb_top`` and the reset
synchronizer. A unit run times a path that crosses units only against the
port budgets, and ``make sta-top`` times the assembled design from the same
netlists (Assembled design, below).

The targets are:

.. list-table::
   :header-rows: 1

   * - Target
     - Runs
   * - ``make synth``
     - every run of both builds, then ``syn/report.py`` on all of them
   * - ``make synth-large-runs``, ``make synth-small-runs``
     - every run of one build
   * - ``make synth-<build>/<unit>``
     - one run, for example ``make synth-small/emb_csr``
   * - ``make synth-report``, ``make synth-large-report``,
       ``make synth-small-report``
     - ``syn/report.py`` on every run or on one build's runs, with
       ``SYNTH_REPORT_ARGS`` passed on
   * - ``make sta-paths-<build>/<unit>``
     - OpenSTA on the netlist of one run with the same libraries and SDC,
       the worst path through each pin list of ``STA_PATHS`` (by default
       ``syn/slice_paths.txt``, the allocation interfaces of the port
       slice), reports in ``build/sta_paths/<build>/<unit>``

A run records the last commit that changed ``rtl/``, marked ``-dirty`` when
``rtl/`` differs from it. Runs made from later commits of the flow or the
documents then still count as one RTL commit.

Runs of more than 400,000 cells take one lock (``build/synth/big.lock``)
around synthesis and timing, and only one of them runs at a time whatever
``-j`` the caller gives. These are ``emb_red``, ``emb_opt``, ``emb_bwd`` and
the slice of the large build and ``emb_opt``, ``emb_bwd`` and the slice of
the small build.

The list was drawn up from estimates, before the small build had runs.
Yosys elaborates each unit in both builds, and we scaled the large run's
cells by the ratio of a weighted bit count, two per flop bit, one per
operator output bit and 5.3 per bit of an array that stays in flops. The
weights fit the small runs of ``emb_cq``, ``emb_tdt`` and ``emb_bxp`` to
within 15%. Most small units come out at half the large unit or more, not
an eighth, because a slice has 16 lanes against 32 and the tag,
ID, MSHR and version counts do not shrink. Some are larger. An array that is
over 4,096 bits in the large build can fall under it in the small build and
stay in flops, and the small ``emb_cq`` has 100,040 cells against 46,496 for
that reason. The small ``emb_opt`` was expected at about 400,000 cells. Its
run on 2bb9f56 has 308,766, ``emb_bwd`` has 375,586, and the small slice of
73530be has 615,811.

Flow settings:

* Yosys reads the RTL through the slang front end with ``EMB_MACROS``
  defined, so the RAM wrappers build every array over 4,096 bits from the
  fakeram and fakeregfile macros (RAM mapping, above). The macros are black
  boxes from their Liberty and LEF files.
* ``SYNTH_ARGS = -noabc`` and an empty ``ADDER_MAP_FILE``. The flow then maps
  the logic with ABC against the 2,500 ps clock. A flat run maps the whole
  unit in one ABC call. The runs listed in ``SYNTH_HIER`` are synthesized with
  ``SYNTH_HIERARCHICAL = 1``, which keeps their modules and maps each one
  alone. These are ``emb_idx``, ``emb_rc``, ``emb_red``, ``emb_out``,
  ``emb_bwd``, ``emb_opt`` and the port slice of the large build, whose flat
  mapping ran for over an hour without finishing, and the same units of the
  small build less ``emb_idx`` and ``emb_out``. Those two were expected under
  80,000 cells, below ``emb_rob``, whose flat run finished, and they are
  mapped flat. Their flat runs on 2bb9f56 have 74,279 and 67,400 cells, and
  ``emb_out`` of 0bdc70b has 81,903. The small ``emb_rc`` was expected at
  about 110,000 cells, three fifths of a large unit whose flat mapping
  stalled, and keeps its hierarchy (96,486 cells on 2bb9f56). OpenSTA times
  the hierarchical netlist as it is, and nothing is optimized across a kept
  module's ports.
* An array over 4,096 bits that is not behind a RAM wrapper is refused by
  the flow. We let the flow shrink it to one word
  (``SYNTH_MOCK_LARGE_MEMORIES``) so that the rest of the unit is still
  timed, and the report fails the unit.

Constraints:

* ``clk`` has a period of 2,500 ps and is ideal (no clock tree yet).
* Every input other than ``clk`` has an input delay of 500 ps (maximum) and
  50 ps (minimum), driven by a ``BUFx2`` cell. Every output has an output
  delay of 500 ps (maximum) and 50 ps (minimum) into 3.9 fF. A path from an
  input to a register therefore has 2,000 ps less setup in the unit, and a
  path from an input straight to an output has 1,500 ps.
* Resets are not timed. The reset nets are not buffered before placement,
  so the SDC sets a false path from ``rst_n`` and to the ``RESETN`` and
  ``SETN`` pins of every flop, and only data pins are timed. Recovery and
  removal are left to layout.
* There are no wires at this step, so every slack below is optimistic by the
  wire delay that placement and routing will add.

``syn/report.py`` reads each run's STA summary, its per-submodule worst
paths, OpenSTA's ``check_setup`` report, the flow's list of shrunk arrays
and its synthesis log, and the RTL commit, build, unit and synthesis style
that the target records for the run. It fails on any of these:

* a missing run, report or log, or an unparsed line in any of them
* a ``check_setup`` warning or a shrunk array
* a summary of another build or unit than the run's, or a clock period
  other than that of ``syn/emb.sdc``
* negative slack, or no constrained path
* runs on more than one RTL commit, or on RTL that differs from its commit

It prints the RTL commit and then one row per run with the build, unit,
commit, synthesis style, cells, macros, worst slack and worst path, and a
row per kept module or flattened instance. ``--mixed-commits`` accepts runs
on several commits for a partial look, and the output then begins with the
commits and the number of runs on each instead of a single commit. The
report is not part of CI, because one pass of ``make synth`` takes hours on
a shared machine.

Assembled design
~~~~~~~~~~~~~~~~

``make sta-top-<build>`` (``make sta-top`` for both builds) times
``emb_top`` as one design in OpenSTA, at 2,500 ps at the slow corner, with
the libraries of ``make synth`` and ``syn/emb.sdc`` as it is. It
synthesizes nothing. It links these netlists:

.. list-table::
   :header-rows: 1

   * - Netlist
     - Made by
   * - ``emb_csr``, ``emb_tdt`` and ``emb_cq`` (inside ``emb_ctl``),
       ``emb_crd_arb``, ``emb_idx``, ``emb_bxp``, ``emb_bwd``, ``emb_opt``,
       ``emb_out``
     - ``make synth-<build>/<unit>``
   * - the port slice, once per port
     - ``make synth-<build>/emb_slice``
   * - ``emb_top``, ``emb_ctl`` and ``emb_rst_sync`` (the glue)
     - ``make synth-<build>/emb_top``, the flow's Yosys step alone with the
       units above as black boxes (``SYNTH_BLACKBOXES``)

The ports of ``emb_top`` keep the budgets, driving cell and load of the
SDC. The ports of the units inside get no delay of their own, so a path
from one unit's flops through the next unit's logic is timed through the
gates of both.

``syn/top_prepare.py`` checks the runs and copies their netlists,
``syn/sta_top.tcl`` times the design, and ``syn/top_report.py`` prints the
result and decides pass or fail. The reports are in
``build/sta_top/<build>``.

Each netlist must come from the RTL being timed:

* ``rtl/`` must equal its last commit, which is the timed commit.
* A run made on another commit is accepted when none of its unit's files
  differs between the two commits. A unit's files are those of the modules
  in its hierarchy, found from the module names in each file's code, and
  every include file of the build. The glue's files are ``emb_top.v``,
  ``emb_ctl.v``, ``emb_rst_sync.v``, the include files and the top files of
  the units, whose port lists it reads.
* Every ``rtl/`` source named in a netlist's ``src`` attributes must be one
  of those files.
* A run on uncommitted RTL (``-dirty``) is refused.

The file lists (``rtl/emb_<build>.f``) are not part of the check, so a new
file in them does not make the runs of other units stale. ``syn/report.py``
still asks for one commit across the runs it reads, unless it is given
``--mixed-commits``.

The hierarchical unit netlists keep submodules (FIFOs, RAM wrappers,
multipliers) under the same names in several units, with different gates.
``syn/top_prepare.py`` therefore prefixes every module that a unit's
netlist defines with the unit's name (``emb_rc$emb_slice.u_rc`` in the
slice netlist becomes ``emb_slice__emb_rc$emb_slice.u_rc``, for example).
It gives the glue's black boxes the prefixed names and drops their
parameters, which OpenSTA cannot read. The link leaves no module undefined
(``link_design -no_black_boxes``).

The reports are:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``summary.txt``, ``worst_path.rpt``
     - cells, worst path with its launch unit, units passed and capture
       unit, TNS, number of failing endpoints
   * - ``endpoints.rpt``
     - the 500 worst endpoints
   * - ``failing.txt``, ``failing_paths.rpt``
     - every failing endpoint with its worst path, and the worst fifty in
       full
   * - ``boundaries.txt``, ``boundaries.rpt``
     - for every unit instance, the worst path through its input pins and
       the worst through its output pins (``clk`` and ``rst_n`` left out),
       and the slack of the last of the 500 endpoints of each search
   * - ``routes.txt``
     - the worst path of each route (launch unit, units passed, capture
       unit) among the paths that the boundary searches return, one per
       endpoint for its 500 worst endpoints
   * - ``pins.txt``
     - for every data pin of every unit instance, the worst slack through
       it, taken from the leaf loads and top ports on its far side
   * - ``through.txt``, ``through.rpt``
     - the worst path through each line of ``syn/top_paths.txt``, a name
       and one pin pattern per ``-through``, with its arrival, launch,
       units passed and capture unit, and whether it runs through a
       timing model
   * - ``check_setup.rpt``
     - OpenSTA's setup check

The worst path through each boundary is exact. ``routes.txt`` is a
sample, so a route that is missing from it is not shown to meet by it.
The target fails on a missing run, netlist, library or report, an
unparsed line, a run whose files changed, an undefined module, a
``check_setup`` warning, no constrained path or negative slack. A line of
``syn/top_paths.txt`` whose pattern matches no pin fails it too, and a line
with pins but no path through them is reported as such.

Limits of the method:

* There are no wires, as in the unit runs.
* Every slice of the large build uses the netlist of port 0
  (``PORT_INDEX`` 0). Slices 1 to 3 have no control read port and more row
  IDs in ``emb_rd``, so their own paths are not timed.
* OpenSTA holds the whole design, at about 7 KB per cell. The large build
  would need about 38 GB, so it is timed by the target below.

Interface logic and timing models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make sta-top-model-<build>`` times the same assembled design from the same
checked netlists in a fraction of the memory. Each unit is cut down or
replaced before OpenSTA links the design:

* Every unit not named in ``STA_TOP_MODELS`` is cut down to its interface
  logic by ``syn/top_ilm.py``. Yosys flattens the unit netlist, and the
  script keeps the forward cone of every port through the combinational
  arcs of the Liberty files to the endpoints, the backward cone of every
  output port and of every arc input of a cell in the forward cone back to
  the start points, and every load of a net in either cone. A path that
  touches a port of the unit keeps all its cells, loads and slews, so it is
  timed exactly as in the full design. The side inputs are needed because
  OpenSTA takes the worst slew over a gate's inputs, so a path into a gate
  of the forward cone sees the port's slew. A path that touches no port has
  the cells, loads and slews of the unit's own run, and the target runs
  ``syn/report.py`` on the unit runs, which must meet.
* The units named in ``STA_TOP_MODELS`` (the port slice by default) are
  replaced by extracted timing models. ``syn/top_etm.tcl`` writes each one
  with OpenSTA's ``write_timing_model`` from the unit netlist, against the
  clock alone and with every input at a slew of ``STA_TOP_MODEL_SLEW``
  (160 ps for the small build and 560 ps for the large one, whose
  broadcasts into four slices are slower). A
  model holds one delay or setup value per arc at that slew, with a table
  over the output load. Delays grow with the input slew, so the report
  fails when a model input sees a larger slew in the assembled design.
  Every path through a model pin must also keep a slack of
  ``STA_TOP_MARGIN``. Both values are in ``syn/top.mk``, and the results
  notes (Synthesis) give their basis.

``STA_TOP_EXACT`` names instances of a modelled unit that keep their
interface logic (``STA_TOP_EXACT='g_slice[0].u_slice'``), which times one
slice exactly beside the models of the others. With ``STA_TOP_MODELS``
empty the run holds interface logic alone and is exact.

Three kinds of pin are left out or tied:

* A reset port that reaches only set and clear pins is left out with its
  loads, because the SDC cuts every path to those pins. The script stops if
  the reset of a unit reaches a data pin.
* A checked input of a kept flop or macro that lies outside both cones is
  tied low, so that OpenSTA does not count it as an unconstrained endpoint.
* A model output without an arc is a constant in the unit netlist. The
  report accepts the top ports it drives as unconstrained endpoints, and
  lists them in ``model_constants.txt``.

The reports are those of ``make sta-top`` in ``build/sta_top_model/<build>``,
with ``abstracts.txt`` (cells of each unit before and after) and
``model_slews.txt``. ``make sta-top-compare-<build>`` reads ``pins.txt`` of
both targets on the same netlists. Without a model every pin must match the
full run within 0.1 ps, and with one no pin may have more slack than in the
full run by more than ``STA_TOP_MARGIN``.

Results
~~~~~~~

We ran ``make synth`` on the RTL of commit a2df840, which has the RAM
mapping, and later units on the commits named in the table. The machine was
shared with other jobs at a load of 11 to 35, and only part of the pass
finished in the time we had. The table lists every unit whose synthesis and
timing finished. Slack is the worst setup slack at the slow corner against
2,500 ps, and the path gives its start and end points.

The run folders of these commits were not kept, so the figures of this
section are those recorded when each run was made, and no report is left
to read them from. The runs whose folders are kept are those of 2bb9f56,
73530be and 0bdc70b (results notes, Synthesis).

.. list-table::
   :header-rows: 1

   * - Unit
     - Synthesis
     - Cells
     - Macros
     - Worst slack (ps)
     - Worst path
     - Result
   * - ``emb_cq`` (RTL of d6e08ae)
     - flat
     - 46,496
     - 12 x ``fakeregfile_32x46``, 5 x ``fakeregfile_128x64``
     - 245.9
     - ``rb_addr[8]`` to ``desc_rd_table[2]``
     - met
   * - ``emb_bxp`` (RTL of 1680acf)
     - flat
     - 54,924
     - 24 x ``fakeregfile_32x46``, 8 x ``fakeregfile_64x64``
     - 239.9
     - ``u_fetch.err_job`` to ``u_walk.wk_bag[31]``
     - met
   * - ``emb_tdt``
     - flat
     - 40,353
     - 2 x ``fakeregfile_128x64``
     - 983.2
     - ``rb_addr[1]`` to ``rb_err``
     - met
   * - ``emb_csr``
     - flat
     - 4,591
     - 2 x ``fakeregfile_64x64``
     - 1093.8
     - ``ext_ev_valid[2]`` to ``ext_ev_ready[8]``
     - met
   * - ``emb_crd_arb`` (RTL of 07dde8d)
     - flat
     - 528
     - none
     - 943.1
     - ``bwd_read_limit[7]`` to ``req_addr[0]``
     - met
   * - ``emb_rd``
     - flat
     - 59,284
     - 4 x ``fakeregfile_32x46``
     - 932.3
     - ``init_done`` to ``rd_tag_busy[11]``
     - met
   * - ``emb_rob``
     - flat
     - 99,093
     - 4 x ``fakeregfile_128x64``, 16 x ``fakeram7_64x256``
     - 978.3
     - ``alc_slot[0]`` to ``u_row_ram.g_macros.u_tiles.g_row[0].g_col[0].g_128x64.u_macro/wdata_in[4]``
     - met
   * - ``emb_idx`` (RTL of 956f203)
     - hierarchical
     - 126,800
     - 12 x ``fakeregfile_32x46``, 16 x ``fakeregfile_64x64``
     - 52.5
     - ``job_cut[1]`` to ``u_bag.ent_left[86]``
     - met
   * - ``emb_rc`` (RTL of 81f0586)
     - hierarchical
     - 179,139
     - 8 x ``fakeram7_256x256``
     - 216.9
     - ``c_line_q[4]`` to ``iss_mshr_valid``
     - met
   * - ``emb_out`` (RTL of 277fe06)
     - hierarchical
     - 192,525
     - 44 x ``fakeregfile_128x64``
     - 51.0
     - ``rd_ptr_q[5]`` to ``u_stream/fifo_mem[0][531]``
     - met
   * - ``emb_red`` (RTL of 6a8b01b)
     - hierarchical
     - 516,160
     - 16 x ``fakeregfile_128x64``
     - 130.5
     - ``u_in_fifo/fifo_rd_ptr`` to ``g_mul[0].u_mul/mul_lo_s1[33]``
     - met
   * - ``emb_opt`` (RTL of f0ec129)
     - hierarchical
     - 474,667
     - 2 x ``fakeregfile_64x64``, 128 x ``fakeregfile_128x64``, 13 x ``fakeregfile_32x46``
     - 289.1
     - ``hdr_row_q[14]`` to ``open_ptr_q[7]``
     - met
   * - ``emb_bwd`` (RTL of 34e1581)
     - hierarchical
     - 668,205
     - 160 x ``fakeregfile_128x64``
     - 37.8
     - ``u_comb/scale_s1[30]`` to ``u_comb/g_mul[0].u_mul/mul_exp_s1[8]``
     - met
   * - ``emb_slice`` (RTL of 6d6c6d9)
     - hierarchical
     - 1,041,014
     - 8 x ``fakeram7_256x256``, 16 x ``fakeram7_64x256``, 20 x ``fakeregfile_128x64``, 4 x ``fakeregfile_32x46``
     - -234.5
     - ``u_rc/c_line_q[2]`` to ``u_rob/u_track/g_row[99].done_q``
     - missed
   * - ``emb_slice`` (RTL of 6933cb8, registered boundaries)
     - hierarchical
     - 1,030,879
     - 8 x ``fakeram7_256x256``, 16 x ``fakeram7_64x256``, 20 x ``fakeregfile_128x64``, 4 x ``fakeregfile_32x46``
     - 104.5
     - ``u_red/u_fin/f1_scaled`` to ``u_red/u_fin/g_scale[16].u_scale/mul_hi_s1[35]``
     - met

Rows without a commit ran on a2df840.

* ``emb_deq`` was synthesized with the same flow settings on the RTL of ed427d1,
  before the RAM mapping was merged. It has no arrays, and its files are the
  same in a2df840. It gave 150,744 cells, no macros and 705.1 ps of slack
  (``dlv_fmt[0]`` to ``dlv_ready``), but its reports were not kept, so
  ``syn/report.py`` does not show it.
* The worst path of every flat unit starts at an input port, so these
  slacks are set by the 500 ps port budget rather than by paths between
  registers.
* ``emb_cq`` was first run on a2df840, where its completion queue was a
  flop FIFO over 4,096 bits that the flow refused. The queue now sits in
  ``emb_ram_1r1w``, and the row above is the run on 44ca467.
* On 81f0586 the worst path of ``emb_out`` ran from the output buffer's read
  pointer through one inverter that drives 44 loads (184 fF) unbuffered. On
  277fe06, with the per-tag bag numbers, the output buffer group has 349.0
  ps and the worst path ends in the stream FIFO (51.0 ps).
* On 277fe06 ``emb_bwd`` missed by 279.5 ps (657,100 cells). Its worst path
  ran from ``u_drain/dr_chunks[0]`` through the drain's address logic to the
  store read address, whose last gate drove the ``raddr_in`` pins of the 64
  macros of a store half (320 fF) across the kept hierarchy of the RAM
  wrapper, where ABC does not buffer, and took 2,068 ps of it. On 34e1581
  each store half is four banks of one macro row (``emb_bwd_store``), and
  every bank takes its enables and word addresses from registers of its own,
  loaded a cycle ahead, so each address register drives 16 macros. The
  drain's word count is registered at the start of a segment, and the
  gradient buffer and row information writes and the gradient read address
  also come from registers. The store groups ``g_half[0]`` and
  ``g_half[1]`` then have 1,552.9 ps, ending at a bank's read address
  register. OpenSTA on the same netlist and SDC, with ``report_checks``
  to the input pins of the 160 macros, gives 1,830.5 ps to the read and
  write addresses, where a bank's register drives its 16 macros through
  one inverter (531 ps into 80 fF), 1,847.1 ps to the write enables and
  2,281.9 ps to the write data. The read enables of the gradient buffer
  still come from the hazard logic (``is_op``) and have 1,536.8 ps, the
  least of any macro pin.
* The worst path of ``emb_bwd`` on 34e1581 runs in ``u_comb``, from the
  scale register to the first stage of the 32 multipliers (37.8 ps), and
  ``u_comb`` had the same slack on 277fe06. The other groups have ``u_cam``
  718.7 ps, ``u_drain`` 790.9 ps and ``u_grad`` 866.9 ps.
* The first run of ``emb_bwd`` stalled in technology mapping on the CAM's
  variable part-select write, and the second spent over 90 minutes in ABC on
  the CAM inside ``emb_bwd``. The CAM is now ``emb_bwd_cam``, eight banks of
  ``emb_bwd_cam_bank``. The run on 277fe06 took about two and a half hours
  at a machine load of 25 to 40, and the run on 34e1581 about 53 minutes at
  a load of 19 to 26.
* The port slice misses on a path between units: the row cache's lookup
  (``c_line_q`` through the MSHR match in ``u_rc``, 1,846 ps) drives
  ``emb_rd`` (1,948 ps) and the reorder buffer's row tracker (``done_q``
  and ``missing_q``) in the same cycle. Each unit met alone with 500 ps of
  port budget on each side. A register between the cache's decision and the
  tracker removes the path, at the cost of a rerun of the latency table.
  Inside the slice ``u_rc`` has 46.8 ps, ``u_rd`` 68.7 ps, ``u_red`` 59.8
  ps, ``u_deq`` 189.6 ps and ``u_fence`` 1,641.9 ps.
  The second attempt (570bdc6) sent every read decided in C through the
  issue queue of ``emb_rc``, so that no miss reached ``emb_rd`` in the
  cycle of its lookup. The slice then had 1,040,490 cells and missed by
  44.1 ps on a new path: from the read pointer of ``emb_rd``'s token FIFO
  through the row fence's compare (``u_fence``, 535 to 795 ps), the issue
  choice of ``emb_rd`` and its buffer tree (to 1,465 ps), into the MSHR
  match of ``u_mshr`` and its chain of OA21 gates, ending at ``c_qidx_q``
  of ``u_rc``. The change also lowered forward throughput on the large
  build (``tp_d16`` 0.541 to 0.481, ``tp_wsum_int64`` 0.891 to 0.853 in
  ``make throughput``), and ``rings`` and ``commit_swap_short`` failed on
  the small build, so it was taken back (fcaa27e), and the cause of the
  throughput loss was not found. The slice stays a miss after two
  attempts. The slice's boundaries were then registered as a whole (see
  Interfaces inside the port slice and the port slice section). Both paths
  end at a flop of the unit they leave in that RTL, whose slice runs follow
  below.
* ``emb_rc`` and ``emb_idx`` were timed on a flattened copy of their
  hierarchical netlists, with the same SDC and libraries.
* ``emb_idx`` missed on 81f0586 by 363.7 ps, because the stream buffer's
  bank read ran in the same cycle as the issue stage, which ends at about
  2,200 ps. On the large build each lane's read request is now registered
  and the banks are read a cycle later, in a new row stage R counted in
  the row credit. That left -257.3 ps through the per-job token counters,
  which added the s0 stage through a chain of increments and decrements.
  They now take a registered copy of it, and the third run met. The extra
  stage raised the large build's bag latency from 47 to 48 cycles. That
  run (7cc5320) gave 479,156 cells, of which about 355,000 were the stream
  buffer's 32 banks in flops. The banks are now 16 ``fakeregfile_64x64``
  macros, and the unit fell to 126,800 cells (4,576 in ``u_sbuf``). Its
  worst path is still the issue stage. The worst path from a bank macro's
  output (218 ps after the clock) through stage A ends at a partial product
  register with 622.8 ps of slack, from OpenSTA on the same netlist and
  SDC with ``report_checks -through`` the ``rdata_out`` pins of the macros.
* ``emb_crd_arb`` sits in ``emb_top`` and is synthesized as a unit of its
  own. Its worst path runs from the ``bwd_read_limit`` input through the
  grant and the address multiplexer to ``req_addr``, within the 1,500 ps
  that the port budget leaves, and its round-robin state has 1,440.4 ps.
* The worst path of ``emb_red`` runs from the input FIFO's read pointer
  through one AND2 gate that drives 280 loads unbuffered (455 ps) into the
  first stage of a weight multiplier. The finish word queue (7 x 528 bits)
  stays in flops, and no array was shrunk.

The small build's first runs, through ``make synth-small/<unit>``, gave
these results, the units on the RTL of fcaa27e and the port slice on the
registered slice RTL of 6933cb8 (before the registered RAM inputs of
``emb_red``). The README gives the table of the small build. All six meet:

* ``emb_crd_arb`` 943.1 ps, ``emb_csr`` 1,125.0 ps, ``emb_tdt`` 998.1 ps,
  ``emb_cq`` 607.4 ps and ``emb_bxp`` 359.9 ps, flat, each in under four
  minutes and 0.9 GB.
* The port slice, hierarchical, 611,600 cells, 212.6 ps, in 53 minutes and
  4.3 GB. Its worst path runs from the read pointer of the reorder buffer's
  delivery queue to a busy counter of ``emb_rd`` (``rel_*``). Its groups:
  ``u_rd`` 212.6 ps, ``u_rc`` 293.3 ps, ``u_red`` 471.1 ps, ``u_fence``
  579.4 ps, ``u_rob`` 601.0 ps and ``u_deq`` 1,325.9 ps. The paths into
  ``u_rc`` (``c_qidx_q``), ``u_fence`` (``fnc_stall``) and ``u_rob``
  (``done_q``) start at the ``bwd_read_limit`` input and pass the
  allocation decision of ``emb_rd``, which is the two-boundary path that the
  interface notes list.

The large port slice on the same registered slice RTL (6933cb8) meets
too: 1,030,879 cells, 104.5 ps, in 70 minutes and 7.1 GB. Its worst path
is in the finish scaling of ``emb_red`` (``u_fin/f1_scaled`` to a
multiplier's first stage). Its groups: ``u_red`` 104.5 ps, ``u_rd`` 263.7
ps, ``u_rc`` 359.3 ps, ``u_rob`` 555.7 ps, ``u_fence`` 633.7 ps and
``u_deq`` 800.8 ps. The row cache's worst path now runs from an MSHR state
flop into a tag RAM's read register, inside ``emb_rc``, and ``u_rd``'s from
the reorder buffer's delivery queue pointer into ``fnc_delivered``. Against
the release slice (-234.5 ps) and the second attempt (-44.1 ps) the
registered boundaries remove both misses.

What did not finish or was not run:

* The small build as a whole (``emb_top``) never finished as one run, and
  the unit and slice runs replace it. At the time the small ``emb_rd``,
  ``emb_rob``, ``emb_idx``, ``emb_deq``, ``emb_rc``, ``emb_out``,
  ``emb_red``, ``emb_opt`` and ``emb_bwd`` had not been run. All of them
  have runs on 2bb9f56 now (README table), and ``emb_rc`` and ``emb_out``
  on later RTL too.
* The ``emb_opt`` row above ran on the RTL before it was split into
  ``emb_opt_haz``, ``emb_opt_addr`` and ``emb_opt_wb``, a split that moves
  logic between modules without changing it.

Largest flop structures
~~~~~~~~~~~~~~~~~~~~~~~

``make flops`` elaborates each unit of the large build alone in Yosys, as
``make synth`` takes it, with ``EMB_MACROS`` defined and the macro models
read as black boxes::

  read_slang -D EMB_MACROS --blackboxed-module <each macro> -I rtl/include
      -I rtl/build/large --top <unit> <files of rtl/emb_large.f> <macro models>
  hierarchy -top <unit>; proc; opt -fast; memory -nomap; write_json

``dv/macros/flops.py`` then sums the width of every flop cell, grouped by
the register that it drives, and the bits of every behavioural array, with
generate indices folded into one group. Constant tables are left out,
because synthesis builds them from logic. The table lists the groups of
1,024 bits or more, except the pipeline registers of the FP32 multipliers
and adders, which are 1,024 to 1,152 bits per group of 32 lanes in
``emb_red``, ``emb_deq`` and ``emb_bwd``. The cells are those of the
synthesis runs of the time, and those of ``emb_cq``, ``emb_out`` and
``emb_bwd`` differ from the Results table above.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flop bits
     - Largest flop structures (bits)
   * - ``emb_cq``
     - 48,454
     - 6,676
     - none of 1,024 bits or more
   * - ``emb_idx``
     - 126,800
     - 15,921
     - ``u_row`` row queues, 4 x 976 (3,904), ``u_offs`` bag queue (1,120)
   * - ``emb_tdt``
     - 40,353
     - 6,979
     - ``tdt_vcount_q`` and ``tdt_bcount_q``, 256 x 5 each (1,280 each),
       ``u_epoch.old_leaf_q`` (1,105)
   * - ``emb_csr``
     - 4,591
     - 491
     - none of 1,024 bits or more
   * - ``emb_rd``
     - 59,284
     - 11,065
     - ``id_beat_q`` (2,304), ``id_row_q`` (2,048), ``u_fid_fifo`` (2,048),
       ``id_mshr_q`` (1,536)
   * - ``emb_rc``
     - 179,139
     - 20,923
     - ``g_tag`` ways, 8 x 1,120 (8,960), MSHR ``line_q``, 64 x 40 (2,560),
       ``ls_table_q`` (1,536), ``mp_entry_q`` (1,536), ``ls_valid_q`` (1,024)
   * - ``emb_rob``
     - 99,093
     - 11,653
     - ``buf_data_q`` of the store banks, 8 x 512 (4,096), ``u_out_fifo``
       (2,512), ``missing_q``, 256 x 8 (2,048)
   * - ``emb_deq``
     - 150,744
     - 11,226
     - ``chk_data`` and ``out_skid_data_q`` (1,024 each)
   * - ``emb_red``
     - 516,160
     - 27,667
     - ``u_fin.u_word_queue`` (3,696), ``u_in_fifo`` (2,256),
       ``red_maxv_s2``, ``red_maxv_s3`` and ``red_res_s4`` (1,024 each)
   * - ``emb_out``
     - 190,514
     - 33,330
     - ``u_w_fifo`` and ``u_opt_w_fifo``, 4 x 2,308 each (9,232 each),
       ``u_tracker``, 4 x 1,184 (4,736), ``u_stream`` (2,352),
       ``u_opt_tracker``, 4 x 448 (1,792), ``u_opt_aw_fifo``, 4 x 284 (1,136)
   * - ``emb_bxp``
     - 46,599
     - 9,153
     - ``bq_mem`` (1,040)
   * - ``emb_bwd``
     - not finished
     - 43,187
     - the row CAM, ``g_cam`` 512 x 32 (16,384), ``u_drain.u_chunk_fifo``
       (4,096)
   * - ``emb_opt``
     - 474,667
     - 49,888
     - ``u_log_fields`` and ``u_steps`` (4,096 each), ``u_requests``, 4 x 960
       (3,840), ``ent_key_q`` (2,432), ``end_q``, 4 x 576 (2,304),
       ``dl_data_q``, ``ent_state_value_q`` and ``u_sumsq`` (2,048 each),
       ``u_slots`` (1,616), ``u_order``, 4 x 384 (1,536)

In every synthesized unit the flop bits are under a fifth of the cells.
The only flop structure over 4,096 bits is the row CAM
of ``emb_bwd`` (``g_cam``, 512 entries of 32 bits). Every entry is compared
with the incoming row in every cycle, which a register-file macro with one
read port cannot do, so it stays in flops. Each entry decodes its own write
enable. A variable part-select write of the whole CAM, as first written,
made synthesis build a 16,384-bit shifter, and its run stopped in technology
mapping after an hour. Every array of ``emb_out``,
``emb_rc`` and ``emb_rob`` above is 4,096 bits or less per instance.

Layout
------

``make pnr`` takes units of the large build through the OpenROAD flow
scripts on ASAP7, from synthesis through detailed routing and the flow's
final report, which extracts the routed parasitics. The large build is far
past what routes on a 24 GB machine (about 60,000 cells at most), so each
unit is laid out alone as the top of its own netlist, from one flow config
and one SDC. The units are ``emb_csr``, ``emb_tdt``, ``emb_cq``, ``emb_bxp``
and ``emb_rd``, laid out one at a time in that order, because one layout of
60,000 cells needs about 18 GB. ``make pnr-<unit>`` lays out one unit and
``make pnr-report`` prints the table again. Each run works in
``build/pnr/<unit>`` from a clean folder and records the commit of ``rtl``
and ``syn``, marked ``-dirty`` if either has local changes.

Flow settings:

* The synthesis settings of ``syn/config.mk`` (Synthesis and timing, above),
  which also give the macros in ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``,
  the corners (``CORNERS = WC BC``, each with the macro libraries),
  ``MACRO_PLACE_HALO = 2 2`` and ``GDS_ALLOW_EMPTY = fake.*``, because the
  fakeram and fakeregfile macros have no GDS.
* ``syn/pnr_config.mk`` adds the layout settings. The core is sized for 40%
  utilization of the synthesized area, macros included, with an aspect
  ratio of 1 and a 2 um margin, so one setting serves every unit. Global
  placement aims at its lowest feasible density plus a fifth of the rest
  (``PLACE_DENSITY_LB_ADDON = 0.20``), which leaves room for the buffers of
  timing repair and for routing. OpenROAD runs with three threads.
* The flow's timing repair after clock tree synthesis is moved into
  ``syn/pnr_cts.tcl`` (``SKIP_CTS_REPAIR_TIMING = 1`` and ``POST_CTS_TCL``),
  which first moves the port delays onto the built tree (Constraints,
  below) and then runs the same repair and detailed placement.
* Everything else is the flow's default: automatic macro placement, the
  platform's power grid with its macro grids, clock tree synthesis, timing
  repair at both corners at every other step up to global routing, and up to
  64 detailed routing iterations.

Constraints (``syn/pnr.sdc``):

* ``clk`` has a period of 2,500 ps and is propagated from clock tree
  synthesis on.
* The port budget is that of synthesis. Every input other than ``clk`` has
  an input delay of 500 ps (maximum) and 50 ps (minimum), driven by a
  ``BUFx2`` cell, and every output has an output delay of 500 ps (maximum)
  and 50 ps (minimum) into 3.9 fF.
* Up to clock tree synthesis the port delays are given against ``clk_io``,
  a virtual clock with the period of ``clk`` and no latency. Once the tree
  is built, ``syn/pnr_latency.tcl`` moves them onto ``clk`` at a reference
  pin, the clock pin of the unit's own flop (or macro) that sees the clock
  latest at WC. In ``emb_top`` the flop on the far side of a port hangs on
  the same clock tree, so the budget is counted from the clock at the flops
  on both sides. The arrival at a reference pin is taken at the corner
  being timed, so each corner sees its own tree.
* Each port delay is widened by the largest gap, over both corners, between
  the reference pin and the earliest or the latest clock pin of that
  corner. An input is then launched no earlier than the latest flop of the
  corner for setup and no later than the earliest for hold, and an output
  is captured at the earliest flop for setup and the latest for hold. The
  gaps are taken from the min arrivals for hold and the max arrivals for
  setup, because OpenSTA times hold on the one and setup on the other.
* The reset is timed like every other input. The synthesis SDC cuts the
  paths from ``rst_n`` and to the asynchronous pins, because the reset net
  is not buffered before placement. The flow buffers it in layout, and a
  unit's ``rst_n`` comes from the reset synchronizer of ``emb_top``, so the
  recovery and removal checks of every flop are met against the port budget.

The port clock and the timed reset are the differences from the synthesis
SDC, and they are why layout has its own SDC. The port clock was added after
the first run of ``emb_csr``. With the ports on ``clk`` itself, every input
launched at an ideal edge while its capturing flop saw the clock 100 to 200
ps later through the tree, so 476 end points failed hold after clock tree
synthesis (worst -123 ps, the removal check from ``rst_n``), and the run
stopped when the hold repair reached the resizer's buffer limit after 1,479
buffers. The same inputs had been credited that latency in their setup
checks, and the outputs charged it.

The reference pin replaced a first form of the port clock, in which
``clk_io`` kept the port delays and took a source latency of the earliest
clock arrival at the unit's flops over both corners (minimum) and the
latest (maximum). OpenSTA reads a minimum source latency as the early
arrival and a maximum as the late one, and a latency holds at every corner,
so a hold check at WC launched an input at the early arrival of BC and an
output was captured for hold at BC at the late arrival of WC. On
``emb_tdt`` these were 173 ps apart, and the timing repair after clock tree
synthesis inserted 897 hold buffers on port paths. ``set_clock_latency``
has no corner option here. OpenSTA can give each corner its own SDC as a
mode of its own, but the flow reads one SDC per step into a single mode, so
we did not take that road. ``set_input_delay`` and ``set_output_delay``
have ``-reference_pin``, and only one reference pin is kept per port and
clock edge, hence the one pin and the widened delays. What remains of the
pessimism is the difference between the corners' gaps, a few picoseconds
on ``emb_csr``.

``syn/pnr_sta.tcl`` loads each routed design with its extracted parasitics in
the flow's environment, sets the port delays again from the routed clock
tree, and writes a summary: the earliest and latest clock arrival of each
corner, the worst setup and hold slack
and the total negative slack at each corner apart (the flow's own reports
give the worst over both corners), the core area, the utilization (cell and
macro area over the core area, with fill and decap cells left out), each
macro with how many of it are placed, and the number of signal nets with
two or more pins and no routed wire. ``syn/pnr_report.py`` reads that
summary and the detailed router's DRC report, whose count must agree with
the router's last count in its log. It fails on a missing report, an
unparsed line, negative setup or hold slack at either corner, a corner
without a constrained path, an unplaced macro, an unrouted net or any DRC
violation, and prints the table. A net with a wire is counted as routed
without a check that the wire joins every pin, which is left to the
router's own checks. It is not part of CI, because about 30,000 cells take an
hour to route, so one pass of ``make pnr`` takes hours.

Results
~~~~~~~

We laid out ``emb_csr`` on the RTL of commit c6a3930, and then started
``emb_tdt`` on b54b198, whose RTL differs from c6a3930 only in ``emb_rc``.
Both ran with the first form of the port clock. ``emb_tdt`` was started
again with the reference pin on eb9c840, whose RTL is that of c6a3930,
beside ``emb_cq`` on the same RTL with the first form. Each run had a flow
slot of its own with three threads, on a machine shared with simulations
and syntheses at a load of 15 to 27. The run folders of these layouts were
not kept, so the figures below are those recorded when each run was made.

.. list-table::
   :header-rows: 1

   * - Unit
     - RTL
     - Cells
     - Macros
     - Setup WNS / TNS, WC (ps)
     - Hold WNS, BC (ps)
     - Setup WNS, BC (ps)
     - Hold WNS, WC (ps)
     - Core area (um²)
     - Utilization
     - DRC
   * - ``emb_csr``
     - c6a3930
     - 6,885
     - 2 x fakeregfile_64x64, both placed
     - 860.7 / 0.0
     - 12.2
     - 1,168.6
     - 5.5
     - 2,617.8
     - 46.2%
     - 0

``syn/pnr_report.py`` passes ``emb_csr``. These figures predate the
reference pin. ``syn/pnr_sta.tcl`` run with the reference pin on a copy of
the routed design (through the flow's ``run`` target, as ``make
pnr-sta-emb_csr`` does) gives 918.5 ps of setup at WC and 1,226.4 ps at BC,
and 12.2 ps of hold at BC and 63.3 ps at WC. The port clock then spans
134.4 to 158.1 ps at WC and 76.5 to 91.6 ps at BC, the reference pin is
``int_status_q[4]``, and the hold delays of the ports shrink by 11.6 ps
(inputs) and 12.1 ps (outputs). The layout was not redone with the
reference pin. The count of unrouted nets was
added to the summary after this run, and ``make pnr-sta-emb_csr`` on a copy
of the routed design wrote the summary again with 0 unrouted nets of 8,525
and the same figures. The same count on the design after global routing,
before the detailed router has drawn any wire, gives all 8,525 unrouted.
What the run showed:

* The flow's own synthesis gave 4,759 cells. Layout added 630 tie cells,
  1,537 input and 129 output buffers, 285 buffers to repair slew and
  capacitance during placement, the clock tree and 1 hold buffer, and it
  removed 456 buffers of synthesis.
* Every flop maps to ``DFFASRHQNx1``, which has both a set and a reset
  pin, and the flow ties the unused one high with a tie cell of its own.
  Of the 622 ``TIEHIx1`` cells of ``emb_csr``, 480 drive set pins, 12 drive
  reset pins, and the other 130 drive the read enable and write mask pins
  of the two macros. A unit therefore carries about one tie cell per flop.
* Setup is far from critical. The worst setup path at both corners runs
  from the input ``ext_ev_valid[6]`` straight to the output
  ``ext_ev_ready[6]``, so it carries both port budgets.
* Hold is the tight side. At BC the worst path runs from the error log's
  ``acc_tag`` flop to the write data of a log macro (12.2 ps), and at WC
  from the input ``int_fetch[0]`` to ``int_status_q[8]`` (5.5 ps). The
  routed tree gives the port clock 76.5 ps early and 158.1 ps late, so an
  input path is checked for hold against 81.6 ps of clock spread taken
  from two corners at once. Timing repair after clock tree synthesis found
  7 hold violations and inserted 1 buffer, and none was left after global
  routing.
* Detailed routing took 54 of the flow's 64 minutes. The router
  averaged 1.3 of its three threads on the loaded machine. Its first
  iteration left 2,126 violations, mostly end-of-line keep-out and spacing
  on M2 and M3, the fourth left 8, and the last none.
* The flow's final report lists no slew, capacitance or fanout violator,
  and the router's antenna check found no violation. ``syn/pnr_report.py``
  does not read these, and we read them in the flow's reports.
* The flow writes its report after clock tree synthesis
  (``4_cts_final.rpt``) before ``syn/pnr_cts.tcl`` runs, so that report
  times the ports before they move onto the built tree and before the hold
  repair. The slack after clock tree synthesis is read in the repair's own
  lines of ``4_1_cts.log``.

The first attempt at ``emb_tdt`` (RTL of b54b198) was stopped 65 minutes
after it started, in the timing repair after global routing, so it has no
routing, DRC or slack result. What its steps showed:

* The flow's synthesis gave 40,469 cells with 2 ``fakeregfile_128x64``
  macros and 6,979 flops, and the floorplan added 7,098 ``TIEHIx1``
  cells. Cells and macros took 44% of the core after clock tree synthesis.
* The port clock took 198.9 ps early and 371.8 ps late from the tree after
  clock tree synthesis, a spread of 173 ps against 86 ps in ``emb_csr``.
  The repair then found 685 end points failing hold and inserted 897 hold
  buffers (0.9% of the area). After global routing the repair found 762
  end points failing hold again (worst -45.5 ps, total -22.4 ns), and it
  was inserting buffers when the run was stopped. The end points that the
  repair logs name are port paths, inputs captured by flops (such as
  ``wr_data_q``) and outputs (such as ``ring_weight`` and ``class_mask``).
* Global routing left no overflow on 49,142 nets, with 268,689 um of wire.

The second attempt at ``emb_tdt`` (RTL of eb9c840, the same ``emb_tdt``
RTL and the same 40,469 cells) ran with the reference pin. We stopped it
1 h 45 min after the start, in the first iteration of detailed routing, 10%
of the way through, to free the machine, so it has no routing, DRC or slack
result either. What its steps showed:

* After clock tree synthesis the tree reached the flops between 300.6 and
  371.8 ps at WC and between 198.9 and 254.9 ps at BC. The earliest pin is
  the clock of a ``fakeregfile_128x64`` macro at both corners, and the
  latest pin differs between the corners, so the gaps widened the port
  delays to 500.1 and 2.6 ps for inputs and 571.2 and 26.2 ps for outputs
  (maximum and minimum).
* The repair after clock tree synthesis found no setup and no hold
  violation and inserted no buffer, against 685 end points and 897 hold
  buffers in the first attempt. After global routing it again found none,
  and the repair of slew and capacitance inserted 1 buffer.
* Global routing left no overflow on 48,245 nets, with 267,292 um of wire.
  Its pin access took 26 of the step's 33 minutes.

A third run of ``emb_tdt`` (``make pnr-emb_tdt`` on 02051f8, whose
``emb_tdt`` RTL is that of eb9c840) repeated the second up to global
routing, with the same result: no setup or hold violation after clock tree
synthesis, no overflow on 48,245 nets and 267,292 um of wire, in 29 minutes
on a machine that was idle at first. Detailed routing then ran for 64
minutes and was killed by the kernel for lack of memory in its first
optimization iteration, half done with 7,795 violations left, when the
router held 15.0 GB while other simulation and synthesis runs shared the
machine. ``emb_tdt`` therefore needs more than 15 GB to route, and a
fourth attempt must have the machine nearly to itself.

``emb_cq`` (RTL of eb9c840) was started with the first form of the port
clock, before the reference pin was written. Global routing failed with
congestion 1 h 37 min after the start, so it has no routing, DRC or slack
result. What its steps showed:

* The flow's synthesis gave 46,496 cells with 5 ``fakeregfile_128x64`` and
  12 ``fakeregfile_32x46`` macros.
* The port clock took 252.0 ps early and 450.3 ps late, a spread of 198 ps.
  The repair after clock tree synthesis found 6 end points failing setup,
  which it repaired, and 2,940 failing hold (worst -133.2 ps, at the write
  data of a ``fakeregfile_32x46`` macro in ``u_fetch``). The end points
  that its log names include output ports (such as ``cq_cancel_abort`` and
  ``bdsp_cmd``), but we did not count how many of the 2,940 are port
  paths. It inserted 9,241 hold buffers (7.2% more area), and the unit grew
  from 55,090 to 64,334 cells, above the 60,000 that route in 24 GB.
* Global routing of 66,408 nets, with 469,616 um of wire, left a total
  overflow of 56, spread over M2 to M7, after its 30 extra iterations and
  stopped with the flow's congestion error. Pin access took 30 of the step's 52 minutes.

The core of ``emb_cq`` was sized for its synthesized area, so the hold
buffers took up room that placement had left for routing. We did not try the
unit without them, so it is our reading, not a measurement, that they caused
the congestion. The second attempt at ``emb_cq``, on the release RTL with a
30% core, is in the results notes (Layout). ``emb_rd`` (59,284 cells
synthesized, RTL of eb9c840) was started with the reference pin when the
slot of ``emb_cq`` freed up, and it was stopped with ``emb_tdt``, 19 minutes
after its start, in the flow's synthesis. ``emb_bxp`` (54,924) has not been
laid out.

Gate-level simulation
---------------------

``make gls`` simulates the netlists that ``make synth`` leaves in its run
folders (``results/asap7/<unit>/base/1_2_yosys.v``) in two ways. Each
netlist is released from reset in Icarus with every flop starting at X, and
the small build's top, with its units replaced by their netlists, runs one
test of the Verilator testbench. The target is not part of CI, because the
port slice alone takes several minutes in Icarus and more than half an hour
to build in Verilator (Results, below).

The cells are simulated with the ASAP7 platform's own Verilog models, read
in place from ``$(FLOW_HOME)/platforms/asap7/verilog/stdcell`` (the RVT
files of the AO, OA, SIMPLE, INVBUF and SEQ libraries). The RAM macros use
the project's behavioural models in ``dv/macros``. Icarus and Verilator both
ignore the specify blocks, so every cell has zero delay and the runs check
function and reset, not timing.

The variables are:

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Use
   * - ``GLS_SYNTH_DIR``
     - ``build/synth``
     - root of the run folders, ``<build>/<unit>`` below it
   * - ``GLS_BUILD``
     - ``small``
     - build whose runs ``gls-reset`` checks
   * - ``GLS_RUNS``
     - every unit and the slice of ``GLS_BUILD``
     - run folders that ``gls-reset`` checks
   * - ``GLS_TOP_UNITS``
     - every unit that ``emb_top`` or ``emb_ctl`` instantiates
     - units taken from their netlists in ``gls-top``
   * - ``GLS_TOP_TEST``
     - ``latency``
     - the test of ``dv/tests/tests.list`` that ``gls-top`` runs
   * - ``GLS_TOP_NAME``
     - ``small-gls``
     - build folder of ``gls-top`` under ``build``, and its file list
       under ``build/gls``, so that two unit sets can be built at once
   * - ``GLS_MEMORY``
     - 10,000,000
     - ``ulimit -v`` in kB for every simulator and compiler process

Reset from X
~~~~~~~~~~~~

``make gls-reset`` writes a testbench for each netlist from its port list
(``dv/gls/gls.py``), compiles it with ``iverilog`` and runs it with ``vvp``,
in ``build/gls/reset/<build>/<unit>``. The testbench holds ``rst_n`` low for
16 clock cycles at 400 MHz with every other input at 0, releases it between
clock edges and runs 1,324 more cycles with the inputs unchanged. A unit
with an ``init_done`` input sees it rise 1,024 cycles after the release, as
``emb_csr`` raises it. The outputs are checked on every falling edge from
the last cycle of reset on.

The outputs fall into two groups, which the run lists in its
``outputs.txt``:

* A payload output is one that shares its name up to ``valid`` with a
  ``valid`` output (``ev_code`` and ``ev_fault`` belong to ``ev_valid``,
  ``m_axi_awaddr`` to ``m_axi_awvalid``). It may be X while its valid is low.
  Where the valid has one bit per port, each port's share is checked
  against its own bit.
* Every other output is a control output and must be 0 or 1 at every check.
  This includes every ``valid`` and ``ready``, the interrupt, the busy and
  credit vectors, and outputs without a valid such as ``s_apb_prdata``.

A run fails on any X or Z on a control output, on X or Z on a payload
output while its valid is high, on a missing netlist or model file, on an
``iverilog`` error, or on a ``vvp`` run that does not print exactly one
verdict. Icarus 13 is needed. Version 12 leaves the delayed signals of the
flop models' timing checks undriven and warns that they ``will not be
driven``, and a run that logs that warning fails. Icarus prints ``sorry:
ifnone with an edge-sensitive path is not supported`` for the asynchronous
flop, which concerns only its specify block.

Top-level test
~~~~~~~~~~~~~~

``make gls-top`` builds the small build's ``emb_top`` with every unit of
``GLS_TOP_UNITS`` taken from its netlist and runs ``GLS_TOP_TEST`` on it
with ``dv/run_tests.py``, in ``build/small-gls``. A unit below the slice
(``emb_rd``, ``emb_rc``, ``emb_rob``) can be named too, and the slice RTL
then wires its netlist to the other units of the slice. ``emb_top``, ``emb_ctl``
and ``emb_rst_sync`` are never synthesized alone and stay RTL, as does every
unit left out of ``GLS_TOP_UNITS``. The port slice is taken whole, so its
read engine, row cache, reorder buffer, dequantizer, reducer and fence are
gate level with it.

Module names are unique only within one netlist, so ``gls.py`` prefixes
every module of a netlist except its top with the unit's name and turns
escaped names into plain identifiers
(``emb_slice__emb_fifo_emb_slice_u_rd_u_fid_fifo``) before the netlists are
read together. A netlist holds only the parameter values it
was synthesized with, so the RTL module's parameters are declared on the
netlist's top with their defaults, and a run stops at time 0 if an instance
sets another value. The small build has one port, and its slice takes the
default ``PORT_INDEX``.

The build leaves out the bound checkers of ``dv/sva`` and the monitor of
``emb_tb`` that counts read sources inside the slices (``--no-sva`` and
``--no-monitor``), because both read signals that do not exist in a
netlist. The test's own checks against the C model are unchanged.

Verilator's inlining takes time that grows with the square of the
instances of one module. Translated alone with ``--stats`` on the shared
machine, the small ``emb_cq`` netlist (100,040 cells) spent 394 s of 659 s
in that stage and the ``emb_tdt`` netlist (42,174 cells) 49 s of 196 s.
``gls.py`` therefore gives every block of 1,000 instances of a cell its own
copy of the cell's model, renamed (``DFFHQNx1_ASAP7_75t_R__copy3``) and
otherwise unchanged, in ``cell_copies.v`` beside the file list. With the
copies, the ``emb_tdt`` netlist spent 2 s of 68 s in inlining (in a trial
with 16 copies of every cell).

The file list defines ``EMB_NETLIST_<UNIT>`` for every unit taken from its
netlist (``EMB_NETLIST_IDX`` for ``emb_idx``). A test that reads signals
inside a unit must fail under that define, because the netlist does not
keep them. Only ``cov_offs_cut`` does so today, for ``emb_idx``.

Results
~~~~~~~

The reset runs below were made with ``make gls-reset`` and ``GLS_RUNS``
naming one or more finished runs, on a machine shared with synthesis, layout
and simulation. Every run was on the netlists of the release RTL b4c279c, as
``make synth`` recorded it. The times are the compile in ``iverilog`` and the
run in ``vvp`` of one netlist.

.. list-table::
   :header-rows: 1

   * - Build
     - Runs
     - Outcome
     - Time (s)
   * - small
     - ``emb_crd_arb``, ``emb_csr``, ``emb_tdt``, ``emb_cq``, ``emb_rd``,
       ``emb_bxp``, ``emb_rob``, ``emb_idx``, ``emb_deq``, ``emb_rc``,
       ``emb_out``
     - pass
     - not recorded
   * - small
     - ``emb_red``
     - pass
     - 29 and 113
   * - small
     - ``emb_slice``
     - pass
     - 57 and 439
   * - small
     - ``emb_bwd``, ``emb_opt``
     - not run, see below
     - none
   * - large
     - ``emb_crd_arb``, ``emb_csr``, ``emb_tdt``, ``emb_cq``, ``emb_rd``,
       ``emb_bxp``, ``emb_rob``, ``emb_idx``, ``emb_deq``, ``emb_rc``,
       ``emb_out``
     - pass
     - at most 13 and 113 each
   * - large
     - ``emb_bwd``
     - pass
     - 98 and 294
   * - large
     - ``emb_red``
     - pass
     - 39 and 113
   * - large
     - ``emb_opt``
     - fail, 8 outputs X
     - 61 and 204
   * - large
     - ``emb_slice``
     - not run, see below
     - none

The large ``emb_opt`` fails on ``opt_aw_addr``, ``opt_aw_beats_a``,
``opt_aw_beats_b``, ``opt_aw_entry``, ``opt_aw_final``, ``opt_w_data``,
``opt_w_strb`` and ``opt_w_last``, which are X from the last cycle of reset
on. These outputs are qualified by ``opt_aw_push`` and ``opt_w_push``, not
by a ``valid``, so the testbench checks them as control outputs. Both push
outputs stayed known. We have not rerun the netlist with the push outputs
taken as valids, so the failure stands.

The small ``emb_bwd`` (375,586 cells) finished synthesis during this work,
and its reset run waited for memory that the machine did not have. The
small ``emb_opt`` was still being synthesized. The large port slice
(1,028,109 cells) was not run, because the small slice of 611,442 cells
already takes several GB in ``ivl`` and the shared machine had too little
memory. The small slice passed on 6933cb8 as well (67 s and 322 s, with
6.4 GB resident in ``ivl``), as did ``emb_crd_arb``, ``emb_csr``,
``emb_tdt``, ``emb_cq`` and ``emb_bxp`` on fcaa27e.

We checked that the test can fail. With ``rst_n`` held high from time 0,
the ``emb_crd_arb`` netlist of b4c279c shows ``req_valid`` as X in the first
cycle, and the ``emb_rd`` netlist of b4c279c shows ``m_axi_arvalid``,
``alc_valid``, ``lkp_valid`` and other control outputs as X, and both runs
fail.

The whole small top has not been simulated at gate level. The small
``emb_opt`` and ``emb_bwd`` had no netlist when the builds below were made,
and the slice netlist was too large for the build (below). Two unit sets
were built and run, both with the commands of ``make gls-top``.

The first is the small top with ``emb_crd_arb``, ``emb_csr``, ``emb_tdt``
and ``emb_cq`` from their netlists of b4c279c and ``emb_bxp`` from its
netlist of fcaa27e, whose RTL did not change up to b4c279c. The slice,
``emb_idx``, ``emb_out``, ``emb_bwd`` and ``emb_opt`` were RTL. It was built
before the cell copies, and the table gives its tests.

.. list-table::
   :header-rows: 1

   * - Test
     - Outcome
     - Run time (s)
   * - ``latency``
     - pass, 58 cycles, as on the RTL
     - 50
   * - ``regs``
     - pass
     - 39
   * - ``smoke``
     - pass
     - 55
   * - ``commit``
     - pass
     - 1,015
   * - ``bwd_sgd_formats``
     - fail, no verdict before the 1,800 s wall-clock limit of
       ``dv/run_tests.py``
     - 1,800

Verilator took 1,178 s and 5.3 GB to translate this build (195,006
cells in netlists) and the C++ compiler 777 s with four jobs, with every
process capped at 10,000,000 kB of virtual memory.

The ``bwd_sgd_formats`` run was stopped by the wall-clock limit, not by a
check, so it has no outcome on the netlists. We did not measure its run time
on the RTL of this build.

The same build with the port slice netlist of 6933cb8 (611,564 cells) in
place of the slice RTL was started under the same cap and stopped by hand
after 1,905 s, with Verilator still translating. It had reached 8.2 GB
resident within 4 minutes and stayed there, and it had used 16 minutes of
processor time against 17 for the whole translation of the build without
the slice. No gate-level build with the slice netlist has been completed,
so the port slice has not run a top-level test at gate level.

The second is the small top with ``emb_crd_arb``, ``emb_csr``,
``emb_bxp``, ``emb_idx`` and ``emb_out`` from their netlists of b4c279c
(194,499 cells), with the cell copies. ``emb_tdt``, ``emb_cq``, the slice,
``emb_bwd`` and ``emb_opt`` were RTL. Verilator translated it in 584 s with
at most 5.9 GB resident. The C++ compile with four jobs was stopped when
the machine fell under 3 GB of free memory during a layout run, and it was
finished by hand in the same folder with two jobs in 4 minutes. Only
``regs`` passes on it.

.. list-table::
   :header-rows: 1

   * - Test
     - Outcome
     - Run time (s)
   * - ``regs``
     - pass
     - 8
   * - ``smoke``
     - fail, the first job still pending after 50,000 cycles
     - 623
   * - ``latency``
     - fail, the first job still pending after 20,000 cycles
     - 1,042
   * - ``bwd_dispatch_checks``
     - fail, the thirteen rejected commands complete with their statuses,
       the valid backward job after them does not complete, and the final
       table differs from the model
     - 358
   * - ``commit``
     - fail, the command index of ring 3 stayed at 0 and a pending commit
       was never applied, then the 1,800 s wall-clock limit of
       ``dv/run_tests.py``
     - 1,800

No job that moves rows completes in this build, while commands rejected at
dispatch complete with the right status and the register tests pass. We
have not found the cause. We then took each of the two larger units alone
from its netlist, with the cell copies and the other units in RTL (``make
gls-top GLS_TOP_UNITS=<unit> GLS_TOP_TEST=smoke``). With ``emb_out`` alone
``smoke`` passes, and with ``emb_idx`` alone it fails as before, the job
still pending after 50,000 cycles. The fault is therefore in the ``emb_idx``
netlist, in the RAM macro models it uses (8 ``fakeregfile_128x64`` and 6
``fakeregfile_32x46``) or in how Verilator runs it, and we have not narrowed
it further. ``emb_idx`` leaves reset from X in Icarus with every control
output known. These tests pass in ``make test`` on the RTL.

Two larger sets were stopped. With ``emb_tdt`` and ``emb_cq`` added to the
second set in place of ``emb_out`` (269,271 cells), Verilator was stopped
by hand after 25 minutes without the copies, still translating at 7.2 GB,
and with the copies it passed 8 GB after 120 s and was stopped. A set with
``emb_out`` added as well (336,627 cells) had been stopped at 8.8 GB before
the copies, and with the copies it was stopped by hand at 3.7 GB, because
the smaller set had already passed 8 GB. We stopped every build at 8 GB
resident or 30 minutes of translation, to share the machine with synthesis
and layout.

We have not tried the slice split into ``emb_rd``, ``emb_rc`` and
``emb_rob`` netlists with the slice RTL between them, because the machine
had under 5 GB of free memory while these runs were made.

Known limits
------------

These are the known limits of the design as built. The throughput figures
come from ``make throughput``.

* With dimension 128 the reorder buffers set the forward throughput, now
  that ``emb_idx`` keeps up. In the ``make throughput`` runs on the large
  build (seed 1), every slice's buffer held on average 509 to 511 of its 512
  beats, and a beat stayed 525 to 580 cycles from allocation to delivery
  without R stalls and 705 to 755 cycles with 20% R stalls. These per-slice
  figures came from a monitor bound to ``emb_rob`` for those runs only, and
  no make target reports them. Those runs were made on earlier RTL and gave
  0.942 and 0.873 of the port rate against 0.85, where the RTL of 39d6c5b
  gives 0.932 and 0.876. Slice 0 also carries the control reads, so it
  delivers less than the others (0.72 against 0.90 beats per cycle in the
  weighted INT64 run of the same monitored set, which reached 0.856 then and
  reaches 0.891 on 39d6c5b).
* The 20,000-cycle figure of one seed moves by several hundredths with the
  seed, and by as much with small changes elsewhere in the design, while
  its mean over a longer window hardly moves. We judge a
  change of the design on ``tp_d128_long`` in ``make throughput`` (four
  seeds over 100,000 cycles), whose seeds agree far more closely.
* Dimension 16 stops at 0.541 (large, RTL of 39d6c5b) of the port rate,
  because the two issue lanes of ``emb_idx`` send at most two one-beat rows
  per cycle against 3.2 beats per cycle that four ports with 20% R stalls
  can return. The slices' buffers were a third full in the monitored run on
  earlier RTL.
* Dimension 64 reaches 0.838 (large, RTL of 39d6c5b). In the monitored run
  on earlier RTL it reached 0.781 with the buffers about 80% full, so
  neither the reorder buffers nor the lanes are the limit there. We have not
  measured which is (the eight bag slots per slice are the likely one, see
  next item).
* Each slice has eight bag slots, and a slot stays busy until its bag's last
  word has left ``emb_red``, about 550 cycles after its first token at 150 to
  400 cycles of memory latency. Bags of more than 512 elements hold two
  slots each, so a slice keeps at most four of them open, and a slice whose
  slots all hold bags that are finishing takes no new bag.
* ``emb_idx`` takes at most three jobs ahead of the bag walker, and each
  ring prefetches four commands. With jobs of one bag the command prefetch
  of a ring of weight 3 can run dry, and the ring is then skipped, so the
  weights set the shares only while every ring has fetched commands
  waiting. With jobs of 16 rows the ``rings`` test gave shares from 2.22 to
  3.33 depending on when each descriptor arrived. Its weighted round-robin
  part therefore uses jobs of one 64-row bag, which take longer to expand
  than a command fetch. It prints the turns that differ from the weights
  (``wrr_turns_off_weight``). They were zero on seeds 1 to 8 of the small
  build and 1 to 4 of the large build, run by ``dv/run_tests.py`` from a list
  with those seeds (``make test`` runs seed 1).
* The 1R1W arrays are all built from register-file macros, because the
  wrapper cannot know whether an access pattern would allow banked one-port
  SRAM. The largest (``emb_out``'s buffer, ``emb_bwd``'s store,
  ``emb_opt_upd``'s buffers) take 36 to 128 small macros each, where banked
  ``fakeram7_256x256`` would take far fewer.
* ``emb_bxp`` expands one backward job at a time and reads only the next
  one ahead, so the backward jobs of all rings are expanded one after
  another, while ``emb_bwd`` and ``emb_opt`` may still hold rows of the
  previous one. A backward job at the head of its ring is not selected while
  ``bdsp_ready`` is low (both job slots taken), and the ring's later jobs
  wait behind it.
* The row cache and R beats share the ROB write port, and R beats go first.
  Under a steady stream of R beats, hit and replay beats wait for the
  cycles that R leaves free.

Forward reads beside backward jobs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The testbench monitor ``dv/tb/emb_beside_mon.sv`` is bound to ``emb_tb`` in
every top-level build and reports, for the two windows of the
``bwd_beside_fwd`` test (steady forward traffic, then forward traffic beside
backward jobs), the R beats accepted per source and port, the mean ROB beats
held by forward rows and by optimizer reads, and the reason why the forward
expander did not issue in each cycle. The figures below are R beats per
cycle of port 0 on the small build, seed 1, from ``bwd_beside_fwd_short`` in
``make test`` (4,000-cycle windows) and ``tp_bwd_beside`` in
``make throughput-bwd`` (20,000-cycle windows). They were measured on RTL
older than 39d6c5b, and the run's exact commit was not recorded (dafe676
was the newest RTL when they were written down).

.. list-table::
   :header-rows: 1

   * - Run, window
     - forward rows
     - forward indices
     - backward offsets and indices
     - gradients
     - optimizer reads
     - forward ROB beats
   * - short, steady
     - 0.738
     - 0.012
     - 0
     - 0
     - 0
     - 511.2
   * - short, beside
     - 0.642
     - 0.008
     - 0.010
     - 0.058
     - 0
     - 511.4
   * - long, steady
     - 0.714
     - 0.011
     - 0
     - 0
     - 0
     - 511.3
   * - long, beside
     - 0.671
     - 0.010
     - 0.002
     - 0.016
     - 0.020
     - 496.4 (14.9 optimizer)

In every window the expander waits for slice request room in 81% to 84% of
the cycles, with the ROB full, and it never waits for a control read or a
grant. So the forward rows are limited by the ROB, and the loss is the
longer time a row beat spends in it (511 beats over 0.738 and 0.642 beats
per cycle, 692 and 796 cycles). In the short run the gradient reads of
``emb_bwd`` are most of the new traffic. They are not capped by
``BWD_READ_LIMIT``, and they take 0.058 of the 0.8 R beats per cycle that
port 0 can return, of which forward traffic already uses 94%. Every row
burst then queues longer in the memory. In the long run the optimizer reads also
hold 2.9% of the ROB, and a forward beat stays 740 cycles against 716, so
the share of the ROB and the longer stay cost about the same.

Control reads on port 0 now go to the command fetcher and the forward
expander first, and while slice 0 has forward rows waiting the backward
control and gradient reads are capped by ``BWD_READ_LIMIT``. The backward
expander also reads the next job ahead. The same runs on the RTL of commit
39d6c5b, seed 1, give these R beats per cycle of port 0:

.. list-table::
   :header-rows: 1

   * - Build, run, window
     - forward rows
     - forward indices
     - backward offsets and indices
     - gradients
     - optimizer reads
     - forward ROB beats
     - share of steady
   * - small, short, steady
     - 0.738
     - 0.012
     - 0
     - 0
     - 0
     - 511.2
     -
   * - small, short, beside
     - 0.683
     - 0.010
     - 0.006
     - 0.008
     - 0
     - 511.3
     - 0.924
   * - small, long, steady
     - 0.714
     - 0.011
     - 0
     - 0
     - 0
     - 511.3
     -
   * - small, long, beside
     - 0.647
     - 0.010
     - 0.004
     - 0.021
     - 0.018
     - 497.3 (14.0 optimizer)
     - 0.905
   * - large, long, steady
     - 0.659
     - 0.045
     - 0
     - 0
     - 0
     - 511.3
     -
   * - large, long, beside
     - 0.655
     - 0.045
     - 0.001
     - 0.009
     - 0.021
     - 495.3 (16.0 optimizer)
     - 0.992

The gradient reads of the short run fell from 0.058 to 0.008 beats per
cycle, and the small build's short run rose from 0.870 to 0.924. Its forward
rows still lose 0.055 beats per cycle while the backward reads take 0.014,
so most of that loss is not their share (the breakdown below shows where it
goes). In the small build's long run the backward path now runs with fewer
gaps between jobs, and the optimizer and gradient reads together take
0.039 beats per cycle, more than before, so that run fell from 0.940 to
0.905. The large build's long run passes on seeds 1 to 4 (0.964 to 0.992),
and its short run misses on seed 2 (0.918).

Where a forward row's time goes
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The monitor also follows every ROB row entry from allocation to release and
every burst from its AR handshake to its last R beat, with the due cycle
that the memory model drew for it. A row is counted in the window it is
released in. The table gives mean cycles per forward row on the small build,
seed 1, on the RTL of commit 39d6c5b. Residence is the mean per beat, and
every forward row is 8 beats, so the other columns add up to it.

.. list-table::
   :header-rows: 1

   * - Run, window
     - allocation to AR
     - AR to due
     - due to first beat
     - first to last beat
     - last beat to release
     - residence
     - forward R beats per cycle
   * - short, steady
     - 2.0
     - 271.3
     - 46.9
     - 71.7
     - 311.1
     - 702.9
     - 0.738
   * - short, beside
     - 2.0
     - 273.3
     - 47.7
     - 81.7
     - 350.3
     - 755.0
     - 0.683
   * - long, steady
     - 2.0
     - 274.8
     - 47.9
     - 81.5
     - 309.6
     - 715.8
     - 0.714
   * - long, beside
     - 2.0
     - 276.8
     - 53.1
     - 93.5
     - 345.8
     - 771.1
     - 0.647

A forward row spends one cycle in the cache lookup and one at the head of
the issue queue in every window. In the long run of seed 1 the head of the
issue queue never waits for a read ID or for AR ready, and a control read
takes the AR register ahead of it in 0.06% of the cycles. The ROB head waits
for an optimizer row's data in 0.01% of the cycles, for room in the delivery
queue in 0.5%, and never for a beat storage bank. So the whole increase of
the residence lies between the AR handshake and the release, in the memory
model and in the wait for older rows:

* The drawn latency is the same in both windows (150 to 400 cycles, mean
  275), as it should be.
* The first beat waits 5 cycles longer for the R channel, and a row's 8
  beats are spread over 12 more cycles. The memory model picks a random due
  burst for each beat and switches bursts on 30% of them, so each burst
  that is due slows the others. Backward bursts stay due for long
  (gradient bursts of 16 beats take 175 cycles from first to last beat,
  optimizer row reads 234), and the due backlog rises from 64.7 to 72.9
  beats although the R channel carries fewer beats (0.726 of 0.8 per cycle
  steady, 0.700 beside).
* A row is released only after every older row has been delivered, because
  bags are delivered in order. The wait after the last beat is therefore set
  by the slowest of about 60 rows in flight, and it grows by 36 cycles,
  nearly twice the 19 cycles that a row's own time from AR to last beat
  grows by. The ROB head waits for a forward row's data in 27.7% of the
  cycles steady and in 33.4% beside.

By Little's law the forward rate beside the backward jobs is 497.3 beats
over 771.1 cycles, 0.645. Against the steady 511.3 over 715.8, the smaller
share of the ROB gives a factor of 0.973 and the longer residence 0.928,
together 0.903, the measured 0.905. The optimizer's share of the ROB is the
one that the interface specification grants to backward reads (section
Backward jobs beside forward jobs), which at the reset value of
``BWD_READ_LIMIT`` is one row of this test at a time. The longer residence
comes from the return order and the R channel of the memory, which is used
at about 90%, and the engine cannot reorder either of them. Its own time
before AR stays at 2 cycles, so the loss is not in the read path, and the
engine could lower it only by holding backward reads back further than the
specification's rule for them allows. On the small build the long run misses
0.95 on seeds 1, 2 and 4, and the short run on seeds 1 and 2. On the large
build the long run passes on every seed, and the short run misses on seed 2.
The table gives the runs on the RTL of 39d6c5b.

.. list-table::
   :header-rows: 1

   * - Build, run
     - seed 1
     - seed 2
     - seed 3
     - seed 4
   * - small, short (``make test``)
     - 0.924
     - 0.916
     - 1.031
     - 0.959
   * - small, long (``make throughput-bwd``)
     - 0.905
     - 0.909
     - 0.977
     - 0.939
   * - large, short (``make test``)
     - 0.985
     - 0.918
     - 1.011
     - 1.016
   * - large, long (``make throughput-bwd``)
     - 0.992
     - 0.964
     - 0.974
     - 0.981

On the small build the steady window alone varies between seeds (0.684 to
0.717 forward R beats per cycle of port 0 in the long run, 0.684 to 0.741 in
the short one), because a turnover of the ROB is set by its slowest row. A
4,000-cycle window holds only about six turnovers, so the short run's figure
spreads by several percent on either side of the long run's. On the large
build the short run's steady window spreads from 0.650 to 0.706 forward row
beats per cycle and port, and seed 2, which misses, has both the fastest
steady window and the slowest beside window (0.648, against 0.658 to 0.687).
That seed has not been analysed further.
