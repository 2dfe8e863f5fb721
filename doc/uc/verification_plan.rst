.. ===========================================================================
.. verification_plan.rst : Kalix-UC tests, checks and their limits
.. ===========================================================================

==========================
Kalix-UC Verification Plan
==========================

1 Approach
==========

The block is checked at its top level against one transaction-level
reference model in C (``dv/uc/model/kx_uc_model.c``), written from the
Kalix-UC Interface Specification alone and called over DPI-C. The expected
value of every check comes from the model. No RTL body was read to write the
model or the tests. The testbench reads the ports of ``kx_uc_top`` and the
observation nets of interface section 13.

In every cycle the scoreboard hands the model the transactions seen at the
ports, in the order of interface section 10: the APB access phase, the
flush, the invalidation, the mode change of a ``CTRL`` write of the cycle
before, the install steps reported on the observation nets, the install
end, the accepted request, the response handshake, the redirect and the fill
beat. The model then predicts every response, the epochs, every register
read and the outcome of each install step, and flags every step that the
specification does not allow.

All runs use fixed seeds, Verilator's random initial state
(``--x-initial unique``, ``--x-assign unique`` and
``+verilator+rand+reset+2``) and assertions on, with the bound checkers of
``rtl/uc/kx_uc_chk.f``. A run passes only with its own PASS line, a zero
exit code, no simulator error and no ``KX_UC_PROTOCOL`` warning that the
test did not announce. A crash, an assertion, the cycle watchdog, a time-out
or an unintended protocol error is therefore a failure.

2 Testbench
===========

2.1 Structure
-------------

The parts of the testbench are listed below.

===============================  ============================================================
File                             Content
===============================  ============================================================
``dv/uc/tb/tb_top.sv``           Bus interface, ``kx_uc_top`` instance, observation taps,
                                 port assertions, cycle watchdog, test selection
``dv/uc/tb/kx_uc_tb_pkg.sv``     DPI-C imports, driver, monitor and scoreboard classes
``dv/uc/tb/kx_uc_bench.svh``     Cycle runner, request, beat and APB queues, run generator,
                                 random traffic, reset, verdict
``dv/uc/tb/kx_uc_tests*.svh``    Directed, review-finding, error and random tests
``dv/uc/model/kx_uc_model.c``    Reference model
``dv/uc/model/test_uc_model.c``  Hand-worked cases run on the model alone
===============================  ============================================================

Inputs are driven 1 ns after the rising edge and every output is sampled
8 ns after it, so the scoreboard sees the settled values of the cycle. A
port field that the specification ignores in a cycle is driven with a
random value (request fields without valid, fill addresses and tickets off
first beats, end offsets off last beats, micro-op slots at and above the
count, every input during reset), so a design that reads it shows up as a
mismatch. ``m_rsp_ready`` is random with a per-test rate and a bound on the
length of a stall.

2.2 Checks
----------

The checks made in every run are listed below.

============================================  ==============================================
Check                                         Where
============================================  ==============================================
Thread, FTQ pointer, hit, last, count, all    Scoreboard, in every cycle in which
six payloads and offsets (zero at and above   ``m_rsp_valid`` is high, against the head of
the count) and end offset of each response    the model's response queue
Response order, none lost, none duplicated,   Scoreboard and model queue, with the drain
none after its squash                         at the end of each test
Part ``k`` of a request presented no earlier  Scoreboard
than ``c + 4 + k``
Response stable and valid until its           ``a_rsp_stable`` in ``tb_top``
handshake unless squashed
``s_req_ready`` low in reset and in the       ``a_ready_in_reset``, ``a_ready_reset``
first cycle after it
No unknown value on a valid response, on      ``a_rsp_known``, ``a_obs_known``
``m_epoch``, ``s_req_ready`` or the
observation nets after the first reset
``m_epoch`` in every cycle                    Scoreboard
Every register read (counters exactly,        Scoreboard at each access phase
``STATUS`` epochs always, ``BUSY`` and the
open bits at quiet points), ``PSLVERR``
``s_apb_pready`` high                         ``a_pready``
Evict and replace steps: set and ways freed   Model, at each ``obs_evict_valid``
(the run of the key, or the whole candidate
run of the half), never a held way on an
evict, never when a place step was possible
Place step: the lowest half with room and     Model, at each ``obs_place_valid``
its lowest free ways, never while the key
is valid
At most one step per cycle, none after the    Model
place step, none with an empty queue; a step
sees neither the hold nor the touch of the
request accepted in the cycle before
Install end: commit exactly when placed and   Model, at each ``obs_end_valid``
the ticket equals the epoch after the
advances of the cycle, an early end only
when stale, the end between ``n + 1`` and
``n * (FILL_WAIT + 1) + 1`` cycles after the
place step
Every run installed or dropped, every         Drain at the end of each test
response delivered, within 4,000 cycles
============================================  ==============================================

