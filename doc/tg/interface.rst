.. ===========================================================================
.. interface.rst : Kalix-TG direction predictor interface specification
.. ===========================================================================

=================================
Kalix-TG Interface Specification
=================================

1 Design
========

Kalix-TG is the conditional-branch direction predictor of a two-thread
decoupled front end. It is a TAGE-class predictor with one speculative
global history per thread, which is repaired exactly on every redirect. It
predicts up to two conditional branches (slots) of a 32-byte fetch block per
cycle and gives the response two cycles after the request is accepted, the
cycle in which Kalix-LP samples its main prediction, so the two blocks can be
chained.

The predictor has a base table of 2,048 two-bit counters indexed by the
branch address, and four tagged tables T1 to T4 that use the 8, 20, 48 and
120 most recent branch outcomes of the thread. Each tagged table has one
bank per slot of 256 entries, and slot ``s`` of a block always uses bank
``s``. Both threads share every table, and the thread is hashed into every
index and tag.

The block is usable alone and shares no module, port or state with any
other block of the front end.

2 Clocking and reset
====================

The block has one clock ``clk`` and one synchronous active-low reset
``rst_n``. The clock target is 533 MHz (1,876 ps) at the ASAP7 slow corner.
The APB4 slave runs on the same clock.

Cycle 0 after reset is the first cycle in which ``rst_n`` is sampled high.
The first clock edge with ``rst_n`` low discards every transaction accepted
before it, so no response, record write, update, count, stall or repair of
such a transaction appears after that edge.
Reset clears both histories and their head pointers, every checkpoint, every
metadata record's valid bit, every tagged entry (valid, useful, counter and
generation to 0), sets every base counter to 1 and both use-alternate
counters to 8, and sets every register to its reset value. The tag RAMs and
the metadata register file are not cleared, and their contents are never
used without a valid entry or record.

``rst_n`` acts at the clock edge. ``s_req_ready`` and every response
output are formed from state alone, so in the first cycle with ``rst_n``
low they still show what the state before that cycle gives. From the first clock edge with
``rst_n`` low they hold their reset values (low), and ``s_req_ready`` stays
low in cycle 0. ``s_req_valid``,
``s_cmt_valid`` and ``s_rdr_valid`` are ignored while ``rst_n`` is low and in
cycle 0, and an APB access is ignored while ``rst_n`` is low.

3 Ports
=======

Every port is synchronous to ``clk``. A request takes place in a cycle in
which ``s_req_valid`` and the ready bit of its thread are both high. The
ports marked valid only take a transaction in every cycle in which valid is
high. Bit ``s`` of a two-bit field belongs to slot ``s``, and slot ``s`` of
an offset field is bits ``4*s+3:4*s``.

3.1 Prediction request
----------------------

The request port is listed below.

=========================  =====  ===  =============================================
Port                       Width  Dir  Description
=========================  =====  ===  =============================================
``s_req_valid``            1      in   Request valid
``s_req_ready``            2      out  Ready of each thread (bit ``t``), from
                                       registers
``s_req_thread``           1      in   Thread
``s_req_ftq``              7      in   FTQ pointer (wrap bit 6, index 5:0)
``s_req_pc``               34     in   Block address, PC bits 38:5
``s_req_slot_valid``       2      in   Slot holds a conditional branch
``s_req_slot_off``         8      in   Halfword offset of each slot, PC bits 4:1
``s_req_hist_count``       2      in   History bits of the thread's previous
                                       block, 0 to 2
``s_req_hist_dir``         1      in   Direction of the last counted branch of
                                       that block
=========================  =====  ===  =============================================

The front end may change or withdraw a request in any cycle in which the
ready bit of its thread is low. The index must be below ``FTQ_DEPTH``, which is
48 (section 12). No transaction of any port takes place in a cycle with
``rst_n`` low, whatever ready shows.

3.2 Prediction response
-----------------------

The response port is listed below. It has no ready.

