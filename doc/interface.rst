Euclase-EMB interface specification
===================================

Euclase-EMB gathers rows of embedding tables from memory, pools each bag of
rows into one vector and sends the vectors to a stream port or to memory.
Software places commands in rings in memory, rings a doorbell per ring over
APB, and reads completion records that the engine writes back to memory.
Table descriptors, cache-class way masks and ring enables and weights are
written to shadow registers and applied together by a commit.

Everything a verifier needs is in this document. The numbers that differ
between the two builds are listed once, in the next section.

Builds
------

The build is selected by the file list. Both builds have the same registers,
formats and behaviour.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large
     - Small
   * - AXI4 manager ports
     - 4
     - 1
   * - AXI data width (``DATA_W``)
     - 512
     - 256
   * - FP32 lanes per slice (``LANES = DATA_W / 16``)
     - 32
     - 16
   * - Cache
     - 256 KB
     - 32 KB
   * - Tables
     - 64
     - 16
   * - Rings
     - 8
     - 4
   * - Reorder buffer beats, read IDs, MSHRs per port
     - 512, 256, 64
     - 512, 256, 64
   * - Job tags
     - 16
     - 16
   * - Stream data width
     - 512
     - 512

Ports
-----

One clock ``clk`` drives every port. ``rst_n`` is an active-low asynchronous
reset.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Use
   * - ``clk``
     - 1
     - in
     - clock, 400 MHz
   * - ``rst_n``
     - 1
     - in
     - asynchronous reset, active low, released synchronously inside
   * - ``m_axi_*``
     - per port
     - \-
     - AXI4 manager ports, flattened as described below
   * - ``s_apb_*``
     - \-
     - \-
     - APB4 subordinate
   * - ``m_axis_tdata``
     - 512
     - out
     - pooled vectors
   * - ``m_axis_tkeep``
     - 64
     - out
     - byte enables, all ones except on the last beat of a bag
   * - ``m_axis_tlast``
     - 1
     - out
     - last beat of a bag
   * - ``m_axis_tid``
     - 3
     - out
     - ring of the job
   * - ``m_axis_tuser``
     - 8
     - out
     - job tag and bag flags
   * - ``m_axis_tvalid``, ``m_axis_tready``
     - 1
     - out, in
     - handshake
   * - ``irq``
     - 1
     - out
     - level interrupt, registered (see Interrupt)

AXI4 manager ports
~~~~~~~~~~~~~~~~~~

Each AXI signal is one flat vector holding all ports, port 0 in the lowest
bits. For a signal of width ``w`` port ``p`` occupies bits
``[p*w +: w]``. The signals are ``m_axi_awid`` (8), ``awaddr`` (48),
``awlen`` (8), ``awsize`` (3), ``awburst`` (2), ``awlock`` (1),
``awcache`` (4), ``awprot`` (3), ``awqos`` (4), ``awvalid``, ``awready``,
``wdata`` (``DATA_W``), ``wstrb`` (``DATA_W/8``), ``wlast``, ``wvalid``,
``wready``, ``bid`` (8), ``bresp`` (2), ``bvalid``, ``bready``, ``arid``
(8), ``araddr`` (48), ``arlen`` (8), ``arsize`` (3), ``arburst`` (2),
``arlock`` (1), ``arcache`` (4), ``arprot`` (3), ``arqos`` (4),
``arvalid``, ``arready``, ``rid`` (8), ``rdata`` (``DATA_W``), ``rresp``
(2), ``rlast``, ``rvalid`` and ``rready``.

The engine issues INCR bursts of full-width beats (``AxSIZE`` = log2 of the
beat bytes), with ``AxCACHE`` = 0011, ``AxPROT`` = 000, ``AxLOCK`` = 0 and
``AxQOS`` = 0. No burst crosses a 4 KB boundary. Read addresses are aligned
to the beat, with two exceptions. A row read of a table whose stride is 8, 16
or 32 bytes is sent at the row's own address when it allocates no miss entry,
and an Adagrad state read is one beat at the state word's own address.
Write addresses are aligned to the beat. The memory may return read bursts
of different IDs in any order and may interleave their beats. ``SLVERR`` and ``DECERR`` are handled as listed
under Errors. ``EXOKAY`` is treated as ``OKAY``.

Port 0 carries the control reads (commands, offsets, indices, weights and
pooled gradients) with IDs 0xC0 to 0xFF and row reads with IDs 0x00 to 0xBF. The other ports carry
row reads with any ID. Memory output of a bag is written through the port of
the slice that reduced it, with ``AWID`` 0x00. Completion records are written
through port 0 with ``AWID`` 0x01, each as one beat. On the large build that
beat is at the 64-byte-aligned address below the record and has strobes on
the record's 32 bytes. Backward row and state writes use ``AWID`` 0x02.

APB4 subordinate
~~~~~~~~~~~~~~~~

``s_apb_paddr`` (16, byte address), ``psel``, ``penable``, ``pwrite``,
``pwdata`` (32), ``pstrb`` (4), ``pprot`` (3), ``prdata`` (32), ``pready``
and ``pslverr``. Registers are 32 bits wide and word aligned. A write with
``pstrb`` other than 1111 writes only the enabled bytes. ``pprot`` is
ignored. Every access completes in one wait state or none after the
initialization sweep. ``pslverr`` is raised, and nothing changes, for:

* an undefined address. These are the addresses with bits [1:0] set, offsets
  not in the register map, ring and table windows past the build's rings and
  tables, offsets 0x18 and 0x1C of a shadow table window, offset 0x1C of an
  active table window and ring offsets 0x30 to 0x3C
* a write to a read-only register
* a write to a shadow table window, a shadow ``CLASS_MASK``, a shadow
  ``CTRL`` or ``COMMIT`` while a commit is pending
* a write to ``CMD_BASE_*``, ``CPL_BASE_*`` or ``SIZE`` while the ring's
  active enable is set
* a write to ``CI`` unless the ring's active enable is clear and the ring is
  idle, which means that ``CPL_PI`` equals ``CI``, no command fetch is in
  flight and no command of the ring is being dispatched.

Reads of the write-only registers return zero without an error.

