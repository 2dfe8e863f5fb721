.. ===========================================================================
.. microarchitecture.rst : Kalix-UC units, pipelines and unit ports
.. ===========================================================================

=============================
Kalix-UC Microarchitecture
=============================

1 Units
=======

The block is split into the units below. Every unit has its own file in
``rtl/uc`` and its own bound checker in ``rtl/uc/chk``. ``kx_uc_top`` holds
only instances, wiring and the observation nets.

================  ==========================================  =========================
Unit              Function                                    State
================  ==========================================  =========================
kx_uc_tag         Line metadata, lookup compare of the three  256 line entries, 32
                  parts, install view of a set, kills,        trees of 7 bits
                  pseudo-LRU
kx_uc_lookup      L0 to L3, issue queue, part sequencing,     L1 to L3 registers,
                  RAM reads, trim, held ways, squash          2-entry issue queue
kx_uc_rsp         Response queue, room count, squash, held    ``RSP_DEPTH`` entries
                  ways of queued lines
kx_uc_fill        Beat handling, run assembly, drop causes,   8 lines, 4 run headers,
                  fill buffer, install queue                  assembly state
kx_uc_install     Replace, place and evict steps, RAM port    Install state
                  arbitration, writes, commit
kx_uc_inval       Kill decode, mode changes, epochs           Epochs, previous mode
kx_uc_ram         Single-port RAM wrapper                     Data RAM
kx_uc_regs        APB4 slave, control, status, counters       Registers, counters
================  ==========================================  =========================

2 Conventions
=============

``SET_W`` is ``$clog2(SETS)``, ``TAG_W`` is ``39 - SET_W``, ``LINE_IDX_W``
is ``$clog2(FILL_LINES)``, and a RAM address is ``{set, way}`` of
``SET_W + 3`` bits. A way is given as a 3-bit index where one way is meant
and as an 8-bit mask where several are. The per-part fields are packed with
part ``p`` at ``[W*p +: W]``. Every signal between units is named below,
and a unit drives only the signals that it owns.

Unless a row says otherwise, an output is combinational from the unit's
registers and the inputs of its own cycle, and acts at the end of the
cycle.

3 Unit ports
============

3.1 kx_uc_tag
-------------

kx_uc_tag holds the line entries and the trees. A compare in cycle ``c``
reads the entries as they were at the start of ``c``. Kills, install frees
and the commit are written at the end of the cycle, and the tree takes the
compare touch first and the commit touch after it.

=====================  ===================  ===  ====================  ====================================
Port                   Width                Dir  Peer                  Meaning
=====================  ===================  ===  ====================  ====================================
``cmp_valid``          1                    in   lookup                A request is compared this cycle (L1)
``cmp_enable``         1                    in   lookup                ``CTRL.EN`` at its acceptance
``cmp_thread``         1                    in   lookup                Thread
``cmp_set``            SET_W                in   lookup                Set
``cmp_tag``            TAG_W                in   lookup                Tag
``cmp_entry``          5                    in   lookup                Entry offset
``cmp_exit``           5                    in   lookup                Exit offset
``cmp_hit``            1                    out  lookup                Hit (section 5.1 of the interface)
``cmp_need``           3                    out  lookup                Needed parts, contiguous from part 0
``cmp_way``            3*3                  out  lookup                Way of each part
``cmp_end``            6                    out  lookup                End offset when the last needed line
                                                                       has no micro-op past the exit
``view_set``           SET_W                in   install               Set of the install view
``view_valid``         8                    out  install               Valid bits of the set
``view_thread``        8                    out  install               Thread of each way
``view_tag``           8*TAG_W              out  install               Tag of each way
``view_entry``         8*5                  out  install               Entry offset of each way
``view_lru``           7                    out  install               Tree of the set
``free_valid``         1                    in   install               Replace or evict step frees ways of
                                                                       ``view_set``
``free_ways``          8                    in   install               Ways freed
``commit_valid``       1                    in   install               Run becomes valid in ``view_set``
``commit_lines``       2                    in   install               Lines of the run, 1 to 3
``commit_way``         3*3                  in   install               Way of each part
``commit_thread``      1                    in   install               Thread
``commit_tag``         TAG_W                in   install               Tag
``commit_entry``       5                    in   install               Entry offset
``commit_end``         6                    in   install               Run end offset
``commit_first``       3*5                  in   install               First offset of each part
``commit_final``       3*5                  in   install               Last offset of each part
``kill_inv_valid``     1                    in   inval                 Invalidation this cycle
``kill_inv_line``      38                   in   inval                 Line address
``kill_thread``        2                    in   inval                 Threads flushed this cycle
``kill_part``          1                    in   inval                 Kill lines outside their owner's half
``inv_lines``          5                    out  regs                  Valid lines matched by the
                                                                       invalidation, 0 to 16
=====================  ===================  ===  ====================  ====================================

3.2 kx_uc_lookup
----------------

=====================  ===================  ===  ====================  ====================================
Port                   Width                Dir  Peer                  Meaning
=====================  ===================  ===  ====================  ====================================
``s_req_*``                                 in   top port              Request port, ``s_req_ready`` out
``s_rdr_valid``        1                    in   top port              Redirect
``s_rdr_thread``       1                    in   top port              Thread of the redirect
``cfg_en``             1                    in   regs                  ``CTRL.EN``
``cmp_*``                                        tag                   Compare of L1, section 3.1
``rd_request``         1                    out  install               L2 wants the RAM port this cycle
``rd_addr``            SET_W+3              out  install               ``{set, way}`` of the read, from
                                                                       flops
``rd_grant``           1                    in   install               The read takes place this cycle
``ram_rdata``          417                  in   ram                   Word of the read of the cycle before
``push_valid``         1                    out  rsp                   L3 writes one response
``push_thread``        1                    out  rsp                   Thread
``push_ftq``           6                    out  rsp                   FTQ pointer
``push_hit``           1                    out  rsp                   Hit
``push_last``          1                    out  rsp                   Last response of the request
``push_count``         3                    out  rsp                   Micro-ops
``push_uop``           384                  out  rsp                   Payloads, zero at and above count
``push_uop_off``       30                   out  rsp                   Offsets, zero at and above count
``push_end``           6                    out  rsp                   End offset, zero unless last of a hit
``push_set``           SET_W                out  rsp                   Set of the line, for held ways
``push_way``           3                    out  rsp                   Way of the line
``rsp_free``           $clog2(RSP_DEPTH)+1  in   rsp                   Free queue entries, from registers
``held_set``           SET_W                in   install               Set queried for held ways
``lookup_held``        8                    out  install               Ways of ``held_set`` held in L1's
                                                                       result, the issue queue, L2 and L3
``ev_req_valid``       1                    out  regs                  A request is accepted
``ev_req_thread``      1                    out  regs                  Its thread
``ev_hit_valid``       1                    out  regs                  The request in L1 hits
``ev_hit_thread``      1                    out  regs                  Its thread
=====================  ===================  ===  ====================  ====================================

The L1 result is registered into the issue queue, so the ways of the
request in L1 are held from the next cycle. The lookup drops a push of a
thread redirected in the same cycle and counts the response entries that
its L3 stage will write against ``rsp_free``.

3.3 kx_uc_rsp
-------------

