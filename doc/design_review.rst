.. ===========================================================================
.. design_review.rst : Kalix-LP design review findings and their cover
.. ===========================================================================

==========================
Kalix-LP Design Review
==========================

1 Findings
==========

The architecture was reviewed before design work by reviewers who had no
part in it. Each finding below gives the failing case, its severity, the fix
that is now in the interface specification or the reason for none, and the
test or run that covers it. A test name refers to ``make test``, and
"not yet covered" means that no test or run checks the case today.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Cover
   * - 1
     - A redirect at (p, 1) without mispredict is followed during its walk
       by a mispredicting redirect at the same point, which was ignored as
       not older, so the entry kept the wrong count.
     - Serious
     - Redirects are applied in order, each complete at acceptance. An equal
       point applies its own correction (interface section 6.3), also while
       pending.
     - ``equal_point`` (top level, four cases during a walk and while pending), ``equal_point`` (kx_spec unit)
   * - 2
     - The mispredicted branch commits while its own rewind still walks
       younger records, so the walk never finds its record and the
       correction is lost.
     - Serious
     - The correction belongs to the redirect. The walk or the retiring lane
       hands the record over, and the redirect is ordered before the commits
       of its cycle (sections 6.4 and 10).
     - ``corr_retire`` (top level), ``correction`` (kx_spec unit: commit in the redirect cycle, 1 and 12 cycles later, while pending)
   * - 3
     - A walk write and an allocation of one way land on one edge, or a
       flush invalidates an entry during a rewind and the other thread
       allocates the way, so a stale undo writes into the new owner.
     - Serious
     - Kills by entry number cover both logs, the rewind group, the
       correction register and the prediction pipeline. Every allocation and
       invalidation inverts the generation, and an allocation's count reset
       wins (sections 4.5, 7.3 and 8).
     - ``gen_collision`` and ``flush_realloc`` (top level), ``kill_walk`` (kx_spec unit)
   * - 4
     - Thread 1 is set active while thread 0 holds 4 ways of a set against a
       quota of 2, and a thread set idle keeps its ways.
     - Serious
     - A thread set idle is flushed, and a quota drop flushes the thread
       whose effective quota fell, as a thread flush (interface section
       9.3). An eviction of the excess ways was built first and replaced,
       see finding 29.
     - ``quota_drop``, ``quota_lower``, ``idle_reach4``, ``quota_flush``,
       ``mode_same_cycle`` and ``random`` with mode changes (top level);
       the quota property of ``make formal``
   * - 5
     - Thread 0 allocates in cycle c and a thread 0 flush in c + 1 compares
       entries that do not yet hold the new one.
     - Serious
     - A flush is applied after everything accepted before it. An allocation
       in flight that matches is written invalid (section 8).
     - ``flush_alloc`` (top level, flush 0 to 3 cycles after the allocating commit)
   * - 6
     - With 48 blocks in flight, a redirect at the block before the oldest
       compared the youngest block as not younger and squashed nothing.
     - Serious
     - A pointer is younger when it lies 1 to 48 positions after the other
       (section 4.2).
     - ``window_squash`` (top level)
   * - 7
     - Taking the main direction at acceptance misaligns the override with a
       main predictor whose direction comes from its third stage.
     - Serious
     - The main direction and confidence are sampled in P2, and the bump
       values for both are computed ahead (sections 3.2 and 5.1).
     - ``late_main`` (top level); every test drives random main inputs outside P2
   * - 8
     - A redirect of thread 1 one cycle after a full-log redirect of thread 0
       finishes about 27 cycles after it arrived.
     - Serious
     - Not adopted. Each rewind meets its bound from its own start, and a
       second set of eight count write ports would cost about 15,000 cells
       for two nearly simultaneous deep redirects. The back-to-back figure is
       measured and reported.
     - ``rewind_full`` (top level and kx_spec unit) reports both figures
   * - 9
     - The P2 count chain and the T2 two-lane chain are one-cycle
       recurrences of about 27 and 28 levels against 21 to 24.
     - Serious
     - Lookahead: the bump values for both main directions and lane 1's
       outcomes are computed ahead, and the late inputs only select.
     - ``make synth``: the P2 count chain has +392.2 ps of slack and the
       T2 two-lane chain +35.3 ps at full size, after the training redesign
       of section 4
   * - 10
     - Retiring in T2 let 47 blocks plus the retire lag exceed 96 records, so
       one thread stalled its sibling.
     - Minor
     - Records retire in the commit's acceptance cycle, and the log-room
       term of ready looks only at the requesting thread (section 5.4).
     - ``log_room`` (top level)
   * - 11
     - The squash of the two youngest requests could hit the redirect point.
     - Minor
     - A redirect names only a block whose response was delivered in an
       earlier cycle, flagged by a warning in every run (interface section 12).
     - ``KX_PROTOCOL redirect_undelivered`` warning of kx_top_chk, on in every
       top-level run, which fails every run that does not announce it;
       ``rdr_undelivered`` (top level)
   * - 12
     - Control fields read late saw a register write one transaction early.
     - Minor
     - Fields are captured at acceptance, and a counter clear ignores the
       increments of older commits (sections 10 and 11).
     - ``regs`` (top level: CTRL writes and counter clears in the cycle of commits and predictions)
   * - 13
     - The model could not tell which squashed predictions respond.
     - Minor
     - Squashed requests get no response (section 5.3), and the scoreboard
       compares every delivered response.
     - Every top-level test: the scoreboard compares each delivered response and expects none for squashed requests
   * - 14
     - Forwarding served slot 0 only, so a block with a forward branch in
       slot 0 and the loop branch in slot 1 counted at half rate.
     - Minor
     - Bumps are forwarded from either slot into both by entry.
     - ``slot1_fwd`` (top level)
   * - 15
     - The cell estimate omitted the count writes, log reads and debug read.
     - Minor
     - About 150,000 cells, layout at a reduced size.
     - ``make synth``: 338,155 cells at full size, above the estimate;
       ``make pnr-synth`` at 2 sets with 16-record logs, the layout size,
       gives 40,343 cells