A write acts in the cycle before the one in which ``pready`` is high, and its
effect is seen from the ``pready`` cycle on (on ``irq`` from the cycle
after). Ordering gives the outcome when a write meets an event of the engine
in that cycle.

Stream output
~~~~~~~~~~~~~

Each bag leaves as ``ceil(dim x osize / 64)`` beats, where ``osize`` is 4 for
FP32 output and 2 for FP16 and BF16 output. Element ``e`` is at byte
``e x osize`` of the bag, little-endian, so element 0 starts at
``TDATA[7:0]``. ``TKEEP`` is all ones except on the last beat, where it
marks the bytes that hold elements. ``TLAST`` marks the last beat. Bags
leave in the order of the global bag sequence, which is the order in which
the engine started them. Bags of one job are consecutive in that sequence
and in job order. ``TID`` holds the ring, and ``TUSER`` holds on every beat
of the bag:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 3:0
     - job tag
   * - 4
     - empty: the bag had no indices, its elements are +0
   * - 5
     - error: a row of the bag was replaced by zeros, or the bag was cut by
       a job fault
   * - 6
     - aborted: the bag was cut by an abort of its ring
   * - 7
     - first beat of the bag

The ``STREAM_SEQ`` register counts the bags sent on the stream since reset,
so the first bag after reset has sequence number 0, and a bag's number is the
value of ``STREAM_SEQ`` just before the bag is sent. The completion record of
a stream job gives the sequence number of its first bag, so a consumer can
give every bag to its job from the sequence number alone, or from ``TID`` and
``TUSER``.

Interrupt
~~~~~~~~~

``irq`` is a register. It is high in the cycle after one in which any bit of
``INT_STATUS & INT_ENABLE`` is set.

Reset and initialization
------------------------

The block has one clock and one reset domain. ``rst_n`` clears every control
register, ring pointer, descriptor (shadow and active), epoch counter, queue
and the error log, and it cancels every job without a completion record.
While ``rst_n`` is low, and for the initialization sweep of 1,024 cycles
after its synchronized release, no port accepts or issues a transfer:
``pready``, every ``AxVALID``, ``WVALID``, ``RREADY``, ``BREADY`` and
``TVALID`` are low and ``irq`` is low. An APB access started during the sweep
waits with ``pready`` low and completes in the first cycle after the sweep.
So does an access started while ``rst_n`` is low, and a write completed
this way takes effect.
The release is synchronized in two cycles. Counting as edge 0 the last rising
edge of ``clk`` at which ``rst_n`` is sampled low, no port is active in the
cycles that end at edges 1 to 1,026, and an access that waited completes at
edge 1,027, the first edge at which ``pready`` is sampled high.
``STATUS.init_done`` reads 1 from then on, and every register access,
including a doorbell, is accepted. The memory and the stream
consumer are expected to be reset with the engine. A burst in flight at
reset is abandoned.

Register map
------------

Bits outside the listed fields read as zero and ignore writes.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x454D4231
   * - 0x004
     - ``BUILD``
     - RO
     - [7:0] ports, [15:8] lanes per slice, [23:16] tables, [31:24] rings
   * - 0x008
     - ``STATUS``
     - RO
     - [0] init_done, [1] commit_pending, [2] idle (no job tag in use and
       no completion record waiting to be written)
   * - 0x00C
     - ``COMMIT``
     - WO
     - any write requests a commit
   * - 0x010
     - ``EPOCH``
     - RO
     - current epoch, 0 after reset, +1 per applied commit
   * - 0x014
     - ``OLDEST_EPOCH``
     - RO
     - oldest epoch that a job in flight was stamped with, or ``EPOCH`` when
       no job is in flight
   * - 0x018
     - ``INT_STATUS``
     - RW1C
     - interrupt causes, below
   * - 0x01C
     - ``INT_ENABLE``
     - RW
     - one enable per ``INT_STATUS`` bit. Bits of rings that the build does
       not have read as zero
   * - 0x020
     - ``ERR_LEVEL``
     - RO
     - records in the error log, 0 to 64
   * - 0x024
     - ``ERR_OVERFLOW``
     - RW
     - records dropped, saturating. Any write clears it
   * - 0x028 to 0x034
     - ``ERR_DATA0`` to ``ERR_DATA3``
     - RO
     - the oldest record, zero when the log is empty
   * - 0x038
     - ``ERR_POP``
     - WO
     - any write removes the oldest record (no effect when empty)
   * - 0x03C
     - ``STREAM_SEQ``
     - RO
     - bags sent on the stream since reset, modulo 2\ :sup:`32`
   * - 0x040
     - ``SEGCAP_DIM``
     - RW
     - [10:0] a dimension
   * - 0x044
     - ``SEGCAP``
     - RO
     - combining-segment capacity in rows for ``SEGCAP_DIM``:
       ``min(512, floor(16384 / (LANES x ceil(dim / LANES))))`` for a
       dimension of 4 to 1,024, else 0
   * - 0x048
     - ``CACHE_KB``
     - RO
     - cache size in KB
   * - 0x04C
     - ``BWD_READ_LIMIT``
     - RW
     - [9:0] reorder buffer beats that backward row and state reads may hold
       in one port while it has forward rows, and backward control read beats
       that may be in flight on port 0 while forward rows wait there
       (Backward jobs beside forward jobs). Reset value 16
   * - 0x050
     - ``VERSION``
     - RO
     - [15:8] major and [7:0] minor release number, 0x00000100 for
       release 1.0
   * - 0x080 + 4c
     - ``CLASS_MASK[c]`` shadow
     - RW
     - [7:0] ways that cache class ``c`` may allocate, c = 0 to 7. Reset
       value 0xFF
   * - 0x0A0 + 4c
     - ``CLASS_MASK[c]`` active
     - RO
     - as committed. Reset value 0xFF
   * - 0x0C0 + 0x10p
     - ``CACHE_HITS[p]``
     - RO
     - row pieces of slice ``p`` that hit in the cache
   * - 0x0C4 + 0x10p
     - ``CACHE_MISSES[p]``
     - RO
     - row pieces of slice ``p`` that missed and allocated a miss entry
   * - 0x0C8 + 0x10p
     - ``CACHE_MERGES[p]``
     - RO
     - row pieces of slice ``p`` that missed and merged into a line fill
       already in flight
   * - 0x0CC + 0x10p
     - ``CACHE_BYPASS[p]``
     - RO
     - row pieces of slice ``p`` that missed and were read without
       allocating

