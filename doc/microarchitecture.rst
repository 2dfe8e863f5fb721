.. ===========================================================================
.. microarchitecture.rst : Kalix-LP unit partition and unit interfaces
.. ===========================================================================

=============================
Kalix-LP Microarchitecture
=============================

1 Design
========

The block is built from seven units under ``kx_top``, which holds instances
and wiring only. All state is in flops. The interface specification defines
what the ports do; this document fixes how the units divide the work and the
cycle in which every signal between them is valid.

2 Pipelines
===========

2.1 Prediction
--------------

The prediction pipeline has three stages, named by the cycle relative to
acceptance.

=====  =======================================================================
Stage  Work
=====  =======================================================================
P0     Accept; kx_iso writes the block domain; fold set and tag of both slots;
       capture thread domain and control fields into P1
P1     Two kx_table lookup reads and two kx_spec count reads of the slot sets,
       tag compare, hit way, stored count against trip; set and triple
       match against the rows that T2 writes in the cycle; trip compares
       and forwarding matches of every candidate; sample the usefulness
       gate; register into P2
P2     For a matched set, select the written row's way; forward the
       previous cycle's landed bumps, chain slot 1 to slot 0, loop
       direction, override, late main selection, response, record and bump
       requests to kx_spec
=====  =======================================================================

For a matched set P2 takes hit, way, generation, direction, confidence
and count from the written row. A way that the write allocated counts 0
and a way that it inverted counts 1. The P1 result is used only when the
set did not match. The loop direction is the entry's ``dir`` short of the
trip and its inverse at the trip. The bump value is formed for both final
directions (the advance when the direction equals ``dir``, else 0), and
the late final direction selects one.

No compare stands between the P2 flops and the response. P1 makes every
compare that hit, override and loop direction depend on and registers its
result, for each way of the read row and for every way of both rows that
T2 writes in the P1 cycle (``tw_row_*``, which kx_table registers as
``wq_*`` at the same edge). The candidates of a slot are the read way that
hit and the eight written ways, and the compares are listed below.

* The match of valid, thread, domain and tag of each written way with the
  slot, and the full-confidence test of each written way.
* The trip of each candidate against 0, 1 and 2, against its stored count
  and, for slot 1, against the advance of its stored count.
* The entry and generation of each candidate against the two bumps that
  the block in P2 issues at the end of the cycle, and the trip of each
  candidate against the advance of each bump and, for slot 1, against the
  advance by one more.

The compares of the read row are made way by way and selected by the hit
way, so that they do not wait for the trip select. P2 selects among the
registered results with controls that come from flops: the lowest matching
way of the written row, the registered forwarding matches with
``fwd_valid_reg``, ``fwd_step_reg``, and ``wq_alloc`` and ``wq_invert`` for
a written way. The count, its advance and the loop direction are formed for
every candidate in parallel, and the pick of a candidate is a one-hot
select. The only input behind these selects is the late main confidence
into the override.

A forwarded bump exists only in P2, in the cycle in which the block that
receives it is in P1. Its entry, generation and advance are formed early in
that cycle from P2 flops, and only the final direction that chooses between
the advance and 0 comes late. P1 therefore compares every candidate with
both values of each bump, the advance and 0 (for slot 1's chain the
advance by one more and 1, where the compares with 0 and 1 are the trip
compares above). ``fwd_step_reg`` registers with the bump whether the final
direction equalled ``dir``, which is the case of the advance, and selects
in P2. No request stalls for the forwarding, and no same-cycle
write-through is used.

The allocation and inversion of a written way are applied in P2, from
``wq_alloc`` and ``wq_invert``. They choose among the trip compares
registered in P1 (against the stored count, 0 or 1), so P2 still holds
selects only. Applying them in P1 would put ``tw_alloc`` and
``tw_invert``, which come at the end of the training decision, in front of
the P2 flops.

Each slot responds as if it is reached. Hit and loop direction come from
registered state and the substituted rows alone, and the override of slot
``s`` adds only the main confidence of slot ``s``, which selects one of the
four limit compares registered in P1. The liveness of slot 1 (slot 0 absent
or its final direction not taken) uses slot 0's main direction and override
and gates only the record and bump requests, and through the records the
override counts and usefulness. The response override is built apart from
the one that drives the bump enables, so that their fanout into kx_spec
does not load the output path. When both slots are on one entry, slot 1
takes the count that a not-taken slot 0 leaves, in the response as well as
in its record. That count is 0 for ``dir`` 1 and slot 0's advance for
``dir`` 0, so slot 1 also takes, per candidate, the compare of slot 0's
advance by one more with the trip, and ``dir`` selects. These compares are
made in P1 with the others, on slot 1's stored advances and on the advance
by one more of each bump, which P2 also registers with the bump
(``fwd_next_reg``) for the count.

The compare results and the thread select of ``s_req_ready`` are read
through trees of selects rather than by an index. An unknown main input
therefore gives known response fields in a 4-state simulation whenever the
selected compares agree, which holds in every cycle without a request in
P2. ``make test-known`` checks these cases and idle commit lanes with an
unknown thread, with Icarus on the RTL.