2 Review of the unit partition
==============================

The interface specification and the unit partition were reviewed again, by a
reviewer who had no part in them, before the units were integrated. The
findings and their cover are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Cover
   * - 16
     - A bump that a flush of its own P2 cycle stops was not forwarded, so
       the next request, which is ordered before that flush, read a stale
       count.
     - Serious
     - ``pq_landed`` also covers a bump stopped only by a flush of its cycle
       (microarchitecture section 2.4).
     - ``flush_random`` (top level), ``random`` (kx_spec unit, which checks
       ``pq_landed`` every cycle)
   * - 17
     - The point record retires before its correction is written, and a
       flush and a reallocation restore the generation, so a stale
       correction writes into the new owner.
     - Serious
     - A correction register per thread carries a dead bit and takes the
       kills of a log record (microarchitecture section 2.3).
     - ``corr_retire`` and ``flush_realloc`` (top level), ``correction``
       and ``flush_walk`` (kx_spec unit)
   * - 18
     - No legal redirect removed every record of a thread, so the full
       96-record rewind could not be produced.
     - Serious
     - A redirect may name a fully committed block, such as the block just
       older than the oldest in flight (interface section 6.3).
     - ``window_squash`` and ``rewind_full`` (top level)
   * - 19
     - Lane 1's full-row write could erase lane 0's change to another way of
       the same set.
     - Serious
     - Lane 1's row is built on lane 0's row, and every candidate input of
       lane 1 is taken after lane 0 (microarchitecture section 2.4).
     - ``same_set_alloc`` (top level)
   * - 20
     - The rewind pipeline was not specified, so its budget could not be
       recomputed.
     - Minor
     - Stage table in microarchitecture section 2.3.
     - ``rewind_n`` and ``rewind_full`` (kx_spec unit) measure the bound for
       0, 1, 7, 8, 9, 95 and 96 records
   * - 21
     - A commit accepted before its block's response finds no record.
     - Minor
     - A commit must follow its block's response (interface section 6.2),
       listed with its effect in section 12.
     - ``commit_early`` (top level), ``KX_PROTOCOL early_commit`` warning of
       kx_top_chk
   * - 22
     - The rewind bound used a literal 8, which fails at the formal size of
       2 banks.
     - Minor
     - The bound is ``ceil(n / LOG_BANKS) + 2`` (interface sections 6.5
       and 14).
     - ``rewind_full_small`` and ``rewind_n_small`` (kx_spec unit)
   * - 23
     - The TOKEN refill timing was not tied to the commits of the write's
       cycle.
     - Minor
     - The fill is delayed to the T2 of those commits (microarchitecture
       section 4.5).
     - ``tokens`` (top level)
   * - 24
     - Forwarding priority was open when both slots of the previous block
       bumped one entry.
     - Minor
     - Slot 1's value is forwarded.
     - ``both_slots_one_entry`` (top level)
   * - 25
     - The liveness of a retired record in C, T1 and T2 was open.
     - Minor
     - ``t1_rec_dead`` holds the kills and flushes up to cycle C, and
       kx_train finds a T2 kill of the T1 cycle from the substituted row
       (microarchitecture section 2.4).
     - ``flush_random`` and ``flush_alloc`` (top level)
   * - 26
     - Lane 1 after an orphan, the counter access type and the ORPHAN timing
       were ambiguous.
     - Minor
     - Interface sections 6.2, 11.2 and 11.3 state them.
     - ``regs`` (top level); lane 1 after an orphan is not yet covered
   * - 27
     - kx_table appeared to have four read ports against two.
     - Minor
     - The table has two lookup read ports and three write ports, of which
       the two training ports read the set they modify.
     - Not applicable