=====================  ===================  ===  ====================  ====================================
Port                   Width                Dir  Peer                  Meaning
=====================  ===================  ===  ====================  ====================================
``push_*``                                  in   lookup                Section 3.2
``m_rsp_*``                                      top port              Response port
``s_rdr_valid``        1                    in   top port              Redirect
``s_rdr_thread``       1                    in   top port              Thread of the redirect
``rsp_free``           $clog2(RSP_DEPTH)+1  out  lookup                Free entries, from registers
``held_set``           SET_W                in   install               Set queried
``rsp_held``           8                    out  install               Ways of ``held_set`` held by queued
                                                                       hit responses
``ev_uops_valid``      1                    out  regs                  A response completes its handshake
``ev_uops_thread``     1                    out  regs                  Its thread
``ev_uops_count``      3                    out  regs                  Its count
=====================  ===================  ===  ====================  ====================================

A redirect removes every queued entry of its thread at the end of its
cycle, after the handshake of that cycle.

3.4 kx_uc_fill
--------------

=====================  ===================  ===  ====================  ====================================
Port                   Width                Dir  Peer                  Meaning
=====================  ===================  ===  ====================  ====================================
``s_fill_*``                                in   top port              Fill port
``cfg_en``             1                    in   regs                  ``CTRL.EN``
``mode_both``          1                    in   inval                 Both threads active
``mode_owner``         1                    in   inval                 Active thread when not both
``epoch_next``         16                   in   inval                 Epochs after this cycle's advances
``queue_valid``        1                    out  install               A completed run is at the head
``queue_thread``       1                    out  install               Its thread
``queue_set``          SET_W                out  install               Set, from a register
``queue_tag``          TAG_W                out  install               Tag
``queue_entry``        5                    out  install               Entry offset
``queue_ticket``       8                    out  install               Ticket
``queue_lines``        2                    out  install               Lines, 1 to 3
``queue_end``          6                    out  install               End offset
``queue_first``        3*5                  out  install               First offset of each line
``queue_final``        3*5                  out  install               Last offset of each line
``queue_part``         2                    in   install               Line of the head run to read
``queue_word``         417                  out  install               RAM word of that line, from flops
``queue_stale``        1                    out  install               The head run's thread advanced its epoch since
                                                                       its last beat
``queue_release``      1                    in   install               The head's install ends, release it
``ev_drop``            16                   out  regs                  Drops of this cycle, bit
                                                                       ``8*thread + cause``
``open``               2                    out  regs                  Thread open or dropping
=====================  ===================  ===  ====================  ====================================

3.5 kx_uc_install
-----------------

=====================  ===================  ===  ====================  ====================================
Port                   Width                Dir  Peer                  Meaning
=====================  ===================  ===  ====================  ====================================
``queue_*``                                      fill                  Section 3.4
``view_*``                                       tag                   Section 3.1
``free_*``                                  out  tag                   Section 3.1
``commit_*``                                out  tag                   Section 3.1
``held_set``           SET_W                out  lookup, rsp           Same value as ``view_set``
``lookup_held``        8                    in   lookup                Held ways
``rsp_held``           8                    in   rsp                   Held ways
``mode_both``          1                    in   inval                 Both threads active
``mode_owner``         1                    in   inval                 Active thread when not both
``epoch_next``         16                   in   inval                 Epochs after this cycle's advances
``cfg_fill_wait``      4                    in   regs                  ``FILL_WAIT``
``rd_request``         1                    in   lookup                Read wanted
``rd_addr``            SET_W+3              in   lookup                Read address
``rd_grant``           1                    out  lookup                Read takes place
``ram_ce``             1                    out  ram                   RAM access
``ram_we``             1                    out  ram                   RAM write
``ram_addr``           SET_W+3              out  ram                   RAM address
``ram_wdata``          417                  out  ram                   Write word
``ev_install_valid``   1                    out  regs                  A run becomes valid
``ev_stale_valid``     1                    out  regs                  An install ends as stale
``ev_end_thread``      1                    out  regs                  Thread of either
``busy``               1                    out  regs                  ``STATUS.BUSY``
``obs_*``                                   out  top                   Observation nets of the interface
=====================  ===================  ===  ====================  ====================================

``rd_grant`` is ``rd_request`` unless the install takes the port, which it
decides from its own registers only, so no path runs from ``rd_request``
back into ``rd_request``.

3.6 kx_uc_inval
---------------

=====================  ===================  ===  ====================  ====================================
Port                   Width                Dir  Peer                  Meaning
=====================  ===================  ===  ====================  ====================================
``s_inv_*``                                 in   top port              Invalidation port
``s_flush_*``                               in   top port              Flush port
``cfg_active``         2                    in   regs                  ``CTRL.ACTIVE``
``kill_*``                                  out  tag                   Section 3.1
``mode_both``          1                    out  fill, install         Both threads active
``mode_owner``         1                    out  fill, install         Active thread when not both
``epoch``              16                   out  regs, port            Epoch registers, ``m_epoch``
``epoch_next``         16                   out  fill, install         Epochs after this cycle's advances
``ev_inv_valid``       1                    out  regs                  An invalidation
=====================  ===================  ===  ====================  ====================================

3.7 kx_uc_regs
--------------

=====================  ===================  ===  ====================  ====================================
Port                   Width                Dir  Peer                  Meaning
=====================  ===================  ===  ====================  ====================================
``s_apb_*``                                      top port              APB4 slave
``cfg_en``             1                    out  lookup, fill          ``CTRL.EN``
``cfg_active``         2                    out  inval                 ``CTRL.ACTIVE``
``cfg_fill_wait``      4                    out  install               ``FILL_WAIT``
``ev_*``                                    in   units                 Counter events of this cycle
``inv_lines``          5                    in   tag                   Lines killed by the invalidation
``busy``               1                    in   install               ``STATUS.BUSY``
``open``               2                    in   fill                  ``STATUS.OPEN0`` and ``OPEN1``
``epoch``              16                   in   inval                 ``STATUS.EPOCH0`` and ``EPOCH1``
=====================  ===================  ===  ====================  ====================================

3.8 kx_uc_ram
-------------

The wrapper has the parameters ``DEPTH`` and ``WIDTH`` and the ports
``clk``, ``ram_ce``, ``ram_we``, ``ram_addr``, ``ram_wdata`` and
``ram_rdata``. A read in cycle ``c`` gives its word on ``ram_rdata`` in
cycle ``c + 1``. ``ram_rdata`` has no meaning in other cycles. The
behavioural model is used in simulation. With ``KX_UC_RAM_MACRO`` defined
the wrapper maps the array to two ``fakeram7_256x256`` macros at 256 words,
or two ``fakeram7_64x256`` at 64 words, each written whole.

4 kx_uc_tag
===========

4.1 Design
----------

kx_uc_tag holds the metadata of every line in flops and the pseudo-LRU tree
of every set. It has three read ports, all combinational from the
registers: the lookup compare of ``cmp_set`` (L1), the install view of
``view_set``, and the invalidation compare of the two sets of
``kill_inv_line``. Every write takes place at the end of the cycle, so each
read sees the entries as they were at the start of the cycle.

4.2 State
---------

The unit holds the registers below. Only the valid bits and the trees are
reset. The other fields are written by a commit in the same cycle in which
valid is set and are read only under a valid bit, so they need no reset.