2.2 Commit
----------

The commit pipeline has three stages per lane. Both lanes move through it
together, and lane 1 acts on the state that lane 0 leaves.

=====  =======================================================================
Stage  Work
=====  =======================================================================
C      Acceptance; kx_spec retires the head record (or orphan) and advances
       the head; kx_iso reads the block domain; fold set and tag
T1     kx_spec reads the retired record and the entry's committed count;
       kx_table training read of the commit's set; tag match per way,
       record trip, confidence and generation test on the read row; set
       match against the row writes of the cycle and entry match against
       its count writes
T2     Substitution of the T1 cycle's writes; learning; candidate ways,
       victim and token use for every decision variant; lane 1 for every
       lane 0 outcome; row writes to kx_table, count writes and kills to
       kx_spec; usefulness; observation outputs
=====  =======================================================================

The row of a set is carried from one T2 to the next through the row
writes. When two commit pairs meet on one set in consecutive cycles, the
younger pair works on the row that the older pair wrote, so the path from
the write copies of kx_table (``wq_*``) through both lanes back into
kx_table is a one-cycle recurrence. The committed count and the token
buckets form shorter recurrences of the same kind. The recurrence is kept
within the clock by the measures below.

1. Values that depend only on the read row are formed in T1 and
   registered: the tag match of each way, the trip and confidence of the
   record's way and the record's generation test. For a substituted row
   the same values are formed in T2 from the registered copies alongside,
   so the substitution itself costs one select.
2. The committed count is taken from kx_train's registered copy of its
   last count writes when the entry matches, lane 1's write over lane
   0's. The limit compares of the copy are registered with it, and the
   advances by one and by two are formed for every source ahead of the
   select.
3. Lane 1 on lane 0's entry derives its count, trip, confidence and
   compares from lane 0's inputs and compares, not from lane 0's result.
   Learning compares the outcome with the ``dir`` of the record's way. The
   compare is made on the read row and on both write copies, the
   substitution only selects its result, and the zero test of the count is
   registered like the limit compares. Lane 1 on lane 0's entry after a
   lane 0 exit sees count 0, so its zero-trip test is lane 0's exit. An
   inversion by lane 0 kills lane 1's record of that entry.
4. The attempt, the candidate ways and the victim of each lane are
   evaluated for every combination of the lane overflows (an overflow
   clears the valid bit of the record's way) from valid bits that are
   ready early, and the overflows only select. kx_share answers the
   queries of all variants in parallel (``cq_*``).
5. Lane 1 is evaluated for every lane 0 outcome (allocation of each way,
   ageing, neither) with the bucket state that the outcome leaves
   (``tk_ready1``), and lane 0's outcome selects one result.
6. The candidate rule for the other thread's ways above its quota is not
   built (section 4.5).

2.3 Rewind
----------

The rewind engine of kx_spec walks one log in two stages. The redirect of
cycle ``r`` is registered, and ``rewind_busy`` is high from ``r + 1``. The
stages are listed below.

=========  ==================================================================
Cycle      Work
=========  ==================================================================
r + 1      Stage A reads the ``LOG_BANKS`` records below the tail (including
           the records that P2 appended in ``r``), compares them with the
           point, registers the group and marks the first record that is not
           younger
r + 2 ...  Stage A reads the next group while stage B writes the undo counts
           of the previous group. The walk ends at the first record that is
           not younger or at the head
last       The correction is written with the last undo group or in the cycle
           after it, and ``rewind_busy`` falls so that ready is high at most
           ``ceil(n / LOG_BANKS) + 2`` cycles after ``r``
=========  ==================================================================

The correction register of each thread holds the point record's entry,
generation, old count, domain and log position with a dead bit, and it takes
the same kills as a log record. It is loaded in stage B from the group
register that stage A marked, or by a commit lane that retires the point
record while the redirect runs or waits. A finish in the cycle of that load
takes the point from the group registers directly, so the load adds no
cycle to the rewind.

A commit must not see a record that the rewind removes, and it sees the head
and the next record in the cycle of the redirect already. Each log keeps a
bit per position that holds a record and compares every record with the
held point and with the redirect pointer of the cycle. The head record is
removed exactly when no record at or above it is kept, so a head record more
than ``FTQ_DEPTH`` positions before the point, which the pointer order finds
younger, stays when an older record above it stops the walk. The records
that P2 appends in the redirect cycle take part. A record counts as
removed when either the held point or an older point of the cycle removes
it, and the pops of the walk's group by the held point in that cycle never
reach a record that a commit retires. The test takes the older point also
where the rewind drops it (see below), which keeps that decision off its
path and changes no result, because the held point then removes every
record. Each log compares its
records with a copy of the redirect pointer gated by its own thread, which
keeps their load off the port net that drives the walk controls.

A second redirect of the running or waiting thread is compared with the
held point in the order of section 4.2. An older point replaces it and sends
the walk back to reading, an equal point adds its mispredict, and a younger
point is dropped. Every redirect of the running thread sends a walk in its
last cycle back to reading, also one that is dropped, so that ready stays
low in the cycle after it. The older point applies to the records that the held one
leaves, so it is dropped as well when no record of the log stays under the
held point (``hold_clear`` of kx_spec_log). The walk of the held point then
removes every record, and no record is left for the older point to remove
or correct. When a record stays, the held point stops at the first such
record. Every record above it lies nearer to the youngest pointer than the
held point and is therefore younger than the older point too, so the older
point can take over the walk. A record ``2 * FTQ_DEPTH`` or more positions
before the youngest pointer breaks this order. Only left-out commits can
leave such a record, at the head. The test needs no append term, because
ready is low while a point is held and the requests of its thread in P0 and
P1 were squashed, so the log of that thread takes no record (checked by
``a_no_append_held`` of kx_spec_chk).

The order is the distance back from the thread's youngest accepted pointer,
which takes an add and a subtract on the redirect pointer. That arithmetic
is kept off the redirect port, which drives the walk controls in the same
cycle. For each value of the new point's wrap bit, the youngest pointer and
the held point, both registers, give two bounds on the new index: an index
at or below the youngest pointer's position for that wrap value is older
when it is below the near bound, and a higher index when it is below the far
bound. The port then meets only three index compares and the wrap select.
The bounds assume an index below ``FTQ_DEPTH``, which holds for every FTQ
pointer (interface section 4.2).

2.4 Visibility rules between the pipelines
------------------------------------------

No read port of kx_table or of the counts in kx_spec returns combinational
write-through of a write of the same cycle. A read stage (P1, T1) reads the
registered state and registers, with the read, whether its set matches a row
that the training lanes write in the same cycle. The next stage (P2, T2)
then substitutes the written row for the row that it read. The rows come
from ``wq_*`` of kx_table, which are registered copies of the previous
cycle's training writes as kx_train issued them (before the flush of that
cycle) together with the ways that each write allocated. kx_pred makes its
compares on those rows in P1 from ``tw_row_*`` and registers the results
at the same edge, so it takes only the direction, generation, allocation
and inversion of a written way from ``wq_*``. When both lanes
wrote the matched set, lane 1's row is taken, because lane 1's row is built
on lane 0's, and lane 1's allocated ways then include lane 0's.