3 Second review of the plan
===========================

A second reading of the plan against the requirements, with no run,
produced the three cases below. Each held for the plan as it then stood.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Cover
   * - 28
     - With blocks 1 to 48 of a thread in flight, a redirect at (48, 1) is
       followed one cycle later by a redirect at (0, 1) for an exception in
       block 1. Modulo 96, pointer 0 lies 48 positions after 48, so the
       merge ignored the second redirect as younger. The 96 records were
       never removed, the log stayed full and ready stayed low for good.
     - Serious
     - Two redirect points of a thread are ordered by their distance back
       from the thread's youngest accepted pointer (interface sections 4.2
       and 6.3, microarchitecture section 4.2).
     - ``redirect_wrap`` (top level), ``wrap_merge`` (kx_spec unit)
   * - 29
     - A quota drop in cycle c evicted the excess ways by age in c + 1,
       before a commit accepted in c had raised an age in T2, so the wrong
       way was evicted and a prediction in flight lost its bump.
     - Serious
     - A quota drop flushes the thread whose effective quota fell, as a
       thread flush applied before the transactions of c + 1, so no
       outcome depends on ages still in the pipeline (interface section
       9.3).
     - ``quota_flush`` (top level), with the ages 1, 2, 2, 3 case
   * - 30
     - The debug read waited for an idle commit lane with no bound. A
       polling loop that commits two branches in every cycle and waits for
       a flag that the reading master sets after its read never lets the
       read finish.
     - Serious
     - After ``DBG_WAIT`` cycles the read holds prediction ready low, so
       the blocks in flight bound the remaining wait (interface section
       11.4).
     - ``debug_bound`` (top level), ``kx_regs_chk``

4 Review of the training redesign
=================================

