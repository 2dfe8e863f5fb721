.. ===========================================================================
.. interface.rst : Kalix-UC micro-op cache interface specification
.. ===========================================================================

=================================
Kalix-UC Interface Specification
=================================

1 Design
========

Kalix-UC is the micro-op cache of a two-thread decoupled front end. It holds
the micro-ops that the decoders produced for 32-byte fetch windows and
returns them, up to six per cycle, for later fetches of the same windows. The
ways of every set are partitioned between the two threads, and an
invalidation by physical line removes every cached copy of that line.

The cache has 32 sets of 8 ways. A way holds one line of up to 6 micro-ops.
A run is the micro-ops of the instructions that start in one window from an
entry offset up to an end offset, and it takes 1 to 3 lines of one set, so a
run holds at most 18 micro-ops. The cache is physically indexed and tagged.
Line metadata is held in flops and micro-op data in a single-port RAM of one
word per line.

The block is usable alone and shares no module, port or state with any
other block of the front end.

2 Clocking and reset
====================

The block has one clock ``clk`` and one synchronous active-low reset
``rst_n``. The clock target is 533 MHz (1,876 ps) at the ASAP7 slow corner.
The APB4 slave runs on the same clock.

Reset clears every line, every pseudo-LRU tree, the fill buffer, the
install, the lookup pipeline, both epochs and every counter, and sets every
register to its reset value. The data RAM is not cleared and its contents
are never returned without a valid line. No state relies on its initial
value.

``s_req_ready`` is low while ``rst_n`` is low and in the first cycle after
it rises. ``m_rsp_valid`` and ``m_epoch`` are registers that hold their
reset values from the first clock edge with ``rst_n`` low, so only the
cycle before that edge can show unknown values. Every other input is ignored while ``rst_n`` is low.

3 Ports
=======

Every port is synchronous to ``clk``. A transaction on a valid/ready port
takes place in a cycle in which both valid and ready are high. The ports
marked valid only take a transaction in every cycle in which valid is high.

3.1 Lookup request
------------------

The request port is listed below.

==========================  =====  ===  ============================================
Port                        Width  Dir  Description
==========================  =====  ===  ============================================
``s_req_valid``             1      in   Request valid
``s_req_ready``             1      out  Request ready, from a register
``s_req_thread``            1      in   Thread
``s_req_ftq``               6      in   FTQ pointer, returned with every response
``s_req_addr``              39     in   Window physical address (bits 43:5)
``s_req_entry``             5      in   Entry offset, first byte to deliver
``s_req_exit``              5      in   Exit offset, start of the block's last
                                        instruction (31 when the block runs to
                                        the end of the window)
==========================  =====  ===  ============================================

3.2 Lookup response
-------------------

The response port is listed below. Slot ``i`` of ``m_rsp_uop`` is bits
``64*i+63:64*i`` and slot ``i`` of ``m_rsp_uop_off`` is bits ``5*i+4:5*i``.

==========================  =====  ===  ============================================
Port                        Width  Dir  Description
==========================  =====  ===  ============================================
``m_rsp_valid``             1      out  Response valid
``m_rsp_ready``             1      in   Response ready
``m_rsp_thread``            1      out  Thread of the request
``m_rsp_ftq``               6      out  FTQ pointer of the request
``m_rsp_hit``               1      out  The request hit
``m_rsp_last``              1      out  Last response of the request
``m_rsp_count``             3      out  Micro-ops in this response, 0 to 6
``m_rsp_uop``               384    out  Micro-op payloads, slots 0 to 5
``m_rsp_uop_off``           30     out  Byte offset of the instruction of each
                                        micro-op
``m_rsp_end``               6      out  End offset, on the last response of a hit
==========================  =====  ===  ============================================

3.3 Fill
--------

The fill port is listed below. It has no ready. Fields marked first are
read on a first beat only, and ``s_fill_end`` on a last beat only.