A prediction accepted in cycle ``d`` must see every commit accepted before
``d``. The commit accepted in ``d - 2`` or earlier has landed before the
prediction's P1 read. The T2 write of a commit accepted in ``d - 1`` lands
at the end of P1, so P2 substitutes it from ``wq_*``. A way that the
substituted write allocated reads a speculative count of 0, and a way that
it inverted reads 1 (``wq_alloc``, ``wq_invert``). Commits accepted in
``d`` or later reach T2 in P2 or after, and their allocations, inversions
and invalidations kill the prediction's record in kx_spec. A training
pipeline with more than two stages keeps this rule by substituting every
write that is older than the prediction and has not landed before P1.

The P2 forwarding of the previous cycle's bump uses ``pq_landed``, which is
high when the bump was written or when a flush of that cycle alone stopped
it. Such a flush is ordered after the next request, which must still see the
bump. A T2 kill of that cycle does stop the forwarding, because the next
request then sees the new owner through the substitution. When both slots
of the previous cycle bumped one entry, slot 1's value is forwarded. A flush
in P0 lands before the P1 read. A flush in P1 or P2 kills the prediction's
record (kx_pred marks a P1 flush match in the record request, and kx_spec
applies a P2 flush match itself).

A commit accepted in ``c`` is older than a flush of ``c + 1`` or ``c + 2``.
Its T1 snapshot does not contain those flushes, so kx_train applies the
flushes of its T1 and T2 cycles to the row that it writes in T2. Each lane
matches them on the owners that its ways can leave with (the entering
row's, or the commit's for an allocated way) and selects the result by its
own outcome, so no flush match follows the outcome selects. kx_train
issues the row after the T1 flush (``tw_row_valid``, ``tw_row_gen``) and
its valid and gen after both (``tw_next_valid``, ``tw_next_gen``), and
kx_table keeps the latter and applies the flush only to rows that it holds.
The row substituted from ``wq_*`` is the row before the flush of its own
cycle, which is the T1 cycle of the reading commit, so the same rule covers
it. ``t1_rec_dead`` holds the
stored dead bit and the kills and flushes of cycle C, never a flush of the
T1 or T2 cycle, and never a T2 kill of the T1 cycle. kx_train finds the
latter itself from the substituted row: a record is not live when its way
was allocated or inverted by the substituted write or its generation
differs from the substituted row's. The committed count of the record's entry is read
without write-through as well, and kx_train substitutes the value that its
own previous T2 wrote to that entry, lane 1's value when both lanes wrote
it. Both substitutions give the same result when the read already contains
the write, so kx_train does not depend on whether kx_spec forwards it.

When both lanes write one set, lane 1's row is built on lane 0's T2 row
(all four ways), and every candidate input of lane 1 is taken after lane 0.
The organization of the training stages that keeps this one-cycle
recurrence within the clock is given in section 2.2.

