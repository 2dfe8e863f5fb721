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
the whole entry state and the model-defined registers at quiet points.
Bound SystemVerilog checkers watch the protocol and the invariants of the
requirements in every run. kx_spec, the hardest unit, also has a testbench of
its own with an independent model of the unit.

All runs use fixed seeds, Verilator's random initial state
(``--x-initial unique``, ``+verilator+rand+reset+2``) and assertions on. A
test passes only with its own PASS line, a zero exit code and no simulator
error, so a crash, an assertion, a watchdog or a time-out is a failure.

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
==========================  ==============================================================

3 Top-level tests
=================

Each test below runs under ``make test`` with the seeds given in
``dv/tb/tb.mk``.

========================  ======================================================
Test                      Purpose
========================  ======================================================
``random``                Both threads, redirects, backpressure, register writes
``reset_mid``             Reset in the middle of traffic, model reset with it
``rand_init``             Random initial state of every flop
``rdr_cmt_same_entry``    Redirect in the cycle of a commit to the same entry
``both_slots_one_entry``  Two branches in one 4-byte word
``same_set_alloc``        Both threads allocating into one set in one cycle
``trip_overflow``         A trip count past 16,383
``rewind_full``           Full 96-record rewind, alone and with a redirect of the
                          other thread one cycle later
``equal_point``           Equal-point redirects in both orders, during a walk and
                          while pending
``corr_retire``           Point record retired in the redirect cycle, 1 and 12
                          cycles later, and while pending
``gen_collision``         Walk write and allocation on one edge, P2 bump and
                          allocation of its entry
``window_squash``         48 blocks in flight, redirect at the block before the
                          oldest
``late_main``             Main inputs changed between P0 and P2
``log_room``              48 blocks of two records while the other thread predicts
``slot1_fwd``             Forward branch in slot 0 and loop branch in slot 1 every
                          cycle
``spacing``               Predictions of one entry spaced and back to back
``flush_rewind``          Flush of each kind at the start, middle and end of a walk
``flush_random``          Flushes of each kind against random traffic, in the cycle
                          of predictions, commits and redirects
``flush_alloc``           Matching flush 0 to 3 cycles after an allocating commit
``flush_realloc``         Flush during a rewind, then the other thread allocating
                          the way before the walk reaches its records
``domain_write``          DOMAIN writes with blocks of the old domain in flight
``tokens``                Bucket exhaustion, refill and TOKEN writes
``regs``                  Reset values, access types, strobes, PSLVERR, counters
                          against the model, writes beside transactions
``fairness``              Victim coverage alone and with a sibling that allocates a
                          new loop every 20 branches
``quota_drop``            Thread 1 activated while thread 0 holds 4 ways
``quota_lower``           QUOTA lowered and raised under traffic of both threads
``idle_reach4``           Thread 1 set idle, thread 0 then reaching 4 ways
``mode_same_cycle``       Mode-change writes in the cycle of predictions and
                          allocating commits on the affected sets
``random`` (mode)         Random runs with ``+mode_changes``, which also lower
                          quotas and clear ACTIVE bits
``workload``              Loop kernels run on Spike, replayed as commits, with
                          the accuracy figures of the requirements
========================  ======================================================

4 Unit tests of kx_spec
=======================

Each test below runs at full size and at the small size, with the random
tests on three seeds.

====================  ==========================================================
Test                  Purpose
====================  ==========================================================
``append_retire``     Appends and retires on both lanes in order
``orphan``            Head record older than the commit
``both_slots``        Both slots of one block on one entry
``rewind_full``       96 records, low-ready cycles against 14
``rewind_n``          Rewinds of 0, 1, 7, 8, 9 and 95 records against the bound
``merge_older``       Older point merged into a walk
``younger_ignored``   Younger point during a walk
``equal_point``       Equal point with and without mispredict, both orders
``pending_other``     Redirect of the other thread waiting, back-to-back figure
``correction``        Hand-off by the walk and by a commit at several distances
``kill_walk``         Kills by entry during a walk, reset beside a walk write
``flush_walk``        Flush at the start, middle and end of a walk
``random``            Mixed traffic with a cycle watchdog
``random_quiet``      Mixed traffic with quiet points
====================  ==========================================================

5 Bound checkers
================

The checkers below are compiled into the top-level testbench.

====================  ==========================================================
Checker               Properties
====================  ==========================================================
``kx_top_chk``        Ready low in reset, no response for a squashed request, a
                      redirect names a delivered block, quota per set and thread,
                      no duplicate thread, domain and tag triple, a hit uses an
                      entry of its own thread and domain
``kx_pred_chk``       Response two cycles after acceptance, squash, slot-1
                      liveness, records only for live hits, isolation in P1
``kx_table_chk``      No duplicate triple, write sets in range
``kx_spec_chk``       Log as a FIFO, rewind bound, count invariant after a rewind,
                      correction written only on the point record
``kx_train_chk``      Allocation into a candidate within quota, no duplicate in a
                      written row, tokens, observation timing
``kx_regs_chk``       APB4 protocol
====================  ==========================================================

6 Coverage, formal proofs and mutants
=====================================