=================  ================  ==========================================
Register           Size              Content
=================  ================  ==========================================
``valid_reg``      SETS x 8          The way holds a line of a run
``thread_reg``     SETS x 8          Thread of the run
``tag_reg``        SETS x 8 x TAG_W  Tag of the run's window
``entry_reg``      SETS x 8 x 5      Entry offset of the run
``part_reg``       SETS x 8 x 2      Part of the line in its run
``last_reg``       SETS x 8          The line is the last of its run
``first_reg``      SETS x 8 x 5      Offset of the line's first micro-op
``end_reg``        SETS x 8 x 6      End offset of the run, in every line
``lru_reg``        SETS x 7          Tree of the set
=================  ================  ==========================================

The offset of a line's last micro-op (``commit_final``) is not kept. The
lookup trims a line and finds its end from the offsets in the RAM word, and
no rule of the compare needs it.

4.3 Lookup compare
------------------

The eight ways of ``cmp_set`` are selected by one multiplexer per field.
One key compare per way (valid, thread, tag and entry offset) is shared by
the three parts, and the part compare forms one one-hot match vector per
part. In parallel, every way compares its first offset with the exit
offset. The needed parts, the ways and the end offset are then AND-OR
terms of these vectors:

* ``cmp_hit`` is ``cmp_valid``, ``cmp_enable``, ``exit >= entry`` and a
  part-0 match.
* Part ``k`` is needed when part ``k - 1`` is needed and not last, and a
  part-``k`` line of the key has its first offset at or below the exit.
* ``cmp_end`` is the first offset of the part after the last needed one
  when that part is not the run's last, else the run end offset of the last
  needed line.

The selects are AND-OR over the matches, so a part without a match reads
zero, never the unreset fields of an invalid way, and ``cmp_hit`` is low
whenever ``cmp_valid`` is low.

4.4 Kills, frees and commit
---------------------------

In one cycle a way is cleared by a flush of its thread (``kill_thread``),
by ``kill_part`` when it lies outside its thread's half, by an invalidation
that matches it, or by ``free_ways`` of ``view_set``. All of them act on the
lines of the start of the cycle. The commit comes after them and sets valid
on the ways of its parts, together with the fields, so the valid bits are
written as ``(valid & ~kill) | commit``.

The two windows of a line differ in set bit 0, so their sets form one pair
and the line's bits above the set select it. The invalidation multiplexes
the 16 tags of that pair and compares them with the line's tag.
``inv_lines`` counts the matching valid lines, 0 to 16, and is zero without
``kill_inv_valid``.

4.5 Pseudo-LRU
--------------

A touch takes the ways of a whole run as one mask. Each node with a way of
the mask below it is set to point to its side with fewer of them, the
lower side on a tie, which is a count compare of one or two bits per node.
A hit touches every part of its run that matched, needed or not, including
a hit that the lookup squashes later. The commit touches its run after the
hit touch, also when both fall on one set, in which case the commit starts
from the tree after the hit.

4.6 Timing
----------

The L1 path runs from the L1 registers of kx_uc_lookup through the set
multiplexer (32 to 1), the 34-bit tag compare, the AND-OR of the needed
parts and the end offset, into the issue queue of kx_uc_lookup and into the
tree of ``cmp_set``. The tree write adds three touch multiplexers and the
set decode behind the way encode. The invalidation path starts at the port,
through a 16 to 1 pair multiplexer and 16 tag compares, to the valid bits
and to ``inv_lines``.

The invalidation path is the longest of the unit, because the pair select of
the line fans out to every tag bit of 16 sets. ``inv_lines`` is registered in
kx_uc_regs before the counter add. The slack of each path group is reported
by ``make synth-uc``.

4.7 Verification
----------------

The bound checker kx_uc_tag_chk recomputes the compare, the next valid
bits, the commit fields, the field hold, the trees and ``inv_lines`` with
its own loops and compares them every cycle. It also checks that every valid
run of a set is whole, in one half and unique by key and part, that no line
lies outside its owner's half after ``kill_part``, and that a commit names
1 to 3 distinct invalid ways of one half. The unit testbench
dv/uc/unit/tag drives legal random traffic into kx_uc_tag and kx_uc_inval at
32 and 2 sets with the checkers bound (``make -f dv/uc/unit/tag/unit.mk
test``).

The testbench takes its compares, commits and frees as install-like traffic
of its own, so it does not check the unit against the timing of
kx_uc_lookup or kx_uc_install. A part-``k`` line that is present while part
``k - 1`` is last is excluded by the whole-run rule, so the ``not last``
terms of the needed parts are redundant while the rule holds.

5 kx_uc_lookup
==============

5.1 Design
----------

kx_uc_lookup is a four-stage pipeline. A request accepted in cycle ``c``
(L0) is held in the L1 registers and compared in ``c + 1`` through the
``cmp_*`` ports of kx_uc_tag. The compare result is written at the end of
``c + 1`` into a slot queue of three entries. Slot 0 is the L2 stage and
slots 1 and 2 form the two-entry issue queue behind it. When L2 is free or
leaving and the queue is empty, the L1 result goes straight into slot 0, so
L2 is reached in ``c + 2``. L2 reads one needed line per cycle, and L3 trims
the word of the previous cycle's read and pushes one response into
kx_uc_rsp in ``c + 3``. The response is at the head of kx_uc_rsp, and valid
on the port, from ``c + 4``.

The compare runs for every request in the cycle after its acceptance,
whatever the state of the later stages, because ready guarantees that the
result fits. A request that a redirect squashed in its acceptance cycle is
still compared, so that its hit is counted (``ev_hit_valid``) and its tree
touched, but it is not written into a slot.

A slot keeps its current part in part position 0. Each L2 step shifts the
ways and the needed-part bits of slot 0 down by one part, so ``rd_addr`` is
``{set, way}`` of position 0 and comes straight from flops, and the last
part is the one whose next needed bit is clear.

5.2 State
---------

The unit holds the registers below. Only the valid bits and ready are
reset. The data fields are read only behind a valid bit.

=====================  ================  =============================================
Register               Size              Content
=====================  ================  =============================================
``ready_reg``          1                 ``s_req_ready`` for the next cycle
``l1_valid_reg``       1                 A request is in L1
``l1_live_reg``        1                 The request in L1 was not squashed at its
                                         acceptance
``l1_*_reg``           50 + SET_W        Enable at acceptance, thread, FTQ pointer,
                                         set, tag, entry and exit offsets
``slot_valid_reg``     3                 Slot occupied, packed from slot 0
``slot_data_reg``      3 x (31 + SET_W)  Thread, FTQ pointer, set, hit, needed parts,
                                         ways, end offset and exit offset
``l3_valid_reg``       1                 L3 pushes this cycle
``l3_*_reg``           22 + SET_W        Thread, FTQ pointer, hit, last, set, way,
                                         exit offset and end offset
=====================  ================  =============================================

5.3 Slot queue
--------------

Each cycle the candidates are, in age order, slot 0 after its step, slots 1
and 2, and the L1 result. A candidate is dropped when a redirect of its
thread is valid in the cycle, and slot 0 also when it issues its last part.
The survivors are packed from slot 0 on, so the queue stays in acceptance
order and has no holes.