A mode change that lowers a quota or clears an ``ACTIVE`` bit (interface
section 9.3) is a thread flush. kx_regs registers the threads to flush when
the write completes in cycle ``c`` and raises ``mode_flush`` in ``c + 1``,
where kx_iso merges it into the decoded flush of that cycle. Every unit
therefore sees it as an ordinary flush of cycle ``c + 1``, and no quota
eviction exists.

Every write caused by a record applies only when the record is live. A record
is live in a cycle when it is not dead, is not killed in that cycle (by a T2
kill of its entry or a flush match), and its generation equals
``ent_gen[entry]``. Whenever a generation changes, the cause also kills the
records of that entry or leaves the entry invalid, so this rule is
equivalent to the next-state rule of the architecture. An allocation's count
reset wins over every other count write of the cycle.

An inversion (interface section 7.5) is signalled apart from an allocation,
because it takes no token and is no attempt. The lane raises
``lane_invert``, which drives the lane's kill of the record's way, a
committed count write of 1, ``t2_invert_valid`` to kx_spec (the speculative
count follows the committed one) and ``tw_invert`` to kx_table. Each lane
has one kill. A commit that overflows or inverts its record's entry makes no
allocation attempt (interface section 7.1), so kx_train_lane gates its
attempt with both and the kill always reaches the record's way.
kx_spec corrects a mispredicting redirect with
the entry's current ``dir`` (``ent_dir``), which is the ``dir`` of every
live record because each change of ``dir`` kills the entry's records.

2.5 Debug read
--------------

The debug read of interface section 11.4 borrows commit lane 1's training
read and committed-count read and prediction slot 1's count read. kx_regs
drives ``dbg_entry`` from ``DBG_INDEX``, which no transfer can change while
the read is in progress. kx_train drives lane 1's ``tr_set`` from its set
bits in every cycle in which lane 1's T1 holds no commit, kx_spec reads
lane 1's committed count for it in the same cycles, and kx_pred drives slot
1's ``cr_set`` from it in every cycle in which P1 holds no request.
``p1_busy`` is high in every cycle after an acceptance, also when the
request was squashed, so that it follows the quiet cycle of the
specification exactly.

The timing of a ``DBG_ENTRY`` read whose access phase starts in cycle ``a``
is given below.

==================  ==========================================================
Cycle               Event
==================  ==========================================================
``a`` or later      The snapshot is taken in the first access cycle ``s`` in
                    which ``tr_commit[1]`` and ``p1_busy`` are both low, with
                    ``s_apb_pready`` low
``s + 1``           The access completes with ``s_apb_pready`` high and the
                    snapshot fields on ``s_apb_prdata``
``a + DBG_WAIT``    ``dbg_hold`` rises when no snapshot was taken in cycles
                    ``a`` to ``a + DBG_WAIT - 1``, and it stays high up to
                    and including cycle ``s``
==================  ==========================================================

While ``dbg_hold`` is high, kx_pred holds ``s_req_ready`` low, so P1 is
empty from ``a + DBG_WAIT + 1`` and the wait ends at the first cycle without
a lane 1 commit in T1. ``DBG_WAIT`` is 16 (``KX_DBG_WAIT`` in
``kx_params.vh``).

The snapshot flops in kx_regs load in cycle ``s`` from ``tr_*`` of lane 1,
``t1_commit_count`` of lane 1 and ``cr_spec`` of slot 1, selected by the
way bits of ``dbg_entry``. The committed count is a combinational read of
kx_spec in T1, which lane 1 steers to ``dbg_entry`` when its T1 is empty, so
the row and both counts are all read in cycle ``s``. The read paths end in these flops and never enter the P2
response path. ``dbg_hold`` is a flop, so it adds one gate to
``s_req_ready``. A master that leaves the access phase before it completes,
against the APB protocol, clears the wait count.

3 Conventions
=============

Per-slot and per-lane fields are packed with element ``i`` at
``[i*W +: W]``. Per-way fields of one row are packed with way ``w`` at
``[w*W +: W]``, and a per-slot row is ``WAYS`` such groups. Per-entry
arrays hold entry ``e = set * WAYS + way`` at ``[e*W +: W]``. The widths
below use ``SET_W = $clog2(SETS)``, ``ENTRY_W = SET_W + 2``,
``ENTRIES = SETS * 4``, ``FTQ_PTR_W = $clog2(FTQ_DEPTH) + 1`` and
``LOG_CNT_W = $clog2(LOG_DEPTH + 1)``. The fixed widths are those of
``kx_params.vh`` (``DOM_W`` 4, ``TAG_W`` 12, ``CNT_W`` 14, ``CONF_W`` 3,
``AGE_W`` 3, ``USE_W`` 8). Every unit includes ``kx_params.vh``, and
``kx_func.vh`` where it needs the folds, ``adv`` or pointer order. The
offsets of the undo record fields are defined in ``kx_record.vh`` only, and
every file that packs or unpacks a record includes it.

4 Unit interfaces
=================

4.1 kx_table
------------

Entry storage (valid, thread, domain, tag, dir, trip, conf, age, gen). The table
has two lookup read ports and three write ports. The two training write
ports are read-modify-write ports that read the set they modify, and the
third write port is the invalidation by flush. Every read port is
combinational from its set input and returns the registered state only.