==========================  =====  ===  ============================================
Port                        Width  Dir  Description
==========================  =====  ===  ============================================
``s_fill_valid``            1      in   Beat valid
``s_fill_thread``           1      in   Thread of the beat
``s_fill_first``            1      in   First beat of a run
``s_fill_last``             1      in   Last beat of a run
``s_fill_addr``             39     in   Window physical address (bits 43:5), first
``s_fill_entry``            5      in   Entry offset of the run, first
``s_fill_ticket``           8      in   Epoch sampled for the run's bytes, first
``s_fill_count``            3      in   Micro-ops in this beat, 1 to 6
``s_fill_uop``              384    in   Micro-op payloads, slots 0 to 5
``s_fill_uop_off``          30     in   Byte offset of the instruction of each
                                        micro-op
``s_fill_end``              6      in   End offset of the run, last
==========================  =====  ===  ============================================

3.4 Invalidation, flush and redirect
------------------------------------

The valid-only control ports are listed below.

==========================  =====  ===  ============================================
Port                        Width  Dir  Description
==========================  =====  ===  ============================================
``s_inv_valid``             1      in   Invalidation valid
``s_inv_line``              38     in   Physical line address (bits 43:6)
``s_flush_valid``           1      in   Flush valid
``s_flush_all``             1      in   Flush both threads (1) or one thread (0)
``s_flush_thread``          1      in   Thread of a one-thread flush
``s_rdr_valid``             1      in   Redirect valid
``s_rdr_thread``            1      in   Thread of the redirect
==========================  =====  ===  ============================================

3.5 Epochs
----------

The epoch outputs are registers. Bits 7:0 hold the epoch of thread 0 and
bits 15:8 that of thread 1.

==========================  =====  ===  ============================================
Port                        Width  Dir  Description
==========================  =====  ===  ============================================
``m_epoch``                 16     out  Current epoch of each thread
==========================  =====  ===  ============================================

3.6 APB4 slave
--------------

The register port is a 32-bit APB4 slave with a 12-bit byte address.

==========================  =====  ===  ============================================
Port                        Width  Dir  Description
==========================  =====  ===  ============================================
``s_apb_psel``              1      in   Select
``s_apb_penable``           1      in   Enable, access phase
``s_apb_pwrite``            1      in   Write
``s_apb_paddr``             12     in   Byte address
``s_apb_pwdata``            32     in   Write data
``s_apb_pstrb``             4      in   Write strobes, ignored
``s_apb_pprot``             3      in   Protection, ignored
``s_apb_pready``            1      out  Ready, always high
``s_apb_prdata``            32     out  Read data
``s_apb_pslverr``           1      out  Error on an unmapped address
==========================  =====  ===  ============================================

4 Formats
=========

4.1 Addresses, set and tag
--------------------------

A window address ``w`` is physical address bits 43:5 and a line address is
bits 43:6. With ``SET_W = log2(SETS)`` the set of a window is ``w[SET_W-1:0]``
(address bits 9:5 at 32 sets) and its tag is ``w[38:SET_W]`` (address bits
43:10, 34 bits). The window whose address bit 5 is 0 is the lower window of
its line, the other one the upper window.

4.2 Micro-ops and offsets
-------------------------

A micro-op is an opaque 64-bit payload with the 5-bit byte offset, inside
its window, at which its instruction starts. The micro-ops of one instruction
carry one offset and may be split across two lines of a run. Within a run
the offsets never decrease. The end offset of a run (0 to 63) is the byte,
counted from the window start, at which the run's last instruction ends, so
it can lie past the window in the lower window of a line.

4.3 Line metadata
-----------------

Each way holds the fields below. Every line of a run holds the run's thread,
tag and entry offset, and the line of the highest part holds ``last``.

============  =====  ======================================================
Field         Width  Meaning
============  =====  ======================================================
valid         1      The way holds a line of a run
thread        1      Thread of the run
tag           34     Tag of the run's window
entry         5      Entry offset of the run
part          2      Position of the line in its run, 0 to 2
last          1      The line is the last of its run
first         5      Offset of the line's first micro-op
end           6      End offset of the run
============  =====  ======================================================

