The cache protocol is checked by two Murphi models in ``model/``, run by
``make model`` with rumur. Each model runs at the smallest size where
requests collide, and each must finish within five minutes. A message or
beat that a state does not expect stops the run with an error.

Version and line life cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``model/cache_life.m`` follows one table through commits, jobs and the
cache of one slice at the level of messages. Its size is two version slots,
one line in a cache of two sets with one way each, one MSHR, two job tags
and one memory-output job of another table. A job is forward or backward. A
forward job reads one line piece, a backward job writes one row, and the
memory-output job writes one bag over a line of the live or a replaced
version.

The model contains commit (only with a free slot and no backward job in
flight), dispatch with the version stamp, abort, retire, lookup, merge,
allocation, non-allocating reads, fills with or without an error, the
backward start pulse that ages every MSHR of its version, invalidation ahead
of the write, the death of a replaced slot, the sweep with its wrap count,
and slot reuse. The output write lands with its B response, then each slice
walks the line and the job retires. A memory read is served at any time
between its issue and its return, so a write may land before or after it,
and a fill that was allocated before the write can hold either content.
Data carries the incarnation of its version slot (which flips at every
reuse), the number of backward and of output writes it contains, and whether
its read failed.

It checks:

* every delivered piece without an error holds data of its own version, no
  older than memory held at its lookup, never older than an output write
  that retired before its job was dispatched, and never data of a failed
  read;
* every valid line holds the current content of a live, replaced or dead
  version, with no error, except that it can lag an output write that its
  slice has yet to walk;
* once the output job has retired, no valid line and no served MSHR that
  can still merge or install holds data from before the write;
* a free slot has no line, MSHR or job;
* from every state, all jobs can retire and every replaced slot can become
  free (liveness).

We had to decide the following, and the RTL must keep to it:

* A miss allocates only while ``bwd_busy`` of its version is low, and merges
  only into an MSHR that no backward start has aged. A fill installs only
  when it had no error and its MSHR was not aged.
* A way whose fill is pending is neither a victim nor cleared by an
  invalidation. Its MSHR is aged by then, so it installs nothing.
* A forward job retires only when every read it issued has returned, also
  after an abort. A replaced slot dies when no job stamped with it is in
  flight, and is freed after two wraps of the sweep.
* The check on backward writes is stronger than the barrier rule: a lookup
  made after a write has landed must see it. Output writes are held only to
  the barrier rule.
* The walk of an output write must start after its B response. Walked
  early, a fill served between the walk and the landing installs the old
  row. The walk stales every MSHR on the line, whatever its version, so that
  such a fill neither installs nor takes merges, and it leaves a pending way
  to its MSHR.
* A backward job and an output write over its rows are not in flight
  together, as the ordering rules of the interface require of software.

It leaves out a second slice (with two slices the run took more than five
minutes), sectors and more than one way, class masks (a miss may choose to
bypass, which stands for an empty mask), lines of this table under another
table or version over the same bytes, the row fence, the read half of a
backward update, and more than one write per row and version. A version
owns its memory in the model, so the optimizer walk that matches the line
alone behaves as one that matches table and version. Of the output path it
leaves out completion records, write errors, coalesced walk requests, the
reads of the writing job and a second output job. A commit is applied at
once when its conditions hold, because the pending state only delays it. A
slot under an output write does not die before the writing job has retired,
which stands for software that keeps a version's memory while it is written.

Cache pipeline
~~~~~~~~~~~~~~

``model/rc_pipe.m`` is the pipeline of one ``emb_rc`` slice cycle by cycle,
as the row cache design describes it. One rule firing is one clock cycle.
In each cycle the environment may offer a piece at the intake, return the
R beat of an outstanding read (of a fill with or without an error), start a
backward job that invalidates a line, land the backward write, land a
memory-output write with its B response, or start the walk of a landed
output write. The beats of an
errored fill are left undefined in the data bank, so reading them stops the
run. The model holds the ROB
beats, the compare stage with its registered tags and MSHR match, the line
tags, line state and data banks, the hit queue, the sequencer, the issue
queue, the MSHRs with their merge entries, the read IDs, the R input
register and the ROB write stage. The tag port goes to the invalidation,
then to the piece at allocation, then to an install. Allocation stalls
while the hit queue or the issue queue lacks room for the piece in compare
and the new one. The sequencer gives way to a fill on the same bank and to
an R beat in the next cycle.

