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
``TB_DEBUG_REGS``    1          0 runs with ``+no_debug_regs`` against RTL that
                                predates the debug registers
===================  =========  ====================================================

The targets ``test-small``, ``test-ports`` and ``test-small-ports`` run
``random`` on seeds 1 and 2 with those options.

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
``regs``                  Reset values, access types, strobes and PSLVERR of every
                          register including the debug registers, counters
                          against the model, CTRL writes and counter clears in
                          the cycle of predictions and commits
``fairness``              Victim coverage alone and with a sibling that allocates a
                          new loop every 20 branches
``quota_drop``            Thread 1 activated while thread 0 holds 4 ways, so
                          thread 0 is flushed
``quota_lower``           QUOTA lowered and raised under traffic of both threads
``idle_reach4``           Thread 1 set idle, thread 0 then reaching 4 ways and
                          flushed when thread 1 returns
``mode_same_cycle``       Mode-change writes in the cycle of predictions and
                          allocating commits on the affected sets
``quota_flush``           Quota drops by CTRL and by QUOTA with a live commit and
                          an allocating commit of the flushed thread in the
                          write cycle and the cycle before, a prediction in the
                          write cycle and one in the next, with and without a
                          rewind across the write and a flush in the next
                          cycle; and thread 0 alone with ages 1, 2, 2, 3, the
                          age of way 1 raised by a commit in the write cycle of
                          the CTRL write that activates thread 1
``random`` (mode)         Random runs with ``+mode_changes``, which also lower
                          quotas and clear ACTIVE bits
``redirect_wrap``         Blocks 1 to 48 in flight with 96 records, a mispredict
                          at (48, 1) and in the next cycle a redirect at (0, 1),
                          alone, with a rewind of the other thread running and
                          with its redirect waiting behind them
``reset_first_cycle``     A request, two allocating commits, a redirect, a flush
                          and an APB write access in the first cycle after reset,
                          which must all be ignored, also after random traffic
``debug_read``            Every entry through the debug registers after reset,
                          at quiet points of random traffic with flushes and
                          after rewinds of several depths; a snapshot kept
                          through traffic; invalid entries of both generations
``debug_bound``           A read of ``DBG_ENTRY`` inside a commit stream that
                          fills lane 1 every cycle while prediction runs: ready
                          held low past ``DBG_WAIT`` and completion within 3
                          cycles of the last lane 1 commit or request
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
* The ports-only build compares no commit result, and the checks of
  ``rand_init``, ``idle_reach4`` and the quota tests that read the
  observation nets fail in it, so only ``random`` is run there.
* The reduced size runs only ``random``. The sharing tests pick their sets
  for 64 sets.
* With ``TB_DEBUG_REGS=0`` no access to 0x030 to 0x03C is checked, and no
  entry is read through the debug registers.
* In the ``quota_flush`` cases with a rewind across the write, ready is low
  in the write cycle, so no prediction is accepted there.
* ``reset_first_cycle`` places the setup phase of its APB write in the last
  reset cycle and the access phase in the first cycle. A setup phase in the
  first cycle followed by an access phase in the second is not driven,
  because the specification leaves open whether that transfer completes.
* A missed workload figure is printed as a miss and does not fail the
  replay, which passes when the design matched the model.
* The kx_spec unit testbench does not compile ``kx_spec_chk``, which binds
  into kx_top and needs kx_table.
* The testbench builds keep Verilator warnings non-fatal, because the RTL
  carries no timescale and the benches mix integer widths. The lint target
  enforces ``-Wall`` on the RTL and checkers.
* No functional or line coverage is collected, and no formal proof is run.