An L2 step takes place when the response queue has room. For a hit it also
needs ``rd_grant``, and ``rd_request`` is raised only when there is room,
so the install sees the port in use only in cycles in which the read can
complete. A miss steps without a read and pushes a response with the hit
bit clear. The room test is ``rsp_free > l3_valid_reg``. ``rsp_free`` is
registered and does not see this cycle's handshake, and the one push that
is in flight (L3) is subtracted, so a push always finds a free entry.

5.4 Ready
---------

``ready_reg`` is loaded with "slot 1 is empty after this cycle", where the
next slot state already holds the request that leaves L1. A request
accepted in ``n + 1`` enters the slots at the end of ``n + 2``. At that
point the slots hold at most the one request of the end of ``n``, the
request accepted in ``n`` and the new one, which is three even when L2
does not move, so the L1 result always fits. With misses and one-line hits
and ``m_rsp_ready`` high, slot 0 empties every cycle, slot 1 stays empty and
ready stays high, so one request is accepted per cycle. Multi-line runs, a
full response queue and a cycle in which the install takes the port fill
slot 1 and lower ready for one cycle or more. Ready does not depend on
``s_req_valid`` of the same cycle. The output is ``ready_reg && rst_n``, so
ready is low also in the first reset cycle, before the register has been
cleared.

5.5 Trim
--------

kx_uc_lookup_trim is the combinational L3 trim. A slot is kept when it lies
below the line's count, its offset is at most the exit offset and every
lower slot is kept. Offsets never decrease within a line, so the kept slots
form a prefix and the count is a thermometer decode of the keep bits.
Payloads and offsets of the other slots are cleared. On the last response
of a hit the end offset is the offset of the first occupied slot that is
not kept, or else ``cmp_end``, which was registered with the request in
L1. Every other response has an end offset of 0, and a miss has a count of
0 and every payload field cleared.

5.6 Redirect
------------

A redirect of thread ``t`` in cycle ``r`` acts at the end of ``r`` in every
stage:

=====================  ======================================================
Stage                  Action
=====================  ======================================================
L0                     ``l1_live_reg`` is cleared for a request of ``t``
                       accepted in ``r``
L1                     The result of a request of ``t`` is not written into a
                       slot
Slots (queue and L2)   Every slot of ``t`` is dropped. A read that L2 issues
                       in ``r`` completes in the RAM, but L3 is not loaded
L3                     ``push_valid`` is held low for a push of ``t`` in ``r``
=====================  ======================================================

5.7 Held ways
-------------

``lookup_held`` is the OR, over the slots whose set is ``held_set``, of the
ways of their parts still to be read, and the way of L3 when it pushes a hit
of ``held_set``. The way index is decoded beside the set compare, so the
path from ``held_set`` is one 5-bit compare and an OR of four sources. A
part's way is therefore held from the second cycle after acceptance, when
the compare result is first in a slot, until the cycle of its push, and
kx_uc_rsp holds it from the next cycle until its handshake. A squashed
request releases its slots at the end of the redirect cycle.

5.8 Timing
----------

The paths of the unit are listed below.

======================================  ===========================================
Path                                    Content
======================================  ===========================================
``cmp_*`` to ``slot_data_reg``          The tag compare, then the hit gate of the
                                        needed bits and the packing multiplexer
``rd_grant`` and ``rsp_free`` to slots  Step, pop, packing selects of 3 slots, and
                                        ``ready_reg``
``ram_rdata`` to kx_uc_rsp entries      RAM access, six 5-bit exit compares, the
                                        keep prefix, the payload gate and the
                                        response queue packing multiplexer
``held_set`` to ``lookup_held``         Set compare and OR of the decoded ways
``s_rdr_*`` to slots and L3             Thread compare and packing selects
======================================  ===========================================

The worst slack of each path group is reported by ``make synth-uc``.

``ev_hit_valid`` is ``cmp_hit`` of the cycle, so it arrives late in L1. The
counter that takes it should not add it combinationally into a 32-bit
increment in the same cycle.

5.9 Checker
-----------

kx_uc_lookup_chk keeps its own list of the requests in flight. An entry is
formed from the compare of a request that was not squashed at acceptance
or in L1, loses a part with every push, leaves at its last push and dies
with a redirect of its thread. Every push must match the oldest entry
(thread, FTQ pointer, set, hit, way, last), its count, slots and end offset
must match the trim of ``ram_rdata`` against the entry's exit offset and
end offset, and ``lookup_held`` must equal the ways of the parts still to
be pushed of every entry of ``held_set``. The checker also asserts that
every accepted request is compared in the next cycle with the fields of its
acceptance, that the slot candidates never exceed three, that a read is
requested and a push made only with room, that no push of a redirected
thread is made, the miss format, zero slots at and above the count, and
that no slot or L3 of a redirected thread is left in the next cycle. Cover
properties mark a redirect at acceptance, in L1, in the queue, in L2, in
the middle of a run and in L3, a full response queue with a three-line run
in flight, a full slot queue and a read refused by the install.

6 kx_uc_rsp
===========

6.1 Design
----------

kx_uc_rsp is a queue of ``RSP_DEPTH`` entries kept packed from entry 0,
which is the head and drives the response port directly from flops. In each
cycle the candidates are, in age order, the entries and then the push of
L3. The head leaves on its handshake, and a redirect removes every entry of
its thread after the handshake of its cycle. The survivors are packed from
entry 0 on, so the queue keeps push order and never has a hole.
``m_rsp_valid`` and the response fields change only on a handshake or a
redirect of the head's thread, and neither depends combinationally on
``m_rsp_ready``.

``rsp_free`` is ``RSP_DEPTH`` minus the entries after the cycle, from a
register. kx_uc_lookup subtracts its own push in flight, so a push always
finds a free entry even though the count does not see the handshake of its
own cycle. With ``RSP_DEPTH`` at 4 and ``m_rsp_ready`` high, one entry is in
the queue and one push in flight in steady state, so one response per cycle
needs two entries and the other two absorb the first cycles of a stall.

6.2 State
---------

The unit holds the registers below. The entry data are not reset, because
they are read only behind a valid bit.

=====================  ==========================  ==========================================
Register               Size                        Content
=====================  ==========================  ==========================================
``entry_valid_reg``    ``RSP_DEPTH``               Entry occupied, packed from entry 0
``entry_data_reg``     ``RSP_DEPTH`` x             Thread, FTQ pointer, hit, last, count,
                       (435 + SET_W) bits          end offset, set, way, offsets, payloads
``free_reg``           log2(``RSP_DEPTH``) + 1     Free entries after the last cycle
=====================  ==========================  ==========================================

6.3 Held ways
-------------

``rsp_held`` is the OR of the ways of every queued hit entry whose set is
``held_set``. An entry is held from the cycle after its push, which
continues the hold of L3 in kx_uc_lookup, up to and including the cycle of
its handshake or of the redirect that removes it.

6.4 Timing
----------

The paths of the unit are listed below.

======================================  ===========================================
Path                                    Content
======================================  ===========================================
``push_*`` to ``entry_data_reg``        The L3 trim after the RAM access, then the
                                        packing multiplexer of up to five inputs
``m_rsp_ready`` to ``entry_data_reg``   Head removal, packing selects fanned out
                                        over about 440 bits per entry
``s_rdr_*`` to ``entry_data_reg``       Thread compare of every entry and the same
                                        selects
``held_set`` to ``rsp_held``            Set compare and OR of the decoded ways
======================================  ===========================================

