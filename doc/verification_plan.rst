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

6 Limits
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
* No functional or line coverage is collected, and no formal proof is run.