The cache counters of slice ``p`` exist for every port of the build, and the
addresses of other slices are undefined. Each counter is reset to 0 and
wraps modulo 2\ :sup:`32`. A row piece is the part of a row within one
256-byte line. Every row piece that looks up the cache counts in exactly one
of the four. A piece is read without allocating when no miss entry is free,
the table's cache class permits no way or no way can be replaced, the beats
that the piece is read in cover no whole 64-byte sector, a fill of its line
is in flight that does not cover it, or a backward job on the piece's table
version is in flight. A piece merges into a fill only until the fill's last beat, so one that looks up the line between
that beat and the line's install misses again. Pieces of backward jobs' row
and state reads do not look up the cache and are not counted.

``INT_STATUS`` bits. Bits of rings that the build does not have read as zero.

.. list-table::
   :header-rows: 1

   * - Bits
     - Cause
   * - [r], r = 0 to 7
     - ring ``r`` wrote a completion record of a command with the IRQ flag
   * - [8 + r]
     - ring ``r`` stopped on a command fetch error
   * - [16 + r]
     - ring ``r`` is stopped and has no job in flight after a drain or abort
   * - 24
     - a record was added to the error log
   * - 25
     - a record was dropped
   * - 26
     - a commit was applied

Ring registers
~~~~~~~~~~~~~~

Ring ``r`` has its registers at 0x100 + 0x40 x r.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x00, 0x04
     - ``CMD_BASE_LO``, ``CMD_BASE_HI``
     - RW
     - command ring address, 64-byte aligned (bits [5:0] read as zero),
       HI holds bits [47:32]
   * - 0x08, 0x0C
     - ``CPL_BASE_LO``, ``CPL_BASE_HI``
     - RW
     - completion ring address, 32-byte aligned (bits [4:0] read as zero)
   * - 0x10
     - ``SIZE``
     - RW
     - [3:0] log2 of the entries, 1 to 15. Reads back as written, and 0
       acts as 1
   * - 0x14
     - ``PI``
     - RW
     - [15:0] producer index written by software (the doorbell)
   * - 0x18
     - ``CI``
     - RW
     - [15:0] commands dispatched. A write also sets ``CPL_PI``
   * - 0x1C
     - ``CPL_PI``
     - RO
     - [15:0] completion records written
   * - 0x20
     - ``CTRL`` shadow
     - RW
     - [0] enable, [15:8] weight (0 is taken as 1), applied by a commit
   * - 0x24
     - ``CTRL`` active
     - RO
     - as committed
   * - 0x28
     - ``RING_CMD``
     - WO
     - [0] drain, [1] abort, [2] resume
   * - 0x2C
     - ``RSTATUS``
     - RO
     - [0] stopped, [1] busy (a job of the ring is in flight),
       [2] fetch error

A write to a base, size or ``CI`` register drops the commands that the ring
has fetched ahead and the data of its command fetches still in flight, and
those commands are read again from the new registers. Indices are free-running 16-bit counters. Command ``k``
lives at ``CMD_BASE + 64 x (k mod 2^SIZE)`` and its completion record at
``CPL_BASE + 32 x (k mod 2^SIZE)``. The ring holds ``PI - CI`` (modulo
2\ :sup:`16`) commands, at most ``2^SIZE``. Software may reuse the slot of
command ``k`` once ``CPL_PI`` has passed ``k``.

The engine does not check that limit. When ``PI`` is written more than
``2^SIZE`` ahead of ``CI`` it runs ``PI - CI`` commands all the same, and it
reads command ``k`` from slot ``k mod 2^SIZE`` whenever it fetches it, up to
four commands ahead of dispatch. A slot can then run twice, each time with
what it holds when that fetch reads it, and the record of command
``k + 2^SIZE`` is written over that of command ``k``. The same happens when
``PI`` is moved back behind the commands already fetched, because ``PI``
minus the fetch position then wraps to a count near 2\ :sup:`16`. Software
must only advance ``PI``, and by no more than the slots that ``CPL_PI`` has
freed.

Table registers
~~~~~~~~~~~~~~~

Table ``t`` has a shadow window at 0x1000 + 0x20 x t (RW) and an active
window at 0x2000 + 0x20 x t (RO, as committed).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Fields
   * - 0x00, 0x04
     - ``BASE_LO``, ``BASE_HI``
     - table address, bits [47:0]
   * - 0x08
     - ``ROWS``
     - number of rows, 0 to 2\ :sup:`32` - 1
   * - 0x0C
     - ``DIM``
     - [10:0] dimension
   * - 0x10
     - ``STRIDE``
     - [19:0] bytes from one row to the next
   * - 0x14
     - ``CONFIG``
     - [2:0] format, [4] scale layout, [8] error policy, [18:16] cache class
   * - 0x18
     - ``VERSION``
     - active window only: [1:0] current version slot, 0 after reset,
       [8] valid

Formats: 0 FP32, 1 FP16, 2 BF16, 3 INT8, 4 INT4. Scale layout: 0 FP16 scale
and bias, 1 FP32 scale and bias. Error policy: 0 zero and log, 1 fault the
job.

A descriptor is valid when its base is 4 KB aligned, its dimension is 4 to
1,024, its format is 0 to 4, its stride is 8, 16, 32 or a non-zero multiple
of 64, and its stride is at least its row size. The row size is
``4 x dim`` (FP32), ``2 x dim`` (FP16, BF16), ``dim + s`` (INT8) or
``ceil(dim / 2) + s`` (INT4), where ``s`` is 4 for the FP16 scale layout and
8 for the FP32 one. Validity is checked when the commit applies. After reset
every table is invalid.

Commit
~~~~~~