The key of a line is its thread, tag and entry offset. All lines of one key
in one set form one run.

4.4 Data word
-------------

The RAM word of a line holds 6 micro-op slots and the micro-op count. Slot
``i`` is bits ``69*i+68:69*i`` as the offset in bits 68:64 and the payload in
bits 63:0. The count is bits 416:414.

5 Lookup
========

5.1 Hit and parts
-----------------

A request of thread ``t`` for window ``w`` with entry offset ``e`` and exit
offset ``x`` hits when ``CTRL.EN`` is set in the cycle of its acceptance,
``x >= e``, and a valid line of ``set(w)`` with part 0 holds thread ``t``,
``tag(w)`` and entry offset ``e``.
Every other request misses. The run of a hit is the set's lines of that
key.

Part 0 of a hit is always needed. Part ``k`` (1 or 2) is needed when part
``k - 1`` is needed and not last, and the first offset of part ``k`` is at
most ``x``. Parts that are not needed are not read.

5.2 Responses
-------------

A hit returns one response per needed part, in part order. A response
carries the micro-ops of its line whose offset is at most ``x``, in slot
order, and its count. Slots at and above the count are zero. A miss returns
one response with ``m_rsp_hit`` clear, ``m_rsp_last`` set, count 0 and every
payload field zero.

The response of the last needed part has ``m_rsp_last`` set and gives the
end offset:

* the offset of the first micro-op of that line whose offset is above ``x``,
  when there is one,
* otherwise the first offset of the next part, when that line is not the
  run's last,
* otherwise the run's end offset.

``m_rsp_end`` is zero on every other response. A run that ends before the
exit therefore returns its end offset, at which the front end continues
with a new request or through the decoders.

Responses are returned in the order in which their requests were accepted,
and the responses of one request are consecutive. ``m_rsp_valid`` stays set
and the response fields stay stable until the handshake, except when the
response is squashed (section 6).

5.3 State seen by a request
---------------------------

A request accepted in cycle ``c`` sees every kill, eviction and install
commit of cycles up to and including ``c`` and none of a later cycle
(section 10). The micro-ops that it returns are exactly those that the
lines of its run held when it was accepted, even when a kill invalidates
them later, because a line that a request holds is never rewritten
(section 8.3).

A hit touches the pseudo-LRU tree of its set with every line of its run,
needed or not (section 8.4). It is counted as a hit and touches the
tree also when it is squashed later.

5.4 Timing and ready
--------------------

A request accepted in cycle ``c`` is compared in cycle ``c + 1``. Its first
response is valid at the earliest in cycle ``c + 4``. Each further part of
a hit takes one more cycle.

``s_req_ready`` is a register output gated by ``rst_n``, and it never
depends combinationally on another input. It is low in reset and in the first cycle after it, and it is
low when the lookup pipeline could not take two more requests. With
``m_rsp_ready`` high, requests that miss or hit a one-line run can be
accepted in every cycle and return one response per cycle. Runs of two or
three needed lines take one cycle per line and lower ready when requests
arrive faster. ``m_rsp_ready`` may be low in any cycle, and no response is
lost.

6 Redirect
==========

A redirect of thread ``t`` in cycle ``r`` squashes every request of ``t``
accepted in cycle ``r`` or earlier whose last response has not completed
its handshake in cycle ``r`` or earlier. From cycle ``r + 1`` no response of
a squashed request is presented, and ``m_rsp_valid`` may fall in cycle ``r +
1`` without a handshake in cycle ``r``. A response of ``t`` that completes
its handshake in cycle ``r`` is delivered. Requests of the other thread are
not affected.

A squashed request releases the ways that it holds in the cycle after the
redirect. Its compare, its hit count and its pseudo-LRU touch are not
undone.

7 Fill
======

7.1 Beats and runs
------------------

A run is filled as 1 to 3 beats of one thread, one line per beat, from the
first beat (``s_fill_first`` set) to the last (``s_fill_last`` set). A beat
can be first and last. At most one beat arrives per cycle, and beats of the
two threads may interleave freely. Each thread assembles at most one run at
a time.