=========================  =====  ===  =============================================
Port                       Width  Dir  Description
=========================  =====  ===  =============================================
``m_rsp_valid``            1      out  Response valid
``m_rsp_thread``           1      out  Thread of the request
``m_rsp_ftq``              7      out  FTQ pointer of the request
``m_rsp_dir``              2      out  Predicted direction per slot (1 is taken)
``m_rsp_conf``             4      out  Confidence per slot, 2 bits each
``m_rsp_provider``         6      out  Provider per slot, 3 bits each (0 base,
                                       1 to 4 for T1 to T4)
``m_rsp_alt``              2      out  The alternate gave the slot's direction
=========================  =====  ===  =============================================

Slot ``s`` of ``m_rsp_conf`` is bits ``2*s+1:2*s`` and of ``m_rsp_provider``
bits ``3*s+2:3*s``. Every field of a slot whose request valid bit was clear
is 0, and every response field is 0 in a cycle without a response.

3.3 Commit
----------

The commit port is listed below. It takes one block per cycle, in commit
order, and has no backpressure.

=========================  =====  ===  =============================================
Port                       Width  Dir  Description
=========================  =====  ===  =============================================
``s_cmt_valid``            1      in   Commit valid
``s_cmt_thread``           1      in   Thread
``s_cmt_ftq``              7      in   FTQ pointer of the block
``s_cmt_pc``               34     in   Block address, PC bits 38:5
``s_cmt_slot_valid``       2      in   Slot holds a conditional branch
``s_cmt_slot_off``         8      in   Halfword offset of each slot
``s_cmt_taken``            2      in   Resolved direction per slot
=========================  =====  ===  =============================================

3.4 Redirect
------------

The redirect port has one lane per thread, so both threads can be
redirected in one cycle. Lane ``t`` of ``s_rdr_ftq`` is bits ``7*t+6:7*t``.

=========================  =====  ===  =============================================
Port                       Width  Dir  Description
=========================  =====  ===  =============================================
``s_rdr_valid``            2      in   Redirect of thread ``t`` (bit ``t``)
``s_rdr_ftq``              14     in   FTQ pointer of the point block per thread
=========================  =====  ===  =============================================

3.5 APB4 slave
--------------

The register port is a 32-bit APB4 slave with a 12-bit byte address.

=========================  =====  ===  =============================================
Port                       Width  Dir  Description
=========================  =====  ===  =============================================
``s_apb_psel``             1      in   Select
``s_apb_penable``          1      in   Enable, access phase
``s_apb_pwrite``           1      in   Write
``s_apb_paddr``            12     in   Byte address
``s_apb_pwdata``           32     in   Write data
``s_apb_pstrb``            4      in   Write strobes, ignored
``s_apb_pprot``            3      in   Protection, ignored
``s_apb_pready``           1      out  Ready, always high
``s_apb_prdata``           32     out  Read data
``s_apb_pslverr``          1      out  Error on an unmapped address
=========================  =====  ===  =============================================

4 Formats
=========

4.1 Branch address
------------------

The branch address of slot ``s`` is the 38-bit value ``p = {pc, off}`` of
PC bits 38:1, where ``pc`` is the block address and ``off`` the slot's
offset. In the formulas below ``p[a +: w]`` is the ``w`` bits of ``p`` from
bit ``a`` up, ``^`` is exclusive or, and ``t`` is the thread.

4.2 Entries and counters
------------------------

A tagged entry holds the fields below.

==========  =====  ============================================================
Field       Width  Meaning
==========  =====  ============================================================
valid       1      The entry has been allocated since reset
tag         12     Tag of the branch (section 6.2)
ctr         3      Direction counter, taken when 4 or above
useful      1      The entry gave a right direction where the alternate did not
gen         2      Generation, advanced by every allocation into the entry
==========  =====  ============================================================

A base counter is 2 bits and predicts taken when 2 or above. Counters
saturate at both ends. A tagged counter is weak at 3 and 4, and an entry is
new when its counter is weak and its useful bit is clear.

The confidence of a tagged counter is 3 at 0 or 7, 2 at 1 or 6, and 1 at 2
to 5. The confidence of a base counter is 1 at 0 or 3 and 0 at 1 or 2.

5 Global history
================

5.1 Buffer and insertion
------------------------

Each thread ``t`` has a circular buffer ``buf[t]`` of 256 bits and an 8-bit
head pointer ``head[t]``. Inserting a bit ``b`` writes ``buf[t][head[t]] =
b`` and then increments ``head[t]`` modulo 256. History bit ``j`` of the
thread, counted from 0 for the most recent outcome, is
``h[j] = buf[t][(head[t] - 1 - j) mod 256]``.