6.5 Checker
-----------

kx_uc_rsp_chk keeps a shadow queue of the pushed responses with the same
removal rules. The port must show the shadow head with every field, and the
shadow and the queue must hold the same number of entries, so nothing is
lost, duplicated or reordered. The checker also asserts that valid and the
response fields stay stable until the handshake unless the head's thread is
redirected, that ``rsp_free`` matches the entries, that the packed entries
never exceed the depth, that a push is made only with room and never for a
thread redirected in its cycle, that no entry of a redirected thread is
presented in the next cycle, that ``rsp_held`` equals the ways of the queued
hits of ``held_set``, and that the micro-op event follows the handshake.
Cover properties mark a full queue, a push and a handshake in a cycle with
one free entry, a redirect with entries of its thread queued, with entries
of both threads queued, and in the cycle of a handshake of its thread.

7 kx_uc_fill
============

7.1 Design
----------

kx_uc_fill handles each beat in the cycle in which it arrives. Every rule of
the beat is decided from the beat's fields, ``cfg_en``, the registered mode,
``epoch_next`` and the fill buffer as it was at the start of the cycle, and
all allocations and releases are written at the end of the cycle. There is
no pipeline and no back-pressure, so a beat is never held over to a later
cycle.

The beat rules are evaluated in parallel and a priority chain picks the
first failing one, in the order of the interface (off, malformed, length,
space, cross, stale). A restart, an orphan and the silent end of a drop are
decided from the assembly state of the beat's thread alone, ahead of that
chain. A restart drops the open run and lets the same beat go on as a first
beat, so one beat can raise a restart and a second cause of the new run in
``ev_drop``.

7.2 State
---------

The unit holds the registers below. The header fields, the line words and
the queue entries are data and are not reset, because they are read only
through a valid header or a non-empty queue.

=====================  ===========================  ==========================================
Register               Size                         Content
=====================  ===========================  ==========================================
``asm_state_reg``      2 x 2 bits                   Idle, open or dropping, per thread
``asm_header_reg``     2 x log2(FILL_RUNS)          Header of the open run
``asm_lines_reg``      2 x 2 bits                   Lines of the open run so far
``asm_prev_reg``       2 x 5 bits                   Offset of the last accepted micro-op
``hdr_valid_reg``      FILL_RUNS                    Header allocated
``hdr_thread_reg``     FILL_RUNS                    Thread of the header, reset
``hdr_*_reg``          FILL_RUNS entries            Window, entry, ticket, lines, end, first
                                                    and last offset and buffer line per part
``line_valid_reg``     FILL_LINES                   Line allocated
``line_word_reg``      FILL_LINES x 417 bits        RAM word of the line
``line_count_reg``     2 x log2(FILL_LINES + 1)     Lines held per thread
``hdr_count_reg``      2 x log2(FILL_RUNS + 1)      Headers held per thread
``queue_index_reg``    FILL_RUNS x log2(FILL_RUNS)  Install queue of header indices
``queue_head_reg``,    log2(FILL_RUNS) each,        Queue pointers and occupancy
``queue_tail_reg``,    log2(FILL_RUNS + 1)
``queue_count_reg``
``queue_set_reg``      log2(SETS)                   Set of the head run, reset
=====================  ===========================  ==========================================

7.3 Buffer and shares
---------------------

A first beat takes the lowest free header and every accepted beat the
lowest free line. A line word is stored in the RAM format of the interface,
with the slots at and above the count cleared. The share check compares the
thread's own line and header counters with half of ``FILL_LINES`` and
``FILL_RUNS`` while ``mode_both`` is set, and every check also needs a
physically free entry. The counters follow the allocations and releases of
the cycle, and the bound checker compares their sum with the number of
allocated entries in every cycle.

A drop releases the open run's header and lines at the end of its cycle,
and ``queue_release`` releases the head run in the same way. The two can
meet in one cycle and never name the same header, because a queued run is
never the open run of its thread. An allocation never reuses an entry
released in the same cycle, because it chooses among the entries free at
the start of the cycle.

7.4 Install queue
-----------------

A completed run pushes its header index at the tail of a ring of
``FILL_RUNS`` entries, which cannot overflow because every queued run holds
a header. The ``queue_*`` outputs are multiplexers from the head entry's
header registers, and ``queue_word`` selects the buffer line of part
``queue_part`` of the head run, so the word reaches the RAM from flops
through two multiplexer levels.

``queue_set`` is the exception. It comes from ``queue_set_reg``, which is
loaded in every cycle with the set of the run that will be at the head in
the next cycle. When a run stays queued after the release of the cycle,
that is the set of the entry at the head pointer after the release.
Otherwise it is the set of the run that completes in the cycle, taken from
``s_fill_addr`` on a first beat and from the open header on a later one.
The register keeps its value when the queue stays empty. The set therefore
feeds the view multiplexer of kx_uc_tag from a flop in the cycle in which
the run reaches the head.

7.5 Timing
----------

The longest paths of the unit run from the fill port and from the kill
inputs of kx_uc_inval (through ``epoch_next``) into the rule chain and then
into the write enables of the 417-bit line words, the header fields and the
share counters. The offset checks are five 5-bit compares in parallel, and
the stale compare is one 8-bit compare against ``epoch_next``.
The worst slack of each path group is reported by ``make synth-uc``.

7.6 Checks
----------

The bound checker kx_uc_fill_chk holds the assertions below, and covers each
drop cause, a restart together with a second drop, a full buffer and both
shares full.

===========================  ==============================================================
Assertion                    Property
===========================  ==============================================================
``a_line_total``             The per-thread line counters add up to the allocated lines
``a_header_total``           The per-thread header counters add up to the allocated headers
``a_alloc_free_*``           An allocation takes a free entry
``a_release_used_*``         A release frees an allocated entry
``a_alloc_match``            A first beat takes a header and a line, other beats a line
``a_share_*``                While both threads are active an allocation stays within the
                             thread's share
``a_drop_*``                 Drops count only in the beat's thread, at most one cause per
                             run and a restart exactly with a first beat on an open run
``a_queue_*``                The queue stays within ``FILL_RUNS``, is released only when
                             valid, its head names an allocated header and
                             ``queue_set`` is the set of that header
===========================  ==============================================================

8 kx_uc_install
===============

8.1 Design
----------

kx_uc_install takes the run at the head of the install queue through three
states. ``STEP`` is also the state of an empty queue, so a run takes its
first step in the cycle in which it reaches the head, which is the cycle
after its last beat or after the end of the run ahead of it. In ``STEP`` the
install takes at most one step per cycle, a replace, a place or an evict,
until a place step chooses the targets. In ``WRITE`` it writes one line per
cycle to the RAM. ``END`` is the cycle after the last write, in which the
run commits or ends as stale, and the next run steps in the cycle after it.
A run of ``n`` lines therefore ends at the earliest ``n + 1`` cycles after it
reaches the head, so queued runs install in ``n + 2`` cycles each, and
``busy`` is ``queue_valid``.

The install states are listed below.

=============  ===================================================================
State          Action
=============  ===================================================================
``STEP``       With a run at the head, replace, place or evict, or wait
``WRITE``      Write line ``part_reg`` to target ``part_reg`` when the port is free
               or taken
``END``        Commit when ``epoch_next`` of the thread equals the ticket, else
               end as stale, and release the head