Reads without write-through, quota drops as flushes, the debug read and the
redirect order changed the architecture, so the updated specification and
microarchitecture were reviewed again, before their RTL, by a reviewer who
had no part in them. The findings and their cover are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Cover
   * - 31
     - Both lanes write one set in a cycle, lane 0 allocating way 0 and lane
       1 way 3. P2 of the next prediction substitutes lane 1's row but only
       lane 1's allocated ways, so way 0 keeps its old owner's speculative
       count.
     - Serious
     - A way reads count 0 when either lane allocated it, and kx_train's
       liveness check uses the same union (microarchitecture section 2.4).
     - ``same_set_alloc`` and ``random`` (top level) with the substitution
       checks of ``kx_table_chk``
   * - 32
     - The hit was decided in P1 on the row before substitution, so a
       prediction accepted one cycle after an allocating commit missed the
       new entry, used a replaced one, or after an overflow and an
       allocation by the other thread used that thread's entry.
     - Serious
     - P1 registers the match of valid, thread, domain and tag of every
       row written in the cycle, and P2 selects the substituted row by
       those matches and takes trip, confidence, generation and count from
       it (microarchitecture section 2.1).
     - ``trip_overflow``, ``gen_collision`` and ``random`` (top level),
       the isolation property of ``make formal``
   * - 33
     - With quota drops as flushes, the rule that makes the other thread's
       ways above its quota candidates can no longer fire.
     - Minor
     - The rule stays in the specification as the requirements state it.
       The RTL drops its logic and asserts that the other thread never
       holds more than its quota (microarchitecture section 4.5).
     - ``a_other_within_quota`` in kx_train_chk, on in every top-level run
   * - 34
     - The organization of the training stages that keeps the two-lane
       recurrence within the clock was not written down.
     - Minor
     - Microarchitecture section 2.2 describes the stages and the
       precomputation.
     - ``make synth``
   * - 35
     - The wait of a debug read had no stated bound, about 210 cycles when
       lane 1 commits in every cycle.
     - Minor
     - Interface section 11.4 states the bound and the cycles of the ready
       hold.
     - ``debug_bound`` (top level), ``kx_regs_chk``

The review also listed rules open to two readings, which the specification
now settles: the committed count is read from the state of the T1 cycle,
lane 1 wins when both lanes write one entry's count, the youngest accepted
pointer includes squashed requests, and the comparison of effective quotas
alone triggers a mode-change flush.

5 Review of the release RTL
===========================

Before the release, every RTL file and the top-level and kx_spec checkers
were read against the interface specification by a reviewer who had not
written them, with 4-state simulations in Icarus to confirm each bug. The
verifiers' findings from the tests and proofs of the same period are listed
with them. The findings and their cover are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Cover
   * - 36
     - An unknown ``s_cmt_thread`` on idle commit lanes indexed the log
       heads, so both logs' occupancy, ``STATUS`` and ``s_req_ready`` stayed
       unknown until reset in a 4-state simulation.
     - Serious
     - Each lane's match and orphan select is gated by its valid bit.
     - ``make test-known`` (idle commit lanes with an unknown thread)
   * - 37
     - An unknown slot 0 main confidence gave unknown slot 1 response
       fields without a request in P2 or with slot 0 absent, and an unknown
       request thread gave an unknown ready.
     - Minor
     - The tables and the thread select are read through select trees
       (microarchitecture section 2.1).
     - ``make test-known``
   * - 38
     - Interface section 12 said that the protocol errors were flagged by
       the bound checkers, while only a redirect to an undelivered block
       had a check.
     - Serious
     - kx_top_chk flags every row from the port transactions with a
       ``KX_PROTOCOL`` warning, and the testbench fails a run whose count
       of warnings of a flag differs from the count that its test states.
     - ``commit_early``, ``rdr_undelivered``, ``cmt_wrong_set``,
       ``rdr_far_point``, ``orphan``, ``flush_random`` and ``regs`` (top
       level)
   * - 39
     - No checker stated that ready returns once its causes end, so a hang
       was caught only by the testbench's cycle watchdog.
     - Serious
     - ``a_ready_progress`` in kx_top_chk holds ready to the bound of
       interface section 6.5, with a waiting rewind's budget added after the
       running one.
     - ``a_ready_progress``, on in every top-level run, and the progress
       property of ``make formal``
   * - 40
     - The error table said that more than 48 blocks in flight hold ready
       low, which the block does not do for blocks without records.
     - Minor
     - The table states the effect that interface section 5.4 gives.
     - ``inflight_limit`` (top level)
   * - 41
     - A commit in its block's response cycle, and the records beyond 48
       positions after a far redirect point, had no stated outcome.
     - Minor
     - The commit is an early commit (interface section 6.2). A far point
       removes records youngest first up to the first record that the
       pointer order does not find younger, and squashes only the blocks
       that it finds younger (interface section 12).
     - ``commit_early`` (top level, also in the response cycle, with
       ``a_log_fifo`` in the coverage build), ``rdr_undelivered`` (top
       level, through a far point)
   * - 42
     - A redirect point older than a committed slot of its thread, found
       when a formal harness allowed it, left an entry's speculative count
       at 1 where the reference model gives 0.
     - Minor
     - Interface section 6.3 states that a committed slot always survives,
       and section 12 gives the error the ``redirect_committed`` flag of
       kx_top_chk.
     - ``rdr_committed`` (top level), the input rules of ``make formal``