A block inserts one bit per conditional branch up to and including its
first taken one. Its bits are carried by the next request of its thread,
because the front end chose that request's address from the block's final
directions. A request inserts them in the cycle of its acceptance, before
its own lookup, as listed below.

====================  ===========================================
``s_req_hist_count``  Bits inserted, in order
====================  ===========================================
0                     none
1                     ``s_req_hist_dir``
2                     0, then ``s_req_hist_dir``
3                     0, then ``s_req_hist_dir`` (protocol error)
====================  ===========================================

After a redirect, the first request of the thread carries the resolved bits
of the point block up to the point. After reset the first request of each
thread carries whatever bits the front end gives, and they are inserted.

5.2 Folded histories
--------------------

Table ``Ti`` uses the ``Li`` most recent bits, with ``L1 = 8``, ``L2 = 20``,
``L3 = 48`` and ``L4 = 120``. A fold of width ``w`` over ``L`` bits is the
``w``-bit value whose bit ``k`` is the exclusive or of every ``h[j]`` with
``j < L`` and ``j mod w = k``. Each table has three folds of the thread's
history.

==========  ======  ========================================================
Fold        Width   Definition
==========  ======  ========================================================
``FI_i``    8       Fold of width 8 over ``Li`` bits (index)
``FT_i``    12      Fold of width 12 over ``Li`` bits (tag)
``FU_i``    11      Fold of width 11 over ``Li`` bits (tag)
``FC_i``    12      ``FT_i ^ (FU_i << 1)``, the combined tag fold
==========  ======  ========================================================

A request is looked up with the folds of its thread's buffer and head
after its own insertion. The block keeps these folds incrementally, and the
result must equal the definition above for every buffer content and head
value.

5.3 Checkpoints
---------------

Each thread has one checkpoint per FTQ index below ``FTQ_DEPTH`` (0 to
47). A request writes its head pointer after its insertion into the
checkpoint of its index. A request with a higher index writes no
checkpoint.

5.4 Redirect and repair
-----------------------

A redirect of thread ``t`` in cycle ``r`` to the point with index ``i``
sets ``head[t]`` to checkpoint ``i`` of ``t``, so the history becomes the
one that the point's lookup used, and the next request of ``t`` inserts the
resolved bits of the point. The buffer itself is not changed. An index of
``FTQ_DEPTH`` or above leaves the head as the request of the same cycle left it
(section 11). The folds are then recomputed from the buffer at the restored
head.

* A request of ``t`` accepted in cycle ``r`` or ``r - 1`` is squashed. It
  gives no response, writes no record and counts no event. Its bits are
  still written into the buffer and its checkpoint is still written, but
  the head pointer takes the restored value.
* The redirect reads the checkpoint before the request of cycle ``r``
  writes it.
* The ready bit of ``t`` is low in cycles ``r + 1`` and ``r + 2``, and
  requests of ``t`` are accepted again from cycle ``r + 3``.
* A redirect of ``t`` in ``r + 1`` or ``r + 2`` restarts the repair from its
  own cycle.
* The other thread is not affected, and both threads can be repaired at
  once.
* A response given in cycle ``r`` or earlier is delivered. The front end
  drops a response that is younger than the point.

The point must be a block whose response was given in cycle ``r`` or
earlier and that has not been committed (section 11).

6 Hash functions
================

6.1 Base index
--------------

The base counter of a branch is entry
``p[10:0] ^ p[21:11] ^ (t << 10)`` of the 2,048-entry base table. The two
slots of one block therefore never share a base counter unless their
offsets are equal.

6.2 Tagged index and tag
------------------------

The index of slot ``s`` in table ``Ti`` (``i`` = 1 to 4) is the 8-bit value
below, and the entry is in bank ``s`` of ``Ti``.

``idx_i = p[7:0] ^ p[8+i +: 8] ^ FI_i ^ (t << 7)``

The tag is the 12-bit value below.

``tag_i = p[11:0] ^ p[12+2*i +: 12] ^ FC_i ^ (t << 11)``