A beat with a count of 1 to 6 carries the micro-ops of slots 0 to
``count - 1``. The first micro-op of the first beat has the entry offset,
and the offsets of a run never decrease across its beats. The end offset is
above the offset of the run's last micro-op.

7.2 Fill buffer
---------------

Runs are assembled in a fill buffer of ``FILL_LINES`` lines (8) and
``FILL_RUNS`` run headers (4). A first beat takes a header and a line and
every other beat a line. When both threads are active (section 9.1) each
thread may hold at most half of the lines and half of the headers, so one
thread's fills never take space from the other's. When one thread is active
it may hold all of them. A beat takes a header or a line only when both its
thread's share and the whole buffer have room, so after a change to both
active a thread above its half takes nothing until it is back within it.

A beat in cycle ``x`` sees the buffer as it was at the start of ``x``. A
run's header and lines are released at the end of the cycle in which it is
dropped or its install ends (section 8.5).

7.3 Beat rules
--------------

Each thread's assembly is idle, open (a run is being assembled) or dropping
(the beats of a dropped run are discarded up to its last beat). A beat of
thread ``t`` in cycle ``x`` is handled in the order below, and a drop ends
the handling. A dropped run is counted once, in ``DROP[t]`` of its cause
(section 11.3).

1. A first beat while ``t`` is open drops the open run (restart). The new
   run is then handled as a first beat in the idle state. A first beat while
   ``t`` is dropping ends that drop silently first.
2. A beat that is not first while ``t`` is idle is discarded and counted as
   an orphan. While ``t`` is dropping it is discarded silently, and a last
   beat ends the drop.
3. When ``CTRL.EN`` is clear, or ``t`` is not active while the other thread
   is (section 9.1), the run is dropped (off).
4. A count of 0 or above 6, an offset below the previous offset of the run,
   a first beat whose first micro-op offset is not the entry offset, or a
   last beat whose end offset is not above its last micro-op offset, drops
   the run (malformed).
5. A beat that would be the run's fourth line drops the run (length).
6. When the buffer has no free header for a first beat, or no free line for
   any beat, within the share of ``t``, the run is dropped (space).
7. On a last beat, an end offset above 32 in an upper window drops the run
   (cross), because its last instruction would end in the next line and the
   invalidation of that line could not find it.
8. On a last beat, a ticket that differs from the epoch of ``t`` drops the
   run (stale). The epoch compared is the one after the advances of cycle
   ``x`` (section 9.4).
9. Otherwise a last beat completes the run, and it joins the install queue.

A dropped run that was not on its last beat leaves ``t`` dropping, else
idle. Completed runs are installed one at a time, in completion order.

8 Install
=========

8.1 Steps
---------

The run at the head of the install queue, of thread ``t``, set ``S``, ``n``
lines and key ``K``, takes at most one step per cycle. A step in cycle
``x`` is evaluated on the state at the start of ``x``: the line valid bits
and the mode that the transactions of earlier cycles left, and the trees and
held ways without the hit of the request accepted in cycle ``x - 1``, whose
compare in cycle ``x`` touches and holds only from the end of ``x``. Its
effect takes place in its own cycle together with that cycle's kills.

1. Replace. When a valid line of key ``K`` is in ``S``, every line of that
   run is freed.
2. Place. The halves of ``t`` are both halves when ``t`` owns all 8 ways,
   otherwise its own half (section 9.1). A way is free when it is invalid
   and not held. When a half of ``t`` has ``n`` free ways, the lowest such
   half is chosen and its ``n`` lowest-numbered free ways are the targets,
   in increasing order for parts 0 to ``n - 1``.
3. Evict. Otherwise the half is that of ``t`` when both threads are active,
   or the half to which the root of the tree of ``S`` points. The candidate
   is the run that owns the pseudo-LRU way of that half when that way is
   valid and the run has no held line. Otherwise it is the run that owns
   the lowest-numbered valid way of the half whose run has no held line.
   The candidate's lines are all freed. When every valid run of the half
   has a held line the install waits, at most until the responses that hold
   those lines complete.