2.3 Model readings
------------------

Where the specification leaves a choice, the model takes the readings below.

======================================  ======================================================
Point                                   Reading
======================================  ======================================================
Install end bound (sections 8.2 and     At least ``n + 1`` and at most
8.5)                                    ``n * (FILL_WAIT + 1) + 1`` cycles after the place
                                        step, with the largest ``FILL_WAIT`` in effect during
                                        the install
Fill buffer share after a mode change   A thread takes a header or line only when its share
(section 7.2)                           and the whole buffer both have room
Stale end before the last write         Allowed when the ticket differs from the epoch at the
(section 8.5)                           start or after the advances of the cycle
======================================  ======================================================

2.4 Protocol errors
-------------------

The bound checker reports each error of interface section 12 with a
``KX_UC_PROTOCOL`` warning whose flag names the error. A test that makes an
error prints ``EXPECT_PROTOCOL`` with the flag first. The run script fails a
run with a flag that was not announced, an announced flag that was never
raised, an unknown flag or a warning of another format. The flags and the
errors they report are listed below.

=======================  ===================================================
Flag                     Error
=======================  ===================================================
``exit_before_entry``    Request with an exit offset below its entry offset
``fill_count``           Fill beat with a count of 0 or above 6
``offset_decrease``      Micro-op offsets that decrease within a run
``first_offset``         First micro-op offset of a first beat other than
                         the entry offset
``end_offset``           End offset not above the last micro-op offset
``orphan_beat``          Beat that is not first with no open run
=======================  ===================================================

3 Tests
=======

3.1 Design review findings
--------------------------

The findings of the Kalix-UC design review that tests cover are listed
below by their number in the review table.

=======  =====================================================================
Finding  Failing case
=======  =====================================================================
1        A run that ends after a 4-byte branch at offset 20 must return end
         offset 24, which is not derivable from the start offsets
2        A fill whose ticket was sampled before the invalidation reached the
         instruction cache must never install
3        A run whose last instruction crosses into the next line must be
         dropped, because that line's invalidation could not find it
4        A single-thread 3-line run across both halves would be broken by the
         kill of a change to both threads active
5        The 4-cycle lookup with a registered ``s_req_ready`` and one
         response per cycle for one-line hits and misses
=======  =====================================================================

3.2 Test list
-------------

Every test runs on the seeds given in ``dv/uc/tb/tb.mk``. The tests and what
each checks on top of the checks of section 2.2 are listed below.

=========================  =================================================================  =======
Test                       Checks                                                             Finding
=========================  =================================================================  =======
``smoke``                  Fill, install and hit of two threads, misses on another thread
                           and entry
``regs``                   Reset values, unmapped and read-only accesses, address bits 1:0
                           ignored, ``FILL_WAIT`` and ``CTRL`` fields, ``HIT`` counted one
                           cycle after acceptance, ``CTRL.CLEAR``
``inv_multiline_hit``      Invalidation of a 3-line run 0 to 7 cycles after the acceptance
                           of its hit, with and without a stalled response queue: the old
                           run is returned whole, a later request misses; an invalidation in
                           the acceptance cycle makes the request miss
``inv_during_install``     Invalidation while the run waits in the queue and 0 to 4 cycles
                           after its place step, with the RAM port kept busy and
                           ``FILL_WAIT`` 15: the install ends as stale
``inv_commit_cycle``       Invalidation aimed at the cycle of the install end (the distance
                           is measured on a run of another tag first): the commit sees the
                           advance, the run is absent
``replace_held``           Refill of a held run, its last beat swept from 2 cycles before to
                           6 cycles after the acceptance of a hit, also with the response
                           stalled: the replace frees the held way, the old run is returned,
                           the new run is placed in other ways
``both_threads_set``       Both threads complete runs of one set in consecutive cycles and
                           interleaved, six rounds with evictions: each in its own half, in
                           completion order
``mode_change_install``    Change from one thread to both during a placed install, from both
                           to one during the other thread's install, from one owner to the
                           other, and a change while the run waits in the queue: the install
                           ends as stale; then 01 to 00 and 00 to 11