The review also found a stale lint waiver and two misstated timings in the
microarchitecture (the committed-count read in T1 and the reset of the
block domains), which are corrected. Its style remarks are resolved as
well. Every RTL and checker file is formatted by ``verible-verilog-format``,
which ``make lint`` checks, the write copies of kx_table are ``wq_*_reg``
registers, and every assertion label of the checkers carries ``a_``.

6 Review of the slot responses
==============================

Each slot's response is now given as if that slot is reached. Slot 1's hit,
override and loop direction no longer depend on slot 0's main direction,
main confidence or override, and the response tables of kx_pred go, while
the live rule still decides records, bumps, the override counters and
usefulness. The change was reviewed before its RTL by a reviewer who had no
part in it. The interface specification, the microarchitecture, kx_pred and
the checkers and shadows that observe the response (kx_pred_chk,
kx_top_chk, kx_shadow, kx_cover, the formal wrapper) were read, with the
front-end models of the testbench. Nothing was run.

The cases worked were slot 0 taken and not taken, by override and by main,
with slot 1 on another entry and on slot 0's entry, slot 1 absent, a flush
in P2, a redirect in P2, the usefulness and override counters for a slot 1
override that is not live, the front end after a taken slot 0, and the
combinational path statement. All but the three findings below held. In
particular, no counter moves for a slot 1 that is not live, because they
count retired records only, and ``s_main_dir`` reaches no port, because
``log_free`` and ``rewind_busy`` are registered. The loop direction of
slot 1 on slot 0's entry is taken up with the learned direction (finding
50). The tests named below are still to be written, so every finding is not
yet covered.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Cover
   * - 43
     - Slot 0 of block 5 is main-predicted taken and slot 1 hits E1 at
       confidence 7. The response reports slot 1's hit and override, and
       kx_pred logs no record. ``assert_slot1_live`` and
       ``assert_live_hit_record`` of kx_pred_chk fail in P2, and the shadow
       logs of kx_top_chk and kx_shadow append (5, 1). The commit of (6, 0)
       then raises an unannounced ``KX_PROTOCOL orphan``, kx_shadow expects
       an orphan that the commit results do not show, and its count chain
       advances E1 once more than the block. ``c_both_slots_one_entry``
       also fires for a taken slot 0.
     - Serious
     - The shadows append a record only for a live hitting slot, with
       slot 0's presence carried from acceptance and its final direction
       formed from the response and ``s_main_dir[0]``. The two assertions
       and the cover point are restated on the live rule, and interface
       section 12 says "a live hitting slot".
     - ``rsp_slot0_taken_slot1_hit`` and ``rsp_both_one_entry_taken`` (top
       level, every checker on)
   * - 44
     - Slot 0 on E0 is overridden taken, and slot 1 on E1 (trip 3, spec 3)
       reports an override "not taken". Slot 0 resolves not taken, the
       redirect names (p, 0), and a front end that continues into slot 1
       reuses the stored override. E1 was never bumped, so its next
       prediction reads 3 again and predicts the exit one iteration late.
     - Minor
     - Interface section 5.3 states that slot 1's fields of a block whose
       slot 0 goes taken, or which a redirect ends at slot 0, describe no
       prediction and are never committed under that block.
     - ``rsp_slot0_taken_slot1_hit`` (top level) checks that slot 1 logs no
       record and bumps nothing
   * - 45
     - Microarchitecture section 2.1 and the fix of finding 37 describe the
       slot 1 tables and what ``make test-known`` shows for slot 0's
       inputs, which no longer exist. The testbench figure of overrides
       counts responses with any override bit, so it now includes slot 1
       overrides that are not live.
     - Minor
     - Section 2.1 states that slot s's hit and loop direction depend on
       no main input and its override only on its own confidence. The
       figure counts live overrides or says what it counts.
     - ``make test-known``