Freed lines are invalid from the next cycle on. Every line of a run lies in
one half of its set, also when one thread owns all 8 ways. A request
accepted in cycle ``x - 1`` does not see a step of cycle ``x`` (section 10),
so it can hit a run that the step frees and still returns that run, whose
ways it holds from cycle ``x + 1`` on.

8.2 RAM writes
--------------

After the place step each line of the run is written to its target way,
one line per cycle in part order, from the cycle after the place step on.
A line is written in the first cycle in which no lookup read uses the RAM
port, or in which it takes the port. A line takes the port at the latest
after ``FILL_WAIT`` cycles (section 11.3) in which it found the port in
use, and the lookup read of that cycle then waits.

A lookup read uses the port only for a needed part of a hit (section 5.1),
so a miss never uses it. A request squashed by a redirect in cycle ``r``
(section 6) uses the port in cycle ``r`` at the latest.

8.3 Held ways
-------------

A way is held by a request from the second cycle after its acceptance, when
it is a needed part of the request's hit, up to and including the cycle in
which the response of that part completes its handshake, or up to and
including the cycle of the redirect that squashes the request. A held way
is never a target, so a line is never rewritten while a request still has
to return it.

8.4 Pseudo-LRU
--------------

Each set has a tree of 7 bits. Bit 0 is the root over the halves, bits 1
and 2 are the nodes over ways 0 to 3 and 4 to 7, and bits 3 to 6 are the
nodes over ways 0 and 1, 2 and 3, 4 and 5, and 6 and 7. A node at 0 points
to its lower-numbered side. The pseudo-LRU way of a half follows its node
and the leaf node below it. A touch of way ``w`` sets every node on the path
of ``w`` to point away from ``w``. The root is touched also while both
threads are active.

A touch of a run touches its lines together. Every node with a line of the
run below it is set to point to its side with fewer lines of the run, and
to its lower-numbered side when both sides hold equally many. Other nodes
keep their value. For a single line this is the touch of its way, and a
run of three lines in ways 0, 1 and 2 leaves way 3 as the pseudo-LRU way
of its half.

Trees are touched by hits (section 5.3) and by install commits, each with
its whole run. A hit of a request accepted in cycle ``c``
touches at the end of cycle ``c + 1``, before the commit of that cycle
touches, so an install step of cycle ``c + 1`` does not see it.

8.5 Commit
----------

In the cycle after its last RAM write the install ends. The run's lines
become valid, with the fields of section 4.3, when the epoch of ``t`` has
not advanced since the cycle of the run's last beat, up to and including
the end cycle. Otherwise the written ways stay invalid and the run is
counted as stale. Because the last beat compared the ticket with the epoch
after that cycle's advances, this is the ticket compare of section 7.3
carried forward, and it holds also when the 8-bit epoch wraps while the run
waits in the install queue. An install can also end as stale before its
last write, in the cycle that section 8.6 gives, and it then takes no
further step or write. Lines of a run never become valid one at a time, so
a run is whole or absent.

8.6 Timing
----------

A run reaches the head of the install queue in the cycle after its last
beat when no other run is queued, and otherwise in the cycle after the
install ahead of it ends. From that cycle up to its end the install takes
a step, a write or its end in every cycle but those of the waits below. It
takes one step per cycle up to and including the place step, and waits
only in a cycle in which the evict step has no candidate (section 8.1). It
then writes its lines as section 8.2 gives, waiting for the port, and ends
in the cycle after the last write (section 8.5).

A run of ``n`` lines that reaches the head in cycle ``h``, finds ``n`` free
ways in a half and finds the port free therefore takes its place step in
cycle ``h``, writes in cycles ``h + 1`` to ``h + n`` and commits in cycle
``h + n + 1``. A request accepted in that cycle or later hits the run
(section 10). A run whose last beat is in cycle ``b`` and that finds the
queue empty is thus visible from cycle ``b + n + 2``, and queued runs
install back to back in ``n + 2`` cycles each. Each replace or evict step,
each cycle of waiting for a candidate and each cycle of waiting for the
port adds one cycle.