=====================  =====================  ===  ==================================
Port                   Width                  Dir  Meaning
=====================  =====================  ===  ==================================
``lk_set``             2*SET_W                in   P1 lookup set per slot
``lk_valid``           2*WAYS                 out  Row per slot
``lk_thread``          2*WAYS                 out
``lk_domain``          2*WAYS*DOM_W           out
``lk_tag``             2*WAYS*TAG_W           out
``lk_dir``             2*WAYS                 out
``lk_trip``            2*WAYS*CNT_W           out
``lk_conf``            2*WAYS*CONF_W          out
``lk_gen``             2*WAYS                 out
``tr_set``             2*SET_W                in   T1 training read set per lane
``tr_valid`` ...       as lk_*, plus          out  Same fields as lk_* and
``tr_age``             2*WAYS*AGE_W                ``tr_age``
``tw_valid``           2                      in   Row write per lane
``tw_set``             2*SET_W                in
``tw_row_valid`` ...   2*WAYS etc.            in   Full row: valid, thread, domain,
                                                   tag, dir, trip, conf, age, gen
``tw_alloc``           2*WAYS                 in   Ways allocated in the written row
                                                   (lane 1's includes lane 0's
                                                   on one set)
``tw_invert``          2*WAYS                 in   Ways inverted in the written row,
                                                   carried as ``tw_alloc``
``tw_next_valid``      2*WAYS                 in   Valid and gen of the written row
``tw_next_gen``        2*WAYS                 in   after the flush of this cycle
``wq_valid``           2                      out  Registered ``tw_valid``
``wq_set``             2*SET_W                out  Registered ``tw_set``
``wq_row_*``           as ``tw_row_*``        out  Registered rows, before the flush
``wq_alloc``           2*WAYS                 out  Registered ``tw_alloc``
``wq_invert``          2*WAYS                 out  Registered ``tw_invert``
``fl_threads``         2                      in   Decoded flush (kx_iso)
``fl_dom_valid``       1                      in
``fl_domain``          DOM_W                  in
``ent_valid``          ENTRIES                out  Current valid bits
``ent_thread``         ENTRIES                out
``ent_gen``            ENTRIES                out
``ent_dir``            ENTRIES                out
``ent_domain`` ...     ENTRIES*W              out  ``ent_domain``, ``ent_tag``,
                                                   ``ent_trip``, ``ent_conf``,
                                                   ``ent_age`` (observation)
=====================  =====================  ===  ==================================

Each ``wq_*`` port is driven by the register of the same name with the
``_reg`` suffix (``wq_valid_reg`` drives ``wq_valid``).

The next state of an entry is the training write (if any, lane 1 over
lane 0 on one set), and then, when the value left is valid and matches the
flush, valid cleared and gen inverted. kx_train applies that flush to the
written row (``tw_next_*``), and kx_table applies it to a row that no lane
writes. A decoded flush matches an owner
``(thread, domain)`` when ``fl_threads[thread]`` is set, or when
``fl_dom_valid`` is set and ``domain`` equals ``fl_domain``
(``kx_flush_hit`` in ``kx_func.vh``).

4.2 kx_spec
-----------

Speculative and committed counts, the two logs, retire, orphans, rewind,
correction, pending redirects and kills.

=======================  ==================  ===  ======================================
Port                     Width               Dir  Meaning
=======================  ==================  ===  ======================================
``cr_set``               2*SET_W             in   P1 count read set per slot
``cr_spec``              2*WAYS*CNT_W        out  Registered speculative counts
``pq_valid``             2                   in   P2 record and bump per slot
``pq_thread``            1                   in
``pq_ftq``               FTQ_PTR_W           in
``pq_entry``             2*ENTRY_W           in
``pq_gen``               2                   in
``pq_old``               2*CNT_W             in   Count before the bump
``pq_new``               2*CNT_W             in   Bump value
``pq_loop_dir``          2                   in
``pq_main_dir``          2                   in
``pq_override``          2                   in
``pq_confident``         2                   in
``pq_domain``            DOM_W               in
``pq_dead``              2                   in   Killed by a flush in P1
``pq_landed``            2                   out  The bump was written, or only a
                                                  flush of this cycle stopped it
``p0_fire``              1                   in   kx_pred acceptance, for the
``p0_thread``            1                   in   youngest accepted pointer of each
``p0_ftq``               FTQ_PTR_W           in   thread
``cmt_valid``            2                   in   Commit ports, cycle C
``cmt_thread``           2                   in
``cmt_ftq``              2*FTQ_PTR_W         in
``cmt_slot``             2                   in
``rdr_valid`` ...        as the ports        in   Redirect ports
``t1_retire``            2                   out  T1: a record was retired
``t1_orphan``            2                   out  T1: an orphan was removed
``t1_rec_entry``         2*ENTRY_W           out  T1 record fields
``t1_rec_gen``           2                   out
``t1_rec_old``           2*CNT_W             out
``t1_rec_loop_dir``      2                   out
``t1_rec_main_dir``      2                   out
``t1_rec_override``      2                   out
``t1_rec_confident``     2                   out
``t1_rec_dead``          2                   out  Stored dead bit, kills and flushes
                                                  of cycle C