7 Review of the learned loop direction
======================================

Every entry now holds a direction bit ``dir``, the direction in which its
branch continues the loop. Allocation writes 1, learning compares the
outcome with ``dir``, and a completed trip of 0 inverts ``dir`` with the
effects of an allocation on that way while keeping its thread, domain and
tag and taking no token. The change was reviewed before its RTL by a
reviewer who had no part in it. The interface specification, the
microarchitecture, kx_pred, the learning and lane 1 logic of kx_train
(with kx_train_lane, kx_train_try and kx_train_sub), the allocation reset of
kx_spec, the correction of kx_spec_rewind, the row write of kx_table, and
the count checks of kx_spec_chk, kx_pred_chk and kx_shadow were read.
Nothing was run.

The cases worked were an inversion with records of the entry in flight in
both logs and a redirect that rewinds across it, a redirect in the cycle of
the inverting commit, the generation bit with a flush in each of C, T1 and
T2, both lanes committing a zero trip and a normal trip of one entry in one
cycle in either order, the other lane pairs on one entry, an inversion
meeting an allocation in the same set, a trip past 16,383 with ``dir`` 0,
the count invariant across the inversion, the debug read, the quota and
token effects, a loop that exits when taken, and a normal loop entered once
with no taken iteration. Apart from the findings below, these held. A loop
that exits when taken after two or more not-taken iterations reaches
confidence and is overridden correctly at every later exit, and a normal
loop entered once with no taken iteration is allocated with ``dir`` 1 and
changes nothing more. The new terms of the training chain lie beside the
overflow terms at the same depth, but the two-lane chain had +35.3 ps at
full size in ``make synth``, so that target must be run again before layout.
An inversion followed by a flush in T1 or T2 leaves the entry invalid with
its generation inverted twice, which has no test yet (``dir_change_flush``
is proposed). The tests named below are still to be written, so every
finding is not yet covered.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Cover
   * - 46
     - E has ``dir`` 0, trip 3 and confidence 7, and every hit overrides.
       The count still advances on taken, so each "not taken" final resets
       spec to 0, every prediction sees 0 and overrides "not taken", also at
       the exit. Learning counts the continues to 3 and stays confident, so
       spec 0 and commit 3 disagree.
     - Serious
     - The advance is taken on continuation, ``adv(c, d) = (d == E.dir) ?
       min(c + 1, 16383) : 0``, in interface sections 4.4, 5.2 step 6, 6.1
       and 6.3 step 2.
     - ``dir_exit_taken_loop`` (top level)
   * - 47
     - E has ``dir`` 0, trip 4 and spec 2. Block 10 is main-predicted taken
       (an exit), so spec becomes 0, and B resolves not taken. The
       correction of kx_spec_rewind writes ``adv(2, 0) = 0`` where the
       specification gives 3, because kx_spec holds no ``dir``. The count
       checks of kx_spec_chk, kx_pred_chk and kx_shadow also advance on
       taken.
     - Serious
     - The record carries the entry's ``dir`` at prediction, which equals
       ``E.dir`` while the record is live because every change of ``dir``
       kills the entry's records. The correction and every count check
       advance on ``final == dir``.
     - ``dir_change_rewind`` (top level, with a mispredicting redirect on
       an entry with ``dir`` 0), ``correction`` (kx_spec unit) extended to
       ``dir`` 0
   * - 48
     - A backward branch alternates taken and not taken, each prediction
       made after the previous commit. Allocation on a taken commit gives
       ``dir`` 1 and count 0. The not-taken commit is a zero trip and
       inverts, the next taken commit is a zero trip for ``dir`` 0 and
       inverts back, and so on at every commit, so confidence never rises.
       The earlier rule learned trip 1. The lock-in also occurs in flight
       whenever the first live commit after an inversion is an odd number
       of instances later.
     - Serious
     - The inverting commit counts as the first continue of the new
       direction, so the inversion leaves ``commit = spec = 1``. The count
       invariant still holds because the inversion kills every record of
       the entry. kx_spec's reset, kx_pred's substituted count and
       kx_train's count copy then carry 1 for an inverted way.
     - ``dir_alternating`` (top level)
   * - 49
     - Commit A inverts E (spec 5) and is accepted in cycle C. A prediction
       accepted in C + 1 reads 5 in P1 and, unless the written row marks
       the way, keeps 5 in P2 with the new generation, so its live record
       bumps the new direction from a count of the old one. Lane 1 retiring
       a record of E in A's cycle stays live, because kx_train_try kills it
       only on lane 0's invalidation or allocation, so a lane 1 exit sees
       the chained count 0 and inverts E back, generation included.
       Driving the inversion as an allocation trips ``a_alloc_candidate``
       and raises ``obs_cmt_alloc``.
     - Serious
     - Microarchitecture section 2.4 states that an inversion marks its
       way in ``tw_alloc`` (or a bit of its own beside it), drives the kill
       and count reset of its entry to kx_spec, kills lane 1's record of the
       same entry, and stays out of the allocation, token, sharing and
       observation paths. A lane 1 zero trip after lane 0's exit on one
       entry takes its count from the chain.
     - ``dir_two_lanes_one_entry`` (top level, both lane orders),
       ``dir_change_next_request`` (top level, prediction one cycle after
       the inverting commit)
   * - 50
     - E has ``dir`` 0, trip 2, confidence 7 and spec 1, and both slots of
       block 20 hit E. Slot 0 goes not taken by main, so spec is 2, and slot
       1 must see 2, exit and override taken. The rule that slot 1 on slot
       0's entry sees count 0, which kx_pred wires in, makes slot 1 override
       "not taken" on the exit and set spec to 1, while the committed count
       advanced by the two logged records gives 3.
     - Serious
     - Slot 1 on slot 0's entry sees ``adv(c0, not taken)`` in the sense of
       finding 46, which is 0 for ``dir`` 1 and ``min(c0 + 1, 16383)`` for
       ``dir`` 0, in interface sections 5.2 and 5.3 and for a slot 1 that is
       not live.
     - ``dir_both_slots_inverted`` (top level), ``both_slots_one_entry``
       for ``dir`` 1
   * - 51
     - The specification leaves open whether allocation writes 1 or the
       outcome, which of the zero-trip and ``c == trip`` rows applies at
       trip 0, and the age that an inversion writes. With age 3 a branch
       that keeps inverting (taken, taken, not taken, not taken repeating)
       refreshes its way and cannot be aged out. The debug read and the
       entry arrays have no ``dir``, and the commit results cannot tell an
       inversion from an exit.
     - Minor
     - Allocation writes 1 whatever the outcome, the zero-trip row comes
       first, and an inversion keeps the age. ``DBG_ENTRY`` gains a DIR bit
       in a free position, section 13.2 gains ``obs_dir`` and section 13.1
       an inversion flag.
     - ``dir_loop_once`` (top level), ``regs`` for the DIR bit