=============  ===================================================================

The run's set, key, ticket, lines and offsets are read from the ``queue_*``
outputs of kx_uc_fill, which stay fixed while the run is at the head. The
set drives ``view_set``, ``held_set`` and the set of the RAM address, and it
comes from ``queue_set_reg`` of kx_uc_fill (section 7.4), because it feeds
the view multiplexer of kx_uc_tag.

8.2 Steps
---------

A step is evaluated on ``view_*`` from the tag flops, ``lookup_held |
rsp_held`` and the registered mode, all as they were at the start of the
cycle, so its outcome is that of the specification. A request in L1 in the
same cycle touches the tree and holds its ways only from the end of that
cycle, so the step never waits for it. The choice lives in kx_uc_install_victim, which returns the three candidates at
once, and the install applies them in the order replace, place, evict.

* Replace matches the run's key against the eight ways and frees every
  matching valid way, held or not.
* Place counts the free ways of each half that the thread owns and takes
  the lowest half with enough of them, then its lowest free ways by three
  chained lowest-bit picks.
* Evict walks the tree of the chosen half and takes the run of the
  pseudo-LRU way when that way is valid and its run has no held line, and
  otherwise the run of the lowest-numbered valid way whose run has no held
  line. It waits when every valid run of the half is held.

An install ends as stale before its next step or write in any cycle in which
the stale bit of its run header is set, its first cycle at the head
included. kx_uc_fill sets that bit in every cycle after the run's last beat
in which its thread's epoch advances, so the bit is seen from the cycle
after the advance. It also ends as stale from ``STEP`` when its thread owns
no ways. A change that takes a
thread's ways advances that thread's epoch, so this term only guards the
case in which the run's stale bit is already set.

8.3 RAM writes
--------------

A line writes when ``rd_request`` is low or when it takes the port. The
register ``armed_reg`` is set for the next cycle when the install will still
be in ``WRITE`` with a current ticket, and the line takes the port when it is
armed and its wait count has reached ``cfg_fill_wait``. The take therefore
depends on registers only, a taken cycle always writes, and no path runs
from ``rd_request`` back to the lookup. The wait count is the number of
cycles in which the current line found the port in use, so with
``FILL_WAIT`` at ``W`` a line writes at the latest in its ``W + 1``-th
cycle, and a write of ``FILL_WAIT`` applies to a waiting line from the cycle
in which it acts. The RAM signals are
derived as listed below.

=============  ==================================================
Signal         Value
=============  ==================================================
``take``       ``armed_reg`` and wait count at least
               ``cfg_fill_wait``
``write``      ``WRITE`` and ticket current and
               (``take`` or not ``rd_request``)
``rd_grant``   ``rd_request`` and not ``take``
``ram_ce``     ``write`` or ``rd_grant``
``ram_addr``   ``{set, target of part_reg}`` on a write, else
               ``rd_addr``
``ram_wdata``  ``queue_word`` of ``queue_part = part_reg``
=============  ==================================================

8.4 Timing
----------

The step is the timing-critical path of the unit. It starts at the set
register and the tag entries, runs through the 32-to-1 view multiplexer in
kx_uc_tag, and ends at the valid flops of kx_uc_tag through ``free_ways`` or
at ``target_way_reg`` and the install state. The victim keeps it short in
three ways. The set comes from ``queue_set_reg`` rather than through the
queue multiplexers of kx_uc_fill, and the multiplexers that choose the next
head's set lie before that register. The 28 key compares of every pair of
ways run beside the tree walk, so the candidate's run mask is an 8-bit row
selected by the one-hot candidate instead of a key multiplexer followed by
eight compares. The replace and place results do not depend on the tree, so
only the evict branch carries the walk.

The worst slack of each path group is reported by ``make synth-uc``.

8.5 Checks
----------

The bound checker kx_uc_install_chk holds the assertions below, and covers a
replace of a held run, a wait on a held candidate, an evict, a forced port
take, a three-line commit, an early and an end stale, and a step in the
cycle after the end of the run ahead.

=========================  ===================================================================
Assertion                  Property
=========================  ===================================================================
``a_target_free``          A place step takes no valid or held way
``a_target_kept``          The targets stay invalid and unheld up to the end of the run
``a_target_count``         A place step takes exactly the run's lines
``a_target_half``          The targets lie in one half
``a_target_partition``     The half is the thread's own while both threads are active,
                           and otherwise the thread owns all ways
``a_commit_ways``          The committed ways are the targets
``a_one_step``             At most one step per cycle, and none after the place step
``a_step_after_place``     No free and no second place step after the place step
``a_step_current``         A step or write is taken only by a run that is not stale
``a_evict_choice``         An evict frees the run of the pseudo-LRU way when it may, else
                           the run of the lowest eligible way, and waits only without one
``a_stale_end``            A run at the head with its stale bit set ends as stale in that
                           cycle
``a_head_acts``            Every cycle with a run at the head takes a step, a write or
                           the end, or waits for an evict candidate or for the port
``a_free_valid``           A free names valid ways only
``a_replace_run``          A replace frees every line of the run's key
``a_free_whole``           A free takes every valid way of each key it touches
``a_evict_held``           An evict frees no held way
``a_write_*``              A write goes to the next target of the run, once per line
``a_commit_ticket``        A commit only when ``epoch_next`` of the thread equals the ticket
``a_end_rule``             The end after the last write commits exactly when the ticket is
                           current
``a_commit_end``           A commit is an end that commits
``a_end_release``          An end releases the head of the queue, and only an end does
``a_commit_whole``         A commit follows the last of all the run's writes by one cycle
``a_grant_*``              The grant follows the request except on a take, and a take
                           always writes
``a_port_single``          A grant and a write never meet in one cycle
``a_fill_wait``            A waiting line has found the port in use fewer times than
                           ``FILL_WAIT``
=========================  ===================================================================

8.6 Unit testbench
------------------

The testbench in ``dv/uc/unit/install`` connects kx_uc_fill and
kx_uc_install to a stand-in of the tag metadata, the held ways and the
lookup's L1 and RAM requests, with both bound checkers on. Its run model is
written from the interface and checks every drop, every queue output and
word, the kind and the ways of every step against the state at the start of
its cycle, every RAM write, the port arbitration and its wait bound, and the
outcome of every install end. A request of the stand-in holds ways only of
a run that it hit, as the lookup does. It runs the tests below on three
seeds each, at full size and at 2 sets with a fill buffer of 4 lines and 2
headers, through ``make -f dv/uc/unit/install/unit.mk unit_install_test``.

==========  ===================================================================
Test        Stimulus
==========  ===================================================================
``rules``   Malformed, long, crossing, stale, orphan and cut-short runs, enable
            and mode changes. Every drop cause must occur
``random``  Mixed traffic with kills, mode changes and ``FILL_WAIT`` changes
``port``    Lookup reads in 95% of cycles. A forced take must occur
``held``    Many holds on the run's set. A replace of a held run and a wait
            on a held candidate must occur
``mode``    Frequent mode changes and kills during installs
``reset``   Resets under traffic
==========  ===================================================================

9 kx_uc_inval
=============

9.1 Design
----------

