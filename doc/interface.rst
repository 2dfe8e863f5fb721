.. ===========================================================================
.. interface.rst : Kalix-LP interface specification
.. ===========================================================================

=================================
Kalix-LP Interface Specification
=================================

1 Design
========

Kalix-LP is a loop predictor for a two-thread decoupled front end. It holds
256 entries in 64 sets of 4 ways. Each entry learns the trip count of one
backward conditional branch, up to 16,383 iterations in the direction that
continues its loop, and overrides the main direction predictor once the same
trip has repeated until the entry's 3-bit confidence saturates. That
direction is taken for an ordinary loop, and an entry learns not taken for a
branch that leaves its loop when taken. A fetch block is an aligned 32-byte
region with up to two conditional branches (slot 0 and slot 1), and both
slots are predicted in one cycle. Commits train the table at two branches per
cycle.

Each prediction that hits an entry advances the entry's speculative count and
appends an undo record to its thread's log. A redirect removes the records
younger than its point and restores the counts, so the speculative count of
every entry always equals its committed count advanced by the surviving
predictions. Entries carry their thread and a 4-bit domain, and a hit needs
both to match.

This document specifies everything that is visible at the ports, the
registers and the observation signals of section 13. The reference model and
the tests are written from it alone.

2 Clocking and reset
====================

The block has one clock (``clk``) and one synchronous, active-low reset
(``rst_n``). The APB slave runs on the same clock. Every input is sampled on
the rising edge of ``clk``, and a transaction is accepted in the cycle in
which it is sampled.

While ``rst_n`` is low, and in the first cycle after it rises,
``s_req_ready`` is low and every other input is ignored. Reset brings the
block to the following state: every entry invalid with generation 0, both
logs empty, no rewind, every register at its reset value, usefulness counters
and refill counters at 0, every block domain 0, and both token buckets full
at the reset depth.
Entry fields other than valid and generation, and the counts, have no reset
value and are never observed while the entry is invalid.

3 Ports
=======

The ports of ``kx_top`` are listed below. Widths are given for the default
sizes of section 14. Where a port carries one field per lane or slot, element
``i`` occupies bits ``[i*W +: W]``.

3.1 Prediction request
----------------------

The request is a valid/ready handshake. The front end may change or withdraw
a request while ``s_req_ready`` is low.

============================  =====  ======  =========================================
Port                          Width  Dir     Description
============================  =====  ======  =========================================
``s_req_valid``               1      in      Request valid
``s_req_ready``               1      out     Request ready (section 5.4)
``s_req_thread``              1      in      Thread
``s_req_ftq``                 7      in      FTQ pointer (wrap bit 6, index 5:0)
``s_req_pc``                  34     in      Block address, PC bits 38:5
``s_req_slot_valid``          2      in      Slot holds a conditional branch
``s_req_slot_off``            8      in      Halfword offset of each slot (PC bits 4:1)
============================  =====  ======  =========================================

3.2 Main prediction
-------------------

The main predictor's direction and confidence for a block are sampled in the
block's P2 cycle, two cycles after acceptance. They have no valid signal, and
their values in any other cycle are ignored.

============================  =====  ======  =========================================
Port                          Width  Dir     Description
============================  =====  ======  =========================================
``s_main_dir``                2      in      Main direction per slot (1 is taken)
``s_main_conf``               4      in      Main confidence per slot, 2 bits each
============================  =====  ======  =========================================

3.3 Prediction response
-----------------------

The response is driven in the P2 cycle of the request. Its only
combinational paths from inputs run from the main confidence of slot ``s``
(``s_main_conf[2*s +: 2]``) to ``m_rsp_override[s]`` of the same slot.
``s_main_dir`` reaches no output, and no input of the P2 cycle reaches
``m_rsp_hit`` or ``m_rsp_loop_dir``.

============================  =====  ======  =========================================
Port                          Width  Dir     Description
============================  =====  ======  =========================================
``m_rsp_valid``               1      out     Response valid
``m_rsp_thread``              1      out     Thread of the request
``m_rsp_ftq``                 7      out     FTQ pointer of the request
``m_rsp_hit``                 2      out     Slot is present and hit an entry
``m_rsp_override``            2      out     Slot overrides the main direction
``m_rsp_loop_dir``            2      out     Loop direction of a hitting slot, else 0
============================  =====  ======  =========================================

3.4 Commit
----------

The commit port has two lanes and no backpressure. A lane is accepted in
every cycle in which its valid bit is set.

============================  =====  ======  =========================================
Port                          Width  Dir     Description
============================  =====  ======  =========================================
``s_cmt_valid``               2      in      Lane valid
``s_cmt_thread``              2      in      Thread per lane
``s_cmt_ftq``                 14     in      FTQ pointer per lane
``s_cmt_slot``                2      in      Slot per lane
``s_cmt_pc``                  76     in      Branch PC bits 38:1 per lane
``s_cmt_taken``               2      in      Resolved direction per lane
``s_cmt_backward``            2      in      Branch target is below the branch
``s_cmt_main_dir``            2      in      Main direction that was predicted
============================  =====  ======  =========================================

3.5 Redirect
------------

