.. ===========================================================================
.. verification_plan.rst : Kalix-LP tests, checkers and their limits
.. ===========================================================================

==========================
Kalix-LP Verification Plan
==========================

1 Approach
==========

The block is checked against one transaction-level reference model in C
(``dv/model/kx_model.c``), written from the interface specification alone and
called over DPI-C. The top-level testbench applies every accepted transaction
of a cycle to the model in the order of interface section 10 and compares
every delivered response, every commit result on the observation nets, and
the whole entry state and the model-defined registers at quiet points. The
entry state is compared twice at a quiet point: on the observation nets, and
through the debug registers for a sample of four entries (sixteen in the
ports-only build), half of them valid in the model. At the end of every test
all entries are read through the debug registers. A debug read compares
VALID and GEN of every entry and every field of a valid one.
Bound SystemVerilog checkers watch the protocol and the invariants of the
requirements in every run. kx_spec, the hardest unit, also has a testbench of
its own with an independent model of the unit.

All runs use fixed seeds, Verilator's random initial state
(``--x-initial unique``, ``+verilator+rand+reset+2``) and assertions on. A
test passes only with its own PASS line, a zero exit code, no simulator
error and exactly the protocol warnings that it states, so a crash, an
assertion, a watchdog, a time-out or an unintended protocol error is a
failure.

2 Testbenches
=============

The testbenches are listed below.

==========================  ==============================================================
Testbench                   Content
==========================  ==============================================================
``dv/tb``                   Top level: request driver with random idle cycles and late
                            main inputs, front-end model with per-thread FTQ pointers,
                            synthetic loop kernels, wrong-path blocks and redirects,
                            two commit lanes, flush and APB4 drivers, gshare as the main
                            predictor, scoreboard, cycle watchdog
``dv/unit/kx_spec``         kx_spec alone at full size and at 2 sets with 6-record logs,
                            its own model of logs, counts and rewinds
``dv/model/test_model.c``   Hand-worked cases of the specification run on the model
``dv/gl``                   Icarus benches for the synthesized netlist from unknown state
                            (section 3.3) and for the RTL response under unknown main
                            inputs
==========================  ==============================================================

The top-level testbench has the build options below, set as make variables
of ``dv/tb/tb.mk``. Each combination builds in its own folder under
``build/``.

===================  =========  ====================================================
Variable             Default    Effect
===================  =========  ====================================================
``TB_SIZE``          ``full``   ``small`` builds the bench, the DUT parameters and the
                                model at 2 sets, 8 FTQ entries and 16-record logs of
                                8 banks
``TB_PORTS_ONLY``    0          1 reads no observation net and no hierarchical name,
                                so entry state is compared only through the debug
                                registers and commit results are not compared
``TB_DUT_PARAMS``    1          0 instantiates ``kx_top`` without parameter overrides,
                                for a netlist
``TB_DUT_SRCS``      RTL lists  Verilator arguments naming the DUT sources, by
                                default ``-f rtl/kx.f -f rtl/kx_chk.f``
``TB_CHECKER``       1          0 states that the DUT sources hold no
                                ``kx_top_chk``, as for a netlist, so the
                                ``KX_PROTOCOL`` counts that a test states are not
                                compared
===================  =========  ====================================================

The targets ``test-small``, ``test-ports`` and ``test-small-ports`` of
``dv/tb/tb.mk`` run the test list of ``make test`` with those options, less
the tests that cannot apply there. They are not part of ``make test``. The
tests left out are named in ``dv/tb/tb.mk`` with their reasons and listed in
section 3.2 with the outcome of the last runs.

The bound checker ``kx_top_chk`` reports every protocol error of interface
section 12 as a simulator warning that begins with ``KX_PROTOCOL`` and the
flag name. Verilator prints it as a line of the form below.

.. code-block:: text

   [7315] %Warning: kx_top_chk.sv:585: tb_top.u_dut.u_kx_top_chk: KX_PROTOCOL redirect_far: ...

A run states how many protocol errors of each flag it commits on purpose.
Each line ``EXPECT_PROTOCOL <flag> <count>`` adds ``count`` errors of the
flag, and a flag that no line names is stated as 0. The run rule of
``dv/tb/tb.mk`` counts the warnings of each flag and fails the run on the
conditions below, giving the offending line or count as the reason.

* A flag whose count of warnings differs from the sum that the run stated,
  so an unintended error of a flag that the test commits on purpose is
  caught as well.
* An announcement that is not of the form above or names a flag that is
  not one of the nine of interface section 12, and a line holding
  ``KX_PROTOCOL`` that does not parse as the warning above.
* Any simulator error.

The directed error tests state their counts at the step that commits the
error or, where the count follows from the model, once the count is known.
The bench states one error for every accepted flush of kind 3 and for every
completed APB transfer to an unmapped address, which covers the random
traffic and the unmapped read of every quiet point. The flags of each test
are listed in section 3.1.

The APB driver accepts wait states. Every transfer except a read of
``DBG_ENTRY`` must complete in its first access cycle. For that read the
testbench predicts the snapshot cycle from the accepted requests and lane 1
commits (interface section 11.4) and requires ``s_apb_pready`` low up to it
and high in the cycle after. A transfer still waiting after 256 access
cycles fails the test. While the read waits past ``DBG_WAIT``,
``s_req_ready`` must be low.

3 Top-level tests
=================

Each test below runs under ``make test`` with the seeds given in
``dv/tb/tb.mk``.

=========================  ======================================================
Test                       Purpose
=========================  ======================================================
``random``                 Both threads, redirects, backpressure, register writes
``reset_mid``              Reset in the middle of traffic, model reset with it
``rand_init``              Random initial state of every flop
``rdr_cmt_same_entry``     Redirect in the cycle of a commit to the same entry
``both_slots_one_entry``   Two branches in one 4-byte word, an inner loop in
                           slot 0 and a long outer loop in slot 1, until both
                           slots of one block override together; the outer
                           exits invert the entry, which regains confidence
``same_set_alloc``         Both threads allocating into one set in one cycle
``trip_overflow``          A trip count past 16,383
``rewind_full``            Full 96-record rewind, alone and with a redirect of the
                           other thread one cycle later
``equal_point``            Equal-point redirects in both orders, during a walk and
                           while pending
``corr_retire``            Point record retired in the redirect cycle, 1 and 12
                           cycles later, and while pending
``gen_collision``          Walk write and allocation on one edge, P2 bump and
                           allocation of its entry
``window_squash``          48 blocks in flight, redirect at the block before the
                           oldest
``late_main``              Main inputs changed between P0 and P2
``log_room``               48 blocks of two records while the other thread predicts
``slot1_fwd``              Forward branch in slot 0 and loop branch in slot 1 every
                           cycle
``spacing``                Predictions of one entry spaced and back to back
``flush_rewind``           Flush of each kind at the start, middle and end of a walk
``flush_random``           Flushes of each kind against random traffic, in the cycle
                           of predictions, commits and redirects
``flush_alloc``            Matching flush 0 to 3 cycles after an allocating commit
``flush_realloc``          Flush during a rewind, then the other thread allocating
                           the way before the walk reaches its records
``domain_write``           DOMAIN writes with blocks of the old domain in flight
``tokens``                 Bucket exhaustion, refill and TOKEN writes
``regs``                   Reset values, access types, strobes and PSLVERR of every
                           register including the debug registers, counters
                           against the model, CTRL writes and counter clears in
                           the cycle of predictions and commits
``fairness``               Victim coverage solo (the victim alone, ``CTRL.ACTIVE``
                           holding only its thread, so its quota is 4) and with a
                           sibling that allocates a new loop every 20 branches
``quota_drop``             Thread 1 activated while thread 0 holds 4 ways, so
                           thread 0 is flushed
``quota_lower``            QUOTA lowered and raised under traffic of both threads
``idle_reach4``            Thread 1 set idle, thread 0 then reaching 4 ways and
                           flushed when thread 1 returns
``mode_same_cycle``        Mode-change writes in the cycle of predictions and
                           allocating commits on the affected sets
``quota_flush``            Quota drops by CTRL and by QUOTA with a live commit and
                           an allocating commit of the flushed thread in the
                           write cycle and the cycle before, a prediction in the
                           write cycle and one in the next, with and without a
                           rewind across the write and a flush in the next
                           cycle; and thread 0 alone with ages 1, 2, 2, 3, the
                           age of way 1 raised by a commit in the write cycle of
                           the CTRL write that activates thread 1
``random`` (mode)          Random runs with ``+mode_changes``, which also lower
                           quotas and clear ACTIVE bits
``redirect_wrap``          Blocks 1 to 48 in flight with 96 records, a mispredict
                           at (48, 1) and in the next cycle a redirect at (0, 1),
                           alone, with a rewind of the other thread running and
                           with its redirect waiting behind them
``reset_first_cycle``      A request, two allocating commits, a redirect, a flush
                           and an APB write access in the first cycle after reset,
                           which must all be ignored, also after random traffic
``debug_read``             Every entry through the debug registers after reset,
                           at quiet points of random traffic with flushes and
                           after rewinds of several depths; a snapshot kept
                           through traffic; invalid entries of both generations
                           after thread 1 has committed its blocks in flight
``debug_bound``            A read of ``DBG_ENTRY`` inside a commit stream that
                           fills lane 1 every cycle while prediction runs: ready
                           held low past ``DBG_WAIT`` and completion within 3
                           cycles of the last lane 1 commit or request
``orphan``                 Commits naming the youngest of 48 blocks in flight,
                           so older records leave as orphans on lane 0, on
                           lane 1 behind an orphan of lane 0 and on lane 1
                           alone, in three rounds that take ``STATUS.ORPHAN``
                           to 255
``log_full_t1``            Thread 1 fills its log with 96 records, is refused
                           while thread 0 is accepted, and rewinds the whole
                           log against 14 cycles