Both are formed from the folds of the request's lookup. At commit they are
formed again from the committed block address and offset and the folds kept
in the block's record.

7 Prediction
============

7.1 Pipeline and ready
----------------------

A request accepted in cycle ``a`` is looked up in ``a + 1`` and responds in
``a + 2`` unless a redirect of its thread squashes it (section 5.4). One
request is accepted per cycle. Every piece of state that a lookup reads
(entries, tags, base counters, the use-alternate counter and ``CTRL.EN``)
is taken as it stands during cycle ``a + 1``, so it includes every update
that landed at the end of cycle ``a`` or earlier and nothing later. One
boundary therefore decides which commits and register writes a lookup sees
(section 8.5).

The ready bit of thread ``t`` is high unless one of the cases below holds.

* The cycle follows a clock edge at which ``rst_n`` was low, or is cycle 0
  after reset.
* The cycle is an allocation stall (section 8.4), which holds both bits
  low.
* The cycle is ``r + 1`` or ``r + 2`` of a redirect of ``t`` in cycle ``r``.

7.2 Provider and alternate
--------------------------

Both slots are looked up whatever their valid bits. A tagged entry hits
when it is valid and its tag equals ``tag_i``. The provider is the table of
the longest history whose entry hits, and the base table when none does.
The alternate is the next longest hitting table below the provider, and the
base table when there is none or the provider is the base table.

7.3 Direction and confidence
----------------------------

The provider direction is the provider counter's direction, and the
alternate direction is that of the alternate. The alternate decides
(``m_rsp_alt`` set) when the provider is a tagged entry that is new
(section 4.2) and the thread's 4-bit use-alternate counter is 8 or above.
The slot's direction and confidence are then those of the alternate's
counter, and otherwise those of the provider's counter.
``m_rsp_provider`` names the provider in both cases.

While ``CTRL.EN`` is clear (as sampled by the lookup) every slot is
predicted from its base counter alone: the provider and the alternate are
the base table and the alternate never decides.

7.4 Metadata record
-------------------

A response writes the metadata record of its thread and FTQ index, and
sets the record's valid bit, when the index is below ``FTQ_DEPTH``. The record holds
the fields below. A commit trains only from them and from the commit's own
fields.

==================  ======================================================
Field               Content
==================  ======================================================
Per slot            Provider (0 to 4), the provider entry's generation,
                    whether the provider was new, whether the alternate
                    decided, the provider direction and the alternate
                    direction
Per block           ``FI_i`` and ``FC_i`` of the four tables
==================  ======================================================

The record holds the lookup of both slots, whatever their valid bits. The
provider generation of a base provider is 0 and is not used.

8 Commit and training
=====================

8.1 Training slots
------------------

A commit in cycle ``c`` reads the record of its thread and FTQ index as it
stands at the start of cycle ``c``, so a response in cycle ``c`` is not
seen. A slot trains when all of the following hold.

* The record's valid bit is set and the index is below ``FTQ_DEPTH``.
* No response of the same thread and index is given in cycle ``c``
  (section 11).
* ``CTRL.EN`` is set, as it stands during cycle ``c + 1`` (every write
  whose access cycle is ``c`` or earlier).
* ``s_cmt_slot_valid`` is set for the slot, and the slot is live: slot 0
  always, slot 1 only when slot 0 is not valid or not taken.

A commit may clear the valid bit of a slot that its request set, as a
front end does for slot 1 of a block that a redirect ended at slot 0, and
that slot then does not train. For a training slot the index and tag of
every table are formed as in
section 6 from the commit's block address, the slot's committed offset and
the record's folds. The predicted direction is the alternate direction
when the alternate decided and the provider direction otherwise.

8.2 Training rules
------------------

The rules below are applied to each training slot, slot 0 before slot 1,
with ``P`` the recorded provider and ``o`` the resolved direction. The
entry of table ``Ti`` is the one at ``idx_i`` in bank ``s``.

1. When ``P`` is a tagged table whose entry's generation equals the recorded
   one, the entry's counter moves one step toward ``o``. When ``P`` is the
   base table, the base counter moves one step toward ``o``.