============================  =====  ======  =========================================
Port                          Width  Dir     Description
============================  =====  ======  =========================================
``s_rdr_valid``               1      in      Redirect valid
``s_rdr_thread``              1      in      Thread
``s_rdr_ftq``                 7      in      FTQ pointer of the point
``s_rdr_slot``                1      in      Slot of the point
``s_rdr_mispredict``          1      in      The branch at the point was mispredicted
``s_rdr_taken``               1      in      Resolved direction of that branch
============================  =====  ======  =========================================

3.6 Flush
---------

============================  =====  ======  =========================================
Port                          Width  Dir     Description
============================  =====  ======  =========================================
``s_flush_valid``             1      in      Flush valid
``s_flush_kind``              2      in      0 thread, 1 domain, 2 all, 3 ignored
``s_flush_thread``            1      in      Thread of a thread flush
``s_flush_domain``            4      in      Domain of a domain flush
============================  =====  ======  =========================================

3.7 APB4 slave
--------------

============================  =====  ======  =========================================
Port                          Width  Dir     Description
============================  =====  ======  =========================================
``s_apb_psel``                1      in      Select
``s_apb_penable``             1      in      Enable (access phase)
``s_apb_pwrite``              1      in      Write
``s_apb_paddr``               12     in      Byte address
``s_apb_pwdata``              32     in      Write data
``s_apb_pstrb``               4      in      Write byte strobes
``s_apb_pprot``               3      in      Protection type, ignored
``s_apb_prdata``              32     out     Read data
``s_apb_pready``              1      out     Ready, low only in a debug read (11.4)
``s_apb_pslverr``             1      out     Error on an unmapped address
============================  =====  ======  =========================================

4 Formats
=========

4.1 Branch address, set index and tag
-------------------------------------