``orphan_traffic``         Loop traffic of both threads with redirects, in which
                           the front end leaves out the next commit of a thread
                           with a chance of 1 in 20, so younger commits remove
                           orphans; a rewind must end in the cycle of an orphan
                           of the other thread
``orphan_rewind_end``      A rewind of one thread ends in the cycle in which a
                           commit of the other thread removes an orphan, while
                           a request in its P2 cycle logs a record on the
                           orphan's entry; then the same without the request,
                           and with the rewind in the orphan's own thread; for
                           both threads and both lanes, with the end of the
                           rewind seen on ``obs_busy``
``orphan_far_head``        A head record left 47, 48, 49 or 52 positions before
                           a redirect point by blocks without a branch, and a
                           commit at the point or 8 positions before it, with
                           no redirect, one cycle before a redirect that
                           removes 1 or 17 records and 0 to 6 cycles after it;
                           the same with the commit 6 positions before a point
                           48 positions after the head, and a commit of the
                           head record itself 0 to 3 cycles after the
                           redirect; 95 to 97 positions without a redirect; a
                           commit 0 to 3 cycles after a redirect more than 48
                           positions back, of a record that the order finds
                           younger than the point below one that it finds
                           older; for both threads and both lanes
``orphan_far_second``      A head record 48 positions before a redirect point,
                           which the order finds younger than the point, 9 or
                           17 records above the point, and a second redirect
                           naming the block before the point one or two cycles
                           later, also with the first redirect waiting behind a
                           rewind of 24 records of the other thread; then a
                           commit of that block, which finds no record; for
                           both threads and both lanes
``orphan_far_chain``       250 random rounds per seed: 2 to 5 left-out far
                           records 48 to 95 positions back under up to 42 near
                           ones, then a chain of 2 to 4 redirects of one
                           thread 0 to 3 cycles apart at older, equal or
                           younger points, with redirects of the other thread
                           before and inside the chain, requests in the squash
                           window and commits on both lanes; every entry,
                           ``STATUS`` and the debug counts at a quiet point
``orphan_traffic_free``    ``orphan_traffic`` with commits left out back to back,
                           so head records fall 48 positions or more behind the
                           redirect points, on seeds that must reach at least
                           one commit accepted in the cycle of a redirect of its
                           thread or while that rewind runs, with the head
                           record 48 to 95 positions before the point and at
                           most 48 before the commit
``mut_orphan``             Orphans on each lane and on both, written for a mutant
                           that swapped the orphan lanes (section 7.5)
``mut_lane_pairs``         Commits in pairs on two entries with random outcomes,
                           so that lane 1 often learns on the entry that lane 0
                           changed in the same cycle
``mut_conf_limit``         ``CONF_LIMIT`` of 1 to 3 against main confidences per
                           slot
``mut_lane1_full``         A lane 1 commit taking a count past 16,383
``commit_early``           Commits accepted in the request cycle, one cycle
                           later and in the response cycle, on lane 0, lane 1
                           and both, for both threads; the record then leaves
                           by a later commit, a redirect, a corrected commit or
                           as an orphan
``rdr_undelivered``        Redirects naming the block in P2, the block in P1 and
                           a pointer that no request carried, with and without
                           mispredict, for both threads; the surviving blocks
                           are committed after every case, also after the far
                           point of a pointer that no request carried
``cmt_wrong_set``          Commits with the record's pointer and slot and a PC of
                           another set, on each lane, with and without an
                           allocation attempt, for both threads
``inflight_limit``         A full log of ``FTQ_DEPTH`` blocks refuses the next
                           block until the oldest block commits, for both threads
``rdr_far_point``          A redirect at (0, 1) one or two cycles after a redirect
                           at (``FTQ_DEPTH``, 1) that squashed block
                           ``FTQ_DEPTH + 1``, for both threads
``rdr_committed``          A redirect at slot 0 of a block whose slot 1 has
                           committed, and one at slot 1 of that block after the
                           next block committed, for both threads, with no
                           record younger than either point
``alloc_beside_overflow``  A mispredicted backward commit that takes a loop in
                           way 1 past 16,383 while way 0 is invalid and tokens
                           remain, which makes no attempt; the branch is then
                           allocated again, a new branch takes the overflowed
                           way, and a redirect rewinds over records made before
                           the overflow; on lane 0 and lane 1, for both threads
``alloc_beside_invert``    A zero trip committed under another tag of the
                           record's set, mispredicted and backward while way 3
                           is invalid, which makes no attempt; the set is then
                           filled and aged until a new branch takes the
                           inverted way, and a redirect rewinds over records
                           made before the inversion; on lane 0 and lane 1, for
                           both threads
``count_other_dir``        Live records retired by commits whose outcome
                           differs from the final direction, with no
                           correction: a continue committed as an exit, an
                           exit committed as a continue, the first again
                           with a mispredicting redirect at the committed
                           slot one cycle after its commit, and both slots of
                           one entry retired in one cycle with the other
                           outcome on lane 1 or on lane 0; each round ends
                           with a rewind, then an exit retire that takes the
                           entry back and another rewind, on lane 0 and
                           lane 1, for both threads
``count_wrong_set``        Live records retired by commits with a PC of
                           another set: a continue, an exit after a
                           committed continue, and a lane 1 continue beside a
                           lane 0 exit of the same entry in its set; rounds
                           as in ``count_other_dir``
``workload``               Loop kernels run on Spike, replayed as commits, with
                           the accuracy figures of the requirements
=========================  ======================================================

The tests of the slot response and of the learned loop direction are listed
below. They drive scripted blocks whose expected responses come from the
model, and each also checks that the model reached the case it names.

================================  ==============================================
Test                              Purpose
================================  ==============================================
``rsp_slot0_taken_slot1_hit``     Slot 1 on a confident entry after slot 0 is
                                  overridden taken, main-predicted taken while
                                  it hits without an override, and
                                  main-predicted taken while it misses: slot 1
                                  reports its hit and override and logs no
                                  record; then slot 1 live after a not-taken
                                  slot 0
``rsp_both_one_entry_taken``      Both slots on one entry with slot 0 taken and
                                  not taken, for an entry that continues on
                                  taken and one that continues on not taken
``dir_exit_taken_loop``           A branch that leaves its loop when taken,
                                  inside a random program: after the model's
                                  entry is confident, every exit and every
                                  iteration must be overridden correctly
``dir_loop_once``                 A confident loop entered once with no taken
                                  iteration inverts and relearns its trip, then
                                  programs with a zero trip every 4 to 9 visits
``dir_change_rewind``             30 records of a fresh entry in flight, the
                                  first commits a zero trip, and a redirect at
                                  the second block rewinds across the
                                  inversion: after it with younger records of
                                  the new direction, in its cycle, and 1, 3 and
                                  6 cycles into the rewind
``dir_two_lanes_one_entry``       A zero trip on lane 0 with the next commit of
                                  the entry on lane 1, a normal exit on lane 0
                                  with a zero trip on lane 1, and a zero trip on
                                  lane 0 beside another entry of its set
``dir_alternating``               A branch alternating taken and not taken,
                                  serially and with blocks in flight, which
                                  must reach confidence 7
``dir_change_next_request``       Requests of the entry in each of the four
                                  cycles from the commit of its zero trip, on
                                  lane 0 and on lane 1
``dir_both_slots_inverted``       Both slots on an entry that continues on not
                                  taken, slot 0 not overridden, slot 1 live on
                                  slot 0's count plus one and overriding the
                                  exit
``dir_change_flush``              A thread flush 0 to 3 cycles after the commit
                                  of a zero trip
================================  ==============================================

3.1 Error behaviour
-------------------

The rows of interface section 12 are covered by the tests below. Each test
compares the responses, the commit results and the entry state with the
model at quiet points, and reads the entries through the debug registers.
The model takes the response of a block as an event, so that a commit
accepted before it finds none of the block's records, and it undoes the
records of a request that a redirect squashes without removing them.

==============================================  ==================================
Error                                           Tests
==============================================  ==================================
Commit whose record is not the oldest           ``orphan``, ``mut_orphan``,
                                                ``orphan_traffic``,
                                                ``orphan_traffic_free``,
                                                ``orphan_rewind_end``,
                                                ``orphan_far_head``,
                                                ``orphan_far_second``,
                                                ``orphan_far_chain``, and
                                                ``commit_early`` (last ending)
Commit accepted before its block's response     ``commit_early``
More than 48 blocks of a thread in flight       ``rdr_far_point``, and the full
                                                logs of ``inflight_limit``,
                                                ``log_room``, ``log_full_t1``
Redirect naming a block without a delivered     ``rdr_undelivered``
response
Record entry outside the commit's set           ``cmt_wrong_set``,
                                                ``count_wrong_set``
``s_flush_kind`` of 3                           ``flush_random``
Redirect point more than 48 positions before    ``rdr_far_point``, ``rdr_undelivered``
the youngest accepted request of its thread
Redirect point older than a committed slot      ``rdr_committed``
APB access to an unmapped address               ``regs``
==============================================  ==================================

Interface section 12 gives the outcome of a commit accepted before or in
the cycle of its block's response, and ``commit_early`` commits in each of
those cycles. The coverage build's ``a_log_fifo`` follows the same rule,
because the shadow log lets a commit see only the records of earlier
responses.