``t1_commit_count``      2*CNT_W             out  Committed count of the record's
                                                  entry, read in T1; lane 1 reads
                                                  ``dbg_entry`` when its T1 is empty
``dbg_entry``            ENTRY_W             in   Debug read entry (kx_regs)
``t2_ccnt_we``           2                   in   T2 committed count write per lane
``t2_ccnt_entry``        2*ENTRY_W           in
``t2_ccnt_value``        2*CNT_W             in
``t2_kill_valid``        2                   in   T2 kill of all records of an entry
``t2_kill_entry``        2*ENTRY_W           in
``t2_alloc_valid``       2                   in   With the kill: both counts reset
``t2_invert_valid``      2                   in   Inversion of the count write's
                                                  entry: speculative count 1
``fl_*``                 as 4.1              in   Decoded flush
``ent_gen``              ENTRIES             in   Current generations
``ent_dir``              ENTRIES             in   Current directions, for the
                                                  correction
``rewind_busy``          1                   out  Registered; a rewind runs or waits
``pending``              2                   out  A rewind waits, per thread
``log_free``             2*LOG_CNT_W         out  Free records per log
``log_occ``              2*LOG_CNT_W         out  Records per log
``ent_spec``             ENTRIES*CNT_W       out  Observation
``ent_commit``           ENTRIES*CNT_W       out  Observation
=======================  ==================  ===  ======================================

A head record that the rewind of a redirect of its thread removes, of the
same cycle or held by a running or waiting rewind, is not retired, because
the redirect is ordered before the commit (section 2.3). The T1 outputs
describe the commit accepted in the previous cycle. Lane 1 retires the head
record when lane 0 is of the other thread or retired nothing, and the record
after the head when lane 0 of the same thread retired or removed one.
kx_train orders lane 1 after lane 0 for the same entry in T2. Inputs are
ignored in the first cycle after reset.

Two redirect points of one thread are ordered by their distance back from
the youngest pointer of that thread accepted by kx_pred, squashed or not,
which lies fewer than ``2 * FTQ_DEPTH`` positions after every legal point.
Distances are taken modulo ``2 * FTQ_DEPTH``. A larger distance is older,
and on an equal pointer slot 0 is older. This order decides whether a
redirect merges into the running walk or into the waiting register. The
plain pointer order of ``kx_func.vh`` stays correct between a record and a
point, because both lie within ``FTQ_DEPTH`` positions.

kx_spec keeps the pointer of the last ``p0_fire`` of each thread as that
youngest pointer. Ready is low while a redirect runs or waits, so the pointer
moves during a held point only in the redirect's own cycle, which shifts
both distances alike.

The T2 count writes, kills and allocations arrive late in their cycle, so
kx_spec registers them on arrival and applies them one cycle later. Until
then every consumer forwards the registered copies: both count read ports,
``ent_spec`` and ``ent_commit``, the dead bits of the log, the walk group,
the correction register and the T1 record. The result at the ports is that
of applying each T2 input in its own cycle. A bump of the next cycle wins
over a registered count reset, because that prediction is ordered after the
allocating commit. A count write to an entry that a T2 input of the same
cycle kills still lands, and the registered reset or the invalid entry then
hides it. Only ``pq_landed`` reads the T2 kills of its own cycle.

Lane 1's committed count read switches to ``dbg_entry`` in every cycle in
which lane 1 retired no record in the previous cycle, which includes every
cycle without a lane 1 commit in T1.

4.3 kx_pred
-----------

=======================  ==================  ===  ======================================
Port                     Width               Dir  Meaning
=======================  ==================  ===  ======================================
``s_req_*`` etc.                             -    Request, main and response ports
``rdr_valid``            1                   in   Squash of P0 and P1 of ``rdr_thread``
``rdr_thread``           1                   in
``ctrl_en``              1                   in   Captured at P0
``ctrl_ovr_en``          2                   in   Captured at P0
``conf_limit``           3                   in   Captured at P0
``dom_reg``              2*DOM_W             in   kx_iso domain registers
``useful_next``          2*USE_W             in   kx_train next-state usefulness,
                                                  sampled in P1
``rewind_busy``          1                   in   kx_spec
``log_free``             2*LOG_CNT_W         in   kx_spec
``fl_*``                 as 4.1              in   Flush kill in P1
``lk_*``                 as 4.1              -    Lookup ports
``tw_valid``             2                   in   T2 writes of the P1 cycle, for the
``tw_set``               2*SET_W             in   set match registered into P2
``tw_row_*``             as 4.1              in   Valid, thread, domain, tag, trip,
                                                  confidence and gen of those writes,
                                                  for the compares registered into P2
``wq_row_dir``,          as 4.1              in   Fields of the written rows selected
``wq_row_gen``,                                   in P2
``wq_alloc``,
``wq_invert``
``cr_*``                 as 4.2              -    Count read ports; slot 1 reads
                                                  ``dbg_set`` when ``p1_busy`` is low