kx_uc_inval decodes the invalidation and flush ports into kills of
kx_uc_tag, detects mode changes from ``CTRL.ACTIVE``, and keeps the two
8-bit epochs. The kills act in the cycle of their port transaction. A mode
change acts in the first cycle in which ``cfg_active`` shows the new value,
which is the cycle after the access phase of the ``CTRL`` write.

9.2 State
---------

The unit holds the registers below, all reset.

==================  ====  =====  ============================================
Register            Size  Reset  Content
==================  ====  =====  ============================================
``mode_both_reg``   1     1      Effective mode of the last cycle, both
                                 threads active
``mode_owner_reg``  1     0      Owner of the last cycle when one thread is
                                 active, else 0
``epoch_reg``       16    0      Epoch of thread 0 in bits 7:0, thread 1 in
                                 bits 15:8
==================  ====  =====  ============================================

9.3 Mode
--------

The effective mode of a cycle is "both" when the two ``cfg_active`` bits are
equal, else the owner is the thread whose bit is set. It is compared with
the registered mode of the last cycle. ``mode_both`` and ``mode_owner`` are
these registers, so the new partitions apply from the cycle after the one
in which the change acts.

The changes and their effects are listed below.

===========================  ================================================
Change                       Effect in the cycle in which it acts
===========================  ================================================
One owner to both            ``kill_part``, both epochs advance
Both to one owner            The epoch of the other thread advances
One owner to the other       The epoch of the old owner advances
Any other                    None
===========================  ================================================

9.4 Epochs
----------

A thread advances when an invalidation is valid, when a flush names it,
when the mode goes to both, or when the mode takes its ways. Any number of
these in one cycle step its epoch once. ``epoch_next`` is the epoch plus
that step, and ``epoch_reg`` loads it at the end of the cycle, so
``m_epoch`` and ``epoch`` show the new value from the next cycle.

The kills are wires from the ports. ``kill_thread`` is both bits for a
flush of both threads, else the bit of ``s_flush_thread``. ``ev_inv_valid``
is ``s_inv_valid``.

9.5 Timing
----------

The longest path runs from ``s_inv_valid`` or the flush port through the
advance OR and the 8-bit increment into ``epoch_next``, which the fill
compares with a beat's ticket and the install with a run's ticket.

9.6 Verification
----------------

The bound checker kx_uc_inval_chk recomputes the effective mode, the
causes and the epoch step of every cycle and checks the kills, the mode
outputs, an epoch step of at most one and the registered epoch. Its covers
include an epoch wrap, each kind of mode change and kills that meet in one
cycle.

10 kx_uc_ram
============

10.1 Behavioural model
----------------------

The wrapper holds ``DEPTH`` words of ``WIDTH`` bits behind one port. A cycle
with ``ram_ce`` and ``ram_we`` writes the whole word at ``ram_addr``, and a
cycle with ``ram_ce`` alone reads it into an output register, so the word
is on ``ram_rdata`` in the next cycle. The output register keeps its value
until the next read. The array is not reset, because a word is read only
for a valid line and every valid line was written after reset. The bound
checker asserts this rule (``a_read_written``).

10.2 Macro mapping
------------------

With ``KX_UC_RAM_MACRO`` defined, two platform macros side by side hold one
word, each on the same address, enable and write enable. The macros have no
write mask, so every write stores the whole word, and the 95 spare bits of
the upper macro are written as zero and never read. The mappings are listed
below.

=====  ====  ======================  ======================
Depth  Sets  Macros                  Word bits per macro
=====  ====  ======================  ======================
256    32    2 x fakeram7_256x256    256 and 161 of 256
64     8     2 x fakeram7_64x256     256 and 161 of 256
=====  ====  ======================  ======================

Any other depth under ``KX_UC_RAM_MACRO`` stops the build at an undefined
module, so a size without a macro never turns into a flop array silently.
The macro build is linted and elaborated with the platform's empty models
(``make lint``, ``make elab``). The platform's simulation model of the
macro is not used.

11 kx_uc_regs
=============

11.1 Access
-----------

The slave decodes ``s_apb_paddr[11:2]``. ``s_apb_pready`` is tied high, so
every transfer completes in the first cycle of its access phase. A write
updates its register at the end of that cycle, so the new value acts from
the next cycle. Read data and ``s_apb_pslverr`` are combinational from the
address and the registers, so a read returns the state at the start of its
access phase. ``s_apb_prdata`` is zero outside a read of a mapped address,
and ``s_apb_pslverr`` is high exactly in the access phase of an unmapped
address.

The thread counters lie in pages of 16 words at word 0x10 (thread 0) and
0x20 (thread 1), with slots 0 to 11 mapped and slots 12 to 15 unmapped.

11.2 Counters
-------------

The 26 counters are one vector of 32-bit registers. Each adds a 5-bit step
in every cycle, and a write of ``CTRL.CLEAR`` resets all of them in place of
the step. The step of each counter is formed from the event ports below.

================  ==================================================  ===========
Counter           Step                                                Maximum
================  ==================================================  ===========
``REQ[t]``        ``ev_req_valid`` of thread ``t``                    1
``HIT[t]``        ``ev_hit_valid`` of thread ``t``                    1
``UOPS[t]``       ``ev_uops_count`` when ``ev_uops_valid`` of ``t``   6
``INSTALL[t]``    ``ev_install_valid`` of ``ev_end_thread``           1
``DROP[t][k]``    ``ev_drop[8t+k]``                                   1
``DROP[t][7]``    ``ev_drop[8t+7]`` plus ``ev_stale_valid`` of        2
                  ``ev_end_thread``
``INV_COUNT``     ``ev_inv_valid``                                    1
``INV_LINES``     ``inv_lines`` when ``ev_inv_valid``                 16
================  ==================================================  ===========

11.3 Timing
-----------

The longest path into the registers runs from ``s_inv_line`` through the
tag compare of the two sets of the line and the count of the matching
valid lines. The 32-bit add of ``INV_LINES`` does not fit behind it, so the
count is held for a cycle in ``inv_lines_step_reg`` and added then, and a
read of ``INV_LINES`` returns the counter plus the held step. The value
read is the one that the register section gives, because the add on the
read side sits between registers and the read mux. A clear resets the held
step with the counter.

The read word is an OR of values masked by one-hot selects, so the path
from ``s_apb_paddr`` to ``s_apb_prdata`` has no priority chain. The
figures are in section 12.5.

12 kx_uc_top
============

12.1 Structure
--------------

The top holds the eight unit instances and their wiring only. ``m_epoch``
is the epoch register output of ``kx_uc_inval``. The observation nets are
wires driven by ``kx_uc_install`` and read by the testbench and the bound
checkers. The RAM depth is ``SETS * 8`` and its width the 417-bit word.

12.2 Bound checkers
-------------------

Every unit has one checker, bound as listed below.

=====================  ==============  =========================================
Checker                Bound into      Scope
=====================  ==============  =========================================
kx_uc_tag_chk          kx_uc_tag       Line state, compare, kills, trees
kx_uc_lookup_chk       kx_uc_lookup    Pipeline, issue queue, held ways
kx_uc_rsp_chk          kx_uc_rsp       Response queue and room count
kx_uc_fill_chk         kx_uc_fill      Assembly, buffer and install queue
kx_uc_install_chk      kx_uc_install   Steps, RAM port, commit
kx_uc_inval_chk        kx_uc_inval     Kills, mode changes, epochs
kx_uc_ram_chk          kx_uc_top       RAM controls known, reads of written
                                       words (the wrapper has no reset)