A head record more than 48 positions behind is ordered by the rule of
interface section 4.2 alone, which finds it younger than a commit's point
49 to 95 positions after it. The bench compares the design's commit results
with the model in every cycle, and ``orphan_far_head`` checks in every round,
once the commit's result has been compared, that the model follows the rule.
The model gives no pointers of its records, so ``orphan_traffic`` and
``orphan_traffic_free`` keep a copy of them, built from the model's responses,
commit results and log occupancy, and check every commit result of the model
against it by the same rule. A commit accepted in the cycle of a redirect of
its thread, or while that rewind runs (``obs_busy`` high), with the head
record 48 to 95 positions before the point and at most 48 before the commit,
must remove that record as an orphan, because the removal stops above it.
``orphan_traffic_free`` counts these commits from the copy's head record, the
redirect point and the commit's pointer, reports the count as a figure and
fails when it is 0.

The counts that each test states are listed below. The bench adds one
``apb_unmapped`` for the unmapped read of every quiet point, which is not
repeated in the table, and one ``flush_kind`` for every flush of kind 3.
Every other flag is stated as 0, so a ``KX_PROTOCOL`` warning of it fails
the run.

=======================  ===============================================================
Test                     Stated counts
=======================  ===============================================================
``commit_early``         ``early_commit`` one per early lane (24 in all), ``orphan``
                         one per record of each block that leaves as an orphan
``rdr_undelivered``      ``redirect_undelivered`` 24, ``redirect_far`` 8
``orphan``               ``orphan`` as removed by the model
``mut_orphan``           ``orphan`` 16
``orphan_traffic``       ``orphan`` as removed by the model, ``record_set`` one per
                         retired record of an entry outside the commit's set
``orphan_rewind_end``    ``orphan`` 180, one per round
``orphan_far_head``      ``orphan`` as removed by the model, ``redirect_far`` 16,
                         ``early_commit`` 12 (the far-point commits after the
                         redirect cycle, whose blocks the rule squashed)
``orphan_traffic_free``  ``orphan`` as removed by the model, ``record_set`` one per
                         retired record of an entry outside the commit's set
``orphan_far_second``    ``orphan`` as removed by the model (0)
``orphan_far_chain``     ``orphan`` as removed by the model
``cmt_wrong_set``        ``record_set`` 12
``count_wrong_set``      ``record_set`` 12
``rdr_far_point``        ``redirect_far`` 4, ``in_flight`` 4
``rdr_committed``        ``redirect_committed`` 4
``regs``                 ``apb_unmapped`` one per unmapped transfer
``flush_random``         ``flush_kind`` one per flush of kind 3
=======================  ===============================================================

The rule was checked on a copy of the tree in which ``cmt_wrong_set`` drives
one wrong-set commit more than it states, and that run failed with
``record_set raised 13 times, 12 stated``.

A commit whose outcome differs from its record's final direction with no
correction is not a protocol error, so ``count_other_dir`` states no flag.

A redirect at a pointer that no request carried lies ahead of the youngest
request, so by the order of interface section 4.2 it is more than 48
positions before it and also raises ``redirect_far``. In
``rdr_undelivered`` that order finds the records of A and B not younger
than the far point, so the removal stops at once and both blocks commit
their records afterwards, as interface section 12 states. Run with the
kx_top_chk of the earlier tree, which squashed A and B, the test fails on
32 unstated ``early_commit`` warnings, and ``rdr_committed`` fails without
the ``redirect_committed`` flag. In ``rdr_far_point``
the block accepted beside the first redirect is the 49th block of its
thread in flight, so the test also expects ``in_flight``. A block beyond
the 48th is never accepted in ``inflight_limit``, because the full log
holds ready low, so the test shows the refusal and the release after a
commit and raises no flag. With blocks that log no record, ready stays high
and the 49th block is accepted, which section 12 does not cover.
``flush_random`` fails when no flush of kind 3 was drawn. ``rdr_far_point``
keeps every record within 48 positions of the point, where every reading
of the ordering rule removes them all.

3.2 Option runs
---------------

The whole test list was run with ``make -f dv/tb/tb.mk test-small``,
``test-ports`` and ``test-small-ports`` (``TB_JOBS=3``). The tests left out
at the reduced size are those whose scripts keep more blocks of one thread
in flight than its 8 FTQ entries (``equal_point``, ``corr_retire``,
``gen_collision``, ``redirect_wrap``, ``flush_rewind``, ``flush_alloc``,
``flush_realloc``, ``debug_read``, ``tokens``, ``debug_bound``) and those that place loops in sets drawn
from 64 (``quota_drop``, ``quota_lower``, ``idle_reach4``, ``quota_flush``,
``mode_same_cycle``). The ports-only build leaves out the tests whose checks
read the observation nets (the same five sharing tests, ``tokens``,
``orphan_traffic``, ``orphan_traffic_free``, ``orphan_rewind_end``,
``orphan_far_head``, ``orphan_far_second`` and ``orphan_far_chain``).
``orphan`` runs as many rounds of a full log as take ``STATUS.ORPHAN`` past
255 at either size, and ``rand_init`` checks VALID and GEN after reset
through the debug registers alone in the ports-only build. The outcome of
the runs on this tree is given below. These runs predate the tests of the
slot response and the learned loop direction, which were not run in the
option builds. ``dir_change_rewind`` keeps 30 blocks in flight and is left
out at the reduced size. ``alloc_beside_overflow``, ``alloc_beside_invert``,
``count_other_dir`` and ``count_wrong_set`` are later than the table. They
were run alone in all four builds (full and reduced size, with and without
the observation nets) and passed in each. ``orphan`` (seed 1),
``orphan_traffic`` (seeds 2, 3 and 6), ``orphan_traffic_free`` (seeds 1, 4
and 6 to 10), ``orphan_rewind_end``, ``orphan_far_head`` and
``orphan_far_second`` (seed 1) and ``orphan_far_chain`` (seeds 1 to 3) were
run at the reduced size on the RTL of this tree and passed. The last six
read the observation nets and are left out of the ports-only builds.

====================  =====  ======  ======  ====================================
Target                Runs   Passed  Failed  Runs left out
====================  =====  ======  ======  ====================================
``test-small``        43     43      0       20
``test-ports``        54     54      0       9
``test-small-ports``  43     43      0       20
====================  =====  ======  ======  ====================================