2. When ``P`` is tagged, its generation matches and the recorded provider
   and alternate directions differ, the entry's useful bit becomes whether
   the provider direction equals ``o``. When ``P`` is tagged, the provider
   was new and the two directions differ, the thread's use-alternate
   counter moves one step up when the alternate direction equals ``o`` and
   one step down otherwise, saturating at 0 and 15.
3. When the predicted direction differs from ``o`` and ``P`` is not T4, the
   entries of every table longer than ``P`` are examined. The shortest of
   them that is invalid or not useful is allocated: its tag becomes
   ``tag_i``, it becomes valid, its generation advances by one modulo 4, its
   counter becomes 4 when ``o`` is taken and 3 otherwise, and its useful bit
   is cleared. When none qualifies, the useful bit of every one of them is
   cleared and the failure is counted.

The rules read the state that every earlier commit left, with no gap
between back-to-back commits. Rule 3 reads valid and useful bits after
rules 1 and 2 of the same slot, which never touch the tables that it
examines. The two slots use different banks. When both slots train one
base counter (equal offsets, a protocol error), the counter takes slot 1's
result, formed from its value before the commit. The use-alternate counter
takes slot 0's step and then slot 1's, each saturating.

8.3 Generation and aliasing
---------------------------

A provider that has been allocated again since the lookup has a new
generation, so rules 1 and 2 leave it alone. The generation has 2 bits, so
an entry allocated a multiple of four times during one block's flight
matches again, and the old block then trains the new owner. This aliasing
is part of the specified behaviour. Rule 3 of the old block applies
whatever the generation.

8.4 Allocation stall
--------------------

An allocation writes the tag of its entry, and no lookup may read that bank
in the write cycle. The stall is decided from the record, the commit's
fields and ``CTRL.EN`` alone: when a commit in cycle ``c`` has a training slot whose
predicted direction differs from ``o`` and whose provider is not T4, both
ready bits are low in cycle ``c + 2``, whether the allocation then succeeds
or fails.

8.5 Visibility
--------------

Every update of a commit accepted in cycle ``c`` (counters, useful bits,
allocations, the use-alternate counter) is seen by every request accepted
in cycle ``c + 3`` or later and by none accepted earlier. Its event counts
and the use-alternate counters in ``USE_ALT`` are seen by a register read
whose access phase is in cycle ``c + 4`` or later.

9 Transactions that meet
========================

Within one cycle the transactions take effect in the order below.

1. Redirects read their checkpoints.
2. The request of the cycle inserts its bits and writes its checkpoint.
3. Redirects set their heads and squash.
4. The commit reads its record, before the response of the cycle writes
   one.

The outcome of every meeting of two transactions on one piece of state is
listed below.

==================================  ==========================================
Meeting                             Outcome
==================================  ==========================================
Commit in ``c`` and lookup of the   The lookup of a request accepted in
same entry, base counter or         ``c + 2`` or earlier sees the old value,
use-alternate counter               one accepted in ``c + 3`` or later the new
Commits in ``c`` and ``c + 1`` to   The second sees the first's update
one entry
Two slots of one commit             Different banks, so no tagged entry is
                                    shared. Base and use-alternate counter as
                                    in section 8.2
Allocation and lookup of one bank   Never in one cycle, because of the stall
Allocation into another block's     That block's rules 1 and 2 skip the entry
provider                            unless the generation aliases
                                    (section 8.3)
Redirect and request of its thread  The request is squashed, and the redirect
in one cycle                        reads the checkpoint first
Redirects of both threads in one    Independent repairs
cycle
Redirect and commit in one cycle    Independent. The commit trains and the
                                    repair restores the history
Commit and response of one record   The commit reads the record before the
in one cycle                        write and trains nothing (section 11)
Commit of a block and a request of  Legal. The commit reads the old record,
its index in one cycle              and the request's checkpoint and record
                                    belong to the new block
Commit of a block and a redirect    Legal. The redirect reads the block's
to it in one cycle                  checkpoint and the commit trains
Two requests of one thread and      The later overwrites the record and the
index in flight                     checkpoint (section 11)
``CTRL`` write and a transaction    A request or commit accepted in the
                                    write's access cycle or later sees the
                                    new ``EN``
Counter clear and an event          An event whose count would land in the
                                    clear's access cycle is lost