A write to a table's shadow window, to a shadow ``CLASS_MASK`` or to a ring's
shadow ``CTRL`` marks that item dirty. A write to ``COMMIT`` captures the
dirty set and clears the marks. The commit then applies the captured set in
one cycle and increments ``EPOCH``. From that cycle the new descriptors are
used by jobs dispatched afterwards, and the new masks, enables and weights
act. The commit is pending (``STATUS.commit_pending``) from the ``COMMIT``
write until it applies. It applies in the cycle after the write unless a
committed table has no free version slot, in which case it waits. A commit
with an empty dirty set still increments ``EPOCH``. A commit also waits
while a backward job on one of its captured tables is in flight, so no
backward job runs across a commit of its table.

Every table has four version slots. After reset slot 0 of every table is
current and the other three are free. A committed table takes a free slot for
its new version. The slot it leaves keeps serving the jobs stamped with it.
Once the last of them has retired the slot is dead: its lines stop hitting
in every slice at once, and each slice's cache sweep removes them. The slot
is free again only after every slice's sweep has passed all of its sets
twice since the slot died, and at most 3 x 4,096 cycles after its death. A
commit waits while one of its tables has no free slot, so it waits only when
one table is committed four times while its three older versions are still
in use or being swept. The number of live epochs is not limited.

Commands
--------

A command is 64 bytes, little-endian.

.. list-table::
   :header-rows: 1

   * - Byte
     - Size
     - Field
   * - 0x00
     - 1
     - opcode: 0 no operation, 1 forward, 2 backward
   * - 0x01
     - 1
     - flags: [0] barrier, [1] INT64 indices and offsets, [2] weights
       present, [3] output to memory (else stream), [4] IRQ on completion
   * - 0x02
     - 1
     - table
   * - 0x03
     - 1
     - mode: [1:0] pooling (0 sum, 1 weighted sum, 2 mean, 3 max),
       [3:2] output format (0 FP32, 1 FP16, 2 BF16), [4] optimizer
       (0 SGD, 1 row-wise Adagrad)
   * - 0x04
     - 4
     - number of bags ``B``
   * - 0x08
     - 8
     - offsets address
   * - 0x10
     - 8
     - indices address
   * - 0x18
     - 8
     - per-sample weights address (FP32)
   * - 0x20
     - 8
     - forward: output address. Backward: gradient address
   * - 0x28
     - 4
     - forward: output stride in bytes. Backward: gradient stride
   * - 0x2C
     - 4
     - cookie, returned in the completion record
   * - 0x30
     - 4
     - backward: learning rate (FP32)
   * - 0x34
     - 4
     - backward: Adagrad epsilon (FP32)
   * - 0x38
     - 8
     - backward: Adagrad state base address

The offsets are ``B + 1`` elements of the index type (INT32, or INT64 when
flag 1 is set). Bag ``b`` holds index positions ``offsets[b]`` to
``offsets[b+1] - 1``, and ``offsets[0]`` need not be zero. Index ``k`` is at
``indices + k x isize`` and its weight at ``weights + 4k``. Indices and
offsets are signed, so an INT32 offset with bit 31 set is negative. Offsets
must be non-negative and below 2\ :sup:`32`, and must not decrease. Bits 63
to 48 of every address field are ignored.

A command is checked when it is dispatched, in this order, and the first
check that fails gives the status. A command that fails completes at once
with no bags.

#. ``UNSUPPORTED`` for an opcode other than 0, 1 and 2.
#. A no operation completes with ``OK`` and no bags, without a table check.
#. ``BAD_TABLE`` when the table number is outside the build or the table's
   active descriptor is invalid.
#. ``UNSUPPORTED`` for a backward command on an INT8 or INT4 table or with
   max pooling.
#. ``BAD_COMMAND`` when the offsets or indices address is not aligned to the
   index size, or the pooling mode is weighted sum without flag 2 or with a
   weights address that is not 4-byte aligned. A forward command also fails
   when the output format is 3 or, for memory output, when the output
   address or stride is not a multiple of 64 or the stride is below the
   bag's output size. A backward command also fails when the gradient
   address or stride is not a multiple of 64, when the stride is below
   ``4 x dim`` bytes, or when the optimizer is Adagrad and the state base
   address is not 4-byte aligned.

The output format and flag 3 mean nothing for a backward command and are
not checked.

A backward command whose table is in the captured set of a pending commit
waits at the head of its ring until the commit has applied, while the other
rings go on. Weights are read only in the weighted-sum mode. A forward job
with no bags (``B`` = 0) that passes the checks reads nothing, not even
``offsets[0]``, and completes with ``OK`` and 0 bags. The barrier flag holds
a command until every earlier job of its ring has retired.

A memory-output job writes bag ``b`` at ``output + b x stride`` with the
stream layout of the bag. Only the bytes of the bag are written, in
``ceil(bytes / 64)`` beats on the large build and ``ceil(bytes / 32)`` on the
small one.

Backward jobs
-------------

A backward job takes one pooled FP32 gradient per bag and scatters it to the
rows of the bag's indices. The offsets, indices and weights are laid out and
checked as for a forward job. The gradient of bag ``b`` is ``dim`` FP32
elements at ``gradient + b x stride``, where ``dim`` is the table's dimension.
For Adagrad, the state of row ``r`` is the FP32 word at ``state base + 4r``.
The gradient of an empty bag is not read, and a job with no bags reads
nothing.

Each index contributes its bag's gradient, scaled as "Backward numerics"
says, to its row. Contributions to one row are combined in a combining store,
and each combined row is then updated once by SGD or row-wise Adagrad, row
and state together. The store holds one segment of the job at a time. A
segment closes at the end of the job, or when an index brings a new distinct
row while the segment already holds ``SEGCAP`` distinct rows for the table's
dimension. That index opens the next segment. An index whose row is already in
a full segment still combines into it. The update sequence of a job is the
rows of its first segment in order of first occurrence, then those of the
second segment, and so on. A row that occurs in two segments is updated twice,
in segment order. Segment boundaries depend only on the indices and ``SEGCAP``,
never on timing, so a job whose distinct rows fit one segment is combined
exactly as the whole batch.

``SEGCAP`` is the register of that name, read for the table's dimension. It
is 128 rows for dimension 128 and 16 rows for dimension 1,024 on both builds,
and 512 rows for dimension 4.