In a first run of the whole list at the reduced size, the tests left out
failed on their scripts. Each failed on scripted requests refused at the
full FTQ, on a corner that was not reached, or in a set search that never
ended and was stopped after four minutes, and three of them ended on the
cycle watchdog. ``equal_point``, ``corr_retire`` and ``debug_read`` also
failed bound assertions, after their scripts had redirected at blocks that
were refused. ``orphan`` removed 44 orphans in its three rounds and failed
before its change. Once protocol warnings were scored, ``tokens`` and
``debug_bound`` failed at the reduced size on ``in_flight``, because their
blocks log few records, so ready stays high while more than 8 blocks of a
thread are in flight. ``spacing`` did as well and now keeps 4 blocks in each
of its two phases at that size. In a first run at the ports-only option, the tests left
out failed on their reads of the observation nets (``tokens`` on the
design's count of allocation attempts), and ``rand_init`` did as well
before its change.

3.3 Gate-level runs
-------------------

The netlist of the flow's synthesis step (``1_2_yosys.v``) at the layout
size is checked by the targets of ``dv/gl/gl.mk`` below. ``make gl`` runs
all three after the synthesis step of ``make pnr``.

======================  ==============================================================
Target                  Check
======================  ==============================================================
``gl-reset``            Reset from unknown state in Icarus with the ASAP7 RVT cell
                        models, followed by traffic
``gl-top``              ``random`` seed 1 in Verilator on the netlist mapped to generic
                        gates, through the ports alone and without protocol flag counts
``gl-reset-control``    The ``gl-reset`` bench with a deliberate test fault, which must
                        fail
======================  ==============================================================

The reset bench holds ``rst_n`` low for 4 cycles and then idles for 16. It
reads ``ID``, ``STATUS`` and an unmapped word, and runs 400 cycles of random
requests, commits and redirects on four block addresses with a read of
``OCCUPANCY`` every 16 cycles. The outputs are sampled 1 ns before each
rising edge. At least one control output must be unknown 1 ns after the
start, so that the run shows a start from unknown state. The rules that
every sample must meet are listed below. A response thread, pointer or
``s_apb_prdata`` is data and is not judged.

====================  ============================================================
Output                Rule
====================  ============================================================
``s_req_ready``       0 in every cycle with ``rst_n`` low and in the first cycle
                      after reset, known in every cycle after reset
``m_rsp_valid``       Known in every cycle after reset
``m_rsp_hit``         Known in every cycle after reset
``m_rsp_override``    Known in every cycle after reset
``m_rsp_loop_dir``    Known in every cycle after reset
``s_apb_pready``      Known in every cycle after reset
``s_apb_pslverr``     Known in every cycle after reset
====================  ============================================================

``gl-reset-control`` writes a copy of the bench to ``build/gl`` that forces
``s_req_ready`` to x from the rise of ``rst_n`` to the next rising edge, and
passes only when the copy fails with the two errors of the first cycle after
reset and no other. It was run on the synthesis-step netlist of a layout run
of this RTL (commit e7e97b8, 42,118 cells). The copy reported ``control
output unknown`` and ``s_req_ready not low after reset`` in cycle 1 and
failed with 2 errors, and ``gl-reset`` on the same netlist passed with
``s_req_ready`` low in the 4 reset cycles and cycle 1 and every control
output known in all 517 cycles after reset.

4 Unit tests of kx_spec
=======================

Each test below runs at full size and at the small size, with the random
tests on three seeds.

========================  ==========================================================
Test                      Purpose
========================  ==========================================================
``append_retire``         Appends and retires on both lanes in order
``orphan``                Head record older than the commit
``both_slots``            Both slots of one block on one entry
``rewind_full``           96 records, low-ready cycles against 14
``rewind_n``              Rewinds of 0, 1, 7, 8, 9 and 95 records against the bound
``merge_older``           Older point merged into a walk
``younger_ignored``       Younger point during a walk
``equal_point``           Equal point with and without mispredict, both orders
``older_cleared``         Older point after a held point that removes every record,
                          also behind the other thread, with no second correction
``older_kept``            Older point after a held point that keeps records, also
                          behind the other thread and beside the commit of the head
``younger_far_stop``      Younger point at a squashed block while a held point
                          stops at a record more than ``FTQ_DEPTH`` positions
                          back, one and two cycles later and after the rewind.
                          The delayed cases fail on the present RTL, and the
                          test is listed as a known failure.
``equal_after_retire``    Mispredicting equal point during the walk after the
                          point record retired, the first point with and
                          without mispredict. It fails on the present RTL and
                          is listed as a known failure.
``pending_other``         Redirect of the other thread waiting, back-to-back figure
``correction``            Hand-off by the walk and by a commit at several distances
``kill_walk``             Kills by entry during a walk, reset beside a walk write
``flush_walk``            Flush at the start, middle and end of a walk
``random``                Mixed traffic with a cycle watchdog
``random_quiet``          Mixed traffic with quiet points
========================  ==========================================================

5 Bound checkers
================

The checkers below are compiled into the top-level testbench.

====================  ==========================================================
Checker               Properties
====================  ==========================================================
``kx_top_chk``        Ready low in reset, no response for a squashed request,
                      ready high once no cause of interface section 5.4 holds
                      (rewinds budgeted by section 6.5), at most ``LOG_DEPTH``
                      records per log, quota per set and thread, no duplicate
                      thread, domain and tag triple, a hit uses an entry of its
                      own thread and domain, and the protocol-error warnings of
                      interface section 12
``kx_pred_chk``       Response two cycles after acceptance, squash, slot-1
                      liveness, records only for live hits, isolation in P1
``kx_table_chk``      No duplicate triple, write sets in range
``kx_spec_chk``       Log as a FIFO, the bits of the positions in use, no record
                      both retired and popped in one cycle, rewind bound, count
                      invariant after a rewind, correction written only on the
                      point record
``kx_train_chk``      Allocation into a candidate within quota, no duplicate in a
                      written row, tokens, observation timing
``kx_regs_chk``       APB4 protocol
====================  ==========================================================

6 Workloads
===========

6.1 Kernels
-----------

The workloads are loop kernels in C and RISC-V assembly, listed below. Each
is built with ``riscv64-unknown-elf-gcc -O2`` for rv64gc, run on Spike with
``--log-commits``, and turned into a stream of conditional branches by
``dv/workload/kx_stream.py``. A trip is given as the number of executions
in the loop direction before the exit, which is the trip that an entry
learns.

================  ==========================================================
Kernel            Loops
================  ==========================================================
``loop_trips``    Counted loops with trips of 2, 4, 8, 15, 99 and 999, each
                  inside a loop of visits
``loop_long``     A counted loop with a trip of 15,999
``loop_limit``    Counted loops with trips of 16,383, the largest count, and
                  16,384, which overflows it
``loop_nest``     Filter, matrix product and forward solve, whose inner trip
                  grows with the row, and their set-up loops. One backward
                  branch of the filter leaves its loop when taken.
``loop_break``    Row scan with a break, table search with an early return,
                  a sum that breaks on a budget in one pass of four
================  ==========================================================

6.2 Loop sites, entries and exits
---------------------------------

A loop site is a backward conditional branch. Its loop direction is the
direction that it takes more often over the whole stream, or taken on a tie,
and an exit is an execution in the other direction. A loop-exit
misprediction is an exit whose final direction differs from its outcome.

An entry into the loop of a site begins at its first execution, and again at
the next execution after the loop was left. The loop is left at an exit, at
a return from the function that holds the site, and at an execution, in the
same function, of an enclosing backward branch (target below the site's
target and PC above the site). The last two cases are the early breaks and
returns, which leave through a forward branch. They end an entry but are not
exits, because the loop predictor never predicts the forward branch that
takes them. Back edges that share one target belong to one loop and do not
end each other's entries. Calls and returns are recognised by the link
register (``x1`` or ``x5``).

6.3 Length rule
---------------

An entry with a constant trip overrides only after nine exits: the
mispredicted exit that allocates it, the exit that sets its trip, and seven
identical trips to full confidence. To keep that training cost within a
tenth of a site's exits, every loop site of every kernel is entered at least
100 times. A site whose longest trip exceeds 1,000 needs only 30 entries,
because at 100 entries such a kernel would grow past a million branches per
site. The pass loop that repeats the work of a kernel is entered once and is
the one site exempt from the rule. ``kx_stream.py`` checks the rule on every
stream and fails the kernel when a site breaks it.

Warm-up is the first 10% of each kernel's branches. Those branches are
replayed and compared but not counted in the figures.

6.4 Replay
----------

The stream is replayed on thread 0 through the top-level testbench, with
gshare (4,096 counters, 10 history bits) as the main predictor. gshare is
trained in program order, so its predictions do not depend on the replay's
timing. A block holds one or two branches of one 32-byte region and ends at
a taken branch. Blocks are fetched in 95% of the cycles, up to 48 in flight,
and commit 2 to 14 cycles after their response, two lanes in 80% of the
cycles. A mispredicted block is redirected 1 to 7 cycles after its response,
and until then fetch continues on the wrong path, from where the branch went
after it last took the other direction.

Every response, every commit result and the entry state at quiet points
(every 25,000 cycles) are compared with the reference model, so the replay
passes only when the design matched the model on the whole stream. The
figures are counted from the responses in commit order. gshare alone is
counted straight from the stream, because it never sees the loop predictor.

6.5 Miss causes
---------------

Each missed exit after warm-up is given one cause, taken from the state that
its prediction saw. The count of an exit is the number of executions in the
loop direction since the site's previous exit, which is the count that its
entry learns, also across an early break. The causes are listed below, and
the replay fails when their sum differs from the missed exits.

==================  ==========================================================
Cause               State at the prediction
==================  ==========================================================
``no_entry``        No entry, and the site has had none and no attempt of it
                    was refused
``replaced``        No entry, because another site's allocation took it
``overflow``        The exit's count passes 16,383, or the entry was lost to a
                    taken commit at count 16,383
``no_token``        No entry, and the last attempt found the bucket empty
``no_candidate``    No entry, and the last attempt only aged the candidates
``training``        Hit with confidence below 7, and the exit's count equals
                    the site's previous count
``trip_changed``    Hit with confidence below 7, and the exit's count differs
                    from the site's previous count
``gated_useful``    Confidence 7 and no override, usefulness counter negative
``gated_conf``      Confidence 7 and no override, main confidence at or above
                    ``CONF_LIMIT``
``gated_enable``    Confidence 7 and no override, ``OVR_EN`` clear
``wrong_dir``       Override in the wrong direction
==================  ==========================================================

The replay prints one ``SITE`` line per loop site with its loop direction,
trips, entries, exits, the exit mispredictions of gshare alone and with the
loop predictor, and the count of each cause, all after warm-up. A site is
constant when every entry ends at its own exit with one trip. Its
``settled`` count holds the missed exits after the site's tenth exit, and
for a constant site any settled miss is a finding against the design or the
specification. The ``FIGURE`` lines give the totals per kernel, and
``kx_totals.awk`` adds them up over the kernels.

6.6 Runs
--------

``make test`` replays the first 60,000 branches of every kernel, and ``make
test-workload-full`` replays the whole streams, outside continuous
integration because it takes longer than the budget. Both compare every
override and committed count with the model, and a missing stream, a
time-out or a mismatch fails the kernel. The accuracy targets are measured
by ``make test-workload-full``. ``make -f dv/workload/workload.mk
model-replay`` runs the streams through the model and gshare alone, with each
block committed eight blocks after its prediction, for quick studies.
7 Coverage, formal proofs and mutants
=====================================

7.1 Coverage
------------

The top-level testbench and both kx_spec unit builds of ``make test`` are
built with Verilator line and branch coverage (``--coverage-line``), and the
whole suite of sections 3 and 4 runs on them, each run writing its own data
file. The top-level build also binds ``kx_cover`` into kx_top with
``--coverage-user``, so its cover points and port-level properties are checked
in every test run. ``make coverage`` runs ``make test`` and then the report,
and continuous integration reads the data of its own test runs, so the suite
runs once. The files are merged with ``verilator_coverage``, and
``dv/cover/kx_cov_report.py`` reports lines and branches per unit, the cover
point counts read from the merged data file, and the unreached lines. The
report is left in ``build/cover/report.txt``.

The target fails when a unit or the block is below 90% of its lines or 90% of
its branches, when a cover point has no hit, when a run of the instrumented
suite fails that ``dv/known_failures.txt`` does not list, or when a data file, a report section or a line of the data
cannot be read. Every exclusion is listed with its reason in
``dv/cover/kx_cov_exclude.txt``. Only the bound checkers and the testbench
files are excluded from the line and branch figures.

Toggle and expression coverage come from a third build, the top-level
testbench at the reduced size of section 3.2 (2 sets, 8 FTQ entries and
16-record logs of 8 banks), which holds every unit. It adds
``--coverage-toggle``, ``--coverage-expr`` and ``--coverage-max-width 8192``,
so that every net of the design is instrumented (the widest has 2,048
bits), and ``dv/cover/kx_cov_toggle.vlt`` turns coverage off in the
testbench, the checkers and the simulator library. A toggle point is one
direction of one bit, and an expression point is one combination of the
terms of a condition that decides its value. Every flop starts from a random
value, and its reset would count as a toggle of each bit that started at 1,
so ``dv/cover/kx_cov_start.sv`` clears every count in the first cycle after
the first reset.

``make test`` runs a short form of 14 runs on this build, listed in
``dv/cover/cover.mk``, which toggles every point that the full form toggles
outside the exclusions. ``make coverage-toggle-full`` runs the full form
outside continuous integration, which is every run of ``test-small`` (61
runs), and both forms report through the same script. A run on the toggle
build is as slow as one at full size, so the runs of the full form and the
report on them took 713 CPU seconds on a built testbench, against 165
for the short form (77 for its runs and 88 for the report), at a load of
about 18.

The toggle floor is every unexcluded toggle point of every unit, so every
bit of every unexcluded net must rise and fall after reset. A unit with a
point that was not hit is a FAIL line, and so is a net exclusion that matches
no point. Expression coverage has no floor. The report gives the excluded
points of each unit and lists the untoggled nets and the expression points
that were never hit.

The toggle exclusions name nets, and they fall into the groups below.

=====================  ======================================  ===========================================
Group                  Nets                                    Reason
=====================  ======================================  ===========================================
Structure constants    Generate indices, way numbers of the    The net cannot change
                       substitution candidates, chain outputs
                       of slot 0, record reservations,
                       one-lane increments, unused register
                       bits
Size constants         Entry counts above 8, record counts     The net changes only at a larger size
                       above 16, the FTQ index range
Count and trip data    Every net that carries 14-bit counts    Data of wide fields, compared with the
                       or trips, and the tag storage           model at every quiet point. The compares
                                                               and selects that they feed stay measured
Counter data           ``OVR_CNT``, ``OVR_OK``, bit 7 of       Counter data, compared with the model by
                       ``ORPHAN``                              the register reads
Next rows              The six outcome rows of each training   Copies of entry fields, checked through
                       lane                                    the table writes
=====================  ======================================  ===========================================

Every compare behind the P2 response of kx_pred is made in P1, on the trips
of the read row and of both rows that T2 writes in that cycle. The trip nets
of those compares (``g_read_compare`` and ``g_row_compare``) belong to the
count and trip group, and their registered results (``p2_read_*_reg`` and
``p2_row_*_reg``) are 1-bit nets that stay measured.

The tests below drive the control nets that the rest of the suite left
still. They are in ``dv/tb/kx_tests_toggle.svh``, run in every top-level
build, and take their expected values from the reference model like every
other test.

========================  ==================================================================
Test                      Nets it drives
========================  ==================================================================
``toggle_domains``        Domains 8 to 15 on both threads, at every FTQ index and in every
                          way, and records killed by a flush while their block is in P1
``toggle_limits``         ``CONF_LIMIT`` of 0 and of 7
``toggle_owner``          Every entry held by one thread, and refill counts through 255
``toggle_overflow_pair``  An overflow on both lanes in one cycle, and on each lane alone
``toggle_age``            An age above 3 in the last way, and its ageing down
========================  ==================================================================

The figures below were measured by ``make coverage`` on the RTL of this
tree, after ``make test-toggle`` ran the short form. The full form of
``make coverage-toggle-full`` was not run on this tree. On an earlier tree
it gave the same toggle figures as the short form, and expression figures
of 98.7% for kx_spec, 99.4% for kx_train and 98.6% for the block.

==========  ========  ========  ========  ===========  ===========
Unit        Toggle    Toggled   Excluded  Expression   Expression
            points                        points       points hit
==========  ========  ========  ========  ===========  ===========
kx_table    4,242     100%      2,432     31           100%
kx_spec     14,564    100%      4,626     717          98.9%
kx_pred     3,580     100%      6,432     484          98.8%
kx_train    19,230    100%      30,020    469          99.1%
kx_share    1,094     100%      64        38           100%
kx_iso      356       100%      4         55           96.4%
kx_regs     1,556     100%      1,646     122          100%
kx_top      4,304     100%      2,820     27           77.8%
block       48,926    100%      48,044    1,943        98.7%
==========  ========  ========  ========  ===========  ===========

The toggle and expression figures hold at the reduced size. Nets that only a
larger size moves, such as set bits above the first and counts of more than
8 entries, are measured nowhere.

The CPU time of ``make test-unit test-top test-workload`` and ``make
coverage-report`` with ``CI_JOBS=2`` was measured on the tree before the
toggle build and on this tree, side by side on this machine at a load of
about 8. It rose from 1,717 to 2,108 seconds. The 391 seconds cover the
toggle build, the short form, the five tests above in the full-size suite
(24 seconds) and the merge of the toggle data in the report (about 55
seconds).

The units of the report are listed below.

==========  ==============================================================
Unit        Files
==========  ==============================================================
kx_table    ``rtl/kx_table.v``
kx_spec     ``rtl/kx_spec.v``, ``rtl/kx_spec_log.v``, ``rtl/kx_spec_rewind.v``,
            ``rtl/kx_record.vh``
kx_pred     ``rtl/kx_pred.v``
kx_train    ``rtl/kx_train.v``, ``rtl/kx_train_stage.v``,
            ``rtl/kx_train_sub.v``, ``rtl/kx_train_lane.v``,
            ``rtl/kx_train_lane1.v``, ``rtl/kx_train_try.v``,
            ``rtl/kx_train_select.v``, ``rtl/kx_train_useful.v``
kx_share    ``rtl/kx_share.v``
kx_iso      ``rtl/kx_iso.v``
kx_regs     ``rtl/kx_regs.v``
kx_top      ``rtl/kx_top.v``, ``rtl/kx_func.vh``
block       All of the above
==========  ==============================================================

7.2 Cover points
----------------

The cover points below are cover properties of ``dv/cover/kx_cover.sv``. They
are computed from the ports and the observation nets of interface section 13,
with a shadow log and shadow registers (``dv/cover/kx_shadow.sv``) where the
ports alone do not show the event.

==================================  ====================================================
Point                               Event
==================================  ====================================================
``c_rdr_cmt_same_entry``            Redirect and commit of one thread in one cycle on
                                    one branch word, and the commit retires a live
                                    record
``c_both_slots_one_entry``          Both slots of one block hit, in one 4-byte word,
                                    and slot 1 is live
``c_dir_invert``                    Learning inverts an entry's loop direction
``c_same_set_alloc``                Both lanes allocate into one set in one cycle, for
                                    different threads
``c_trip_overflow``                 Learning invalidates an entry past 16,383
``c_flush_in_rewind``               Flush of kind 0, 1 or 2 while a rewind runs or waits
``c_log_full_t0``, ``_t1``          The shadow log of the thread holds ``LOG_DEPTH``
                                    records
``c_full_rewind``                   A redirect removes ``LOG_DEPTH`` records
``c_pending_t0``, ``_t1``           Redirect of the thread while a rewind of the other
                                    thread runs
``c_orphan``                        A commit removes an orphan
``c_orphan_both_lanes``             Both lanes of one thread remove an orphan in one
                                    cycle
``c_orphan_saturated``              A read of ``STATUS`` returns ``ORPHAN`` at 255
``c_quiet_after_rewind``            A quiet point after a redirect
``c_flush_*`` (4 points)            One flush of each kind, kind 3 included
``c_idle_t0``, ``_t1``              A CTRL write clears ``ACTIVE`` of the thread
``c_activate_t0``, ``_t1``          A CTRL write sets ``ACTIVE`` of the thread and
                                    lowers the other thread's effective quota
``c_quota_lower_t0``, ``_t1``       A QUOTA write lowers the thread's effective quota
``c_quota_raise``                   A QUOTA write that raises a quota and flushes
                                    nothing
``c_bucket_empty_t0``, ``_t1``      The bucket shadow of the thread is empty
``c_read_*``, ``c_write_*``         Read and write of RO, RW and RWC registers, partial
                                    and empty strobes, unmapped read and write, debug
                                    read and debug read with wait states (11 points)
``c_read_debug_held``               A read of ``DBG_ENTRY`` completes after more than
                                    ``DBG_WAIT`` cycles with ``s_apb_pready`` low
``c_clear_rwc``                     A write clears an RWC counter
==================================  ====================================================

Every read of ``DBG_ENTRY`` has at least one cycle with ``s_apb_pready`` low,
because it completes in the cycle after its snapshot. ``c_read_debug_wait``
therefore counts every debug read, and ``c_read_debug_held`` is the point
that shows a read held by lane 1 commits and requests.

7.3 Properties
--------------

The properties below are checked from the ports and the observation nets
only. Each is a flag of ``kx_shadow``, asserted as concurrent SVA in
``kx_cover`` in every instrumented top-level run at full size, and as an
immediate assertion in ``dv/formal/kx_fv_props.sv`` in the formal runs. Both
carry the property name with the prefix ``a_`` (``a_log_fifo``), the prefix
of every assertion label in the checkers, and cover labels carry ``c_``.

=============  ===================================================================
Property       Statement
=============  ===================================================================
log_fifo       Each commit result's retire and orphan bits equal those of a shadow
               log built from responses, redirects and the retire rule of
               interface section 6.2, so no record is lost, duplicated or
               reordered
count          At a quiet point, every valid entry's speculative count equals its
               committed count advanced by its live shadow records in log order
quota          At a quiet point, no thread holds more ways of a set than its
               effective quota
unique         No thread, domain and tag triple is held by two valid ways of a set
isolation      A hit matches a valid way of its own thread and domain in its P1 or
               P2 cycle, or an allocation reported in its P1 cycle
progress       Ready is high in every cycle unless a rewind budget is still running
               or the log room rule or a debug read holds it low. Each redirect that
               removes ``n`` records adds ``ceil(n / LOG_BANKS) + 2`` cycles to the
               budget left from the redirects before it, which is the bound of
               interface section 6.5 for a rewind that starts alone and for one
               that waits behind the running rewind of the other thread, and an
               upper bound for one merged into its own thread's rewind
=============  ===================================================================

A shadow record takes the entry that matches its slot in the entry state of
its response cycle. It is dead when no entry matches, when a flush or
mode-change flush matches it, or when its entry later changes valid or
generation. An entry whose live record was retired by a commit in the other
direction without a redirect, or by a commit with a PC of another set, is
left out of the count check until its next allocation, because the counts
then differ by the rules of the specification.

7.4 Formal proofs
-----------------

``make formal`` runs SymbiYosys on ``dv/formal/kx_formal.sby`` and
``dv/formal/kx_prove.sby`` at the formal
size of interface section 14 (2 sets, ``FTQ_DEPTH`` 3, ``LOG_DEPTH`` 6,
``LOG_BANKS`` 2). The harness ``dv/formal/kx_fv_top.sv`` drives every input of
kx_top from free values through a front-end model that keeps the input
rules: pointers in order per thread, at most ``FTQ_DEPTH`` blocks in flight,
redirects that name a delivered block or the block before the oldest and
never squash a committed slot, mispredicting redirects that name a slot not
yet committed (interface section 6.4), and APB4 transfers that hold their
signals until ready. Commits take the oldest block after its response, in its final
direction and along its final path, so a live slot commits before any
younger branch of its thread unless a redirect removes it. Reset is low in
step 0 only, and step 1 is the ignored cycle after it.

The four bounded tasks below and the three unbounded tasks listed further
on run in parallel (``FV_JOBS`` 4 by default, or the job slots of ``make
ci``), each with a time-out of 3,600 s. That is more than twice the longest
wall time of a task in the run of ``make -j2 formal-lp`` listed at the end
of this section, so a run at half that speed still passes. Each of the four is a bounded proof with ``abc bmc3``. smtbmc with
bitwuzla was far slower per step on the ``log`` properties, and smtbmc with
yices took 106 s for ``log`` at depth 12, where ``abc bmc3`` took 53 to 94 s.

============  ==================  =====  ==========================================
Task          Properties          Depth  Inputs
============  ==================  =====  ==========================================
``rewind``    log_fifo, count     16     Thread 0 only, no flush and no APB access;
                                         one block address with both slots in one
                                         4-byte word; redirects free through step
                                         10; from step 11 one request and the
                                         commits of its block, only after a
                                         redirect that squashed a full FTQ; every
                                         input idle from step 19
``wait``      count, progress     19     As ``rewind`` through step 10; in step
                                         11 only redirects of thread 1, which
                                         never requests; every input idle from
                                         step 12
``log``       log_fifo, count,    12     Both threads, no flush and no APB access;
              progress                   two blocks, one per set, with both slots in
                                         one 4-byte word
``share``     quota, unique,      11     Every input free within the rules
              isolation
============  ==================  =====  ==========================================

A full log needs an allocation first. The shortest trace requests a block in
step 2, commits its mispredicted backward branch in step 5, and responds to
three blocks with two hits each in steps 8 to 10, so a redirect in step 10
rewinds a full log of 6 records (cover goal ``c_full_rewind``). Its rewind
takes 3 walk cycles, ready is high again in step 15, and step 15 is also the
first quiet point after it, four cycles after the last traffic, at which the
counts are compared (goals ``c_ready_after_full`` and
``c_count_after_full``). The progress bound of a full rewind is 5 cycles
counted from step 11, so its check falls in step 16. A full rewind removes
every record of its thread, so the next commit that retires a record needs
a new request. The shortest one is accepted in step 15, responds in step 17
and commits in step 18, and its commit result is compared with the shadow
log in step 20 (goal ``c_retire_after_full``). The counts are compared again
at the quiet point in step 23 (goal ``c_count_after_retire``).

The full form of the task, ``rewind_full`` in ``make formal-full``, therefore
runs to depth 24, which includes steps 15, 20 and 23. ``make formal`` runs the
short form ``rewind`` to depth 16, which includes the full rewind and the
count compare at the quiet point of step 15 but not the commit after it.
Both leave out the progress property, which ``wait`` checks for the
same full rewind in step 16. With progress, which now holds ready high in
every cycle outside the rewind budgets, ``rewind`` passed in 606 s on a
lightly loaded machine and timed out after 1,203 s in a ``make formal`` run
on a heavily loaded one. Its inputs narrow after step 10 to the traces that squash a full
FTQ and then commit one new block. With any number of requests in that tail
the run had decided 21 steps when it was stopped after 1,130 s, and without
the squash condition it had decided 17 steps after 636 s. A trace whose
redirects in the window squash less goes idle from step 11 and is checked
to the full depth. The task keeps to one thread and one block address
because with both threads or two addresses the step time grows too fast for
the time-out.

The ``wait`` task reaches a rewind that waits behind a full rewind of the
other thread (interface section 6.5, second paragraph). A redirect of
thread 1 in step 11 arrives while the full rewind of thread 0 from step 10
runs (goal ``c_wait_behind_full``). The full rewind leaves 4 of its 5
budget cycles in step 11, and the waiting redirect adds its own bound of 2,
so ready must be high in step 18. Without that redirect, the ready check of
the full rewind alone falls in step 16. The first quiet point after both
rewinds is step 17 (goal ``c_quiet_after_wait``). The depth of 19 includes
all three steps. Thread 1 never requests, so its waiting rewind removes no
record. With redirects of thread 1 in steps 11 to 13 the run to depth 19
took 696 s on a lightly loaded machine and 1,034 s on a heavily loaded one,
close to the time-out, and with redirects from step 2 on a run to depth 18
had decided 17 steps when it was stopped after 693 s, so they are kept to
step 11, where the run takes 345 s.

The ``log`` and ``share`` tasks check both threads with free inputs at every
step, to depths 12 and 11. The shortest trace that rewinds the full log of
one thread while the other thread holds records has that redirect in step
11 (goal ``c_full_rewind_other``), and a redirect of the other thread that
removes records and waits behind a full rewind is also first reached in
step 11 (goal ``c_wait_with_records``). The depth of 12 of ``log`` includes
step 11, so log order, count and progress are checked in every trace up to
and including both cases, but no quiet point, ready check or commit after
them is. ``share`` at depth 12 did not decide step 11 within the time-out.

The checks after those cases need a deeper run with both threads. With one
block address, free inputs through step 11 and idle inputs after it, all
three properties took 27, 117 and 358 s for steps 12, 13 and 14 alone, and
progress alone took 9, 27, 59 and 260 s for steps 12 to 15 with free inputs
through step 12. The ready check of a waiting rewind that removes records
falls in step 19 and the quiet point after it in step 17, so neither run
can reach them within the time-out, and they were stopped.

The steps above were found by the tasks ``reach`` (scope of ``rewind``,
depth 24), ``reach_wait`` (scope of ``wait``, depth 19) and ``reach_both``
(both threads, one block address, no flush and no APB access, free inputs
through step 12, depth 21), which run the cover goals of
``dv/formal/kx_fv_props.sv`` with smtbmc and yices and are not part of
``make formal``. The scope of ``reach_both`` lies within that of ``log``.
``reach_both`` reached both goals of step 11, and a ready and a quiet point
after a waiting rewind in step 17, in 428 s. Every goal is reached by one
of the three except ``c_mode_flush``, which needs an APB write that none of
the scopes has. The goals of a commit after a full rewind lie only in the
scope of ``reach``.

The scopes leave several cases open. A full rewind, its count check and
the commit after it are checked for thread 0 and one block address only. A
full rewind of one thread while the other thread holds records and a
waiting rewind that removes records are reached by ``log`` in step 11, and
the ready bound and the counts after them are not checked. The ready bound
of a waiting rewind is checked in ``wait`` for one waiting redirect, in
step 11, that removes no record. No task reaches an
orphan. An orphan is kept out by the commit rule above, because after an
orphan removal the speculative count stays advanced by the removed record
while the committed count does not move, so the count invariant of interface
section 6.1 does not hold for that entry. Before that rule, a windowed run
failed ``a_count`` in step 14 on a commit of slot 1 whose slot 0 had gone
taken.

The rule that a redirect never squashes a committed slot also covers the
block before the oldest. Before it did, a run with thread 1 redirects failed
``a_count`` in step 16 on a redirect that named slot 0 of that block after
its slot 1 had committed. Such a point does not name the last surviving slot
(interface section 6.3), so the input is outside the rules. kx_top then left
the speculative count at 1 where the reference model gives 0.

The tasks of ``dv/formal/kx_prove.sby`` prove quota, unique and isolation
for every depth by k-induction with smtbmc, on yices for quota and unique
and on bitwuzla for isolation. Every input of the
harness is free within the rules. Each task asserts, beside its property,
the strengthening invariants of ``dv/formal/kx_fv_inv.sv`` that its
induction step needs, and proves them in the same run. The invariants tie
the register and block-domain copies of ``kx_shadow`` to the RTL, hold each
thread to the quota of a T2 commit in every row that the commit queries,
keep the rows in flight free of duplicate triples, and tie the request and
commit stages of the RTL to the shadow and harness pipelines. The shadow
block-domain copy has no reset and is assumed to start at the RTL reset
value 0, and no other assumption is added to the input rules. The three
tasks run in ``make formal`` beside the bounded tasks, each with a time-out
of 3,600 s, as listed below.

===================  =========  =====  =========  ===============================================
Task                 Property   Depth  Induction  Invariants
===================  =========  =====  =========  ===============================================
``prove_quota``      quota      4      2 steps    Register copies, mode flush, holding, queried
                                                  rows
``prove_unique``     unique     3      2 steps    Rows in flight
``prove_isolation``  isolation  1      1 step     Register and block-domain copies, lookup
                                                  stages, commit stages, written rows
===================  =========  =====  =========  ===============================================

Without these invariants, unique also closes by k-induction at depth 6, in
426 s. quota then fails its induction step from states in which a quota has
dropped without its mode-change flush, and isolation did not close within
the time-out at depths 6, 3 and 2 with yices, nor at depth 2 with
boolector. ``abc pdr`` did not close on the three share properties together
or on unique alone, which timed out after 1,200 s in frame 6. log_fifo and
count remain bounded proofs. In the narrowest scope (thread 0 only, one
block address, no flush and no APB access), ``abc pdr`` timed out after
1,200 s on each. An added invariant that reads each RTL log from its head
as the shadow records of its thread, followed by records younger than the
held redirect point, passed a bounded run to depth 14, but its induction
step fails at depths 3 and 8 from states whose records and redirect points
do not lie within one FTQ window and whose rewind state no invariant yet
constrains.

The task ``fifo_both`` tried log_fifo by k-induction with both threads and
every input free, flush and APB included. Beside the log invariant it
asserts that every record, held point, youngest pointer and request in P1
and P2 lies within ``FTQ_DEPTH`` positions after the block before the
harness's oldest block, with records in strict order, shadow records on
blocks in flight that are delivered, not yet committed and on their final
path, held records younger than the held point, a running walk only for a
thread with a held point, and the C and T2 commit results equal to those of
the shadow. Its base case passed at depth 3, and its induction step at
depth 3 was still undecided at the time-out of 1,200 s. At depth 1 the
induction step failed in 469 s from a state in which both shadow logs are
emptied with no redirect and no commit, which only the shadow's reset in the
first cycle after reset does, while the design logs still hold records. No
invariant ties that cycle to the reset state. After these two attempts
log_fifo and count are left as bounded proofs. These tried tasks are not
part of ``make formal``.

``share`` and the three prove tasks keep every input free and differ only
in their checks. ``dv/formal/kx_fv_share.ys`` therefore builds their common
model once, with the checks of all four, and each task removes the checks
that it does not prove before its engine runs. Each task keeps exactly the
assertions and assumptions of a model read with its own defines, and the
two models have the same free inputs. The bounded tasks remove the cover
goals before the model is mapped to gates, because no proof reads them.

The CPU time of each task (user and system time of sby) in one run of
``make -j2 formal-lp`` is listed below. The run was made on a shared
6-core machine while a layout and other builds ran beside it, so the wall
times are four to six times the CPU times. The whole target took 1,057 s
of CPU time, 59 s of it in the common model, and 2,961 s of wall time.

===================  ===============  ========  ================  =========
Task                 Engine           CPU time  Of it, in Yosys   Wall time
===================  ===============  ========  ================  =========
``rewind``           abc bmc3         201 s     125 s             1,238 s
``wait``             abc bmc3         250 s     124 s             1,597 s
``log``              abc bmc3         144 s     124 s             897 s
``share``            abc bmc3         133 s     45 s              765 s
``prove_quota``      smtbmc yices     73 s      18 s              361 s
``prove_unique``     smtbmc yices     100 s     18 s              420 s
``prove_isolation``  smtbmc bitwuzla  85 s      18 s              246 s
===================  ===============  ========  ================  =========

Most of the Yosys time of a bounded task goes to the gate-level mapping and
optimization of the model, which the out-of-range reads need so that their
unknown bits become free values. A model that maps only the shifts that
produce those bits took half the Yosys time, but the induction step of
``prove_isolation`` failed on it (``a_block_domain0``), so the mapping of
the whole model is kept. ``abc bmc3`` with CaDiCaL was slower than with its
default solver in every frame of ``wait``. The induction step of
``prove_isolation`` on yices had used 141 s of CPU time when it was stopped,
against 67 s for both steps on bitwuzla.

7.5 Mutants
-----------

``make mutants`` runs the deliberate test faults of
``dv/mutants/kx_mutants.csv``. Each row changes one RTL line and gives the
file, the line number, the old and new text, whether the line is control
logic, the test that kills the fault and, where the fault cannot be killed,
a waiver reason or an equivalence proof. The faults are applied to copies under
``build/mutants``.

The 30 lines were drawn once with ``shuf`` from the logic lines of the seven
units (kx_table, kx_spec with its log and rewind, kx_pred, kx_train with its
lane, selection, substitution and outcome files, kx_share, kx_iso and
kx_regs). A logic line holds an assignment, a condition or a case outside
comments, port and parameter declarations, loop headers and preprocessor
lines. The list command, the ``shuf`` random source and the RTL commit of
the draw are given in the header of the table, so the draw can be repeated.
Lines were taken in the order of the draw until 15 control lines (state,
valid, handshake, pointer, priority and kill logic) and 15 data lines were
held, and the data lines drawn after the fifteenth were passed over. Since
the draw, the rows have followed their text to the files and lines it moved
to, among them the files that kx_train was split into, and each row gives
the file and line of its text in the current tree.

Row 31 was not drawn. It was added with the rule that drops an older second
redirect when the held point removes every record of its log
(``hold_clear``), and it removes that gate from ``take_new`` in
kx_spec_rewind. It runs like the drawn rows, and the checks of the draw
count rows 1 to 30 only.

``dv/mutants/kx_mutants.py`` builds the testbench once per build flavour
named in the table, from a schema copy that holds every row of that
flavour. The flavours are the top-level testbench at full size or at
``TB_SIZE=small`` and the kx_spec unit testbench. In the schema copy each
row's fault sits behind a select, the integer ``kx_mut_sel`` that every
module holding a row declares after its header and sets from the plusarg
``+kx_mut=N`` (0 when the plusarg is absent). The runner compares the row's
old and new line token by token, widens the differing span to a whole
operand and replaces it by ``((kx_mut_sel == N) ? (new) : (old))`` with the
text of both lines. An operand ends at an assignment, a comma, a ternary
arm, a part-select width or an enclosing bracket. A change inside a ternary
takes the whole ternary, and a changed list the whole concatenation. When
the change lies in the target of a continuous assignment (row 21), the
statement is written twice, once into a shadow net per form, and a mux on
the select drives the target. The product tree is never modified, and the
schema copies are placed under ``build/mutants/schema_<flavour>``.

Every named test first runs on the schema build with ``+kx_mut=0``, which is
the product, and must pass. Each row then runs its own test with
``+kx_mut=N``. A schema run that fails kills the row, and a schema run that
passes stands for a row that is waived or that names a proof. The proof of
row 3 compares the product with a copy that holds the fault, which is not
built. The schema runs use the same ``+verilator+rand+reset+2`` setting and
seeds as the copies did, and the first error of every row was the same as
that of its own copy.

A row falls back to a copy of its own, built and run as before, when its
fault fits neither schema form or meets another row's line, when its schema
run passes without a waiver or a proof, or when the run times out or ends
without a verdict. When a flavour's schema build fails, the runner builds an
unmodified copy of that flavour as the reference and gives every row of the
flavour a copy of its own. The summary line gives the number of rows run on
the schema and on their own copies, and ``MUT_SCHEMA=0`` sends every row to
its own copy, as a check of the schema builds. A schema build of three or
more rows compiles its fast path at ``-O1``, because the runs of ``random``
are eight times slower at ``-O0``, and the full-size schema build of one row
takes four inlined groups at ``-O0``. ``MUT_JOBS`` builds and runs (4 by
default) go at a time, and under a parent make each also waits for a job
slot of that make.

Copies of their own are made for the compiler cache when their flavour has
three or more rows. Verilator keeps every module out of inlining
(``-fno-inline``) and runs without localizing, gate and DFG optimisation
(``-fno-localize -fno-gate -fno-dfg``), so that a fault changes the C++ of
its own module and of the few modules whose statement order it moves. The
runner gathers the C++ of each module into one file, the fast and the slow
code apart, and compiles each file on its own through ccache, with the cache
in ``build/mutants/ccache``, and the unmodified copy fills the cache. The
random initial values of a schema or mutant build differ from those of a
test build, because the select and the module boundaries move the variables,
so a row can fail in another cycle or with another error count than the
same fault in a test build.

With ``MUT_JOBS=2`` and an empty cache, ``make mutants-lp`` took 355 CPU
seconds (user and system) on this shared machine, with all 30 rows on the
schema builds. The 2-set schema build took 118 s, the full-size schema
build 132 s, the 37 runs 30 s together and the equivalence proof of row 3
73 s. The earlier runner, which built every row from a copy of its own, took
1,494 CPU seconds for the same target.

A fault is killed only when its test fails by its own check, which is a
model mismatch, a bound assertion or the cycle watchdog. A build error, a
wall-clock time-out, a crash or an exit without a verdict is no kill. The
target fails when the table does not hold 30 drawn rows, half of them
control logic, from all seven units, when a row's old text is not found exactly once
on its line of the product, when a named test fails on the unmodified copy,
when a row is neither killed, proved equivalent nor waived, when more than
two rows are waived, or on any runner error.

A row whose test passes on its copy and that names a proof is counted as
equivalent only when both parts of the proof pass. The first part is an
eqy run with the product as gold and the mutated copy as gate, and the
second an sby run on the product that proves the relations between inputs
that the eqy configuration builds in. A missing tool, a failed or undecided
proof or a time-out leaves the row not killed.

The rows are run against the tests below, all on seed 1 except where
stated.

==============================  =====  =====================================
Test and size                   Rows   Row numbers
==============================  =====  =====================================
``random``, reduced size        21     1, 2, 4 to 6, 8 to 11, 13, 15 to 17,
                                       20, 21, 23, 24, 26 to 29
``random`` seed 2, reduced      1      14
``idle_reach4``, full size      1      22
``mut_lane_pairs``, reduced     1      3, proved equivalent
``mut_conf_limit``, reduced     2      7, 19
``mut_lane1_full``, reduced     1      12
``mut_orphan``, reduced         1      30
``orphan_far_second``, reduced  1      31
``random``, reduced, waived     2      18, 25
==============================  =====  =====================================

Four directed tests were added for faults that the existing tests missed.
They are listed below and run in ``make test`` like every other top-level
test.

====================  ==========================================================
Test                  Purpose
====================  ==========================================================
``mut_orphan``        Commits that skip one older record on lane 0, on lane 1,
                      and on both lanes in one cycle, for both threads, with 16
                      orphans expected from the model
``mut_lane_pairs``    Two entries committed in pairs with random outcomes and
                      many zero-iteration visits, mostly both lanes on one entry
``mut_conf_limit``    Forward branch in slot 0 and loop in slot 1 under
                      ``CONF_LIMIT`` of 1, 2 and 3, with random main confidence
                      per slot
``mut_lane1_full``    The slot 1 loop of ``mut_conf_limit`` with a trip of
                      16,500, so lane 1 takes the count past 16,383 while lane 0
                      holds a branch without an entry
====================  ==========================================================

Two rows are waived. Both faults change ``t2_retire_reg`` of kx_train,
which drives only ``obs_cmt_retire``, and both change it only in cycles in
which ``obs_cmt_valid`` of the lane is low. Interface section 13.1 gives
retire no meaning in those cycles, so no test written from the specification
can tell the fault from the product. An eqy proof would need the
observation net masked by its valid bit in both designs, which was not
written.

Row 3 swaps the arms of ``chain_zero`` in kx_train_lane1, the zero test of
lane 1 on the entry that lane 0 has just learned. No test kills it, and it
is proved equivalent in two parts. ``dv/mutants/eq/kx_mut3.eqy`` compares
the product and the mutated kx_train_lane1 as one partition at the ports of
the wrapper ``kx_mut_lane1.sv``. The wrapper forms ``count_zero[0]``,
``trip_equal[0]`` and ``trip_zero0`` from ``in_count[0]`` and
``in_rec_trip[0]`` and leaves every other input free. With those relations
the two arms differ only when ``trip_equal[0]`` is low, and then lane 1
takes count 0 after lane 0's exit with confidence 0, so neither of the
flags that the arms feed changes a result. ``dv/mutants/eq/kx_mut_inv.sby``
proves by k-induction, on kx_train alone at the product size with every
input free and any initial state, that the three relations hold in every
cycle after the first clock edge, because kx_train_stage loads each count
and its flags together in every cycle. Both parts run at the product size
of 64 sets and not at the reduced sizes of the testbench and the layout.

The first clock edge after power-up, with ``rst_n`` low, is covered by
reading and not by a tool. With the relation broken, eqy finds that the
mutant changes only the confidence written for lane 1, which at that edge
lands in ways whose valid bits the same reset clears, and the interface
specification gives the fields of an invalid way no value. A clock edge with
``rst_n`` high before the first reset is outside the claim.

7.6 Results
-----------

The figures below come from one run of ``.ci/run`` on the RTL of this tree
(348 passed, 0 failed, 56 min 38 s) on the 8-core machine while a layout
ran beside it. ``OMP_NUM_THREADS=4`` limited the coverage and mutant runs to
4 jobs, and the formal tasks ran 4 at a time. The targets are those of the
requirements.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Source
   * - Lines, block
     - 90% or more
     - 100% (1,210 of 1,210)
     - ``make coverage``
   * - Branches, block
     - 90% or more
     - 100% (1,058 of 1,058)
     - ``make coverage``
   * - Lines and branches, lowest unit
     - 90% or more
     - 100% and 100% in every unit
     - ``make coverage``
   * - Cover points hit
     - all 41
     - 41 of 41
     - ``make coverage``
   * - Instrumented runs passing
     - all
     - 77 of 77 top-level runs and 40 of 40 unit runs
     - ``make coverage``
   * - ``rewind`` at depth 24, now ``rewind_full``
     - pass
     - pass, 415 s
     - ``make formal`` of an earlier tree
   * - ``rewind`` at depth 16
     - pass
     - pass, 1,022 s beside every other stage on a loaded machine
     - ``make ci``
   * - ``wait`` at depth 19
     - pass
     - pass, 240 s
     - ``make formal``
   * - ``log`` at depth 12
     - pass
     - pass, 63 s
     - ``make formal``
   * - ``share`` at depth 11
     - pass
     - pass, 82 s
     - ``make formal``
   * - ``prove_quota``, ``prove_unique``, ``prove_isolation``, all depths
     - pass
     - pass, 50, 62 and 141 s
     - ``make formal``
   * - Formal wall time of Kalix-LP, seven tasks four at a time
     - none stated
     - 415 s
     - ``make formal``
   * - Mutant rows
     - all 30 killed or proved equivalent, at most 2 waived
     - 27 killed, 1 proved equivalent, 2 waived
     - ``make mutants``
   * - Mutant run time, 30 rows
     - none stated
     - 357 s with ``MUT_JOBS`` 4
     - ``make mutants``

In an earlier run, ``share`` at depth 12 was stopped undecided after
1,010 s.

8 Limits
========

The checks below are partial or skipped, each for the stated reason.

* The count invariant of ``kx_spec_chk`` is evaluated in the cycle after a
  rewind ends, and skipped in cycles with a T1 retire, a kill, a flush or a
  waiting rewind, because the committed count of such an entry is still in
  flight. An entry is left out from the T1 cycle of a live orphan, of a
  live retire by a commit with a PC of another set and of a live retire by
  a commit whose outcome differs from the record's final direction, because
  its speculative count keeps the record's advance and its committed count
  does not. It is taken back when the entry changes valid bit or
  generation, or in the T2 cycle of a commit in the entry's set that
  retires a live record of the entry whose final direction and outcome exit
  and learns a committed count of 0, unless lane 1 leaves out the same entry
  in that commit's T1 cycle.
* A quota drop while the same set is in T1 is reached only by the random
  phase of ``mode_same_cycle`` and the ``+mode_changes`` runs, not by a
  directed placement.
* The debug snapshot is compared only when it is taken at a quiet point,
  because outside one the specification does not define it. Reads of
  ``DBG_ENTRY`` inside traffic are checked for their wait states only, and
  ``DBG_TRIP`` and ``DBG_COUNT`` are compared after a snapshot taken at a
  quiet point.
* A write of ``DBG_INDEX`` does not end a quiet point in the testbench,
  because it changes no entry, count or register that a quiet point covers.
  The scoreboard relies on this to step through the entries at one quiet
  point.
* Interface section 11.4 holds ready low once the read has waited
  ``DBG_WAIT`` cycles and section 5.4 once it has waited longer. Ready is
  therefore allowed low from 16 access cycles on and required low from 17
  until the snapshot.
* The ports-only build compares no commit result. The tests whose checks
  read the observation nets (``quota_drop``, ``quota_lower``,
  ``idle_reach4``, ``quota_flush``, ``mode_same_cycle``, ``tokens``,
  ``orphan_traffic``, ``orphan_traffic_free``, ``orphan_rewind_end``,
  ``orphan_far_head``, ``orphan_far_second`` and ``orphan_far_chain``) are
  left out of ``test-ports`` and ``test-small-ports``.
* ``orphan_traffic`` leaves out no further commit of a thread until a
  commit of that thread retires a record again. Every commit that removes
  an orphan leaves its own record behind, so without this the stale records
  at the head of the log would fall more than 48 positions behind the
  redirect points, where the pointer order of interface section 4.2 no
  longer holds. ``orphan_traffic`` drives no such records, while
  ``orphan_traffic_free``, ``orphan_far_head``, ``orphan_far_second`` and
  ``orphan_far_chain`` do.
* ``test-small`` and ``test-small-ports`` leave out the tests whose scripts
  keep more blocks of one thread in flight than 8 FTQ entries or place loops
  in sets drawn from 64 (section 3.2). Their scripts were not rewritten for
  the reduced size.
* In the ``quota_flush`` cases with a rewind across the write, ready is low
  in the write cycle, so no prediction is accepted there.
* ``reset_first_cycle`` places the setup phase of its APB write in the last
  reset cycle and the access phase in the first cycle. A setup phase in the
  first cycle followed by an access phase in the second is not driven,
  because the specification leaves open whether that transfer completes.
* The run rule compares the number of warnings of each flag with the
  count that the run states, not the cycles in which they fall, so an
  unintended error that replaces an intended one of the same flag is not
  caught.
* A missed workload figure is printed as a miss and does not fail the
  replay, which passes when the design matched the model.
* The kx_spec unit testbench does not compile ``kx_spec_chk``, which binds
  into kx_top and needs kx_table.
* The testbench builds keep Verilator warnings non-fatal, because the RTL
  carries no timescale and the benches mix integer widths. The lint target
  enforces ``-Wall`` on the RTL and checkers.
* The cover points and the ``a_`` properties of ``kx_cover`` see the top
  level only. The kx_spec unit runs add line and branch data but no cover
  points.
* The isolation property accepts a hit when a matching way is seen in the
  P1 or P2 cycle or an allocation is reported in the P1 cycle, which is
  weaker than a check of the entry that the lookup read.
* Quota, unique and isolation are proved for all depths (section 7.4),
  while log_fifo, count and progress are bounded proofs, two attempts at a
  k-induction proof of log_fifo with both threads having failed. A full
  rewind, its ready bound and a commit after it are checked for thread 0
  and one block address only, with the inputs after step 10 narrowed to one
  new block. A full rewind of one thread while the other holds records, and
  a waiting rewind that removes records, are reached with both threads and
  free inputs in step 11 but not followed to a ready check or a quiet point.
  The ready bound of a waiting rewind is checked only for one waiting
  redirect, in step 11, that removes no record.
* Two mutant rows are waived, and row 3 is proved equivalent except for
  the first clock edge after power-up (section 7.5).
  The rows that name a test at ``TB_SIZE=small`` are killed at that size,
  while ``make test`` runs the same tests at full size. Row 22 runs
  ``idle_reach4`` at full size, because at the reduced size that test ran
  for more than two minutes without a verdict and was stopped.
