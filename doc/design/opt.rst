Optimizer
~~~~~~~~~

``emb_opt`` applies SGD or row-wise Adagrad to the combined rows that
``emb_bwd`` sends, one read-modify-write per row. It admits a row only when
no update of the same row is in flight, reads the row (and for Adagrad its
FP32 state word) through one port slice, computes the new row at one FP32
beat per cycle, and writes it back through ``emb_out_wr`` of the same port.
``emb_fence``, one per slice, keeps forward reads away from a row while its
write is pending.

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