Updates of one row by different backward jobs are applied in the order in
which the jobs were dispatched, and jobs of one ring dispatch in command
order. The dispatch order of two rings' jobs depends on timing, so the
updates of backward jobs on one table from different rings are not ordered
against each other.

The engine allows one read-modify-write per row, and it knows a row by its
table and row number, never by its address. Accesses that meet in memory
under other names are not ordered, so software must keep the following apart
while the jobs involved are in flight together (jobs of one ring are not in
flight together when the later one has the barrier flag):

* the rows that a backward job updates, and the rows of any other table over
  the same bytes (two descriptors sharing memory)
* the Adagrad state words of different rows or tables. A state word is shared
  only by one row of one table, at one state base
* Adagrad state words and table rows
* the gradients, offsets, indices and weights that a backward job reads, and
  the rows and state words that a backward job updates
* the output of a memory-output job, and the rows and state words that a
  backward job updates.

Where such regions overlap, the overlapping bytes are undefined. An update
can be lost, and a read can return any mix of old and new data. The design
gives no further guarantee.

Errors of a backward job:

* An index that is negative or not below ``ROWS`` under the zero policy
  contributes nothing and takes no place in the segment. A record (code 1, bag
  and index position) is logged.
* Under the fault policy the same index logs a record with the fault bit and
  faults the job with ``INDEX_FAULT``.
* A bad offset faults the job with ``BAD_OFFSETS`` as for a forward job.
* An offset, index, weight or gradient read that returns ``SLVERR`` or
  ``DECERR`` logs a record (code 4 or 5, fault bit) and faults the job with
  ``CTRL_ERROR``.
* A row or state read that returns ``SLVERR`` or ``DECERR`` writes neither
  the row nor the state of that update. The record has code 2 or 3, from the
  first failed read, with the bag and index position of the row's first
  occurrence in its segment. Under the fault policy it has the fault bit and
  faults the job with ``ROW_FAULT``.
* A row or state write whose response is not ``OKAY`` logs a record (code 6,
  fault bit) at most once per row update, and the job completes with
  ``WRITE_ERROR``. The job is not cut. ``ERR_DATA2`` and ``ERR_DATA3`` of
  this record are not specified. The other write of the same update is still
  issued, and the bytes of the failed burst hold whatever the memory left in
  them.

A faulted or aborted job updates, for every row, a prefix of that row's
updates in segment order, and the Adagrad state of the row is at the same
prefix. Each update writes its row whole or not at all. The segment that was
open when the job was cut is dropped, so no row with a contribution from the
faulting index, or from any later index, is updated. Which updates of the
segments closed before the cut are applied depends on timing. A faulted job's
rows that were updated stay updated.

The completion record of a backward job gives 0 in the stream sequence field.
Its bag count is the number of bags whose gradients were taken, which is
``B`` for a job that was not cut. Its count of rows replaced by zeros counts,
under the zero policy, every occurrence of an out-of-range index (the same
out-of-range index at two positions counts twice), and every combined row
update that was not written because of a row or state read error (once per
segment in which the row appears).

Backward jobs beside forward jobs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The row and state reads of a backward job go through the port that writes
the row back, and they share that port's 512-beat reorder buffer with the
rows of forward jobs. A port starts one row at a time in its buffer, a
backward row and its Adagrad state word counting as two.

* While the port has no forward row, in its buffer or waiting to enter it,
  backward reads start as soon as the buffer has room for them.
* While it has forward rows, a backward read starts only when the backward
  reads already in the port's buffer hold fewer than ``BWD_READ_LIMIT``
  beats, or none. Within that limit, forward rows waiting to enter and
  backward reads take turns row by row.
* A forward row held back by a pending update of its own row never keeps a
  backward read waiting, except by the limit.

A beat is held from the cycle its read starts until the read has been
delivered to the optimizer. So beside forward rows, the backward reads of one
port hold at most ``BWD_READ_LIMIT - 1`` beats plus one row, and they always
hold at least one read when the optimizer has one for that port.
A backward job therefore finishes beside forward traffic that never stops,
at a rate of at least one row per port each time the port's buffer turns
over. A value of 0 behaves as 1 (one backward read at a time per port), and
a value of 512 or more never holds a backward read back. A write to
``BWD_READ_LIMIT`` acts on the next read to start. The limit changes only
timing. Backward results, and the versions of a row that a forward job may
see (Ordering), are the same at every value.

The offset, index, weight and gradient reads of backward jobs share port 0
with commands and the control reads of forward jobs.

* While forward rows wait to enter port 0, a backward control read starts
  only when the backward control reads in flight (started, not all beats
  returned) hold fewer than ``BWD_READ_LIMIT`` beats, or none.
* Command reads and forward control reads start ahead of backward control
  reads. A backward control read that is waiting lets at most four of them
  go first, then takes its turn.

Completion records
------------------

Every dispatched command gets one 32-byte completion record, written in
command order within its ring.

.. list-table::
   :header-rows: 1

   * - Byte
     - Size
     - Field
   * - 0x00
     - 1
     - status
   * - 0x01
     - 1
     - ring
   * - 0x02
     - 1
     - job tag
   * - 0x03
     - 1
     - [0] the count at 0x10 is not zero, [7] phase: bit ``SIZE`` of the
       command index
   * - 0x04
     - 4
     - cookie
   * - 0x08
     - 4
     - epoch the job was stamped with
   * - 0x0C
     - 4
     - bags output. For a backward job, as "Backward jobs" says
   * - 0x10
     - 4
     - rows replaced by zeros. For a backward job, as "Backward jobs" says
   * - 0x14
     - 4
     - sequence number of the job's first stream bag. 0 for a memory-output
       job and a job with no bags
   * - 0x18
     - 2
     - command index
   * - 0x1A
     - 1
     - table
   * - 0x1B
     - 1
     - version slot
   * - 0x1C
     - 4
     - zero

Status codes: 0 ``OK``, 1 ``INDEX_FAULT``, 2 ``ROW_FAULT``, 3
``CTRL_ERROR``, 4 ``WRITE_ERROR``, 5 ``ABORTED``, 6 ``UNSUPPORTED``, 7
``BAD_TABLE``, 8 ``BAD_COMMAND``, 9 ``BAD_OFFSETS``. When several apply,
the first one detected is reported. ``CPL_PI`` advances once the record's
write response has returned and the record's line has left the row cache
(see Jobs, dispatch and retirement).