8 Review of the lane kill
=========================

A review of the known issues before the release found that the kill of a
commit lane could be lost. Each lane kills the records of one entry in both
logs per cycle. When a commit overflowed or inverted its record's entry and
also allocated another way of the set, the allocation took the kill. The
old records of the renewed entry then stayed in the logs with the old
generation, and a later generation change of that way gave them back a
matching one, so a rewind could restore a count of the old owner into the
new one. An overflow beside an allocation needs only a loop of more than
16,383 iterations whose overflowing commit the main predictor mispredicts,
so the case lies within the input rules. The finding and its cover are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Cover
   * - 52
     - A loop in way 1 of a set whose way 0 is free overflows on a
       mispredicted commit, which allocates its branch again into way 0.
       The kill goes to way 0, and the records of way 1 predicted after
       that commit survive with way 1's old generation. A new branch then
       takes way 1, which inverts the generation back, and a redirect over
       those records writes their counts into the new branch's entry.
     - Serious
     - A commit whose learning step overflows or inverts its record's
       entry makes no allocation attempt and takes no token (interface
       sections 7.1 and 7.3). kx_train_lane gates the attempt with both,
       and ``a_alloc_alone`` of kx_train_chk flags an attempt beside either.
     - ``alloc_beside_overflow`` and ``alloc_beside_invert`` (top level,
       both threads and both lanes)

9 Review of the P1 response compares
====================================