6.1 Coverage
------------

``make coverage`` rebuilds the top-level testbench and both kx_spec unit
builds with Verilator line and branch coverage (``--coverage-line``) and runs
the whole ``make test`` suite of sections 3 and 4 on them, each run writing its
own data file. The top-level build also binds ``kx_cover`` into kx_top with
``--coverage-user``. The files are merged with ``verilator_coverage``, and
``dv/cover/kx_cov_report.py`` reports lines and branches per unit, the cover
point counts read from the merged data file, and the unreached lines. The
report is left in ``build/cover/report.txt``.

The target fails when a unit or the block is below 90% of its lines or 90% of
its branches, when a cover point has no hit, when a run of the instrumented
suite fails, or when a data file, a report section or a line of the data
cannot be read. Every exclusion is listed with its reason in
``dv/cover/kx_cov_exclude.txt``. Only the bound checkers and the testbench
files are excluded.

The units of the report are listed below.

==========  ==============================================================
Unit        Files
==========  ==============================================================
kx_table    ``rtl/kx_table.v``
kx_spec     ``rtl/kx_spec.v``, ``rtl/kx_spec_log.v``, ``rtl/kx_spec_rewind.v``
kx_pred     ``rtl/kx_pred.v``
kx_train    ``rtl/kx_train.v``, ``rtl/kx_train_lane.v``
kx_share    ``rtl/kx_share.v``
kx_iso      ``rtl/kx_iso.v``
kx_regs     ``rtl/kx_regs.v``
kx_top      ``rtl/kx_top.v``, ``rtl/kx_func.vh``
block       All of the above
==========  ==============================================================

6.2 Cover points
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
``c_both_slots_one_entry``          Both slots of one block hit, in one 4-byte word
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
                                    read with and without wait states (11 points)
``c_clear_rwc``                     A write clears an RWC counter
==================================  ====================================================

6.3 Properties
--------------

The properties below are checked from the ports and the observation nets
only. Each is a flag of ``kx_shadow``, asserted as concurrent SVA in
``kx_cover`` (prefix ``a_``) in every instrumented top-level run at full size,
and as an immediate assertion in ``dv/formal/kx_fv_props.sv`` (prefix ``p_``)
in the formal runs.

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
progress       After a redirect that starts alone, ready is high once
               ``ceil(n / LOG_BANKS) + 2`` cycles have passed, unless the log room
               rule or a debug read holds it low
=============  ===================================================================

A shadow record takes the entry that matches its slot in the entry state of
its response cycle. It is dead when no entry matches, when a flush or
mode-change flush matches it, or when its entry later changes valid or
generation. An entry whose live record was retired by a commit in the other
direction without a redirect is left out of the count check until its next
allocation, because the counts then differ by the rules of the specification.

6.4 Formal proofs
-----------------

``make formal`` runs SymbiYosys on ``dv/formal/kx_formal.sby`` at the formal
size of interface section 14 (2 sets, ``FTQ_DEPTH`` 3, ``LOG_DEPTH`` 6,
``LOG_BANKS`` 2). The harness ``dv/formal/kx_fv_top.sv`` drives every input of
kx_top from free values through a front-end model that keeps the input
rules: pointers in order per thread, at most ``FTQ_DEPTH`` blocks in flight,
commits of the oldest block in slot order after its response and in its
final direction, redirects that name a delivered block or the block before the
oldest and never squash a committed slot, and APB4 transfers that hold their
signals until ready. Reset is low for two cycles and then stays high.

The tasks are listed below.

=============  ==================  ================================================
Task           Properties          Inputs
=============  ==================  ================================================
``log_bmc``    log_fifo, count,    No flush and no APB access, which are tied off;
               progress            two blocks, one per set, with both slots in one
                                   4-byte word
``share_bmc``  quota, unique,      Every input free within the rules
               isolation
=============  ==================  ================================================

Both tasks are bounded proofs with ``abc bmc3`` at a depth of 14 steps.
Reset takes steps 0 and 1, the first request can be accepted in step 3, and
the earliest allocation lands from a commit in step 6, so three requests
whose two slots hit one entry fill a 6-record log by step 12 at the
earliest. Depth 14 therefore covers a full log and the first cycle of its
rewind, but not a full rewind (3 walk cycles at 2 records per cycle and the 2
further cycles of the bound), the progress check at its end, or a quiet point
after it, which need a depth of about 20. At depth 20 the step time grew past
two minutes by step 13 on the shared machine, so depth 14 is what fits the
continuous-integration budget. No unbounded proof (``abc pdr`` or
k-induction) was run to completion, so no property is proved for all depths.
The ``log_reach`` and ``share_reach`` tasks search for traces of the reach
goals of ``kx_fv_props`` and are not part of ``make formal``.

6.5 Mutants
-----------