Error log records
-----------------

The error log holds 64 records of four words. When it is full a new record is
dropped and ``ERR_OVERFLOW`` counts it. Records of completion record write
errors first wait in a queue of four, and one that finds this queue full is
dropped and counted in the same way.

.. list-table::
   :header-rows: 1

   * - Word
     - Fields
   * - ``ERR_DATA0``
     - [7:0] code, [11:8] job tag, [15:12] ring, [23:16] table, [24] the job
       was faulted by this error
   * - ``ERR_DATA1``
     - cookie of the job
   * - ``ERR_DATA2``
     - by code, below
   * - ``ERR_DATA3``
     - by code, below

.. list-table::
   :header-rows: 1

   * - Code
     - Event
     - ``ERR_DATA2``
     - ``ERR_DATA3``
   * - 1
     - index out of range
     - bag number within the job
     - index position ``k``
   * - 2, 3
     - row read ``SLVERR``, ``DECERR``
     - bag number
     - index position ``k``
   * - 4, 5
     - control read ``SLVERR``, ``DECERR``
     - 0
     - 0
   * - 6
     - write error on a bag
     - bag number
     - 0
   * - 6
     - write error on a completion record
     - command index
     - 0
   * - 7
     - command fetch error
     - command index
     - 0
   * - 8
     - bad offsets
     - the bag that the bad offset would end (0 for ``offsets[0]``)
     - 0

A command fetch error belongs to no job, so its record has tag, table, cookie
and the fault bit 0. A completion record write error carries the ring, tag,
table and cookie of the record's job.

The bag number in ``ERR_DATA2`` (codes 1, 2, 3, and 6 on a bag) is the
bag's own number ``b`` within its job, where bag ``b`` holds index positions
``offsets[b]`` to ``offsets[b+1] - 1``. Every job numbers its bags from 0 in
offset order, empty bags included. The number is the same whether or not the
job is cut, and it does not depend on the bags of other jobs that are output
or written in between. For a write error on a bag of a memory-output job it
is the ``b`` of the failed bag's address ``output + b x stride``. Write error
records of several bags of one job may reach the log in any order.

Numerics
--------

FP32 is IEEE 754 binary32 with subnormal inputs and outputs and round to
nearest even. Every NaN produced by the engine, including a NaN passed
through, is the canonical quiet NaN: 0x7FC00000 in FP32, 0x7E00 in FP16 and
0x7FC0 in BF16. Products are rounded before they are added (no fused
multiply-add). The sum of two zeros of opposite sign is +0, and the sum of
two -0 is -0. Infinity minus infinity is NaN.

Row conversion
~~~~~~~~~~~~~~

* FP32 elements are taken as they are, except that a NaN becomes the
  canonical NaN.
* FP16 and BF16 elements convert exactly to FP32 (FP16 subnormals become
  normal FP32 values). A NaN becomes the canonical NaN.
* INT8 and INT4 elements are unsigned codes ``q`` (0 to 255, or 0 to 15).
  INT4 element ``2j`` is the low nibble of byte ``j`` and element ``2j + 1``
  its high nibble. The value is ``add(mul(scale, q), bias)`` with both
  operations rounded. ``scale`` and ``bias`` follow the codes at byte
  ``dim`` (INT8) or ``ceil(dim / 2)`` (INT4) of the row: two FP16 values
  (scale then bias), each converted exactly to FP32, or two FP32 values.
  There is no padding between the codes and the scale.

Pooling
~~~~~~~

A bag's rows are combined in index order, element by element. Let ``x_i`` be
the converted row of the bag's ``i``-th index, ``i`` = 0 to ``n - 1``.

* Sum: ``acc = x_0``, then ``acc = add(acc, x_i)``.
* Weighted sum: the contribution is ``c_i = mul(w_i, x_i)``. ``acc = c_0``,
  then ``acc = add(acc, c_i)``.
* Mean: the sum as above, then ``mul(acc, r)``, where ``r`` is ``1 / n``
  rounded to FP32 nearest even.
* Max: ``acc = x_0`` (canonical when NaN), then ``acc = max(acc, x_i)``. The
  maximum is NaN when either operand is NaN, and -0 is below +0.

A row that is replaced by zeros (an out-of-range index or a row read error
under the zero policy) contributes +0 in every element, whatever its weight,
and counts in ``n``. An empty bag (``n`` = 0) outputs +0 in every element
with the empty flag.

Output
~~~~~~

The result is written as FP32, or rounded to FP16 or BF16 to nearest even
with overflow to infinity and with FP16 subnormal results.

Backward numerics
~~~~~~~~~~~~~~~~~

* Combining: index ``i`` of bag ``b`` contributes ``c_i = mul(w_i, g_b)``
  element by element in the weighted-sum mode, ``mul(r_b, g_b)`` in the mean
  mode, where ``r_b`` is ``1 / n_b`` rounded to FP32 and ``n_b`` counts every
  index of bag ``b``, out-of-range ones included, and ``g_b`` itself in the
  sum mode. Within a segment a row's combined gradient ``G`` is its first
  contribution, to which every later contribution of the segment is added in
  index order: ``G = add(G, c_i)``.
* SGD: ``row = add(row, mul(-lr, G))`` element by element.
* Row-wise Adagrad: ``s = sum over elements of mul(G_e, G_e)`` formed as an
  add tree over each chunk of ``LANES`` elements (pairs of adjacent lanes,
  then pairs of those sums) and the chunk sums added in chunk order. Chunk
  ``k`` holds elements ``k x LANES`` to ``k x LANES + LANES - 1``, and the
  elements of the last chunk past ``dim`` enter the tree as +0.
  ``state = add(state, mul(s, 1 / dim))`` where ``1 / dim`` is rounded to
  FP32. ``row = add(row, mul(mul(-lr, rsqrt(add(state, eps))), G))``, with
  the state just updated.
* Write-back: a result for an FP16 or BF16 table is rounded to nearest even
  before it is written.