``pq_*``                 as 4.2              out  Record and bump requests
``pq_landed``            2                   in
``p0_fire``              1                   out  P0 acceptance to kx_iso, kx_spec
``p0_thread``            1                   out
``p0_ftq``               FTQ_PTR_W           out
``p1_busy``              1                   out  Registered; a request was accepted
                                                  in the previous cycle
``dbg_set``              SET_W               in   Set bits of ``dbg_entry``
``dbg_hold``             1                   in   Hold ``s_req_ready`` low
=======================  ==================  ===  ======================================

4.4 kx_train
------------

=======================  ==================  ===  ======================================
Port                     Width               Dir  Meaning
=======================  ==================  ===  ======================================
``s_cmt_*``              as the ports        in   Commit ports, cycle C
``ctrl_train_en``        1                   in   Captured at C
``t1_domain``            2*DOM_W             in   kx_iso block domain in T1
``t1_*``                 as 4.2              in   kx_spec retire results
``tr_set``, ``tr_*``     as 4.1              -    Training read ports (T1); lane 1
                                                  reads ``dbg_set`` when its T1 is
                                                  empty
``tr_commit``            2                   out  T1 lane holds a commit
``wq_*``                 as 4.1              in   Rows substituted in T2
``tw_*``                 as 4.1              out  Training row writes
``t2_*``                 as 4.2              out  Count writes and kills
``fl_*``                 as 4.1              in   Decoded flush
``dbg_set``              SET_W               in   Set of the debug read entry
``cd_*``, ``cq_*``       as 4.5              -    kx_share candidate queries
``tk_*``                 as 4.5              -    kx_share token ports
``useful_next``          2*USE_W             out  Usefulness after this cycle's T2
``useful``               2*USE_W             out  Current usefulness
``ovr_inc``              2*2                 out  T2 overrides per thread (0 to 2)
``ovr_ok_inc``           2*2                 out  T2 correct overrides per thread
``obs_cmt_*``            as specified        out  Observation, interface section 13.1
=======================  ==================  ===  ======================================

The candidate and token ports between kx_train and kx_share belong to the
training pipeline and are listed with kx_share.

kx_train is built from the modules below, each with one job. kx_train itself
holds the lane 0 query, the row writes, the count writes and kills, and the
observation outputs.

=====================  =====================================================
Module                 Contents
=====================  =====================================================
``kx_train_stage``     C and T1 stages and every T2 register of the pipeline
``kx_train_sub``       T2 substitution of the rows written in the T1 cycle
``kx_train_lane``      Learning, allocation and flush of one lane's row
``kx_train_lane1``     Lane 1 once for every lane 0 outcome, then the select
``kx_train_try``       Lane 1 for one lane 0 outcome
``kx_train_select``    One-hot select of the outcome results
``kx_train_useful``    Usefulness counters and override counts
=====================  =====================================================

The T2 registers are outputs of ``kx_train_stage`` (``u_stage``) and keep
their register names in kx_train, where the bound checker and the formal
harness read them. The C stage registers are read in ``u_stage``.

4.5 kx_share
------------

=======================  ==================  ===  ======================================
Port                     Width               Dir  Meaning
=======================  ==================  ===  ======================================
``ctrl_active``          2                   in   Register fields, current
``quota``                2*3                 in
``tok_depth``            4                   in
``tok_refill``           8                   in
``tok_wr``               1                   in   TOKEN written this cycle
``ent_valid``            ENTRIES             in   kx_table
``ent_thread``           ENTRIES             in
``cd_thread``            2                   in   Query of each lane's actual row, for
``cd_valid``             2*WAYS              in   the bound checker (lane 1 after
``cd_owner``             2*WAYS              in   lane 0)
``cd_mask``              2*WAYS              out  Candidate ways
``cd_quota``             2*3                 out  Effective quotas of the commits
``cq_thread``            QUERIES             in   Queries of the decision variants
``cq_valid``             QUERIES*WAYS        in   (section 2.2), ``QUERIES`` =
``cq_owner``             QUERIES*WAYS        in   2 + 4 * (WAYS + 1)
``cq_mask``              QUERIES*WAYS        out  Candidate ways per query
``tk_commit``            2                   in   Lane holds a commit
``tk_thread``            2                   in
``tk_attempt``           2                   in   Allocation attempt per lane
``tk_grant``             2                   out  A token was taken (lane 1 after
                                                  lane 0)
``tk_level``             2*4                 out  Bucket level seen by each lane
``tk_ready1``            2                   out  Lane 1's bucket is not empty when
                                                  lane 0 took no token (bit 0) or
                                                  one (bit 1)
``tokens``               2*4                 out  Bucket levels
``occupancy``            2*9                 out  Valid entries per thread, registered
=======================  ==================  ===  ======================================

kx_share applies the quota fields and token fields as captured at the
commit's acceptance, by delaying its own copies to the stage that uses
them. A ``tok_wr`` of cycle ``c`` is delayed in the same way and applied
after the grants and refills of the commits accepted in ``c``.