==================================  ==========================================

10 Registers
============

10.1 Access
-----------

``s_apb_pready`` is always high, so every access completes in its access
phase. A write takes effect at the end of its access cycle. A read returns
the registers and counters as they are during its access cycle, so it
includes every event whose count landed in an earlier cycle.
``s_apb_prdata`` is defined only in the access phase of a read and
``s_apb_pslverr`` only in an access phase. An access to an unmapped address
sets ``s_apb_pslverr``, reads zero and changes nothing. Address bits 1:0 are ignored. A write to a read-only
register is ignored without an error. Counters are 32 bits and wrap.

10.2 Map
--------

The register map is listed below. Thread ``t`` counters lie at
``0x040 + 0x040*t``, and ``PROV[k]`` at ``0x010 + 4*k`` for ``k`` = 0 to 4.

=============  ================  ======  ============  =============================
Offset         Name              Access  Reset         Description
=============  ================  ======  ============  =============================
0x000          ``ID``            RO      0x4B540100    Block identifier and version
0x004          ``CTRL``          RW      0x00000001    Enable and counter clear
0x008          ``STATUS``        RO      0x00000000    Repair and stall
0x00C          ``USE_ALT``       RO      0x00000088    Use-alternate counters
0x010 + 4*k    ``PROV[k]``       RO      0x00000000    Slots predicted with provider
                                                       ``k``, both threads
0x040 + 0x00   ``PRED[t]``       RO      0x00000000    Slots predicted
0x040 + 0x04   ``ALT[t]``        RO      0x00000000    Slots whose alternate decided
0x040 + 0x08   ``TRAIN[t]``      RO      0x00000000    Slots trained
0x040 + 0x0C   ``MISP[t]``       RO      0x00000000    Trained slots mispredicted
0x040 + 0x10   ``ALLOC[t]``      RO      0x00000000    Entries allocated
0x040 + 0x14   ``FAIL[t]``       RO      0x00000000    Allocation failures
0x040 + 0x18   ``RDR[t]``        RO      0x00000000    Redirects
=============  ================  ======  ============  =============================

10.3 Fields
-----------

The register fields are listed below. Bits not listed read zero and are
ignored on a write.

=============  ======  ======================================================
Register       Bits    Field
=============  ======  ======================================================
``CTRL``       0       ``EN``: tagged prediction and training enabled
``CTRL``       1       ``CLR``: writing 1 clears every event counter
                       (not the use-alternate counters), reads 0
``STATUS``     1:0     ``REPAIR``: bit ``t`` is set in the cycles in which
                       the ready bit of ``t`` is low for a repair, in the
                       access cycle
``STATUS``     2       ``STALL``: the access cycle is an allocation stall
``USE_ALT``    3:0     Use-alternate counter of thread 0
``USE_ALT``    7:4     Use-alternate counter of thread 1
=============  ======  ======================================================

10.4 Events
-----------

Each counter counts the events below, in the cycle given. A count that lands
in cycle ``x`` is seen by reads whose access phase is in ``x + 1`` or later.

==================  =====================================================  ===========
Counter             Event                                                  Lands in
==================  =====================================================  ===========
``PRED[t]``         Valid slot of a response of thread ``t``               ``a + 2``
``ALT[t]``          Valid slot of such a response whose alternate decided  ``a + 2``
``PROV[k]``         Valid slot of a response with provider ``k``           ``a + 2``
``TRAIN[t]``        Training slot of a commit of ``t``                     ``c + 3``
``MISP[t]``         Training slot whose predicted direction was wrong      ``c + 3``
``ALLOC[t]``        Allocation by rule 3                                   ``c + 3``
``FAIL[t]``         Rule 3 with no entry to allocate                       ``c + 3``
``RDR[t]``          Redirect of ``t``                                      ``r``
==================  =====================================================  ===========

A counter with two events in one cycle (both slots of a block) counts both.
``CTRL.CLR`` in access cycle ``w`` zeroes every counter at the end of
``w``, and the counts that land in ``w`` are lost.

11 Protocol errors
==================