An install whose thread's epoch advances after the cycle of its run's last
beat ends as stale. With ``a`` the first cycle of such an advance, the
install ends in cycle ``a`` when that is the cycle after its last write.
Otherwise it ends in cycle ``a + 1`` or, when the run reaches the head
later, in the cycle in which it reaches the head. It takes no step or write
in the cycle in which it ends, while a step or write of cycle ``a`` itself
still takes place.

9 Partitions, invalidation, flush and epochs
============================================

9.1 Partitions
--------------

``CTRL.ACTIVE`` holds one bit per thread, and both bits clear act as both
set. When both threads are active, thread 0 owns ways 0 to 3 and thread 1
ways 4 to 7. When one thread is active it owns all 8 ways, and the other
thread owns none and has its fills dropped, while its requests still look
up. A hit needs the thread to match, so a thread never reads a line of the
other thread.

9.2 Mode changes
----------------

A ``CTRL`` write acts in the cycle after its access phase. When it makes
both threads active from one, it kills in that cycle every line held outside
its owner's half and advances both epochs. When it leaves a thread without
ways, from both active to one or from one owner to the other, it advances
the epoch of the thread that loses its ways. Other changes have no effect on
lines or epochs. The new partitions apply to fill beats and install steps
from the cycle after the one in which the change acts, while ``CTRL.EN``
applies from the cycle after the access phase like every other field.

9.3 Invalidation and flush
--------------------------

An invalidation of line ``L`` kills, in its cycle, every valid line of
either thread in the two sets of ``L`` (its lower and upper window) whose
tag matches ``L``, and advances both epochs. A flush kills every line of
one thread or of both, and advances the epoch of each thread flushed.

9.4 Epochs
----------

Each thread has an 8-bit epoch, 0 after reset. An epoch advances by one, in
a cycle with any number of advances of that thread, and ``m_epoch`` shows
the new value from the next cycle. The fetch unit samples its thread's
epoch in the cycle in which it reads a window's bytes from the instruction
cache and returns it as the ticket of the fill.

The integrator must apply an invalidation to this cache in the same cycle
as to the instruction cache or later, never earlier, and must deliver a fill
within 255 epoch advances of its sample. Under these rules a fill decoded
from bytes read before the instruction cache dropped a line carries an old
ticket, so it is never installed, and a request accepted in or after the
cycle of an invalidation never returns the old micro-ops.

10 Transaction order
====================

The transactions of one cycle take effect in this order: flush,
invalidation and mode-change kills with the install's replace and evict
steps, then the install commit, then the request accepted in that cycle.
Fill beats see the epochs after the advances of their cycle and the buffer
as it was at the start of the cycle.

The outcome where transactions meet on one set, way or run is listed below.

==========================================  =======================================
Meeting                                     Outcome
==========================================  =======================================
Invalidation during a multi-line hit of     The request returns the old micro-ops
its line, accepted before the cycle of the  of every needed part. A request accepted
invalidation                                in or after that cycle misses
Invalidation of a run during its install    Epochs advance, so the install ends as
                                            stale and the run is not installed
Invalidation in the cycle of an install     The commit sees the advance and the run
commit of that line                         is not installed
Install commit and a request of its run     A request accepted in the commit cycle
                                            or later hits, an earlier one misses
Fill that replaces a run held by a request  The old run is freed at the replace
in L1                                       step. The request returns the old run,
                                            and the new run is placed in other ways
Both threads filling runs of one set back   Installed one after the other in
to back                                     completion order, each in its own
                                            partition
Mode change during an install               Epochs advance and the install ends
                                            as stale (to both active), or the
                                            deactivated thread's install ends as
                                            stale