kx_uc_regs_chk         kx_uc_regs      APB4 rules, field reads, writes one
                                       cycle later, counter steps and clear
kx_uc_top_chk          kx_uc_top       Port protocol and block invariants
=====================  ==============  =========================================

12.3 Top-level checker
----------------------

Each row of the error table of the interface raises one ``$warning`` per
offending request or beat, beginning ``KX_UC_PROTOCOL`` and the row's flag,
and never fails the run. Runs are followed at the port from a first beat to
a last beat, whatever the block drops, and offsets are checked on beats
with a count of 1 to 6 only. Each flag is counted, covered and summed up at
the end of simulation.

The concurrent assertions are listed below. Those on history use registered
copies rather than ``$past``, because Verilator 5.052 gives wrong ``$past``
values of nets declared inside a generate block.

=============================  =================================================
Assertion                      Rule
=============================  =================================================
a_ready_low_in_reset           ``s_req_ready`` low in reset and the cycle after
a_rsp_valid_held,              A response without handshake stays, with every
a_rsp_fields_held              field, unless a redirect of its thread squashes it
a_rsp_known, a_ctrl_known      No unknown output while valid, or ever for
                               ready, valid and epochs
a_rsp_count_range,             Count 0 to 6, slots at and above it zero, offsets
a_rsp_slots_clear,             in slot order
a_rsp_offsets_order
a_rsp_miss_form,               A miss is last with count 0, and the end offset
a_rsp_end_only_last_hit        is zero except on the last response of a hit
a_rsp_expected,                Every response is of the oldest accepted request
a_rsp_in_order                 that is not squashed or answered
a_rsp_latency                  The first response at least 4 cycles after
                               acceptance
a_rsp_parts, a_rsp_hit_kept    At most 3 responses per request, all hits after
                               the first
a_ready_progress               Ready rises within 64 cycles while
                               ``m_rsp_ready`` stays high
a_epoch_step, a_epoch_reset    An epoch steps by at most one per cycle and is 0
                               after reset
a_partition                    While both threads are active (``mode_both``) no
                               valid line lies outside its thread's half
a_commit_of_head,              A run becomes valid only as the head of the
a_commit_current_ticket        install queue and with its ticket equal to the
                               epoch after the advances of that cycle
a_invalidated_line_gone        The cycle after an invalidation of line ``L``
                               no valid line of ``L`` is left in its two sets
a_read_on_grant,               The RAM reads exactly when the lookup is granted
a_read_only_granted
a_held_not_written             No RAM write to a way held in ``held_set``
a_place_one_half,              Targets and freed ways lie in one half, a step
a_evict_one_half,              is either a free or a place, and the step's set
a_one_step, a_evict_set_range  is in range
=============================  =================================================

The line state is read through hierarchical references to ``u_tag`` in the
bind (``valid_reg``, ``thread_reg``, ``tag_reg``).

12.4 Build files
----------------

``rtl/uc/kx_uc.f`` lists the RTL and ``rtl/uc/kx_uc_chk.f`` the checkers.
The lint waivers of ``rtl/uc/kx_uc_lint.vlt`` are listed below.

===========================  ==================================================
Waiver                       Reason
===========================  ==================================================
kx_uc_regs ``s_apb_paddr``   Word decode, bits 1:0 ignored
kx_uc_regs ``s_apb_pstrb``,  Ignored by the specification
``s_apb_pprot``
kx_uc_ram ``macro_rdata``    The 95 spare bits of the upper macro
fakeram7 undriven, unused    The platform's models are empty black boxes
kx_uc_top ``obs_*``          Read by the testbench and checkers only
===========================  ==================================================

The make targets are listed below. ``make lint``, ``make elab`` and ``make
test`` run the Kalix-UC targets as prerequisites.

==============  ===============================================================
Target          Runs
==============  ===============================================================
lint-uc         Verilator ``-Wall`` and slang ``-Werror`` on the simulation
                build with and without checkers, the 2-set build with
                checkers, and the macro build at 32 and 8 sets
elab-uc         Yosys ``read_slang``, ``proc`` and ``check -assert`` with no
                latch, on the simulation and the macro build
test-uc         Model self-test, every unit testbench, top-level testbench
synth-uc        Yosys to ASAP7 RVT with the 256-word macros, OpenSTA at the
                slow corner at 1,876 ps, 20% of the period on every port
synth-uc-units  The same netlist with units kept, for cells per unit
==============  ===============================================================

12.5 Synthesis
--------------

``make synth-uc`` maps the full-size block (32 sets, 256-word macros) to
ASAP7 RVT cells and times it with OpenSTA at the slow corner, with a clock
of 1,876 ps and 20% of the period as input and output delay on every port
(the convention of the Kalix-LP constraints). The netlist of this tree has
157,189 cells, 20,898 of them flops, and two fakeram7_256x256 macros, for
25,493 um2 of cell and macro area, and the timing run passes with a worst
setup slack of 232.8 ps.

Every pair of start and end classes (inputs, each unit's flops, the RAM
macros, outputs) is its own path group. The groups with a path are listed
below, and the other 27 pairs have none.

===============  ==========  ======
Group            Slack (ps)  Levels
===============  ==========  ======
worst                 232.8      26
in_tag                330.1      27
in_lookup             987.8      12
in_rsp                903.8      14
in_fill               464.2      23
in_install            897.7      13
in_inval             1154.0       8
in_regs               232.8      26
in_out                607.2      12
tag_tag               673.8      24
tag_lookup            763.5      23
tag_install           955.9      19
tag_regs              698.0      22
lookup_tag            535.6      28
lookup_lookup         545.2      27
lookup_rsp            862.1      23
lookup_install        885.3      21
lookup_regs           547.9      27
lookup_ram           1339.0       9
lookup_out           1354.3       1
rsp_tag               766.3      21
rsp_lookup           1295.0      12
rsp_rsp              1234.6      13
rsp_install           903.2      20
rsp_regs             1212.4      13
rsp_ram              1321.0       9
rsp_out              1350.0       1
fill_tag              524.4      28
fill_fill             797.2      23
fill_install          674.1      26
fill_regs             642.5      22
fill_ram              762.1      23
fill_out             1121.6       5
install_tag          1119.6      16
install_lookup       1239.7      14
install_fill         1191.9      14
install_install      1359.6      11
install_regs         1081.0      15
install_ram          1180.9      13
inval_tag             826.6      20
inval_fill            714.1      24
inval_install        1126.8      14
inval_inval          1396.3       9
inval_regs            559.4      23
inval_ram            1243.5      11
inval_out            1119.0       6
regs_tag              825.9      19
regs_lookup          1239.6      13
regs_fill             727.1      23
regs_install         1126.1      13
regs_inval           1395.7       8
regs_regs             572.5      22
regs_ram             1262.6      10
regs_out              926.8      11
ram_rsp               798.8      22
===============  ==========  ======

The worst path runs from ``s_inv_line[0]`` through the fanout of the line
address, the compare of the 16 ways of the line's two sets in
``kx_uc_tag`` and the count of the matches into ``inv_lines_step_reg``.
The install step starts at ``queue_set_reg`` of kx_uc_fill, so its path
through the view multiplexer is timed in ``fill_tag`` and ``fill_install``.