The queries of kx_train are packed as follows. Queries 0 and 1 are lane 0's
row without and with lane 0's overflow. Query ``2 + 4 * k + v`` is lane 1's
row after lane 0 allocated way ``k`` (``k`` = ``WAYS`` for no allocation),
with ``v`` = 2 * lane 0 overflow + lane 1 overflow. A query's candidates are
the invalid ways and the ways of the querying thread while that thread holds
fewer ways than its quota, and its own ways otherwise. The rule of interface
section 9.2 for the other thread's ways above its quota cannot fire, because
every quota drop flushes the thread, and kx_train_chk asserts that no queried
row holds more ways of the other thread than its quota.

4.6 kx_iso
----------

=======================  ==================  ===  ======================================
Port                     Width               Dir  Meaning
=======================  ==================  ===  ======================================
``dom_we``               2                   in   DOMAIN field write per thread
``dom_wdata``            2*DOM_W             in
``dom_reg``              2*DOM_W             out  Domain registers
``p0_fire``              1                   in   kx_pred acceptance
``p0_thread``            1                   in
``p0_ftq``               FTQ_PTR_W           in
``cmt_valid``            2                   in   Commit ports, cycle C
``cmt_thread``           2                   in
``cmt_ftq``              2*FTQ_PTR_W         in
``t1_domain``            2*DOM_W             out  Block domain, registered into T1
``s_flush_*``            as the ports        in   Flush ports
``mode_flush``           2                   in   Mode-change flush per thread
``fl_threads``           2                   out  Decoded flush, combinational:
``fl_dom_valid``         1                   out  threads flushed whole, and a
``fl_domain``            DOM_W               out  domain flushed in both threads
=======================  ==================  ===  ======================================

Kind thread sets one bit of ``fl_threads``, kind all sets both, kind domain
sets ``fl_dom_valid``, and kind 3 sets nothing. ``mode_flush`` is ORed into
``fl_threads``. It comes from a flop in kx_regs, which stays low in the
first cycle after reset, so it needs no reset-release gate of its own.

4.7 kx_regs
-----------

=======================  ==================  ===  ======================================
Port                     Width               Dir  Meaning
=======================  ==================  ===  ======================================
``s_apb_*``              as the ports        -    APB4 slave ports
``ctrl_en``              1                   out  CTRL fields
``ctrl_ovr_en``          2                   out
``ctrl_train_en``        1                   out
``ctrl_active``          2                   out
``quota``                2*3                 out  QUOTA.Q0, Q1
``conf_limit``           3                   out
``tok_depth``            4                   out
``tok_refill``           8                   out
``tok_wr``               1                   out  TOKEN write completes this cycle
``mode_flush``           2                   out  Registered; threads flushed by the
                                                  CTRL or QUOTA write of the last cycle
``dom_we``               2                   out  DOMAIN write per field
``dom_wdata``            2*DOM_W             out
``dom_reg``              2*DOM_W             in   Read-back
``rewind_busy``          1                   in   STATUS
``pending``              2                   in
``log_occ``              2*LOG_CNT_W         in
``t1_orphan``            2                   in   Orphan count increments
``useful``               2*USE_W             in   USEFUL
``occupancy``            2*9                 in   OCCUPANCY
``ovr_inc``              2*2                 in   Counter increments (T2)
``ovr_ok_inc``           2*2                 in
``dbg_entry``            ENTRY_W             out  ``DBG_INDEX.ENTRY``
``dbg_hold``             1                   out  Registered; the read has waited
                                                  ``DBG_WAIT`` cycles (section 2.5)
``tr_commit``            2                   in   Lane 1 T1 busy (bit 1 only)
``p1_busy``              1                   in   kx_pred
``tr_*``                 as 4.1              in   Snapshot row (lane 1 only)
``t1_commit_count``      2*CNT_W             in   Snapshot committed count (lane 1)
``cr_spec``              2*WAYS*CNT_W        in   Snapshot speculative counts (slot 1)
=======================  ==================  ===  ======================================

A counter cleared by a write in cycle ``c`` ignores the increments of the
commits accepted up to ``c``, which arrive until their last training stage.

``mode_flush`` compares the effective quotas and ``ACTIVE`` bits of the
current register values with their next-state values after the byte
strobes, so it needs no address decode of its own. The compare and the
register write are both taken from the APB inputs of the access cycle, and
nothing of it reaches the prediction pipeline before the flop.

``s_apb_pready`` is low only in the access cycles of a ``DBG_ENTRY`` read
up to and including its snapshot cycle, and high in setup and idle cycles.
``s_apb_prdata`` is 0 in every cycle except the completing cycle of a read
of a mapped address. The snapshot registers reset to 0, which is the reset
value of ``DBG_ENTRY``, ``DBG_TRIP`` and ``DBG_COUNT``.

5 Bound checkers
================

Each unit has a checker module ``<unit>_chk`` in ``rtl/chk/`` bound to it
with ``bind``, and ``kx_top_chk`` checks the top-level protocol and the
invariants of the requirements over the observation nets. The checkers are
compiled only into simulation and formal builds, listed in
``rtl/kx_chk.f``.