Redirect in the cycle of a response         The response completes and the rest
handshake of its thread                     of its request is squashed
Redirect and request of its thread in one   The request is squashed
cycle
Flush or invalidation and a fill beat in    The beat compares its ticket with the
one cycle                                   advanced epoch
Two kills of one line in one cycle          One kill, one epoch advance per thread
Replace or evict step of a run and a        The request hits and returns the
request of that run accepted in the cycle   freed run, and the ways stay held
before                                      until its responses complete
==========================================  =======================================

11 Registers
============

11.1 Access
-----------

``s_apb_pready`` is always high, so every access completes in its access
phase. A write takes effect in the cycle after its access phase. A read
returns the registers and counters as they were at the start of its access
phase, so it includes every event of earlier cycles. An access to an
unmapped address sets ``s_apb_pslverr``, reads zero and changes nothing.
Address bits 1:0 are ignored. A
write to a read-only register is ignored without an error.

11.2 Map
--------

The register map is listed below. Thread ``t`` counters lie at ``0x040 +
0x040*t``.

=============  ===============  ======  ============  ==============================
Offset         Name             Access  Reset         Description
=============  ===============  ======  ============  ==============================
0x000          ``ID``           RO      0x4B550100    Block identifier and version
0x004          ``CTRL``         RW      0x00000007    Enable, active threads, clear
0x008          ``FILL_WAIT``    RW      0x00000004    Install wait for the RAM port
0x00C          ``STATUS``       RO      0x00000000    Install, assembly and epochs
0x010          ``INV_COUNT``    RO      0x00000000    Invalidations
0x014          ``INV_LINES``    RO      0x00000000    Lines killed by invalidations
0x040 + 0x00   ``REQ[t]``       RO      0x00000000    Requests accepted
0x040 + 0x04   ``HIT[t]``       RO      0x00000000    Requests that hit
0x040 + 0x08   ``UOPS[t]``      RO      0x00000000    Micro-ops delivered
0x040 + 0x0C   ``INSTALL[t]``   RO      0x00000000    Runs installed
0x040 + 0x10   ``DROP[t][k]``   RO      0x00000000    Runs dropped by cause ``k``,
                                                      at ``0x050 + 4*k``
=============  ===============  ======  ============  ==============================

11.3 Fields
-----------

The register fields are listed below. Bits not listed read zero and are
ignored on write.

=============  ======  ============  =============================================
Register       Bits    Field         Description
=============  ======  ============  =============================================
``CTRL``       0       EN            Lookups and fills enabled
``CTRL``       2:1     ACTIVE        Active threads, bit 1 thread 0, bit 2
                                     thread 1
``CTRL``       8       CLEAR         Write 1 to clear every counter, reads 0
``FILL_WAIT``  3:0     WAIT          Cycles an install line waits for the port
``STATUS``     0       BUSY          A run is installing or waits to install
``STATUS``     1       OPEN0         Thread 0 is open or dropping
``STATUS``     2       OPEN1         Thread 1 is open or dropping
``STATUS``     15:8    EPOCH0        Epoch of thread 0
``STATUS``     23:16   EPOCH1        Epoch of thread 1
=============  ======  ============  =============================================

A write of ``CTRL.CLEAR`` clears every counter at the end of its access
phase, so events of that cycle are not counted. A counter can advance by
more than one in a cycle, for example ``DROP[t][7]`` when a last beat and an
install end of thread ``t`` are both stale.

Every counter has 32 bits and wraps. The events that the counters count and
the cycle in which each counts are listed below.

================  ==============================================  ==================
Counter           Event                                           Cycle
================  ==============================================  ==================
``REQ[t]``        A request of ``t`` is accepted                   Acceptance
``HIT[t]``        An accepted request of ``t`` hits                Acceptance + 1
``UOPS[t]``       The count of a response of ``t``                 Handshake
``INSTALL[t]``    A run of ``t`` becomes valid                     Install end
``DROP[t][k]``    A run of ``t`` is dropped with cause ``k``       Beat, install end
``INV_COUNT``     An invalidation                                  Invalidation
``INV_LINES``     Valid lines at the start of the cycle that the   Invalidation
                  invalidation matches