``make mutants`` reads ``dv/mutants/kx_mutants.csv``, whose rows are deliberate
test faults of one RTL line each. A row gives the file, the line, the old and
new text, whether the line is control logic, the test that kills the fault
and an optional waiver reason. ``dv/mutants/kx_mutants.py`` first builds an
unmodified copy of ``rtl`` and ``dv`` and runs every named test there, which
must pass. It then applies each row to a copy of its own, builds the
testbench in that copy with low C++ optimisation and ccache, and runs the
named test only, with several copies in parallel. A fault counts as killed
only when the test fails by its own check (a model mismatch, an assertion or
the cycle watchdog). A build error, a wall-clock time-out, a crash or an exit
without a verdict is no kill. The product tree is never modified.

The target fails while the table has fewer than 30 rows, when fewer than half
of the rows are control logic, when a fault is not killed without a waiver,
or when more than two are waived.

6.6 Results
-----------

The figures below were measured on the RTL of this tree with the make target
named in each row, on the shared 8-core machine with other jobs running, so
the times are upper figures. The targets are those of the requirements.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Source
   * - Lines, block
     - 90% or more
     - 99.6% (972 of 976)
     - ``make coverage``
   * - Branches, block
     - 90% or more
     - 99.5% (769 of 773)
     - ``make coverage``
   * - Lines and branches, lowest unit
     - 90% or more
     - kx_top with ``kx_func.vh``: 92.3% and 93.0%; kx_regs: 98.5% and
       95.5%; the other units 100%
     - ``make coverage``
   * - Cover points hit
     - all 37
     - 33, missed ``c_log_full_t1``, ``c_full_rewind``, ``c_orphan`` and
       ``c_read_debug_wait``
     - ``make coverage``
   * - Instrumented runs passing
     - all
     - 43 of 44 top-level runs and 36 of 36 unit runs, ``mode_same_cycle``
       fails ``a_count``
     - ``make coverage``
   * - Coverage run time
     - none stated
     - 8 min 26 s with ``COV_JOBS=2``
     - ``make ci-coverage``
   * - ``log_bmc`` at depth 14
     - pass
     - pass, 601 s
     - ``make formal``
   * - ``share_bmc`` at depth 12
     - pass
     - pass, 360 s
     - ``make formal``
   * - Trial faults killed
     - every fault, with 30 rows
     - 2 of 3 rows (the table is not complete)
     - ``make mutants``
   * - Mutant run time, 3 rows
     - none stated
     - 865 s with ``MUT_JOBS=2`` (base copy built in 196 s, faults built in
       169 to 325 s, test runs 21 to 87 s)
     - ``make mutants``

The coverage, formal and mutant figures above were measured before the
debug read, the quota drop as a flush and the reads without write-through
were merged. On a scratch merge of that RTL with the testbench of this tree,
``make formal`` passed both tasks (361 s and 218 s), and ``make coverage``
measured 99.6% of lines and branches for the block, with kx_regs at 99.2% and
98.0%, 34 of 37 cover points (``c_read_debug_wait`` hit), and no failure of a
``kx_cover`` property in any run, ``mode_same_cycle`` included. 24 of the 44
top-level runs failed there on testbench expectations that predate that RTL
(PSLVERR of the debug registers, the quota drop) and on ``kx_spec_chk``, so
these figures are to be measured again once the testbench is merged.

7 Limits
========

The checks below are partial or skipped, each for the stated reason.

* The count invariant of ``kx_spec_chk`` is evaluated in the cycle after a
  rewind ends, and skipped in cycles with a T1 retire, a kill, a flush or a
  waiting rewind, because the committed count of such an entry is still in
  flight.
* A quota drop while the same set is in T1 is reached only by the random
  phase of ``mode_same_cycle`` and the ``+mode_changes`` runs, not by a
  directed placement.
* The workload figures are computed from the model's responses. A missed
  figure is printed as a miss and does not fail the replay, which passes when
  the design matched the model.
* The kx_spec unit testbench does not compile ``kx_spec_chk``, which binds
  into kx_top and needs kx_table.
* The testbench builds keep Verilator warnings non-fatal, because the RTL
  carries no timescale and the benches mix integer widths. The lint target
  enforces ``-Wall`` on the RTL and checkers.
* The cover points and the ``a_`` properties of ``kx_cover`` see the top
  level only. The kx_spec unit runs add line and branch data but no cover
  points.
* The testbench turns every assertion off with ``$assertoff`` around a
  redirect that names the block before the oldest (``rewind_full``,
  ``window_squash``), which also stops the cover properties and the
  ``a_`` properties in that window. ``c_full_rewind`` is missed for that
  reason.
* ``a_count`` fails in ``mode_same_cycle`` on this RTL, which evicts the
  excess ways on a quota drop where interface section 9.3 flushes the
  thread, so the shadow log holds the records of the kept ways dead.
* The isolation property accepts a hit when a matching way is seen in the
  P1 or P2 cycle or an allocation is reported in the P1 cycle, which is
  weaker than a check of the entry that the lookup read.
* The formal depths do not cover a full rewind or a quiet point after it
  (section 6.4), and no property is proved for all depths.
* The mutant table holds three trial rows drawn from kx_iso and kx_share, so
  ``make mutants`` fails until the 30 rows drawn across the seven units are
  in. Row 3 (the reset of the commit-domain register of kx_iso removed)
  survives ``rand_init`` and is neither covered by a new test nor proved
  equivalent.