The branch PC of slot ``s`` of a request is ``{s_req_pc, off_s, 1'b0}`` for
PC bits 38:0, with ``off_s`` the slot's halfword offset. A commit gives PC
bits 38:1 directly. PC bit ``i`` is written ``pc[i]``.

The set index is an XOR fold of ``pc[38:2]`` into ``SET_W`` bits (6 at the
default size), and the tag an XOR fold of ``pc[38:8]`` into 12 bits::

   set = 0;  for i in 2..38:  set[(i - 2) % SET_W] ^= pc[i]
   tag = 0;  for i in 8..38:  tag[(i - 8) % 12]    ^= pc[i]

Bit 1 takes no part in either fold, so two 16-bit branches in one 4-byte word
share an entry. This is how both slots of one block can hit one entry.

4.2 FTQ pointer order
---------------------

An FTQ pointer is a wrap bit above an index below 48. Its linear position is
``index + 48 * wrap`` (0 to 95). Pointer ``a`` is younger than pointer ``b``
when ``(pos(a) - pos(b)) mod 96`` lies between 1 and 48 inclusive. A point
``(a, sa)`` is younger than ``(b, sb)`` when ``a`` is younger than ``b``, or
when ``a == b``, ``sa == 1`` and ``sb == 0``. Each thread has its own pointer
sequence. When both commit lanes carry the same thread, lane 1 is the younger.

The rule compares positions modulo 96, so it orders two pointers correctly
only when they lie within 48 positions of each other. Every pointer that a
record or a legal redirect carries (section 6.3) lies fewer than 96
positions before the latest accepted request of its thread, squashed or
not, so the order of two redirect points follows from their distances back
from that request. A record left at the head after a commit of its thread
was left out (section 12) is the exception.

4.3 Entry
---------

An entry is numbered ``set * 4 + way`` and holds the fields below.

==============  =====  =====================================================
Field           Width  Meaning
==============  =====  =====================================================
valid           1      Entry in use
thread          1      Owner thread
domain          4      Owner domain
tag             12     Tag fold of the branch PC
dir             1      Loop direction, the direction in which the branch
                       continues its loop (1 is taken)
trip            14     Learned trip count
conf            3      Confidence, 7 is full
age             3      Replacement age
gen             1      Generation, inverted on every allocation, inversion and
                       invalidation
spec            14     Speculative count
commit          14     Committed count
==============  =====  =====================================================

A thread, domain and tag triple never occupies two valid ways of one set.

4.4 Count advance
-----------------

The advance of a count ``c`` of entry ``E`` by a direction ``d`` is
``adv(c, d) = (d == E.dir) ? min(c + 1, 16383) : 0``. A direction equal to
``E.dir`` continues the loop, and the other direction exits it.

4.5 Undo record
---------------

Each thread has a log of at most 96 records in prediction order. A record
holds the fields below. The order of records in a log is the order of the
predictions that made them, and slot 0 comes before slot 1 of one block.

==============  =====  =====================================================
Field           Width  Meaning
==============  =====  =====================================================
ftq             7      FTQ pointer of the block
slot            1      Slot
entry           8      Entry number
gen             1      Entry generation at prediction
old             14     Speculative count before the prediction
loop_dir        1      Loop direction
main_dir        1      Main direction
override        1      The slot overrode
confident       1      Entry confidence was 7
domain          4      Domain of the block
dead            1      Marked by a kill
==============  =====  =====================================================

A record is live when it is not dead and its gen equals its entry's current
generation. Every write that a record causes (a bump, an undo or a
correction) applies only when the record is live.

5 Prediction
============

5.1 Timing
----------

A request accepted in cycle P0 reads the table in P1 and responds in P2,
two cycles after acceptance. One request can be accepted every cycle.

5.2 Lookup
----------

A request of thread ``t`` uses domain ``d``, the value of ``DOMAIN`` field
``t`` at acceptance, and records ``d`` as the block domain of ``(t, ftq
index)``. It also captures ``CTRL.EN``, ``CTRL.OVR_EN[t]`` and
``QUOTA.CONF_LIMIT`` at acceptance.

Each slot is looked up as if the front end reaches it, so the response of
one slot does not depend on the direction or the override of the other:

1. Slot ``s`` is present when ``s_req_slot_valid[s]`` is set.
2. A present slot hits when ``CTRL.EN`` is set and a valid way of
   ``set(pc_s)`` holds thread ``t``, domain ``d`` and ``tag(pc_s)``.
3. The count ``c`` of a hit on entry ``E`` is ``E.spec``. When slot 0 and
   slot 1 both hit ``E``, slot 1 instead sees the count that a not-taken
   slot 0 leaves, ``adv(c0, 0)`` with ``c0`` the count of slot 0. This is 0
   when ``E.dir`` is 1 and ``min(c0 + 1, 16383)`` when ``E.dir`` is 0.
4. The loop direction of a hit is ``E.dir``, or its inverse when
   ``c == E.trip``.
5. The slot overrides when it hits, ``E.conf == 7``, the usefulness counter
   of ``t`` is not negative, ``OVR_EN[t]`` is set and the slot's own main
   confidence is below ``CONF_LIMIT``.

The request then updates the log and the counts, slot 0 first:

6. The final direction of a slot is the loop direction on an override and
   the main direction otherwise, also for a slot that misses.
7. Slot 0 is live when present. Slot 1 is live when present and slot 0 is
   absent or its final direction is not taken.
8. A live slot that hits appends a record (ftq, slot, E, E.gen, old = c,
   loop direction, main direction, override, confident = ``E.conf == 7``,
   d, not dead) to the log of ``t`` and sets ``E.spec`` to
   ``adv(c, final)``.

A slot 1 that is not live reports its hit, override and loop direction as
above, appends no record and changes no count. These fields describe no
prediction. The front end must not follow them and must not commit slot 1
under that block, also when a redirect names ``(p, 0)`` and so ends the
block at slot 0. Slot 1 is fetched again in a new block, which makes its own
prediction. The override and usefulness counters follow from retired
records (section 7.1), so they never count such a slot.

The usefulness counter, the entries and the counts seen by a request include
every transaction accepted in an earlier cycle and the flush of the same
cycle, and nothing accepted after the request (section 10).

5.3 Response
------------

The response carries the request's thread and pointer and, per slot, hit,
override and the loop direction of a hit (0 on a miss), as given by steps 1
to 5 of section 5.2. An absent slot reports no hit and no override.

A redirect accepted in cycle ``r`` for thread ``t`` squashes the requests of
``t`` accepted in cycles ``r`` and ``r - 1``. A squashed request gets no
response, appends no record and changes no count. Its block domain is still
recorded. Requests of the other thread are not affected.

5.4 Ready
---------

``s_req_ready`` is low:

* while reset is asserted and in the first cycle after it,
* from the cycle after a redirect is accepted until its rewind and every
  pending rewind have completed (section 6.5),
* when the log of ``s_req_thread`` has fewer than two free records beyond
  those reserved by requests of that thread still in P1 and P2,
* while a debug read that has waited ``DBG_WAIT`` cycles waits for its
  snapshot (section 11.4).

Ready may depend combinationally on ``s_req_thread``. The third term never
holds for a thread with at most 47 blocks in flight, where a block is in
flight from its acceptance cycle up to and including the cycle of its last
commit or of the first commit of a younger block, or until it is squashed,
so one thread's full FTQ never stalls its sibling.

6 Speculative counts, log and rewind
====================================

6.1 Count invariant
-------------------

For every valid entry, ``spec`` equals ``commit`` advanced by ``adv()``, in
log order, with the final direction of each live record of that entry. A
final direction is the loop direction on an override and the main direction
otherwise, or the corrected direction after a mispredict (section 6.4).
The advance uses the entry's current ``dir``. This is exact because a change
of ``dir`` kills every record of the entry and sets both counts to the same
value (section 7.5), so every live record of an entry was made under its
current ``dir``.

A live record that leaves the log as an orphan, or that a commit retires in
the direction other than its final direction or from another set (section
12), keeps its advance in ``spec`` while ``commit`` follows the commit. The
invariant then does not hold for that entry until the entry retires an exit
in its final direction and its own set, or changes its valid bit or
generation.

6.2 Retire
----------

A commit lane of thread ``t`` looks at the oldest record of ``t`` (for lane 1,
the record after it when lane 0 of the same thread retired or removed one):

* When the record carries the commit's pointer and slot, the commit retires
  it and trains with it (section 7).
* When the record is older than the commit's point, it is an orphan. It is
  removed, counted in ``STATUS.ORPHAN``, and has no other effect. The commit
  then behaves as a commit without a record.
* Otherwise the commit has no record and the log is unchanged.

A commit retires at most one record. A commit must be accepted after the
cycle in which its block's response was delivered. A commit whose pointer and
slot name a record that is not the oldest of its thread is a protocol error.

6.3 Redirect
------------

A redirect of thread ``t`` at point ``(p, s)`` names the last surviving slot
of ``t``. Its effect is complete in its acceptance cycle:

1. The records of ``t`` younger than ``(p, s)`` are removed youngest first.
   Each live one sets its entry's ``spec`` to its ``old`` value. The oldest
   removed record of an entry therefore decides the entry's count.
   Removal stops at the first record that is not younger than ``(p, s)``,
   and every record older than that one stays, even one that the rule of
   section 4.2 finds younger.
2. When ``s_rdr_mispredict`` is set and the youngest remaining record of
   ``t`` carries ``(p, s)`` and is live, its entry's ``spec`` is set to
   ``adv(old, s_rdr_taken)``, and its final direction becomes
   ``s_rdr_taken``.

To squash a whole block, the front end names the last slot of the block
before it. The redirect must name a block whose response was delivered in an
earlier cycle. That block may have committed already, and it lies at most 48
positions before the latest request of ``t``, counting one accepted in the
redirect's cycle. A committed slot always survives, so the point is never
older than a slot of ``t`` that has committed. In particular, the block
immediately older than the oldest block in flight squashes every record of
the thread.

A second redirect of the same thread, also while the first is still
rewinding or waiting, is applied in the same way to the records that the
first left. Its point can be older than the first point, for example when an
older block of the thread takes an exception after a younger one
mispredicted, and it then removes the remaining younger records. An equal
point applies its own correction, and a younger point removes nothing.

6.4 Correction and commit
-------------------------

The branch at the point of a mispredicting redirect may commit in the
redirect cycle or any cycle after it. Its record keeps the corrected final
direction. Because the correction is part of the redirect, the count that it
sets is never lost to the commit, whatever the cycle of the commit.

6.5 Rewind timing
-----------------

The rewind removes ``LOG_BANKS`` records per cycle (8 at the default size).
For a redirect that removes ``n`` records and starts when no other rewind
runs, ``s_req_ready`` is low for at most ``ceil(n / LOG_BANKS) + 2`` cycles,
counted from the cycle after the redirect, which is 14 cycles for a full log
of 96 records.
The request in P2 in the redirect cycle, accepted two cycles earlier, still
responds and logs its records, which the rewind then removes and counts in
``n``.

One rewind runs at a time. A redirect of the other thread waits until the
running rewind ends and then meets the same bound from its own start, and
ready stays low until no rewind is running or waiting. The timing of a
rewind is invisible to every transaction except through ``s_req_ready`` and
``STATUS``.

7 Training
==========

7.1 Per-commit steps
--------------------

A commit of thread ``t`` with branch PC ``pc`` uses the block domain ``b``
recorded for ``(t, ftq index)`` and the control fields captured at its
acceptance (``CTRL.TRAIN_EN``, the effective quotas, ``TOKEN``). It applies
these steps in order:

1. Retire (section 6.2).
2. When a record was retired, live or dead: if it was confident and its loop
   and main directions differ, the usefulness counter of ``t`` moves by +1
   when the loop direction equals ``s_cmt_taken`` and by -1 otherwise,
   saturating at -128 and +127. If the record overrode, ``OVR_CNT[t]`` counts
   up, and ``OVR_OK[t]`` also counts when the loop direction equals
   ``s_cmt_taken``.
3. When the record is live, and its entry lies in ``set(pc)`` (otherwise it
   is treated as dead), its entry ``E`` learns with committed count
   ``c = E.commit`` as listed in section 7.2, and when the record overrode,
   its loop direction equals ``s_cmt_taken`` and its main direction does
   not, ``E.age`` rises by one, saturating at 7. The rise also applies
   after an inversion (section 7.5).
4. The commit makes an allocation attempt when ``s_cmt_backward`` is set,
   ``s_cmt_main_dir`` differs from ``s_cmt_taken``, ``TRAIN_EN`` is set,
   step 3 neither invalidated its record's entry by an overflow nor
   inverted it, and no valid way of ``set(pc)`` holds ``(t, b, tag(pc))``
   after step 3 (section 7.3).
5. The refill counter of ``t`` counts the commit (section 7.4).

A commit without a live record changes no count, trip or confidence.

7.2 Learning table
------------------

The learning step of a live record compares the outcome ``s_cmt_taken`` with
``E.dir``. An outcome equal to ``E.dir`` continues the loop and the other
outcome exits it. The first row whose outcome and condition hold applies, as
given below.

============  ===================  ===================================================
Outcome       Condition            Update
============  ===================  ===================================================
Continue      ``c == 16383``       Entry invalidated, its records killed
Continue      otherwise            ``commit = c + 1``; ``conf = 0`` when ``conf != 0``
                                   and ``c + 1 > trip``
Exit          ``c == 0``           Inversion (section 7.5)
Exit          ``c == trip``        ``conf = min(conf + 1, 7)``; ``commit = 0``
Exit          otherwise            ``trip = c``; ``conf = 0``; ``commit = 0``
============  ===================  ===================================================

A completed trip of 0 therefore never raises the confidence. Learning writes
the speculative count only in an inversion.

7.3 Allocation
--------------

An attempt when the bucket of ``t`` is empty is dropped with no effect.
Otherwise it takes one token and looks at the candidate ways of ``set(pc)``
(section 9.2):

* When a candidate is invalid, the lowest-numbered invalid candidate is
  allocated.
* Otherwise, when a valid candidate has age 0, the lowest-numbered one is
  allocated.
* Otherwise every candidate ages down by one.

An allocation kills every record of the way's entry in both logs, inverts the
generation, and writes valid, thread ``t``, domain ``b``, ``tag(pc)``, dir 1,
trip 0, conf 0, age 3, and ``spec = commit = 0``. A new entry continues on
taken, whatever the outcome of the allocating commit.

A commit whose learning step overflows or inverts its record's entry makes
no attempt and takes no token (section 7.1, step 4). That step must kill
the entry's records in the same cycle, because a later generation change of
the way would otherwise give them back a matching generation. The branch
can be allocated by a later commit.

7.4 Token buckets
-----------------

Each thread has a bucket of at most ``TOKEN.DEPTH`` tokens and a refill
counter. Step 5 of every commit of ``t`` increments the refill counter of
``t``. When the counter reaches ``TOKEN.REFILL`` (0 acts as 1), it returns to
0 and the bucket gains a token unless it holds ``DEPTH``. A write to
``TOKEN`` with any strobe set that completes in cycle ``c`` fills both
buckets to the new depth
and clears both refill counters, after the commits accepted in cycle ``c``
and before those of cycle ``c + 1``.

7.5 Inversion
-------------

An inversion sets ``E.dir`` to its inverse and otherwise has the effects of
an allocation on the way of ``E``: it kills every record of ``E`` in both
logs, inverts the generation, and writes trip 0 and conf 0. It writes
``spec = commit = 1``, because the outcome of the inverting commit is the
first iteration in the new direction. Without it, an outer loop that
alternates one taken and one not-taken commit and was allocated on a taken
commit would invert at every commit and never reach confidence. The
inversion keeps valid, thread, domain, tag and age. It takes no token, and
it is no allocation attempt. A rewind across an inversion therefore never
restores a count of the old direction, because the records that held such
counts are dead.

A backward branch that leaves its loop when taken is allocated with
``dir = 1``. Its first not-taken commit then exits with count 0 and inverts
the entry, which from then on counts not-taken iterations and learns the
trip of the loop. An entry of an ordinary loop inverts whenever the loop
runs with no taken iteration.

8 Isolation and flush
=====================

A hit needs thread, domain and tag to match, and a commit trains only the
entry named by its live record, so learning never touches an entry of
another thread or domain. Replacement follows section 9.

A flush is applied first among the transactions of its cycle. A flush of
kind thread matches owner thread ``s_flush_thread``, kind domain matches
owner domain ``s_flush_domain`` of either thread, and kind all matches
everything. It invalidates every valid matching entry and inverts its
generation, and marks dead every record whose thread (its log) and domain
match. A matching entry or record is flushed even when work in flight is
still to write it:

* a commit accepted before the flush completes its training, and the flush
  then invalidates the entry,
* an allocation made by such a commit whose thread and block domain match is
  then invalidated by the flush, so its generation is inverted by the
  allocation and again by the flush, and the victim's records are still
  killed,
* a record appended by a request accepted before the flush is dead when its
  thread and domain match.

Since the reference model applies transactions in order, each of these
follows from the flush being applied after everything accepted before it.

9 Sharing
=========

9.1 Effective quota
-------------------

The effective quota of thread ``t`` is ``min(QUOTA.Qt, 4)`` when
``CTRL.ACTIVE`` holds the other thread, and 4 when it does not. A commit
captures both effective quotas at acceptance.

9.2 Candidates
--------------

With ``n(x)`` the number of valid ways of the set held by thread ``x`` and
``u`` the other thread, the candidates for an attempt by ``t`` are:

1. When ``n(t) < q(t)``: invalid ways, the ways of ``t``, and the ways of
   ``u`` when ``n(u) > q(u)``.
2. Otherwise: the ways of ``t`` only.

An allocation therefore never raises a thread above its quota. A change of
``QUOTA`` or ``CTRL.ACTIVE`` applies to the attempts accepted after it, and a
change that lowers a quota flushes the thread (section 9.3), so no thread
exceeds its quota at any transaction boundary.

9.3 Mode changes
----------------

A write to ``CTRL`` or ``QUOTA`` that completes in cycle ``c`` compares the
effective quotas and the ``ACTIVE`` bits before and after it. It flushes
every thread ``t`` for which either holds:

* the write clears ``CTRL.ACTIVE[t]``,
* the effective quota of ``t`` after the write is below its value before
  it, which happens when the write sets the other thread active or lowers
  ``QUOTA.Qt``.

The comparison alone decides. For example, setting thread 1 active while
``QUOTA.Q0`` is 4 leaves the effective quota of thread 0 at 4 and flushes
nothing.

The flush of thread ``t`` is exactly a flush of kind thread for ``t``
(section 8), and one write can flush both threads. It is applied after
every transaction accepted up to and including cycle ``c``, as if it were a
flush accepted in cycle ``c + 1`` (section 10). A write that clears no
``ACTIVE`` bit and lowers no effective quota flushes nothing, and a raised
quota takes effect through later allocations only.

Work in flight is completed against the flush by the rules of section 8. A
commit accepted in or before cycle ``c`` trains and allocates with the
quotas that it captured at acceptance, and the flush then invalidates its
allocation when the allocation belongs to the flushed thread. A prediction
accepted in or before cycle ``c`` responds as it would without the write,
and its record is dead after the flush.

10 Transaction order
====================

Every transaction takes effect in the order of its acceptance cycle. Within
one cycle the order is flush, prediction, redirect, commit lane 0, commit
lane 1, and then a register write that completes in the cycle. The flush of
a mode change (section 9.3) written in cycle ``c`` is applied together with
the flush port of cycle ``c + 1``, ahead of every other transaction of that
cycle, and the two flushes commute. Each transaction sees the complete
effect of every earlier one and none of a later one. The cases in which two
transactions of one cycle meet on one resource are listed below.

==================================  ================================================
Meeting                             Outcome
==================================  ================================================
Flush and prediction                The prediction misses the flushed entries
Flush and commit                    The commit's record is dead if it matches
Flush and redirect                  Dead records are removed without undo
Prediction and redirect, thread t   The prediction is squashed (section 5.3)
Prediction and commit, one entry    The prediction reads the state before the commit;
                                    an allocation, invalidation or inversion by the
                                    commit kills the prediction's record, and the
                                    response stands
Redirect and commit, one thread     The commit retires a record that the redirect
                                    cannot remove, and the correction stands; a
                                    commit whose record the redirect removes finds
                                    no record
Commit lane 0 and lane 1            Lane 1 sees lane 0's effect on entries, counts,
                                    set, bucket and usefulness counter
Both lanes on one entry             Lane 1 learns on the state that lane 0 left; an
                                    inversion by lane 0 kills lane 1's record, which
                                    lane 1 then retires as dead
Both lanes allocate into one set    Lane 0 first; lane 1 sees the way that lane 0
                                    took
Register write and any transaction  The write applies from the next cycle's
                                    transactions
Quota drop and commit               A commit accepted in or before the write's
                                    cycle trains and allocates with its captured
                                    quotas first, and the flush then invalidates
                                    its allocation when the thread matches
Quota drop and prediction           A prediction accepted in or before the
                                    write's cycle sees the entries before the
                                    flush, and its record is dead after it
Quota drop and flush                The mode-change flush and a flush accepted
                                    in the cycle after the write are applied
                                    together
Debug read and any transaction      The snapshot is exact at a quiet point only
                                    (section 11.4)
Counter clear and commit            The cleared counter ignores every commit
                                    accepted in or before the write's cycle
==================================  ================================================

11 Registers
============

11.1 Access
-----------

The slave decodes ``s_apb_paddr[11:2]`` and completes every transfer in the
first cycle of its access phase with ``s_apb_pready`` high, except a read of
``DBG_ENTRY``, which waits for its snapshot (section 11.4). An address outside the map
completes with ``s_apb_pslverr`` high, reads as 0 and changes nothing.
Writes honor ``s_apb_pstrb`` per byte. A write to a read-only register is
ignored without error. A write that completes in cycle ``c`` applies to the
transactions accepted from cycle ``c + 1``.

11.2 Map
--------

The register map is given below.

=======  ==============  ======  =============  ===============================
Offset   Name            Access  Reset          Description
=======  ==============  ======  =============  ===============================
0x000    ``ID``          RO      0x4B580100     Block identifier and version
0x004    ``CTRL``        RW      0x0000003F     Enables and thread-active bits
0x008    ``QUOTA``       RW      0x00000422     Quotas and confidence limit
0x00C    ``TOKEN``       RW      0x00000804     Token bucket depth and refill
0x010    ``DOMAIN``      RW      0x00000000     Domain of each thread
0x014    ``STATUS``      RO      0x00000000     Rewind and log status
0x018    ``USEFUL``      RO      0x00000000     Usefulness counters
0x01C    ``OCCUPANCY``   RO      0x00000000     Valid entries per thread
0x020    ``OVR_CNT0``    RWC     0x00000000     Overrides of thread 0
0x024    ``OVR_CNT1``    RWC     0x00000000     Overrides of thread 1
0x028    ``OVR_OK0``     RWC     0x00000000     Correct overrides of thread 0
0x02C    ``OVR_OK1``     RWC     0x00000000     Correct overrides of thread 1
0x030    ``DBG_INDEX``   RW      0x00000000     Entry number of the debug read
0x034    ``DBG_ENTRY``   RO      0x00000000     Snapshot and entry fields
0x038    ``DBG_TRIP``    RO      0x00000000     Trip of the last snapshot
0x03C    ``DBG_COUNT``   RO      0x00000000     Counts of the last snapshot
=======  ==============  ======  =============  ===============================

Access RWC means that a read returns the value and a write clears it.
Unlisted bits read as 0 and ignore writes.

11.3 Fields
-----------

The fields of each register are listed below.

==============  =======  ============  ==========================================
Register        Bits     Field         Description
==============  =======  ============  ==========================================
``CTRL``        0        EN            Lookups enabled; when 0 every slot misses
``CTRL``        2:1      OVR_EN        Override enable per thread
``CTRL``        3        TRAIN_EN      Allocation attempts enabled
``CTRL``        5:4      ACTIVE        Thread-active bits (section 9.3)
``QUOTA``       2:0      Q0            Quota of thread 0 in ways
``QUOTA``       6:4      Q1            Quota of thread 1 in ways
``QUOTA``       10:8     CONF_LIMIT    Override needs main confidence below it
``TOKEN``       3:0      DEPTH         Bucket depth in tokens
``TOKEN``       15:8     REFILL        Commits of a thread per new token
``DOMAIN``      3:0      D0            Domain of thread 0
``DOMAIN``      7:4      D1            Domain of thread 1
``STATUS``      0        BUSY          A rewind runs or waits
``STATUS``      2:1      PENDING       A rewind waits, per thread
``STATUS``      14:8     OCC0          Records in the log of thread 0
``STATUS``      22:16    OCC1          Records in the log of thread 1
``STATUS``      31:24    ORPHAN        Orphan records, saturating at 255
``USEFUL``      7:0      U0            Usefulness of thread 0, two's complement
``USEFUL``      15:8     U1            Usefulness of thread 1, two's complement
``OCCUPANCY``   8:0      N0            Valid entries of thread 0
``OCCUPANCY``   24:16    N1            Valid entries of thread 1
``OVR_*``       31:0     COUNT         Event count, wrapping
``DBG_INDEX``   7:0      ENTRY         Entry number, ``set * 4 + way``
``DBG_ENTRY``   0        VALID         Entry valid
``DBG_ENTRY``   1        THREAD        Owner thread
``DBG_ENTRY``   2        DIR           Loop direction (1 is taken)
``DBG_ENTRY``   7:4      DOMAIN        Owner domain
``DBG_ENTRY``   19:8     TAG           Tag
``DBG_ENTRY``   22:20    CONF          Confidence
``DBG_ENTRY``   26:24    AGE           Replacement age
``DBG_ENTRY``   28       GEN           Generation
``DBG_TRIP``    13:0     TRIP          Learned trip
``DBG_COUNT``   13:0     SPEC          Speculative count
``DBG_COUNT``   29:16    COMMIT        Committed count
==============  =======  ============  ==========================================

A write to an ``OVR_*`` counter with any strobe set clears it to 0,
whatever the data. The cleared counter then counts only the commits accepted
after the write's cycle. ``USEFUL``, ``OCCUPANCY``, ``STATUS.ORPHAN`` and the
counters are exact at a quiet point (section 13.3). Outside a quiet point the
``STATUS`` fields other than ``ORPHAN`` depend on pipeline timing and are not
predicted by the reference model. At a quiet point ``BUSY`` and ``PENDING``
read 0, and ``OCC0`` and ``OCC1`` count every record of each log, dead ones
included.
At a reduced size ``DBG_INDEX.ENTRY`` has ``log2(SETS) + 2`` bits.

11.4 Debug read
---------------

A read of ``DBG_ENTRY`` takes a snapshot of entry ``DBG_INDEX.ENTRY``: all
of its table fields and both of its counts. The snapshot borrows the
training read port of commit lane 1 and the count read port of prediction
slot 1, so it is taken in the first cycle of the access phase, or later, in
which no commit of lane 1 is in its first training stage and no request is in
P1. Such a cycle is one in which no lane 1 commit and no request was
accepted in the cycle before. ``s_apb_pready`` stays low until the cycle
after the snapshot, in which the read completes with the ``DBG_ENTRY``
fields. ``DBG_TRIP`` and ``DBG_COUNT`` read the same snapshot without wait
states, until the next read of ``DBG_ENTRY``.

A commit stream that fills lane 1 in every cycle would hold the read without
limit. Counting the first cycle of the access phase as cycle 1,
``s_req_ready`` is therefore held low from cycle ``DBG_WAIT + 1`` (``DBG_WAIT``
is 16) up to and including the cycle in which the snapshot is taken. P1 is then
empty, and the wait ends at the first cycle without a lane 1 commit. The
blocks already in flight bound it, so one read has at most
``DBG_WAIT + 4 * FTQ_DEPTH + 2`` cycles with ``s_apb_pready`` low.

The snapshot shows the state left by the transactions whose effects have
landed, which at a quiet point (section 13.3) is the state that every
transaction so far leaves. A read of an invalid entry reports VALID and GEN
exactly. Its other fields are unspecified.

12 Error behaviour
==================

The block never stalls a commit, a redirect or a flush. The protocol errors
below have the stated effect, and the bound checker ``kx_top_chk`` flags
each one that the table gives a flag from the port transactions alone. It
keeps a copy of every thread's log, in which a slot of a response that hits
and is live (section 5.2) appends a record, a redirect removes the records
younger than its point and a commit retires or orphans the oldest record. Every occurrence of an error is reported once as a
simulator warning whose message begins with ``KX_PROTOCOL`` and the flag
name below. The warning is counted and covered and never stops the run, so
that a test can commit these errors on purpose. A run with any flag
prints the counts since the last reset at its end. Inputs of the first
cycle after reset are ignored and are never flagged.

The errors, their effects and their flags are listed below.

.. list-table::
   :header-rows: 1
   :widths: 26 30 44

   * - Error
     - Effect
     - Flag
   * - Commit whose record is not the oldest
     - The older records retire as orphans one per commit. The speculative
       count of an orphan's entry keeps its advance, so the invariant of
       section 6.1 no longer holds for it. A record 49 to 95 positions
       before a commit's point is younger by the rule of section 4.2, so
       that commit finds no record and the record stays at the head.
     - ``orphan``, raised by every commit lane that finds its thread's
       oldest record older than its own point, so the count equals the rise
       of ``STATUS.ORPHAN``
   * - Commit accepted before or in the cycle of its block's response
     - The record is not retired. A record appended in the commit's cycle is
       not seen, and an older record at the head is removed as an orphan
       (section 6.2).
     - ``early_commit``, raised by a commit lane whose pointer has had no
       response in an earlier cycle since the pointer was last accepted or
       squashed, or whose index is 48 or more
   * - More than 48 blocks of a thread in flight
     - Ready follows section 5.4 alone, so it stays low only while the log
       lacks room, and a block that logs no record is accepted. The excess
       blocks reuse the pointers of older blocks in flight.
     - ``in_flight``, raised by a request accepted while 48 blocks of its
       thread are in flight. A block ends at its slot 1 commit, at a taken
       slot 0, at slot 0 when it has no slot 1 or a redirect names its
       slot 0, at its squash, or at any commit of a younger block. The end of
       a block without a conditional branch is not visible at the ports, so
       such blocks are not counted and can take the thread past 48 without a
       flag.
   * - Redirect naming a block without a delivered response
     - The rewind runs as specified
     - ``redirect_undelivered``, raised by a redirect whose pointer has had
       no response in an earlier cycle since the pointer was last accepted
       or squashed. A block that has fully committed stays delivered.
   * - Record entry outside the commit's set
     - The record is retired as dead
     - ``record_set``, raised by a commit lane that retires a record when
       ``set(s_cmt_pc)`` differs from the set of the slot PC of the
       record's request
   * - ``s_flush_kind`` of 3
     - The flush is ignored
     - ``flush_kind``, raised by every flush of kind 3
   * - Redirect point more than 48 positions before the youngest accepted
       request of its thread
     - Records are removed youngest first while the rule of section 4.2
       finds them younger than the point, and the removal stops at the
       first record that it does not. That record and every older one
       survive and are retired by their commits as usual. The blocks that
       the rule finds younger than the point are squashed, and the other
       blocks stay in flight and delivered. The outcome of a commit of the
       thread accepted from the redirect cycle until ``s_req_ready`` is high
       again is not specified.
     - ``redirect_far``, raised by a redirect whose pointer lies more than
       48 positions before the latest request of its thread, counting a
       request accepted in the same cycle
   * - Redirect point older than a committed slot of its thread
     - Not specified. The speculative count of an entry whose record was
       retired by that slot can differ from the invariant of section 6.1.
     - ``redirect_committed``, raised by a redirect whose point is older
       than the latest slot of its thread committed in an earlier cycle by
       a commit that is not flagged ``early_commit``, when both lie at most
       48 positions before the latest request of the thread
   * - APB access to an unmapped address
     - ``PSLVERR``, no effect
     - ``apb_unmapped``, raised by every transfer that completes with
       ``s_apb_paddr[11:2]`` above the word of ``DBG_COUNT``

13 Observation signals
======================

13.1 Commit results
-------------------

``kx_top`` contains the nets below, which a bound monitor may read. They
report, two cycles after a commit lane is accepted, what that commit did.
Each lane's events appear in acceptance order, one per accepted commit.

==========================  ======  ===============================================
Net                         Width   Meaning
==========================  ======  ===============================================
``obs_cmt_valid``           2       A commit accepted two cycles earlier completes
``obs_cmt_retire``          2       It retired a record (not an orphan)
``obs_cmt_orphan``          2       It removed an orphan
``obs_cmt_live``            2       The retired record was live
``obs_cmt_entry``           16      Entry of the retired record
``obs_cmt_count``           28      Committed count of that entry after learning
``obs_cmt_inval``           2       Learning invalidated the entry (overflow)
``obs_cmt_invert``          2       Learning inverted the entry (section 7.5)
``obs_cmt_attempt``         2       It made an allocation attempt with a token
``obs_cmt_alloc``           2       The attempt allocated
``obs_cmt_alloc_entry``     16      The allocated entry
==========================  ======  ===============================================

Fields other than valid are meaningful only under the bits that qualify
them: entry under retire, inval and invert under live, count under live
without inval, alloc under attempt, and alloc_entry under alloc.

13.2 Entry state
----------------

The flattened entry arrays below hold the current state of every entry, with
entry ``e`` at ``[e*W +: W]``.

==========================  ======  ===============================================
Net                         Width   Meaning
==========================  ======  ===============================================
``obs_valid``               256     valid
``obs_thread``              256     thread
``obs_dir``                 256     dir
``obs_domain``              1024    domain
``obs_tag``                 3072    tag
``obs_trip``                3584    trip
``obs_conf``                768     conf
``obs_age``                 768     age
``obs_gen``                 256     gen
``obs_spec``                3584    speculative count
``obs_commit``              3584    committed count
``obs_busy``                1       Same as ``STATUS.BUSY``
==========================  ======  ===============================================

13.3 Quiet points
-----------------

A cycle is a quiet point when ``obs_busy`` is low and no request, commit,
redirect, flush or register write other than to ``DBG_INDEX`` was accepted
in it or in the four cycles before it. At a quiet point the entry arrays
hold exactly the state that the transactions so far leave: valid and gen for
every entry, and every other field for the valid entries.

14 Parameters
=============

The parameters of ``kx_top`` are listed below. Formal runs use 2 sets, 3 FTQ
entries and 6-record logs of 2 banks, and every rule above holds with 48
replaced by ``FTQ_DEPTH``, 96 by ``LOG_DEPTH`` and 8 by ``LOG_BANKS``.

==============  =======  ====================================================
Parameter       Default  Meaning
==============  =======  ====================================================
``SETS``        64       Sets, a power of two
``FTQ_DEPTH``   48       Blocks in flight per thread
``LOG_DEPTH``   96       Records per log, ``2 * FTQ_DEPTH``
``LOG_BANKS``   8        Records removed per rewind cycle, a power of two
                         that divides ``LOG_DEPTH``
==============  =======  ====================================================