The cases below are errors of the front end. Each is flagged by the bound
checker with a warning that starts with ``KX_TG_PROTOCOL`` and the name
given, and each has the outcome given, so that the model can follow it.
A block is in flight from its acceptance until its commit, and a block is
dead when it is younger (accepted later by the same thread) than a later
redirect point of its thread, or squashed, until its index is requested
again. A block is in flight through the end of its commit cycle, so a
redirect to it in that cycle is legal, and so is a request of its index in
that cycle, which the commit frees.

Blocks of a thread are ordered by acceptance, whatever their FTQ pointers.
The point of a redirect to index ``i`` is the youngest block of the thread
accepted at ``i`` since reset, in any state, also at an index of
``FTQ_DEPTH`` or above. The redirect kills every block of the thread that
was accepted after its point and is not committed, also when the point is
an error (``rdr_point``). When no block of the thread has been accepted at
``i`` since reset, the redirect kills only the requests that it squashes.

A request of a live index (``req_live``) leaves the older block in flight
beside the new one. A commit of that index refers to the oldest block of
the index that is not committed, dead or not, and retires that block alone,
so the younger stays in flight for the next commit of the index. At most
four blocks are kept per index, and the oldest is forgotten when a fifth is
accepted.

================  ============================================  ==========================================
Name              Case                                          Outcome
================  ============================================  ==========================================
``hist_count``    ``s_req_hist_count`` is 3                     Inserted as two bits (section 5.1)
``req_index``     Request with an index of ``FTQ_DEPTH`` or     Responds, writes no checkpoint and no
                  above                                         
                                                                record
``req_live``      Request of an index of its thread whose       The new request overwrites the checkpoint
                  block is in flight and not dead               and, at its response, the record
``rdr_point``     Redirect to a block that has not responded    The head is restored from the checkpoint
                  by the redirect's cycle, is committed, dead   as it stands, or kept for an index of
                  or never requested, or to an index of         ``FTQ_DEPTH`` or above, and the repair
                  ``FTQ_DEPTH`` or above                        runs as usual
``cmt_record``    Commit of a block that has not responded      Trains from the stored record when its
                  before the commit's cycle, was squashed, is   valid bit is set, and nothing otherwise.
                  dead, already committed, whose record was     In the response cycle of its own thread
                  overwritten, or with an index of              and index it trains nothing
                  ``FTQ_DEPTH`` or above
``cmt_fields``    Commit whose block address or offsets differ  Trains with the commit's fields and the
                  from its request's, or that sets a slot       stored record
                  valid bit that its request left clear
``slot_off``      Request or commit with both slots valid at    Both slots are looked up and trained. The
                  one offset                                    base counter takes slot 1's result
================  ============================================  ==========================================

12 Parameters
=============

The sizes below are parameters of ``kx_tg_top``, so the formal proofs and
the layout can run at reduced sizes. The port widths do not change with
them. The formulas of sections 5 and 6 take the widths given. The base
index is ``p[BASE_W-1:0] ^ p[BASE_W +: BASE_W] ^ (t << (BASE_W-1))``, the
tagged index is ``p[IDX_W-1:0] ^ p[IDX_W+i +: IDX_W] ^ FI_i ^
(t << (IDX_W-1))``, ``FI_i`` is ``IDX_W`` bits wide and the tag is
unchanged. Whenever the two slots of a commit train one base counter, slot
1's result is taken (section 8.2).

==============  =======  =====================================================
Parameter       Default  Meaning
==============  =======  =====================================================
``FTQ_DEPTH``   48       Checkpoints and records per thread
``BASE_W``      11       Base table index width (2,048 counters)
``IDX_W``       8        Tagged bank index width (256 entries per bank)
``HIST_W``      8        History buffer pointer width (256 bits)
``LEN1``        8        History length of T1
``LEN2``        20       History length of T2
``LEN3``        48       History length of T3
``LEN4``        120      History length of T4
==============  =======  =====================================================

Legal parameters keep ``2 * FTQ_DEPTH + LEN4 + 2`` at or below
``2**HIST_W``, so a repair never needs a bit that has been overwritten,
``FTQ_DEPTH`` at or below 64, ``IDX_W`` at 3 or more, and the lengths
increasing from ``LEN1`` to ``LEN4``, each 2 or more and ``LEN4`` below
``2**HIST_W``.