================  ==============================================  ==================

The drop causes are listed below.

=====  ============  ================================================
``k``  Cause         Meaning (section 7.3)
=====  ============  ================================================
0      ``OFF``       Disabled, or the thread is not active
1      ``ORPHAN``    A beat that is not first with no open run
2      ``MALFORM``   A count, offset or end offset outside the rules
3      ``LENGTH``    A fourth line
4      ``SPACE``     No free header or line in the thread's share
5      ``RESTART``   A first beat while a run of the thread is open
6      ``CROSS``     End offset past the end of the 64-byte line
7      ``STALE``     Ticket not the epoch, at the last beat or at
                     install end
=====  ============  ================================================

12 Error behaviour
==================

The inputs below break the rules of this specification. The outcome of
each is defined and the block never hangs on one. The bound checker of the
top level reports each, once per offending request or beat, with a warning
that begins ``KX_UC_PROTOCOL`` and the flag of its row. It follows runs at
the port, from a first beat to a last beat, whatever the block drops.

=========================================  ======================  ==========================
Error                                      Flag                    Outcome
=========================================  ======================  ==========================
Request with an exit offset below its      ``exit_before_entry``   Miss response, counted as
entry offset                                                       a request, not a hit
Fill beat with a count of 0 or above 6     ``fill_count``          Run dropped as ``MALFORM``
Micro-op offsets that decrease within a    ``offset_decrease``     Run dropped as ``MALFORM``
run
First micro-op offset of a first beat      ``first_offset``        Run dropped as ``MALFORM``
other than the entry offset
End offset not above the last micro-op     ``end_offset``          Run dropped as ``MALFORM``
offset
Beat that is not first with no open run    ``orphan_beat``         Beat discarded, ``ORPHAN``
=========================================  ======================  ==========================

Offsets are checked on beats with a count of 1 to 6 only.

A run of more than 18 micro-ops, a first beat that abandons an open run and
a run that crosses its line are not errors. They are dropped as ``LENGTH``,
``RESTART`` and ``CROSS``. An invalidation applied earlier than to the
instruction cache, or a fill delivered more than 255 epoch advances after
its sample, breaks the integration rule of section 9.4, and then old
micro-ops can be installed. This is not detected.

13 Observation signals
======================

The install's writes wait for lookup reads of the RAM port, which are not
seen at the ports, so the testbench takes the cycle of each step and end
from the nets below, which lie in ``kx_uc_top``. The outcome of each step
is given by section 8 and its cycle by section 8.6, and both are checked
against the reference model. The nets are not ports.

=======================  =====  ==================================================
Net                      Width  Meaning
=======================  =====  ==================================================
``obs_evict_valid``      1      A replace or evict step frees lines this cycle
``obs_evict_set``        5      Set of the step
``obs_evict_ways``       8      Ways freed
``obs_place_valid``      1      A place step chooses targets this cycle
``obs_place_ways``       8      Targets
``obs_end_valid``        1      The install at the head ends this cycle
``obs_end_commit``       1      Its run became valid (else stale)
=======================  =====  ==================================================

The block is quiet when no request is in flight or waits to respond, no
thread is open or dropping, and the install queue is empty. ``STATUS.BUSY``
and the open bits are exact at quiet points only.

14 Parameters
=============

The parameters of ``kx_uc_top`` are listed below. The formal proofs run at
2 sets.

===============  =======  ===================================================
Parameter        Default  Meaning
===============  =======  ===================================================
``SETS``         32       Sets, a power of two from 2 to 32
``FILL_LINES``   8        Lines of the fill buffer, even
``FILL_RUNS``    4        Run headers of the fill buffer, even
``RSP_DEPTH``    4        Entries of the response queue, at least 4
===============  =======  ===================================================

At fewer sets the tag widens to ``39 - log2(SETS)`` bits, and
``obs_evict_set`` keeps 5 bits with the upper ones zero.