* Reciprocal square root of a positive normal ``x``: let ``x = m x 2^e`` with
  ``m`` in [1, 2). The seed is ``T[i] x 2^(-floor(e / 2))``, where ``i`` is
  the parity of ``e`` followed by the top 11 fraction bits of ``x``, and
  ``T[i]`` is ``1 / sqrt(v)`` rounded to FP32, with ``v`` the midpoint of
  the interval of ``m x 2^(e mod 2)`` that ``i`` selects. One Newton step
  follows in residual form: ``r = sub(1, mul(mul(x, y0), y0))`` and
  ``y = add(y0, mul(mul(0.5, y0), r))``. The result is within 2 ulp of
  ``1 / sqrt(x)`` in double precision (1.73 ulp at most on the exhaustive
  binades that ``make crosscheck`` runs). Zero gives infinity,
  a negative value or NaN gives NaN, infinity gives +0, and a subnormal is
  scaled by 2\ :sup:`24` first and the result by 2\ :sup:`12`.

Jobs, dispatch and retirement
-----------------------------

The engine fetches commands of enabled rings ahead into per-ring buffers. It
dispatches jobs one at a time to the forward expander by weighted
round-robin: the arbiter stays on a ring for up to ``weight`` dispatches and
then moves to the next ring that can dispatch. A ring can dispatch when it is
enabled and not stopped, its next command has been fetched, a job tag is
free, its completion queue has room, and its barrier condition holds. A ring
that cannot dispatch is skipped, so one blocked ring never stalls another.
Every ring has a completion queue of 16 entries, one per job tag, reserved
at dispatch, so the weights decide the shares even when one ring holds many
jobs in flight.

A forward job is dispatched only when the forward expander can take it. The
expander holds the job it is expanding and two jobs waiting behind it, and
the rows of a finished job may still be on their way to the slices, so while
a long job is being expanded no further forward job of any ring is
dispatched. A command that completes without expansion (no operation,
unsupported or rejected) does not need the expander, but it waits behind a
forward job that is waiting for it, because dispatch is one queue.

At dispatch the job takes a tag (16 in flight), the current epoch and the
current version slot of its table, and a copy of that version's descriptor.
The job runs on that copy whatever is committed later. The forward expander
works on one job at a time, in dispatch order, so the bags of a job are
consecutive in the global bag sequence.

A job retires when all its bags have been output (streamed, or written with
their write responses and removed from the row cache as below), every read
it issued has returned, and, for a job that was aborted or faulted, its cut
bags have been closed. Retiring frees
the tag and the job's epoch and version counts and queues the completion
record in its ring's completion queue, from which records are written in
command order.

Every write of the engine removes from the row cache of every slice the
lines it covers, whatever table and version slot they were read for. A bag
or completion record write does so after its write response, and counts as
done only then. A backward row or state write does so before it is sent. A
line is 256 bytes, so the rest of a written line is removed too, and a later
read of it misses.

Ordering
--------

* A commit and a dispatch in the same cycle: the job is stamped with the
  epoch and descriptors from before the commit.
* A shadow or ``COMMIT`` write while a commit is pending: the write is
  refused (see APB4 subordinate), and the pending commit applies the set
  captured at its own write.
* A doorbell and an abort of the same ring, in either order (APB takes one
  write at a time): the abort cancels the jobs already dispatched. The new
  producer index is kept, and the commands that have not dispatched wait
  for ``RESUME``.
* A ``RING_CMD`` write while a commit is pending: it is accepted and acts at
  once. Only ``RESUME`` and reset clear the stopped state, so a drained or
  aborted ring stays stopped after the commit applies, also when the commit
  carries its ``CTRL``.
* An abort of a ring whose backward job holds up a pending commit of its
  table: the job is cut, and the commit applies once the job has retired.
* Drain, then abort: the abort cancels the jobs still in flight. The ring
  reports stopped once they have retired. Abort, then drain before the
  aborted jobs have retired: the drain has no further effect.
* Two jobs writing one output address: the writes of different jobs are not
  ordered against each other, and the memory holds one of them. Within one
  job, bags are written in bag order.
* A forward read of a row that a backward job is updating, without a
  barrier: the forward job sees one whole version of the row, from before
  the job's first update of it or after any one of its updates (a row can be
  updated once per segment), never a mix within one row. A forward job with
  the barrier flag in the backward job's own ring sees every update of it.
  The barrier does not order jobs of different rings.
* A job that reads memory written by an earlier job (a table filled by a
  memory-output job, for example): with the barrier flag, in the ring of the
  writing job, it reads the written data, because a job retires only after
  its write responses and after the written lines have left the row cache.
  Without a barrier, or from another ring, the reads and the writes are not
  ordered.
* Bags of two rings on the stream: the rings' jobs interleave job by job,
  never bag by bag, in dispatch order.
* Completion records of one ring are written in command order, whatever the
  order in which the jobs retire. Records of different rings are not
  ordered. So when the completion rings of two rings overlap, a shared slot
  holds the record of either ring, and each ring's ``CPL_PI`` still counts
  only its own records.
* Two reads of one row within one bag, or in different bags: each is a
  separate row read and each contributes once.
* Error records of different jobs, and records of one job from different
  sources (the expander, each slice, the output unit): their order in the
  log is free.
* An ``INT_STATUS`` write that clears a bit, and a new event on that bit in
  the cycle in which the write acts: the bit stays set, so no event is lost.
  A write clears only the events of earlier cycles.
* An ``ERR_POP`` that acts in the cycle in which a record reaches a full
  log: the pop makes room, so the record is kept and ``ERR_LEVEL`` stays 64.
* An ``ERR_OVERFLOW`` write in the cycle in which a record is dropped: the
  register is cleared and the drop is not counted, but it still sets
  ``INT_STATUS`` bit 25. Drops after software has read the count and before
  its clearing write acts are likewise lost from the count, so the bit is
  the one sure sign of a drop.
* A commit that clears a ring's enable while its jobs are in flight: a job
  dispatched in the cycle in which the commit applies is the ring's last.
  The jobs in flight run to the end and their records are written as usual.
  The commands fetched ahead, and the fetches still in flight, are kept, and
  dispatch goes on from ``CI`` when a later commit sets the enable again.
  Clearing the enable does not set ``INT_STATUS`` bit 16 + r.