Every compare behind ``m_rsp_hit``, ``m_rsp_override`` and
``m_rsp_loop_dir`` was moved from P2 into P1 (microarchitecture section
2.1), and the redirect order of kx_spec_rewind was built from index bounds
for both wrap values. An engineer other than the designer reviewed the
change against the RTL before it. A miter of the two versions of kx_pred,
with free inputs apart from the registering of the write copies by
kx_table, passed k-induction at 2 sets with an FTQ depth of 3 and at full
size, and each of 9 faults planted in the new lines failed it. An
exhaustive comparison of the redirect order found no difference for
pointers below ``FTQ_DEPTH`` at FTQ depths 2 to 8, 12, 16, 24, 32, 48 and
64. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 36 12 28 18

   * - No.
     - Finding
     - Severity
     - Fix or reason for none
     - Cover
   * - 53
     - The error table of interface section 12 has no row for a request or
       redirect with an index of ``FTQ_DEPTH`` or above. The model takes
       such an index modulo ``FTQ_DEPTH``, the RTL does not, and with a held
       point more than ``FTQ_DEPTH`` behind the present RTL may take such a
       redirect as the older point.
     - Minor, document
     - Not fixed. Listed as a known issue until the table gets a row.
     - None
   * - 54
     - The select controls of P2 (lowest matching way, lane priority, the
       slot 1 chain and the forwarding priority) are decoded in P2 from
       registered matches, not registered in P1 as one-hot picks.
     - Minor
     - Not changed. No compare is left between the P2 flops and the
       response, and the P2 response group has +226.7 ps in ``make
       synth``. Registering the picks would lengthen the T2 path into P1
       (+63.1 ps).
     - ``make synth``
   * - 55
     - No mutant row lies in the new P1 compare or P2 select lines, and the
       path from the P2 count into the P1 compares has no path group.
     - Minor
     - Not changed. 7 of 8 faults placed there by the review were killed by
       ``random`` at the small size, and the eighth is equivalent because an
       allocated way has trip 0.
     - ``random`` (small build)

10 Review of the second redirect rule
=====================================

An older second redirect of a thread is dropped when no record of its log
stays under the held point (``hold_clear``), and every redirect of the
running thread defers the finish of the walk (microarchitecture section
2.3). The change was reviewed against the sequential rule of interface
section 6.3 for chains of redirects, waits behind the other thread, commits
in the same and later cycles, equal points, flushes and kills. For records
fewer than 96 positions before the latest request, the review found the
held point's stop record between 0 and 47 positions older than the held
point and every record above it nearer than the held point, so an older
legal point removes it too, and the removal test of the commit lanes agrees
with the rule. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 36 12 28 18

   * - No.
     - Finding
     - Severity
     - Fix or reason for none
     - Cover
   * - 56
     - An older redirect dropped in the finishing cycle of the walk let the
       walk finish, so ready rose in the cycle after that redirect against
       interface section 5.4. A younger point in that cycle took the same
       path.
     - Serious
     - Fixed. Every redirect of the running thread sends the finishing walk
       back to reading.
     - ``random`` (kx_spec unit), ``older_cleared``
   * - 57
     - A second redirect younger than the held point is dropped, while the
       rule removes a stop record that lies 48 or more positions before the
       younger point, as the RTL does once the first rewind has ended. The
       point names a squashed block (``redirect_undelivered``), and the
       record needs more than 48 blocks in flight or a left-out commit.
     - Minor
     - Not fixed. Listed as a known issue.
     - ``younger_far_stop`` (kx_spec unit, listed failure)
   * - 58
     - An equal mispredicting redirect after the commit of its point's
       record corrects the count through the saved point record while the
       rewind runs, and not after it ended. Interface section 6.4 does not
       allow such a redirect.
     - Minor
     - Not fixed. Listed as a known issue.
     - ``equal_after_retire`` (kx_spec unit, listed failure)
   * - 59
     - A record 96 or more positions before the latest request, which only
       left-out commits leave at the head, can stop the held point below a
       record that an older point does not remove, and the older point then
       takes over the walk and keeps that record.
     - Minor
     - Not fixed. Listed as a known issue.
     - None