The walk of an output write starts in any cycle after the write has landed,
which stands for the time it spends in ``emb_out`` and ``emb_inv``, and it
then keeps the slice's own timing. In the cycle of ``inv_start`` no install
is taken, but a piece can still be allocated, because the lookup ready is
registered. In the next cycle (T) the walk takes the tag port, no piece is
allocated, and every MSHR on the line that is not free becomes stale. An
MSHR allocated in that cycle by the piece in compare stays live. In C every
way whose tag was read in T has its valid bits cleared, whether its fill is
pending or not, and an install may take the tag port in the same cycle. A
write that lands after its walk has started is owed a walk of its own. The
ROB check lets a piece that was allocated before the walk finished read
either content. This is stronger than the barrier rule, which holds only a
job dispatched after ``winv_done``.

Its size is one set of two ways, two lines, one sector of one beat, two
MSHRs, one merge entry, two hit queue and two issue queue entries, one read
ID and two ROB beats. Only line 0 is invalidated or written, because the two
lines are interchangeable. A tag or a data beat that nothing can read again
is dropped from the state.

It checks:

* every ROB beat is written exactly once, by the read or the hit of its own
  piece, with content that memory held at some time between the lookup and
  the write;
* at most one ROB write per cycle;
* every valid line holds the current content of memory, except a line whose
  output write has not been walked yet;
* once the walk of an output write has finished, no MSHR that can still
  install holds or has read data from before the write;
* a way is pending for exactly one MSHR, and a line has at most one live
  MSHR;
* from every state the pipeline can drain (liveness).

We had to decide the following, and the RTL must keep to it:

* An install checks the stale bit in the cycle it takes the tag port. A fill
  that completed before a backward start must not install afterwards: with
  the install decided at the fill, the model found a line installed in the
  compare cycle of the invalidation, after its tags had been read, which
  kept the old row after the write.
* An error replay also waits while an R beat will be written into the ROB
  in the next cycle, because it uses the ROB write port.
* The compare stage must see the MSHR allocated by the piece one cycle
  ahead. Without it two live MSHRs for one line were found.
* The walk of an output write must stale the MSHRs of its line in T. Staled
  in C, a fill whose last beat was written in T installed in the cycle of
  the clear and left the old row valid.
* A write that lands after its walk has started needs a walk of its own.
  Joined to the started walk, a write landing in the walk's C cycle let a
  miss that had allocated in T read the old row and install it after the
  walk.
* No install is taken in the cycle of ``inv_start`` in the RTL. With that
  rule removed the model still passes, so write walks do not depend on it.

It leaves out sectors and multi-beat pieces (so the sector fill of a
present line is not covered), more sets and ways, class masks (every way is
permitted), versions and the sweep (covered by the life cycle model), tag
cancel at the issue queue, the rule that an install takes the port ahead of
allocation when eight MSHRs wait, the row fence, the counters, AXI bursts of
more than one beat, a second read ID and read errors on non-allocating
reads, which reach only their own ROB beat. Two sectors, a third ROB beat
or a second read ID each made the run take more than five minutes on a
loaded machine, most of it in the liveness check.

Of the output writes it leaves out walks of more than one line, output
writes during a backward job (``emb_inv`` sends one walk at a time in any
case), a second write that lands before the first one's walk has reached T
(that walk follows both), and ``inv_ready`` and ``winv_done``. An install
keeps a clear of its own cycle in the RTL, but no walk reaches that case at
this timing, because the MSHRs of the walked line are stale by the clear, so
it is not checked.

With one sector a pending way holds a valid sector only while an installed
fill still replays its merges, and no walk reaches such a way in the model.
The planted bug of a walk that skips pending ways is therefore applied to a
copy with two sectors, where a sector fill of a present line allocated in
the walk's T cycle meets the clear. The same copy without the bug runs past
five minutes, so it is not part of ``make model``. Run once by hand with its
liveness property removed, it passed with 20,234,020 states in 832 s on
three threads. A run that kept the property found no error in the same
search, and its liveness check was stopped unfinished.

Planted bugs
~~~~~~~~~~~~

``model/planted.tsv`` lists deliberate bugs, one ``sed`` expression each.
``make model`` applies each to a copy of its model, and the row passes only
when the copy fails its check. The models themselves must pass. A missing
tool, a build error or a time-out of five minutes fails the target.