* ``CMD_BASE_*``, ``CPL_BASE_*`` or ``SIZE`` written while the enable is
  clear and ``CPL_PI`` is still behind ``CI`` (jobs in flight, or records
  not yet written): a ``CMD_BASE_*`` write drops
  the commands fetched ahead, which are fetched again from the new address,
  and leaves the jobs in flight alone. ``CPL_BASE_*`` and ``SIZE`` are read
  for each record, not stamped on its job. A record's address comes from
  ``CPL_BASE`` and ``SIZE`` as they stand when the engine sends the record,
  and its phase bit from ``SIZE`` when its job retires. So the record of a
  job in flight at such a write lands at the old or the new address, or at
  one formed from a base of which only one half has been written, as timing
  decides. Software must write ``CPL_BASE_*`` and ``SIZE`` only while
  ``CPL_PI`` equals ``CI``.
* ``RESUME`` written before the jobs of a drained or aborted ring have
  retired: dispatch resumes at once, and ``INT_STATUS`` bit 16 + r is not
  set for that drain or abort, also not when the jobs retire later.
  ``RSTATUS.busy`` shows when they have.
* A drain or abort without resume written to a ring that has no job in
  flight, also one already stopped by an earlier drain or abort or by a fetch
  error, and one whose enable is clear: ``INT_STATUS`` bit 16 + r is set again
  in the cycle after the write acts, so a read that follows the write sees it
  set. Every drain or abort without resume sets the bit once, when the ring
  has no job in flight, unless a ``RESUME`` is written before then (see the
  item above), and writes made while the same jobs are still in flight share
  one setting.
* A ``CLASS_MASK`` commit while line fills are in flight: a mask limits only
  the ways that a miss may allocate, and it is read when the miss allocates.
  A fill allocated before the commit applies is installed in the way it was
  given, even one that the new mask excludes. Lines in such ways stay valid
  and hit for every class, until an allocation of a class that may use the
  way replaces them or they are removed as any line is (the sweep of a dead
  version, or the invalidation of a backward job). The new masks act on every
  allocation from the cycle after the commit, those of jobs stamped before it
  included. A mask changes which lines are kept, never a result.

Errors
------

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
   * - Index negative or not below ``ROWS``, zero policy
     - the row contributes zeros, the bag's error flag is set, an error
       record (code 1) is logged, the record's zero-row count is increased
   * - Same, fault policy
     - an error record (code 1, fault bit) is logged, the job faults with
       ``INDEX_FAULT``
   * - ``SLVERR`` or ``DECERR`` on any beat of a row read, zero policy
     - the whole row contributes zeros, error flag, record (code 2 or 3).
       When several beats fail, the first to arrive gives the code
   * - Same, fault policy
     - record with fault bit, the job faults with ``ROW_FAULT``
   * - Error on an offset, index or weight read
     - record (code 4 or 5, fault bit), the job faults with ``CTRL_ERROR``
       at once. Further control read errors of a job that is already cut
       are not logged
   * - Decreasing offsets, a negative offset or an offset of 2\ :sup:`32` or
       more
     - record (code 8, fault bit), the job faults with ``BAD_OFFSETS``
   * - Error on a command fetch
     - commands fetched before the failed one still dispatch. When the
       failed command reaches the head of its ring, the ring stops with
       ``RSTATUS.fetch_error`` and ``INT_STATUS`` bit 8 + r, and a record
       (code 7) is logged. ``CI`` then equals the failed command's index.
       Commands after it are dropped and fetched again after ``RESUME``
   * - Write error on a bag of a memory-output job
     - one record (code 6, fault bit) per bag, however many of its bursts
       failed. The job completes with ``WRITE_ERROR`` but is not cut, so
       its other bags are still written
   * - Write error on a completion record
     - record (code 6, no fault bit). The record is counted as written:
       ``CPL_PI`` advances and, for a command with the IRQ flag,
       ``INT_STATUS`` bit r is set

Every fault except a write error cuts the job, and so does an abort. A cut
job issues no further row reads, with one exception. A miss of the job that
allocated a line in the row cache before the cut, and into which other reads
of the same line were merged before the cut, is still read once, because the
merged reads wait for its data. Such a read can go out after the cut, at
most one per miss, and the job retires only after it has returned. A row
with a read that had not been issued is not read further, contributes
nothing and logs nothing. The cut never splits a reservation: a bag whose
output reservation was under way is reserved, closed and counted in the bags
output. Bags that the job had started and not finished are closed: their
elements are +0 and their error flag is set. Bags that had not started when
the fault was raised are not started. The bag that holds a faulting row or
index is always closed this way. A bag finished before the fault was raised
is output as computed, so each bag of a faulted job is either exact or
closed, and the bags output are the job's first bags, as many as the
completion record gives. The same holds for an aborted job, with the aborted
flag instead of the error flag.

The empty flag of a closed bag, and the error flag of a bag closed by an
abort, are not specified. For a cut job, which rows of its closed bags count
in the record's zero-row count and log a record is not specified. When a job
holds several out-of-range indices under the fault policy, any of them may be
the one that faults it and is recorded.

Drain and abort
~~~~~~~~~~~~~~~

``RING_CMD.drain`` stops dispatch from the ring. The ring reports stopped
(``RSTATUS.stopped``) at once, and ``INT_STATUS`` bit 16 + r is set when it
has no job in flight. ``RING_CMD.abort`` does the same and also cancels the
ring's jobs in flight: their reads still return and are discarded, and each
completes with ``ABORTED``. Prefetched commands that were not dispatched are
dropped and fetched again later. ``RING_CMD.resume`` clears the stopped state
and the fetch error, and dispatch continues from ``CI``. Other rings are not
affected. When one write sets several bits they act in the order drain,
abort, resume, so abort with resume cancels the jobs and lets dispatch
continue at once. A write that sets resume together with drain or abort never
sets ``INT_STATUS`` bit 16 + r. A job whose bags are all output and that
waits only for its write responses is still in flight, so an abort completes
it with ``ABORTED``, and the bags it wrote stay written.