``rsp_full_3line``         Response queue held full with 3-line runs in flight, then
                           released with and without backpressure: ``s_req_ready`` falls,
                           nothing is lost
``redirect_stages``        Redirect 0 to 10 cycles after the acceptance of a 3-line hit
                           (every lookup stage, the queue, each part's handshake), in the
                           acceptance cycle of a second request, with and without
                           backpressure: the other thread's response is kept
``run_18_19``              A run of exactly 18 micro-ops split inside instructions returns
                           its needed lines; a 19th micro-op on a fourth beat drops as
                           ``LENGTH``
``drop_causes``            Every drop cause for both threads: ``OFF`` (disabled and thread
                           inactive), ``ORPHAN``, ``MALFORM``, ``LENGTH``, ``RESTART``,
                           ``SPACE``, ``CROSS``, ``STALE`` at the last beat and at the
                           install end
``fill_wait_bound``        ``FILL_WAIT`` 0, 1, 2, 4 and 15 with a lookup read in every
                           cycle, also with hits of the installing set: every install ends
                           within its bound
``enable_off``             ``CTRL.EN`` clear: requests miss and count, fills drop, lines
                           stay and hit again from the cycle in which the write acts; an
                           inactive thread still hits its own lines until the owner evicts
                           them
``kill_same_cycle``        Flush and invalidation of one line in one cycle, a mode change
                           kill in the cycle of both, a last beat in the cycle of a flush of
                           its thread, of the other thread, of both and of an invalidation:
                           one epoch advance, the beat sees it
``redirect_release``       Every way of a half held by stalled hits: the evict waits, the
                           redirect releases the ways and the evict follows
``flush_install``          Flush of the other thread, of the installing thread and of both
                           during a placed install: the install commits or ends as stale
``commit_request``         A request of the installing run in every cycle from the place
                           step on: misses up to the commit cycle, hits from it
``epoch_wrap``             300 invalidations and 100 flushes, epochs past 255, fills across
                           the wrap install and hit
``evict_after_hit``        A request of the candidate run swept from 3 cycles before to 6
                           cycles after the last beat of the run that evicts or replaces it:
                           a step in the cycle after the acceptance frees the run and the
                           request returns it
``space_release``          Both headers of a thread's share held by completed runs, a first
                           beat swept over the cycles around the first install end: in the
                           end cycle it drops as SPACE, from the next cycle it is taken
``find1_end_offset``       Run with a 4-byte branch at 20 returns end 24 at exits 31 and 20,  1
                           and 20, 12 and 2 at exits inside it; a 2-byte branch at 20
                           returns 22; an upper window ending at 32 and a lower one at 34
``find2_stale_ticket``     Tickets sampled at the instruction-cache read, invalidation lags   2
                           of 0 to 4 cycles, reads 1 to 7 cycles before and fill latencies
                           of 1 to 10 cycles: no request from the invalidation on returns
                           the old run; a read after an unrelated invalidation installs
``find3_cross_line``       Upper window ending at 34 and at 33 drops as ``CROSS``, at 32 it   3
                           is kept; a lower window ending at 34 is kept; the next line's
                           invalidation keeps both, the line's own removes both
``find4_halves``           One thread owning 8 ways: 3-line runs go whole into one half,      4
                           never across; after the change to both the kill leaves whole runs
``find5_timing``           96 one-line hits and misses in consecutive cycles with ready       5
                           high: ``s_req_ready`` never falls, one response per cycle, first
                           response 4 cycles after acceptance; inputs toggled inside every
                           cycle never move ``s_req_ready``; 3-line hits returned whole
``err_exit``               Exit below entry misses, counts as a request and not a hit
``err_count``              Counts 0 and 7 on first and later beats drop as ``MALFORM``
``err_decrease``           Offsets decreasing within a beat and across beats
``err_first_offset``       First micro-op offset other than the entry offset
``err_end_offset``         End offset equal to and below the last offset
``err_orphan``             Middle and last beats without an open run, counted as ``ORPHAN``,
                           no run opened
``reset_traffic``          Six resets of 1 to 6 cycles under random traffic with random
                           inputs during reset, registers read after each
``random``                 Both threads, requests biased to recently filled keys, fills on
                           misses, instructions of 2 or 4 bytes or, in 30 % of runs, of 1 to
                           7 bytes at any offset, odd entry offsets, stale tickets, crossing
                           ends, runs of more than 18 micro-ops, invalidations, flushes,
                           redirects, register reads, FILL_WAIT and CTRL.CLEAR writes,
                           backpressure
``random_bp``              As ``random`` with ``m_rsp_ready`` high 25 % of cycles and stalls
                           up to 24 cycles
``random_mode``            As ``random`` with every change of ``CTRL.ACTIVE``, 00 included
``random_small_set``       As ``random`` on one pair of sets, so installs meet held ways and
                           evictions
``random_err``             As random with one protocol error of every kind of section 2.4 in
                           8 % of fills, runs left without their last beat, so that the next
                           first beat abandons them, and requests with the exit below the
                           entry; every flag announced and raised
``random_storm``           Every kind of traffic of random_err at high rates on two sets:
                           invalidations and redirects 3 to 4 % of cycles, mode changes,
                           CLEAR and FILL_WAIT writes, response ready half of the cycles
``mode_back_to_back``      Bursts of 2 to 6 CTRL writes in back-to-back APB transfers under
                           random traffic, every ACTIVE change, CTRL.EN cleared now and
                           then, CTRL.CLEAR among them
``partition``              Partition check with thread 0 fixed (section 3.3)
``partition_t1``           The same check with thread 1 fixed and thread 0 varied
=========================  =================================================================  =======

3.3 Partition check
-------------------

With both threads active, the fixed thread (thread 0 in ``partition``,
thread 1 in ``partition_t1``) runs one fixed program three times from reset,
while the other thread runs a different random stream each time: requests
at three rates, fills on misses, stale tickets, flushes and redirects of the
other thread only, with random backpressure. The responses of the fixed
thread (hit, last, count, micro-ops, offsets and end offset) must be
identical in all three passes. They are also checked against the model in
every pass.

The program is built so that the check holds by the specification. The
fixed thread fills in phases, 120 cycles apart, waits 400 cycles, and only
then requests windows, mostly those of the phase just filled. No
invalidation, mode change, or flush or redirect of the fixed thread is made,
so its epoch stays 0 and every ticket is current. Its ways, its half of the
fill buffer and its nodes of the pseudo-LRU trees are its own, so the
content of each of its responses depends on its own program only, while the
cycles at which its requests are accepted move with the other thread. The
only shared resources that remain are the install queue and the lookup
pipeline, which change timing alone, and the spacing leaves every install of
the fixed thread complete before its next request of that window. The test
checks that no run of the fixed thread is dropped, which would show that the
spacing was too short.

3.4 Model self-test
-------------------

``dv/uc/model/test_uc_model.c`` runs twelve hand-worked cases on the model
alone: reset values, a 2-line run at three exits, the end after a branch at
offset 20, the cycles of ``HIT`` and ``CTRL.CLEAR``, a pseudo-LRU eviction
worked through the tree (way 2 where a true LRU would take way 1), a replace
of a held run, a step in the cycle after the acceptance of a hit (neither
its hold nor its touch seen), invalidations during a hit, during an install
and at its commit, every drop cause, the fill buffer shares, a redirect, and
a change to both threads active. Each case also checks how many design
errors the model flags, and three of them feed it a wrong step or end on
purpose.

4 Running
=========

The targets are listed below. Each writes one PASS, KNOWN or FAIL line per
test and seed to its results file, and a run listed in
``dv/uc/known_failures.txt`` is reported as KNOWN with its reason.

=============================================  =========================================
Target                                         Content
=============================================  =========================================
``make -f dv/uc/tb/tb.mk test``                Model self-test and every test of section
                                               3.2 at 32 sets, ``build/uc_tb/results.txt``
``make -f dv/uc/tb/tb.mk test-small``          Model self-test and every test at 2 sets,
                                               ``build/uc_tb/small/results.txt``
``make -f dv/uc/tb/tb.mk test-alt``            Model self-test and the random tests at 8
                                               sets, 12 fill lines, 6 run headers and 6
                                               response entries,
                                               ``build/uc_tb/alt/results.txt``
``make -f dv/uc/model/model.mk test``          Model self-test alone,
                                               ``build/uc_model/results.txt``
=============================================  =========================================

A run binary takes ``+trace`` to print every request, response, redirect,
install step, invalidation, flush and APB access with the model's
expectation.

5 Results
=========

The last runs of ``make -f dv/uc/tb/tb.mk test`` and ``test-small`` on the
RTL of this tree gave the results below. Every run passed.
``dv/uc/known_failures.txt`` lists no failing run, only one weakness without
a failing test (section 6).

=======================  ===============  =========  =========
Test                     Seeds            32 sets    2 sets
=======================  ===============  =========  =========
``uc_model_selftest``    -                PASS       PASS
``smoke``                1                PASS       PASS
``regs``                 1                PASS       PASS
``inv_multiline_hit``    1                PASS       PASS
``inv_during_install``   1                PASS       PASS
``inv_commit_cycle``     1                PASS       PASS
``replace_held``         1                PASS       PASS
``both_threads_set``     1                PASS       PASS
``mode_change_install``  1                PASS       PASS
``rsp_full_3line``       1                PASS       PASS
``redirect_stages``      1                PASS       PASS
``run_18_19``            1                PASS       PASS
``drop_causes``          1                PASS       PASS
``fill_wait_bound``      1                PASS       PASS
``enable_off``           1                PASS       PASS
``kill_same_cycle``      1                PASS       PASS
``redirect_release``     1                PASS       PASS
``flush_install``        1                PASS       PASS
``commit_request``       1                PASS       PASS
``epoch_wrap``           1                PASS       PASS
``evict_after_hit``      1                PASS       PASS
``space_release``        1                PASS       PASS
``inv_sixteen``          1                PASS       PASS
``find1_end_offset``     1                PASS       PASS
``find2_stale_ticket``   1                PASS       PASS
``find3_cross_line``     1                PASS       PASS
``find4_halves``         1                PASS       PASS
``find5_timing``         1                PASS       PASS
``err_exit``             1                PASS       PASS
``err_count``            1                PASS       PASS
``err_decrease``         1                PASS       PASS
``err_first_offset``     1                PASS       PASS
``err_end_offset``       1                PASS       PASS
``err_orphan``           1                PASS       PASS
``reset_traffic``        1,2              PASS       PASS
``random``               1,2,3,4,5,6,7,8  PASS       PASS
``random_bp``            1,2,3            PASS       PASS
``random_mode``          1,2,3            PASS       PASS
``random_small_set``     1,2,3            PASS       PASS
``random_err``           1,2              PASS       PASS
``random_storm``         1,2              PASS       PASS
``mode_back_to_back``    1,2              PASS       PASS
``partition``            1,2              PASS       PASS
``partition_t1``         1                PASS       PASS
=======================  ===============  =========  =========

The run of ``make -f dv/uc/tb/tb.mk test-alt`` passed all of its 10 tests
(``reset_traffic``, ``random`` on seeds 1 and 2, ``random_bp``,
``random_mode``, ``random_small_set``, ``random_err``, ``random_storm``,
``partition`` and ``partition_t1``, seed 1 unless stated) and the model
self-test.

The figures below were measured by ``make -f dv/uc/tb/tb.mk test``
(``build/uc_tb/figures.txt``).

==========================================  ==================================
Figure                                      Value
==========================================  ==================================
First response after acceptance             4 cycles (``find5_timing``)
One-line hits and misses, one per cycle     96 accepted and answered without a
                                            gap, ``s_req_ready`` never low
Three-line hits back to back                24 lines without a gap
==========================================  ==================================

6 Limits
========

The limits of the testbench that are known are listed below.

* The observation nets give the cycle of each install step but not of each
  RAM write, so the RAM port arbitration of section 8.2 is checked only
  through the bound on the install end. A lookup read that waits for an
  install write is seen only as response timing, which has no upper bound
  in the specification.
* ``s_req_ready`` is checked low in and after reset, high through a stream
  of one-line hits and misses, and independent of the inputs inside a
  cycle. Its exact value in other cycles is the design's choice and is not
  checked.
* ``STATUS.BUSY`` and the open bits are compared at quiet points only, as
  the specification defines them, and quiet points occur only at the end of
  tests and between directed steps.
* The protocol errors of the random tests are drawn from five kinds of
  broken beats and one kind of request. Beats of one run are never
  reordered or duplicated.
* At 2 sets the directed tests fold their set numbers into the two sets, so
  more of their windows share a set and some scenarios differ from the
  32-set runs. Their scenario checks still hold.
* An evict step waits while its candidate run is held, so a run that is hit
  in every cycle can hold up the install queue in a half with no other
  candidate. No test bounds that wait, because the specification gives no
  bound.
* The response latency has no upper bound in the specification. It is
  measured in ``find5_timing`` only, and elsewhere bounded only by the drain
  limit of 4,000 cycles.
* The model and the tests follow one reading of the specification. A
  misreading shared with the design would not show. The readings of
  section 2.3 are the points where the text left a choice.
* The scenario checks of the directed tests (for example that a replace
  met a held run) count events of the model, which agrees with the design
  on every step, not events of the design itself.
* Coverage of the RTL is not measured by these targets.
