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
``dv/uc/macro/*.v``              Simulation models of the RAM macros for the macro build
                                 (section 2.5)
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
Step cycles: the first step in the cycle in   Model, in every cycle with a run at the head
which the run reaches the head (after its
last beat, or after the end ahead of it), a
step in every later cycle up to the place
step, and no step only while the evict step
has no candidate
Install end: commit exactly when placed and   Model, in every cycle with a run at the head
the ticket equals the epoch after the
advances of the cycle; a current run ends
in the write window of section 2.3; a stale
run ends in the cycle of the first advance
after its last beat when that cycle follows
its last write, otherwise in the cycle after
the advance or, when it reaches the head
later, in that cycle; no step in the cycle
of the end
Every run installed or dropped, every         Drain at the end of each test
response delivered, within 4,000 cycles
============================================  ==============================================

2.3 Model readings
------------------

Where the specification leaves a choice, the model takes the readings below.

======================================  ======================================================
Point                                   Reading
======================================  ======================================================
Lookup reads of the RAM port            A read may use the port in a cycle while a hit
(section 8.2)                           accepted in an earlier cycle has a response not yet
                                        handed over, which includes the cycle of a redirect
                                        that squashes it
Write window (sections 8.2 and 8.6)     The end of a current run lies from ``p + n + 1``
                                        after its place step in cycle ``p`` up to the cycle
                                        after its last write in the slowest order, in which a
                                        line waits in every cycle in which a read may use the
                                        port until it has waited ``FILL_WAIT`` cycles, with the
                                        largest ``FILL_WAIT`` in effect during the install.
                                        With no such read the end is exactly ``p + n + 1``
Fill buffer share after a mode change   A thread takes a header or line only when its share
(section 7.2)                           and the whole buffer both have room
======================================  ======================================================

The stale end in the cycle of the advance needs the last write in the
cycle before, so where the write window leaves that open the model accepts
either cycle that it allows.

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

2.5 Macro build
---------------

The macro build puts the RAM wrapper on the ASAP7 macros that synthesis
uses (``KX_UC_RAM_MACRO``), with simulation models of those macros from
``dv/uc/macro`` in place of the platform's empty black boxes. Two
``fakeram7_256x256`` hold the 417-bit word at 32 sets and two
``fakeram7_64x256`` at 8 sets. The models are written from the macros'
Liberty and LEF files of the platform and the port list of the wrapper's
instances, and they share the core ``kx_uc_macro_ram``.

The facts taken from those files are listed below.

=====================  ===========================================================
Item                   Reading
=====================  ===========================================================
Ports                  ``clk``, ``ce_in``, ``we_in``, ``addr_in`` (8 or 6 bits),
                       ``wd_in`` and ``rd_out`` (256 bits), one port, no write mask
Read                   ``rd_out`` is timed from the rising edge of ``clk`` only
                       (0.218 ns), so the word read at an edge with ``ce_in`` high
                       and ``we_in`` low appears after that edge and is taken at
                       the next one
Write                  The whole word at ``addr_in`` at an edge with ``ce_in`` and
                       ``we_in`` high
Inputs                 Setup and hold of 0.050 ns on every input, minimum period
                       0.157 ns
Other cycles           No value of ``rd_out`` is given after a write or an edge with
                       ``ce_in`` low, so the model makes it unknown there
Contents               Not cleared, unknown from power-up
=====================  ===========================================================

Under Verilator's two-state simulation an unknown value is a random one
(``--x-assign unique``), so a design that used the read data later than the
cycle after its read, or read a word it had not written, would return
wrong micro-ops. The 32-set macro build runs against the same model and
scoreboard as the flop build and reports each run with the suffix
``_macro256``. ``make test-uc`` runs a named subset of the test list of
section 3.2 on it, and ``make -f dv/uc/tb/tb.mk test-macro`` runs the whole
list. The subset holds every directed test, every reset test and seed and
seed 1 of ``random``, ``random_bp``, ``random_small_set`` and
``random_storm``, 52 of the 72 runs. It leaves out seeds 2 to 8 of
``random``, seeds 2 and 3 of ``random_bp`` and ``random_small_set``, seed 2
of ``random_storm``, every seed of ``random_mode`` and ``random_err``, and
``partition`` and ``partition_t1``. Those runs add seeds of random traffic
whose install, hit, kill and reset cases the directed tests already make
on the macro build, and the partition check tests the ownership of ways
and fill buffer, which the macro build does not change. They took 73 of
the 99 CPU seconds of the macro runs in ``make test-uc`` (section 9.1).

The cases of the macro subset and the runs that make them are listed below.

=======================================================  ============================================
Case                                                     Runs of the subset
=======================================================  ============================================
Install, place step, 1 to 3 lines, queue empty           ``install_rate``, ``smoke``
Install, queued runs back to back                        ``install_rate``
Install, replace step of a run present, held or not      ``replace_held``
Install, evict step of the pseudo-LRU run                ``plru_three_line``, ``both_threads_set``
Install, evict step past a held pseudo-LRU run           ``evict_hot_run``
Install, evict wait while every run is held              ``redirect_release``
Install, step in the cycle after a hit of the freed run  ``evict_after_hit``
Install, one thread owning 8 ways                        ``find4_halves``
Install, writes waiting for the port, ``FILL_WAIT``      ``fill_wait_bound``
Install, commit with a request in every cycle            ``commit_request``
Install, fill buffer full while the installs wait        ``toggle_fill_full``
Install, stale by invalidation in the queue or placed    ``inv_during_install``
Install, stale by invalidation at the commit             ``inv_commit_cycle``
Install, stale by flush or mode change                   ``flush_install``, ``mode_change_install``
Install, stale by an old ticket                          ``drop_causes``, ``find2_stale_ticket``
Install, stale by an epoch wrap in the queue             ``epoch_wrap_queued``
Installs and hits across epochs past 255                 ``epoch_wrap``
Hit, one-line hits and misses in every cycle             ``find5_timing``
Hit, 3-line hits back to back                            ``find5_timing``
Hit, parts trimmed at the exit, end offsets              ``find1_end_offset``, ``run_18_19``
Hit, response queue full, backpressure                   ``rsp_full_3line``, ``random_bp`` seed 1
Hit of a run that a replace or evict frees               ``replace_held``, ``evict_after_hit``
Hit squashed by a redirect in every stage                ``redirect_stages``
Hit of a run invalidated after acceptance                ``inv_multiline_hit``
Hit with ``CTRL.EN`` clear, hit of an inactive thread    ``enable_off``
Hit, held ways in one pair of sets                       ``random_small_set`` seed 1
Kill, invalidation of both windows of a line             ``find3_cross_line``, ``inv_multiline_hit``,
                                                         ``inv_sixteen``
Kill, flush of one thread and of both                    ``flush_install``, ``kill_same_cycle``
Kill, mode change to both threads active                 ``find4_halves``, ``mode_change_install``,
                                                         ``mode_back_to_back`` seeds 1 and 2
Kill, kills and a last beat in one cycle                 ``kill_same_cycle``
Kill, kills and redirects at high rates                  ``random_storm`` seed 1
Reset under traffic                                      ``reset_traffic`` seeds 1 and 2
Reset, outputs with pending responses and installs       ``reset_outputs`` seeds 1 to 3
Reset, inputs of the last reset cycle ignored            ``reset_ignore`` seeds 1 and 2
Mixed traffic of every kind                              ``random`` seed 1
=======================================================  ============================================

The 8-set macro build runs the test list of the 8-set size (section 4)
outside continuous integration. The 2-set size has no macro.

3 Tests
=======

3.1 Design review findings
--------------------------

The findings of the Kalix-UC design review that tests cover are listed
below by their number in the plan review table (1 to 5) and as R1 to R3
for the first three findings of the specification and RTL review.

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
R1       A hit of a 3-line run must not leave its own way as the pseudo-LRU
         way of its half (review section 2)
R2       A run held by a stream of hits must not stall every install of its
         half when another run of the half is free to evict
R3       A run that waits in the install queue across an epoch wrap of its
         thread must not install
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
``reset_outputs``          The power-on reset and 16 resets of 1 to 16 cycles under random
                           traffic that meet pending responses, queued installs, open runs
                           and advanced epochs, with every input random in reset:
                           ``s_req_ready`` low in every reset cycle, ``m_rsp_valid`` low and
                           ``m_epoch`` zero from the first edge in reset through the first
                           cycle after it, ``s_apb_pready`` high, no response of a request
                           accepted before the reset, then traffic against the model
``reset_ignore``           Six resets of 1 to 12 cycles whose last cycle carries a ``CTRL``
                           write, a flush, an invalidation, a request and a complete run:
                           afterwards epochs 0 and no response for 8 cycles, every register
                           at its reset value, keys filled before or during reset missing,
                           then fills and hits of both threads and traffic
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
``plru_three_line``        A hit of a 3-line run in ways 0 to 2 leaves the one-line run of      R1
                           way 3 as the victim of the next evict step
``evict_hot_run``          An install in a half whose pseudo-LRU run is held by a stream of     R2
                           hits evicts a run without held lines and finishes within 200
                           cycles, every one of the 600 hits returns the held run, and the
                           other thread drops no fill for space
``epoch_wrap_queued``      A run of thread 1 waits in the install queue while its thread is     R3
                           flushed 256 times, so its epoch wraps to the ticket: it is never
                           installed
``mut_drop_first``         A first beat that ends a drop is handled as a first beat
                           (section 9.3)
``install_rate``           With the RAM port free, runs of 1 to 3 lines with the queue
                           empty miss at ``b + n + 1`` after their last beat and hit at
                           ``b + n + 2``; four queued runs of both threads end
                           ``n + 2`` cycles after the end ahead of each
``workload``               Replay of the kernel streams (section 7), run by
                           ``make test-uc-workload``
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

``dv/uc/model/test_uc_model.c`` runs fourteen hand-worked cases on the model
alone: reset values, a 2-line run at three exits, the end after a branch at
offset 20, the cycles of ``HIT`` and ``CTRL.CLEAR``, a pseudo-LRU eviction
worked through the tree (way 2 where a true LRU would take way 1), a replace
of a held run, a step in the cycle after the acceptance of a hit (neither
its hold nor its touch seen), invalidations during a hit, during an install
and at its commit, every drop cause, the fill buffer shares, a redirect, a
change to both threads active, the install timing of interface section 8.6
(back-to-back installs, the commit cycle as the first cycle of a hit, the
write window with a hit waiting for its handshake) and the stale ends of a
queued run, of a run flushed in the cycle of its place step and of one that
ends a cycle late. Every install in them steps in the cycle that section 8.6
gives. Each case also checks how many design errors the model flags, and
five of them feed it a wrong step or end, or one in the wrong cycle, on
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
                                               3.2 at 32 sets, and the subset of section
                                               2.5 on the 32-set macro build,
                                               ``build/uc_tb/results.txt``
``make -f dv/uc/tb/tb.mk test-macro``          Model self-test and every test on the
                                               32-set macro build alone,
                                               ``build/uc_tb_macro/results.txt``
``make -f dv/uc/tb/tb.mk test-macro64``        Model self-test and the tests of
                                               ``test-alt`` on the 8-set macro build,
                                               ``build/uc_tb/alt_macro/results.txt``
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

The last runs on the RTL of this tree gave the results below: ``make
test-uc``, which runs ``make -f dv/uc/tb/tb.mk test`` on the coverage build
and the subset of section 2.5 on the 32-set macro build, ``make -f
dv/uc/tb/tb.mk test-macro``, which runs every test on the macro build
(column Macros), and ``make -f dv/uc/tb/tb.mk test-small``.
Every run passed. ``dv/uc/known_failures.txt`` lists no failing run, only
weaknesses without a failing test (section 6).

=======================  ===============  =========  =========  =========
Test                     Seeds            32 sets    2 sets     Macros
=======================  ===============  =========  =========  =========
``uc_model_selftest``    -                PASS       PASS       PASS
``smoke``                1                PASS       PASS       PASS
``regs``                 1                PASS       PASS       PASS
``inv_multiline_hit``    1                PASS       PASS       PASS
``inv_during_install``   1                PASS       PASS       PASS
``inv_commit_cycle``     1                PASS       PASS       PASS
``replace_held``         1                PASS       PASS       PASS
``both_threads_set``     1                PASS       PASS       PASS
``mode_change_install``  1                PASS       PASS       PASS
``rsp_full_3line``       1                PASS       PASS       PASS
``redirect_stages``      1                PASS       PASS       PASS
``run_18_19``            1                PASS       PASS       PASS
``drop_causes``          1                PASS       PASS       PASS
``fill_wait_bound``      1                PASS       PASS       PASS
``enable_off``           1                PASS       PASS       PASS
``kill_same_cycle``      1                PASS       PASS       PASS
``redirect_release``     1                PASS       PASS       PASS
``flush_install``        1                PASS       PASS       PASS
``commit_request``       1                PASS       PASS       PASS
``epoch_wrap``           1                PASS       PASS       PASS
``evict_after_hit``      1                PASS       PASS       PASS
``space_release``        1                PASS       PASS       PASS
``inv_sixteen``          1                PASS       PASS       PASS
``find1_end_offset``     1                PASS       PASS       PASS
``find2_stale_ticket``   1                PASS       PASS       PASS
``find3_cross_line``     1                PASS       PASS       PASS
``find4_halves``         1                PASS       PASS       PASS
``find5_timing``         1                PASS       PASS       PASS
``err_exit``             1                PASS       PASS       PASS
``err_count``            1                PASS       PASS       PASS
``err_decrease``         1                PASS       PASS       PASS
``err_first_offset``     1                PASS       PASS       PASS
``err_end_offset``       1                PASS       PASS       PASS
``err_orphan``           1                PASS       PASS       PASS
``reset_traffic``        1,2              PASS       PASS       PASS
``reset_outputs``        1,2,3            PASS       PASS       PASS
``reset_ignore``         1,2              PASS       PASS       PASS
``random``               1,2,3,4,5,6,7,8  PASS       PASS       PASS
``random_bp``            1,2,3            PASS       PASS       PASS
``random_mode``          1,2,3            PASS       PASS       PASS
``random_small_set``     1,2,3            PASS       PASS       PASS
``random_err``           1,2              PASS       PASS       PASS
``random_storm``         1,2              PASS       PASS       PASS
``mode_back_to_back``    1,2              PASS       PASS       PASS
``partition``            1,2              PASS       PASS       PASS
``partition_t1``         1                PASS       PASS       PASS
``install_rate``         1                PASS       PASS       PASS
=======================  ===============  =========  =========  =========

The runs of ``make -f dv/uc/tb/tb.mk test-alt`` and ``test-macro64`` passed
all of their 12 tests (``reset_traffic``, ``reset_outputs``,
``reset_ignore``, ``random`` on seeds 1 and 2, ``random_bp``,
``random_mode``, ``random_small_set``, ``random_err``, ``random_storm``,
``partition`` and ``partition_t1``, seed 1 unless stated) and the model
self-test, at 8 sets with the flop RAM and with two ``fakeram7_64x256``
models.

The figures below were measured by ``make -f dv/uc/tb/tb.mk test``
(``build/uc_tb/figures.txt``).

==========================================  ==================================
Figure                                      Value
==========================================  ==================================
First response after acceptance             4 cycles (``find5_timing``)
One-line hits and misses, one per cycle     96 accepted and answered without a
                                            gap, ``s_req_ready`` never low
Three-line hits back to back                24 lines without a gap
Last beat of an ``n``-line run to its       ``n + 2`` cycles for 1, 2 and 3
first hit, queue empty and port free        lines (``install_rate``)
One install end to the next, queued runs    ``n + 2`` cycles for each of three
                                            runs (``install_rate``)
==========================================  ==================================

6 Limits
========

The limits of the testbench that are known are listed below.

* The observation nets give the cycle of each install step and end but not
  of each RAM write, and lookup reads of the RAM port are not seen at the
  ports, so the port arbitration of interface section 8.2 is checked only
  through the write window of section 2.3. The window is exact while no hit
  waits for its handshake and widens with such hits, up to
  ``n * (FILL_WAIT + 1) + 1`` cycles after the place step. A lookup read
  that waits for an install write is seen only as response timing, which
  has no upper bound in the specification.
* The macro models follow the timing arcs of the Liberty files in a
  zero-delay simulation, so the setup and hold times of the macro inputs
  are not checked, and an unknown read value is one random value per run
  under Verilator. The 8-set macro build runs outside continuous
  integration, and continuous integration runs the subset of section 2.5
  on the 32-set macro build.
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

7 Workloads
===========

7.1 Flow
--------

The workloads run real instruction streams through the cache. Each kernel is
built with ``riscv64-unknown-elf-gcc`` (``-O2 -march=rv64gc -mabi=lp64d
-mcmodel=medany -nostdlib -ffreestanding``) against the start code and linker
script of ``dv/uc/workload`` and run on Spike with ``--isa=rv64gc
--log-commits``. Spike's exit code is the kernel's own self-check, so a kernel
that computes a wrong result stops the flow. The stream generator
``kx_uc_stream.py`` turns the commit log into fetch blocks, decodes every
instruction into micro-ops and writes a block stream. The test ``workload`` of
the top-level testbench replays one stream per thread through ``kx_uc_top``,
with both threads active, and the scoreboard compares every response, epoch,
install step and register read with the reference model.

7.2 Kernels
-----------

The kernels are listed below. The loop kernels belong to Kalix-LP and are
used from ``dv/tests/cases`` as they are.

===============  ================  ===================================================
Kernel           Source            Content
===============  ================  ===================================================
``loop_limit``   Kalix-LP          Loops of 16,383 and 16,384 iterations
``loop_long``    Kalix-LP          A two-instruction loop of 16,000 iterations
``loop_break``   Kalix-LP          Loops left early through a break or a return, C
``loop_trips``   Kalix-LP          Counted loops with trip counts from 3 to 1,000
``loop_nest``    Kalix-LP          Nested loops of a filter, a matrix product and a
                                   solve, C
``smc_rewrite``  Kalix-UC          A loop that rewrites two of its instructions and
                                   runs them again after ``fence.i``
===============  ================  ===================================================

``smc_rewrite`` (``dv/uc/tests/cases``) runs 150 passes over two sites.
Each pass runs each site 16 times in a short loop, then stores the next of
three encodings over each site and executes ``fence.i``.

The first site is rewritten by an ``sw`` with ``addi s1, s1, 1``, ``mul s2,
s2, s7`` and ``amoadd.w zero, s7, (s3)``, which the decoder model turns into
1, 2 and 3 micro-ops. It is the sixth micro-op of its block, so the two- and
three-micro-op encodings are split across two lines.

The second site is a 4-byte instruction at byte 30 of a lower window, so
its run in the lower window ends at offset 34. Its encodings ``addi s8, s8,
1``, ``2`` and ``4`` differ in their upper half only, and one ``sh`` to byte
32 rewrites it. That store lands in the upper window of the line, so the
invalidation must remove the run of the lower window.

At the end the kernel checks the count, the power, the memory sum and the
increments that the encodings leave, and exits with 1 when any of them is
wrong.

7.3 Fetch blocks
----------------

The generator reads every commit line. A line that does not parse fails the
flow. The trace ends at the first instruction that is its own successor, the
exit jump of the start code. A fetch block is a run of sequentially executed
instructions that start in one 32-byte window. It ends at a taken branch or
jump, at the end of the window, after ``fence.i``, and after a store to code.
The window address, the entry offset (first instruction) and the exit offset
of the request come from the block. The exit offset is 31 when execution goes
on sequentially into the next window and the offset of the block's last
instruction otherwise.

A store writes the bytes that Spike logs with it. A store that writes a byte
of a 64-byte line holding any executed instruction becomes an invalidation of
that line, placed after the block of the store. Addresses map one to one to
physical addresses for thread 0. Thread 1 runs from its own image 4 GiB
higher, so the two threads never share a line and use the same sets when they
run the same kernel. The generator checks that the bytes executed at a
rewritten address are the bytes last stored there, so the new encoding is
known. Otherwise no stream is written.

7.4 Decoder model
-----------------

The decoder model gives each instruction 1 to 3 micro-ops, as listed below.
Compressed instructions count as their expanded form.

=======================================================  =========
Instruction                                              Micro-ops
=======================================================  =========
AMO, LR and SC                                           3
Divide and remainder (M extension)                       3
Multiply (M extension)                                   2
Integer and floating-point stores                        2
Fused multiply-add                                       2
``jal`` and ``jalr`` that write a register               2
``fence.i``                                              2
Every other instruction                                  1
=======================================================  =========

Micro-op ``i`` of an instruction with encoding ``e`` (a 16-bit encoding
zero-extended) and ``n`` micro-ops has the payload ``e << 32 | n << 8 | i``.
Every micro-op carries the byte offset of its instruction in the window.

7.5 Lookups and fills
---------------------

Each block is one request, with the window address, entry and exit offsets
of the block. The threads take the request port in turn, and each keeps up to
8 requests outstanding. The response port is always ready, except in the
run marked ``bp``, where it is ready in 70% of the cycles and never low for
more than 6 cycles in a row.

The first beat of a miss's fill is sent 3 cycles after the miss response at
the earliest (a decode delay of 2 cycles), one beat per cycle, and the
thread requests nothing until the fill's last beat is sent. The run holds the
micro-ops of the block's instructions from the entry offset, six a line, and
its end offset is the end of its last instruction. A run of more than 18
micro-ops is sent whole, so the cache drops it as ``LENGTH`` at its fourth
line. In an upper window an instruction that ends past byte 32 would cross the
line, so the run stops before it and that instruction is never filled. A
block that starts with such an instruction sends no fill. The ticket of a fill
is the thread's epoch on ``m_epoch`` in the cycle in which the block's
request was accepted, which is when the front end reads the window's bytes.

A hit whose end offset is at most the exit offset and below the block's fill
end returns only the start of the block, and the block is decoded and filled
again in full, which replaces the shorter run. A window and entry offset that
was filled less than 16 cycles earlier is not filled again, as a front end
that tracks its fills in flight would do.

7.6 Invalidation order
----------------------

The instruction cache is modelled by the request: a request reads the
window's bytes in its acceptance cycle. An invalidation of thread ``t`` is
driven 2 cycles after the acceptance of the last earlier request of ``t``,
and ``t`` requests again from the cycle after it, as after ``fence.i``. The cache
therefore sees the invalidation in the same cycle as the instruction cache or
later (Kalix-UC Interface Specification, section 9.4), every fill of bytes read
before it carries an old ticket, and every request after it reads the new
bytes. Requests of the other thread go on meanwhile.

7.7 Checks
----------

The checks of a run are listed below. A failed check fails the run.

========================================  ==================================================
Check                                     Rule
========================================  ==================================================
Reference model                           The scoreboard compares every response, epoch,
                                          install step and register read with the model
Executed micro-ops                        Every micro-op of every hit, payload and offset,
                                          is the next micro-op of the block as the kernel
                                          executed it
Whole hit                                 A hit whose end offset is past the exit delivers
                                          every micro-op of the block
Partial hit                               The end offset of a hit that ends at or before
                                          the exit is the offset of the block's first
                                          instruction not delivered
Rewritten instruction                     Every micro-op of a hit at a rewritten address,
                                          after its first rewrite, is counted. At least
                                          one such response must be seen, and one for an
                                          instruction that ends past its window where the
                                          stream has one, or the check did not run
Progress                                  Every thread has at least one hit
Run                                       A PASS line, exit code 0, no simulator error, no
                                          ``KX_UC_PROTOCOL`` warning, no time-out and no
                                          watchdog stop
========================================  ==================================================

The executed micro-op check does not use the model. It compares the design's
responses with the encodings that Spike ran, so a stale micro-op after a
rewrite fails it even where the model would return the same stale micro-op.
The rewritten instruction always returns its new micro-ops when this check
passes with a nonzero count.

7.8 Runs
--------

The runs are listed below as thread 0 and thread 1 kernels, all on seed 1.

==================================  ===============  ===============
Run                                 Thread 0         Thread 1
==================================  ===============  ===============
``smc_rewrite__loop_nest``          ``smc_rewrite``  ``loop_nest``
``loop_nest__smc_rewrite``          ``loop_nest``    ``smc_rewrite``
``smc_rewrite__smc_rewrite``        ``smc_rewrite``  ``smc_rewrite``
``loop_break__loop_trips``          ``loop_break``   ``loop_trips``
``loop_long__loop_limit``           ``loop_long``    ``loop_limit``
``loop_nest__loop_nest``            ``loop_nest``    ``loop_nest``
``smc_rewrite__loop_break__bp``     ``smc_rewrite``  ``loop_break``
==================================  ===============  ===============

``make test-uc-workload`` runs the short form, the first 20,000 blocks of each
kernel (``UCW_BLOCKS``), and is part of ``make test``. ``make
test-uc-workload-full`` replays every block. Results are PASS and FAIL lines
in ``build/uc_workload/results.txt`` and figures in
``build/uc_workload/figures.txt``.

7.9 Figures
-----------

Each run prints the figures below for each thread. The requirements set no
target for them, so they are reported and not judged.

=====================  =======================================================
Figure                 Meaning
=====================  =======================================================
``hit_rate``           Requests that hit over requests
``uop_hit_rate``       Micro-ops delivered by hits over micro-ops of all
                       blocks
``uops_per_cycle``     Micro-ops delivered by hits over the cycles from the
                       first request to the thread's last response
``fills``              Runs sent on a miss, ``refills`` on a partial hit
``installs``           ``INSTALL[t]``, and ``drop_<cause>`` ``DROP[t][k]``
``rewritten_uops``     Micro-ops of rewritten instructions checked after a
                       rewrite, ``rewritten_responses`` their responses and
                       ``rewritten_uops_past_window`` those of the second site
=====================  =======================================================

7.10 Limits
-----------

The workloads make no redirect, flush or mode change and fetch no wrong
path, and only one run lowers ``m_rsp_ready``. The line-crossing rule of the
generator keeps ``CROSS`` drops out of these runs, so that cause is covered by
the directed tests only. The partition check is the top-level test
``partition`` and is not repeated here. The fetch model, its 2-cycle decode
delay and its 16-cycle fill guard are choices of this plan, not of the
specification, and the figures depend on them.

8 Formal proofs
===============

8.1 Harness
-----------

SymbiYosys proves the properties below on ``kx_uc_top`` at 2 sets, with a
fill buffer of 6 lines and 2 run headers and a response queue of 4 entries.
Six lines leave each thread three lines in both-active mode, so 3-line runs
are installed in both modes. The harness ``kx_uc_fv_top`` drives every input
freely after one reset cycle. Its APB master makes legal transfers to any
address. Its one assumption is the ticket rule of interface section 9.4,
which it follows at the port from a first beat to a last beat. The
advances since the sample are the distance from ``m_epoch`` at the first
beat plus every advance after it, and they must not exceed 255 at the last
beat. The protocol errors of interface section 12 are left free, because
their outcome is defined.

The properties are written once in ``kx_uc_fv_props``, which is bound into
``kx_uc_top``. It keeps its own model of ``CTRL.ACTIVE``, of the mode and of
both epochs, taken from the ports by interface sections 9.2 to 9.4, and a
shadow of the requests in flight. A shadow entry is made at acceptance and
removed by the last handshake or by a redirect of its thread. The compare of
the cycle after acceptance records the hit, the needed parts and their ways.
Under ``FORMAL`` the properties are immediate assertions over registered
history. Otherwise they are concurrent assertions, and the bench runs them.

8.2 Properties
--------------

The proved properties are listed below.

=================  =====================================================  ==============
Property           Statement                                              Task
=================  =====================================================  ==============
``p_partition``    While both threads are active in this cycle and the    ``partition``
                   one before, every valid line of thread 0 is in ways
                   0 to 3 and every one of thread 1 in ways 4 to 7
``p_unique``       No two valid ways of a set hold the same thread, tag,  ``unique``
                   entry offset and part
``p_whole``        Every valid line of part ``k > 0`` has a line of its   ``whole``
                   key with part ``k - 1`` that is not last, and every
                   line that is not last has one with part ``k + 1``
``p_run_half``     All lines of one key lie in one half of their set      ``whole``
``p_inv_gone``     In the cycle after an invalidation of line ``L`` no    ``inv``
                   valid line of the two sets of ``L`` has the tag of
                   ``L``
``p_epoch``        ``m_epoch`` equals the epochs of the port model        ``stale``
``p_stale``        An install commit takes place only when the run's      ``stale``
                   ticket equals its thread's epoch after the advances
                   of that cycle
``p_fresh``        An install commit takes place only when its thread's   ``fresh``
                   epoch has not advanced since the cycle of the run's
                   last beat, also across a wrap of the 8-bit epoch
``p_rsp_head``     A valid response belongs to the oldest request in      ``rsp``
                   flight, by thread and FTQ pointer
``p_rsp_parts``    A response has the hit of its compare, and it is last  ``rsp``
                   exactly at the request's last needed part
``p_rsp_drain``    No request is in flight when the lookup pipeline and   ``rsp``
                   the response queue are empty
``p_rsp_room``     The shadow never overflows (12 entries)                ``rsp``
``p_rsp_stable``   A response that is not taken and not squashed stays    ``rsp``
                   with the same thread, FTQ pointer, hit and last flag
``p_held``         No RAM write goes to a way of a needed part whose      ``held``
                   response has not completed, from the compare of its
                   request to the handshake or the squash
=================  =====================================================  ==============

Together ``p_rsp_head``, ``p_rsp_parts`` and ``p_rsp_drain`` state that the
response queue loses, duplicates and reorders nothing. ``p_whole`` with
``p_unique`` makes every run contiguous from part 0 with one last line.

8.3 Results
-----------

Every property is proved for all depths by k-induction (smtbmc with
Bitwuzla, induction depth 2). The strengthening invariants are asserted and
proved in the tasks that use them. They tie the register, mode and epoch
state to the port model, the install queue to valid and distinct fill
headers, an install from its place step to distinct free target ways with
no line of its key in its set, an install end to a ticket at most one
advance old, and the lookup slots, L3 and response entries to the request
shadow in order, part by part and way by way.

Two reach tasks run beside the proofs, so that no proof passes because the
harness excludes the traffic it is about. ``reach_port`` keeps every input
free and reaches a squash of a request in flight, an invalidation that kills
a valid line and a RAM write into a set in which a request holds ways.
``reach_run`` keeps one window and no kill or redirect, and reaches a 3-line
install in both-active mode, a mode change that kills a line of a single
owner and the third response of one request.

The make target ``formal`` runs the tasks, each under a time-out of 2,100 s,
and an undecided, failed or timed-out task fails it. The time-out is more
than twice the longest wall time of a task in the ``make -j2 formal-uc`` run
of section 8.3 (``held``, 953 s), so a run at half that speed still passes. Beside them it builds
the top-level bench at 2 sets with ``kx_uc_fv_props`` bound into
``kx_uc_top`` and runs the concurrent assertions in 22 of its tests. The
results are listed below.

==========================  ==================================================
Item                        Result (``make formal-uc``)
==========================  ==================================================
Proofs and reach tasks      10 of 10 passed, 435 s wall time, 4 tasks at a
                            time, longest task ``whole`` at 279 s
Bench with the assertions   22 of 22 tests passed, 84 s wall time with the
                            bench build
Whole target                519 s wall time
==========================  ==================================================

The run was made on a shared machine with a load average of about 20 on 8
cores. An earlier run of the nine tasks other than ``fresh`` on a less
loaded machine took 277 s, with ``whole`` at 230 s.

The CPU time of each task (user and system time of sby) in one run of
``make -j2 formal-uc`` on a shared 6-core machine is listed below. A layout
and other builds ran beside it, so the wall times are three to eight times
the CPU times. The whole target took 805 s of CPU time and 2,764 s of wall
time, and the bench build with its 22 runs took about 160 s of the CPU time.

==============  =================  ========  =========
Task            Engine             CPU time  Wall time
==============  =================  ========  =========
``partition``   smtbmc bitwuzla    25 s      101 s
``unique``      smtbmc bitwuzla    95 s      511 s
``whole``       smtbmc bitwuzla    111 s     829 s
``inv``         smtbmc bitwuzla    58 s      489 s
``stale``       smtbmc bitwuzla    15 s      83 s
``fresh``       smtbmc bitwuzla    63 s      463 s
``rsp``         smtbmc bitwuzla    50 s      355 s
``held``        smtbmc bitwuzla    135 s     953 s
``reach_port``  smtbmc bitwuzla    40 s      254 s
``reach_run``   smtbmc bitwuzla    53 s      366 s
==============  =================  ========  =========

The model preparation in Yosys takes 172 s of the 645 s of the ten tasks.
The induction step of ``held`` on yices had used 123 s of CPU time when it
was stopped, against about 105 s for the base case and the induction step
together on Bitwuzla, so the tasks stay on Bitwuzla.

8.4 Limits
----------

The proofs run at 2 sets, where both windows of a line share one pair of
sets, so the set selection of the invalidation at more sets is covered by
simulation only. The data path is outside the proofs, because the micro-op
payloads, offsets and end offsets are removed from the model. The property
``p_stale`` compares the ticket with the epoch modulo 256, as interface
section 8.5 states it. ``p_fresh`` closes the gap that this leaves, a run
that waits in the install queue while its thread alone advances 256 times,
and its invariant reads the stale mark that each fill header keeps for that
case.

9 Coverage and mutants
======================

9.1 Line and branch coverage
----------------------------

Coverage is measured on the top-level testbench at 32 sets. The build is the
one of ``dv/uc/tb/tb.mk`` with ``--coverage-line --coverage-user`` added and
the cover module ``dv/uc/cover/kx_uc_cover.sv`` bound into ``kx_uc_top``,
and it runs every test and seed of the test list of section 3.2 with random
initial state and assertions on. ``dv/uc/tb/kx_uc_tb_cov.vlt`` turns line
and branch coverage off in the testbench, the checkers and the simulator
library, which the figures exclude anyway. The cover properties of the cover
module and of the checkers keep their points, because ``coverage_off``
does not remove user points. Without it the checker loops, unrolled over
every set and way, carried line points that made the generated C++ 3.6
times as large (88.6 MB against 24.5 MB). It is the build of ``make test``, so the
test runs are the coverage runs and the suite runs once. Each run writes its own data file, and
``verilator_coverage`` merges them. The unit testbenches are not part of the
measurement.

Verilator's line coverage counts every procedural block, every ``if`` and
``else`` arm and every ``case`` item as a point, and a branch figure counts
the arms of each such line. Continuous assignments and the ``?:`` operator
carry no point, so logic written as ``assign`` statements is not measured
by these figures. The RAM macro instance of ``kx_uc_ram`` is compiled only
with ``KX_UC_RAM_MACRO`` and is not measured either. ``kx_uc_top`` holds
instances and assignments only and has no point.

The target is 90 % of lines and 90 % of branches for every unit and for the
block. A figure below the target is a FAIL line. The exclusions are listed
below. No line of ``rtl/uc`` outside the checkers is excluded.

======================  ===============================================
Exclusion               Reason
======================  ===============================================
``rtl/uc/chk/*``        Bound checkers, not design logic
``dv/*``                Testbench, reference model and cover module
======================  ===============================================

The figures below were measured by ``make coverage-uc`` on the RTL of this
tree.

===============  =====  =========  ========  ==========
Unit             Lines  Lines hit  Branches  Branches
                                             hit
===============  =====  =========  ========  ==========
kx_uc_tag        76     100.0 %    34        100.0 %
kx_uc_lookup     84     100.0 %    30        100.0 %
kx_uc_rsp        43     100.0 %    13        100.0 %
kx_uc_fill       178    100.0 %    109       100.0 %
kx_uc_install    69     100.0 %    46        100.0 %
kx_uc_inval      12     100.0 %    4         100.0 %
kx_uc_ram        6      100.0 %    4         100.0 %
kx_uc_regs       30     100.0 %    19        100.0 %
Block            498    100.0 %    259       100.0 %
===============  =====  =========  ========  ==========

Toggle and expression coverage come from a second build, the top-level
testbench at 2 sets (``UC_TB_SIZE=small``), which holds every unit. It adds
``--coverage-toggle``, ``--coverage-expr`` and ``--coverage-max-width 8192``,
so that every net of the design is instrumented (the widest, the data RAM
of 16 words at 2 sets, has 6,672 bits), and
``dv/uc/cover/kx_uc_cov_toggle.vlt`` turns coverage off in the testbench,
the checkers and the simulator library. A toggle point is one direction of
one bit, and an expression point is one combination of the terms of a
condition that decides its value. Every flop starts from a random value,
and its reset would count as a toggle of each bit that started at 1, so
``dv/uc/cover/kx_uc_cov_start.sv`` clears every count in the first cycle
after the first reset.

``make test-uc`` runs a short form of 8 runs on this build, listed in
``dv/uc/cover/cover.mk``, which toggles every point that the whole test list
of section 3.2 toggles outside the exclusions. The 72 runs of the whole
list and the report on them took 274 CPU seconds and left 646 MB of data
files, against 45 CPU seconds for the short form, at a load of about 18.
``make coverage-uc-toggle-full`` runs the whole list on the toggle build,
outside continuous integration, and reports through the same script.

The toggle floor is every unexcluded toggle point of every unit, so every
bit of every unexcluded net must rise and fall after reset. A unit with a
point that was not hit is a FAIL line, and so is an exclusion that matches
no point. Expression coverage has no floor. The report gives the excluded
points of each unit and lists the untoggled nets and the expression points
that were never hit.

The toggle exclusions name nets in ``dv/uc/cover/kx_uc_cov_exclude.txt``,
and they fall into the groups below.

=====================  ======================================  ===========================================
Group                  Nets                                    Reason
=====================  ======================================  ===========================================
Structure constants    Picks and part matches below the ways   The net cannot change, because the parts
                       that the placement rule allows, runs    of a run take the lowest free ways of one
                       across halves, part and last fields of  half in increasing order
                       the lowest and highest ways of a half
Other constants        Zero extensions, ``PREADY``, unused     The net cannot change
                       ``STATUS`` bits, drop causes counted
                       on their own terms
Size constants         Set bits above the first, the pair of   The net changes only at more sets
                       sets of an invalidation
Counter data           The 32-bit event counters, their        Counter data, compared with the model by
                       increments and the read data bits that  the register reads. The event strobes stay
                       only counts past 2^26 set               measured
=====================  ======================================  ===========================================

The test ``toggle_fill_full`` in ``dv/uc/tb/kx_uc_tests_toggle.svh`` drives
the nets that the rest of the suite left still. With one thread active,
four runs of two lines arrive while the installs wait for the RAM port, so
that thread holds every header and every line of the fill buffer. Two more
rounds of that thread queue three runs of one line and then a run of three
lines, so that header 3 takes a third line, first with offsets above 15 and
then with offsets below 16. No other run of the test list writes that line
with a final offset below 16 after one above 15. The test runs in every
build of the test list and is checked by the model like every other test.

The figures below were measured by ``make coverage-uc-report`` on the RTL of
this tree, after ``make test-uc-toggle`` ran the short form. The whole list
(``make coverage-uc-toggle-full``) gives the same toggle figures and
expression figures of 97.0% for ``kx_uc_tag`` and 91.9% for the block.

==============  ========  ========  ========  ===========  ===========
Unit            Toggle    Toggled   Excluded  Expression   Expression
                points                        points       points hit
==============  ========  ========  ========  ===========  ===========
kx_uc_tag       9,238     100%      100       296          96.6%
kx_uc_lookup    4,932     100%      16        145          95.9%
kx_uc_rsp       14,918    100%      0         19           100%
kx_uc_fill      10,898    100%      4         166          100%
kx_uc_install   5,172     100%      98        262          93.5%
kx_uc_inval     334       100%      0         28           100%
kx_uc_ram       15,860    100%      0         0            none
kx_uc_regs      490       100%      5,620     119          56.3%
kx_uc_top       7,226     100%      18        0            none
Block           69,068    100%      5,856     1,035        91.8%
==============  ========  ========  ========  ===========  ===========

The toggle and expression figures hold at 2 sets. Set bits above the first
and the pair selection of an invalidation at more sets are measured
nowhere.

The CPU time of ``make test-uc-top test-uc-workload`` and ``make
coverage-uc-report`` with ``CI_JOBS=2`` was measured on the tree before the
toggle build and on this tree, side by side on this machine at a load of
about 9. It rose from 673 to 864 seconds. The 191 seconds cover the toggle
build, the short form and the merge of its data in the report.

The CPU time of ``make -j2 test-uc CI_JOBS=2`` from an empty build folder
and compiler cache is listed below, for the tree of commit 8834f32 (before)
and for the tree with the line-coverage control file, the macro subset of
section 2.5, one model self-test and the faster stream conversion (after),
before its builds were split as described below.
The two runs were made one after the other on this machine, at a load of
about 18 for the first and 20 to 25 for the second, so every figure after
carries more load. Verilator is the front end and C++ the compile and link
of each build, in CPU seconds (user and system).

=======================================  ================  ================
Build or runs                            Before            After
=======================================  ================  ================
Coverage build, Verilator and C++        29.8 and 415.1    29.7 and 260.9
32-set macro build                       26.9 and 216.3    28.8 and 224.8
2-set toggle build                       7.8 and 139.7     9.1 and 143.4
Unit builds, tag (32 and 2 sets)         24.9 and 175.8    22.5 and 178.1
Unit builds, lookup                      2.8 and 91.4      3.0 and 110.3
Unit builds, install                     2.8 and 104.0     2.5 and 93.0
Coverage build, 72 runs                  78.4              116.6
Macro build runs                         99.4 (72 runs)    25.1 (52 runs)
Workloads, 7 runs                        51.9              72.5
Toggle build, 11 runs                    21.3              19.5
Unit runs, 68                            29.1              23.5
Kernels, Spike, streams, model, scripts  146               147
Whole target                             1,663 (27.7 min)  1,510 (25.2 min)
=======================================  ================  ================

The runs of the coverage build, the workloads among them, take about 25 %
more CPU time with the control file than without it: ``random`` seed 1
took 4.6 to 5.1 seconds against 2.9 to 3.9 on the build before, side by
side. Its build saves more than those runs lose. The stream conversion of
``dv/uc/workload/kx_uc_stream.py`` writes the same streams as before, byte
for byte, in 88 instead of 115 CPU seconds for the six kernels, side by
side. No build or run of the target takes more than 5 CPU minutes.

Every Verilator build of ``make test-uc`` except the lookup unit generates
its C++ with ``--output-split-cfuncs 2000 --output-groups 1``. Verilator
splits every function of more than 2,000 statements and gathers the C++ of
the fast path and of the slow path into one file each, and the two files
compile side by side. Before, the top-level builds were gathered into 12
files of each kind and the unit builds into 8, and every file loaded a
precompiled header of 80 to 100 MB, while the long scheduling functions
compiled slowly at ``-O1``. The fast path stays at ``-O1`` and the slow
path at ``-O0``. The lookup unit keeps its flags. Its largest file is
almost all two coroutines of the testbench, which Verilator does not split,
its files are too few for Verilator to gather, and the split build measured
2 to 12 % more CPU time than the unsplit one.

The settings below were tried on the coverage build, the 32-set macro build
and the tag unit at 32 sets. Each build was made alone from an empty folder
with one compile job and no compiler cache, at a load of 7 to 9, and its
figure is the user and system time of the front end and the C++ in CPU
seconds. A split of 2,000 statements in one group is within the spread of
the best setting on every build, so it is used for all of them.

==================================================  ==============  ===========  ===========
Setting                                             Coverage build  Macro build  Tag unit,
                                                                                 32 sets
==================================================  ==============  ===========  ===========
``--output-groups 12`` (tag unit 8)                 219.9           219.7        128.2
``--output-split-cfuncs 5000 --output-groups 2``    180.0           not built    111.4
``--output-split-cfuncs 2000 --output-groups 2``    147.2           131.4        101.0
``--output-split-cfuncs 1000 --output-groups 2``    145.1           not built    88.8
``--output-split-cfuncs 2000 --output-groups 1``    140.1           132.2        85.0
``--output-split-cfuncs 1000 --output-groups 1``    not built       128.0        82.9
==================================================  ==============  ===========  ===========

Every build of the target, made the same way before and after the split, is
listed below in CPU seconds, with the Verilator front end in parentheses.
The lookup unit was not changed and keeps its figure before.

==============================  ===============  ===============
Build                           Before           After
==============================  ===============  ===============
Coverage build                  219.9 (23.4)     140.1 (21.3)
32-set macro build              219.7 (24.2)     132.2 (20.6)
2-set toggle build              123.9 (5.2)      84.9 (5.0)
Tag unit, 32 sets               128.2 (16.9)     85.0 (16.1)
Tag unit, 2 sets                38.2 (1.3)       27.1 (1.2)
Install unit, full size         46.0 (1.2)       30.9 (0.7)
Install unit, 2 sets            35.0 (0.8)       29.6 (0.6)
Lookup unit, both sizes         87.9 (1.7)       87.9 (1.7)
All builds                      898.8            617.7
==============================  ===============  ===============

Seed 1 of a few tests was run two or three times on each build before and
after, in turn, and the median CPU seconds of each run are added up below.
The coverage runs are as fast as before. The macro and toggle runs take
about 15 % longer, which is a few CPU seconds of the whole target, because
its 52 macro runs and 11 toggle build runs took 25 and 20 CPU seconds
before the split.

=========================  ======  =====  ===================================================
Build                      Before  After  Tests
=========================  ======  =====  ===================================================
Coverage build             13.75   13.55  ``random``, ``random_storm``, ``random_err``,
                                          ``partition``
Macro build                2.96    3.51   ``random``, ``reset_traffic``
Toggle build               3.16    3.66   ``epoch_wrap``, ``mode_back_to_back``,
                                          ``toggle_fill_full``
Tag unit, 32 sets          3.29    3.35   ``random``
Install unit, full size    0.31    0.34   ``random``, ``mode``
=========================  ======  =====  ===================================================

``make -j2 test-uc CI_JOBS=2`` from an empty build folder and compiler
cache took 812 CPU seconds with the split builds and 1,132 without them.
The split tree ran first and the tree before it second, on this machine at
a load of 7 to 9, and both passed every line in 10 min 51 s of wall time.

9.2 Cover points
----------------

The cover points are written as ``cover property`` statements on the ports,
the observation nets of interface section 13 and a few nets of
``kx_uc_top`` (the ``CTRL`` fields, the head of the install queue, the held
ways and the drop events of the counters). A cover point passes when it is
hit at least once in the suite. The cover points are listed below.

==========================  ============================================================
Cover point                 Condition
==========================  ============================================================
``c_inv_multiline_hit``     Invalidation of a line while a hit of that window returns a
                            part other than its last
``c_inv_install``           Invalidation between a place step and its install end
``c_inv_commit_cycle``      Invalidation in the cycle of an install end
``c_commit_request``        Request of the run that commits, accepted in the commit
                            cycle
``c_replace_held``          Replace step that frees a held way
``c_both_threads_set``      Last beats of both threads for one set in consecutive cycles
``c_mode_change_install``   ``CTRL.ACTIVE`` write while an install is placed
``c_redirect_handshake``    Redirect in the cycle of a handshake of a response of its
                            thread other than the last
``c_redirect_request``      Redirect in the acceptance cycle of a request of its thread
``c_kill_last_beat``        Flush or invalidation in the cycle of a last beat
``c_flush_inv_cycle``       Flush and invalidation in one cycle
``c_step_after_accept``     Replace or evict step on the set of a request accepted in
                            the cycle before, and that request hits
``c_mode_one_to_both``      ``CTRL.ACTIVE`` change from one thread to both
``c_mode_both_to_one``      ``CTRL.ACTIVE`` change from both threads to one
``c_mode_owner_move``       ``CTRL.ACTIVE`` change from one owner to the other
``c_flush_install``         Flush while an install is placed
``c_epoch_wrap``            Epoch of a thread advances from 255 to 0
``c_inactive_thread_hit``   Hit of a thread that is not active
``c_hit_three_parts``       Hit returned in three parts
``c_hits_back_to_back``     One-line hits completed in consecutive cycles
``c_ready_low_stall``       ``s_req_ready`` low while a response is stalled
``c_request_disabled``      Request accepted while ``CTRL.EN`` is clear
``c_exit_before_entry``     Request with an exit offset below its entry offset
``c_run_18_uops``           Last beat of a 3-line run of 18 micro-ops
``c_first_beat_dropping``   First beat of a multi-line run while its thread is dropping
``c_both_threads_open``     Both threads open at once
``c_drop_<cause>_t<t>``     A drop of each cause of section 11.3 for each thread, 16
                            points
``c_evict_step``            Evict step that frees no held way
``c_place_three_lines``     Place step of three ways
``c_stale_after_place``     Install that ends as stale after its place step
``c_stale_before_place``    Install that ends as stale before a place step
``c_end_wait_zero``         Install commit with ``FILL_WAIT`` 0
``c_end_wait_max``          Install commit with ``FILL_WAIT`` 15
``c_apb_error``             Access with ``PSLVERR``
``c_counter_clear``         ``CTRL.CLEAR`` write
``c_reset_traffic``         Reset while a response, an install or an open run is pending
==========================  ============================================================

``make coverage-uc`` hit all 51 cover points, the fewest hits being 5
(``c_apb_error``) and 12 (``c_epoch_wrap``). The cover points of the bound
checkers are listed in the report for information and are not part of the
verdict. Of their 58 points, ``c_flush_and_drop`` of ``kx_uc_inval_chk`` was
not hit.

9.3 Mutants
-----------

Thirty one-line faults of the RTL are kept in
``dv/uc/mutants/kx_uc_mutants.csv`` as file, line, old text, new text and
the test that must catch each. Every row is a deliberate test bug, and
``dv/uc/mutants/kx_uc_mutants.py`` applies it to a copy of the tree under
``build/uc_mutants`` and never to the product.

The lines were drawn once. The eligible lines are the logic lines of the
eight units, 695 on the RTL of commit 96bc35d, shuffled by ``shuf`` with a
random source of ``yes kalix-uc``. The table's header gives the command.
Lines were taken in the order of the draw until 15 control and 15 data
lines were held. A line that is not compiled in simulation was passed over,
and so was a control line once the control half was full. The draw took no
line of ``kx_uc_rsp``, ``kx_uc_inval`` or ``kx_uc_ram``.

Each row runs its one named test with the seed given. A mutant is killed by
a FAIL line of the testbench, the cycle watchdog included, or by a simulator
error such as a failed assertion of a bound checker. A build error, a crash
without either and a wall-clock time-out are no kill. The named test must
pass on the unmutated build of its size, or the row counts as not killed. At
most two rows may be waived, each with its reason in the table.

Each size is built once, as a mutant schema that holds every row of that
size. The runner copies the tree to ``build/uc_mutants/schema_<size>`` and
edits the copy alone. It widens the tokens where a row's old and new text
differ to a whole expression, bounded by a bracket, a comma, an assignment,
a ``?`` or ``:``, a part-select ``+:`` or the end of the statement, and
replaces the expression by ``((kx_mut_sel == N) ? (new) : (old))``. The two
operands keep the widths of the old and new text. A module that holds a row
gains an integer ``kx_mut_sel`` after its header, set from the plusarg
``+kx_mut=N`` and 0 without it. The new form is written on the row's own
line, so every line keeps its number. Rows are applied in turn, so a span
that holds the choice of an earlier row keeps that choice in both operands.
Before a row is taken, the runner checks that its new form, in place of the
choice, gives exactly the tokens of the per-row copy.

A generate condition cannot read a run-time select. When Verilator reports
one (row 25), the runner keeps the ``if`` as it is and gives every
right-hand side of the ``if`` and ``else`` branches, which hold assigns
alone, the choice of the branch that the new condition would pick. The
block names then follow the old condition.

The schema build runs every named test of its size with ``+kx_mut=0``, the
reference runs, and then each row's test with ``+kx_mut=N``. The runs carry
the same ``+verilator+rand+reset+2`` and seeds as the test builds. The
builds are inlined in four groups with the fast path at ``-O1``, because
they are made once and run every row of their size.

A row falls back to a copy of the tree with its fault alone, built as
before, when the schema cannot hold it, when its span holds a build error,
or when its schema run is no kill. A build error on no row's span, or a
reference run that does not pass, ends the schema of that size. The
unchanged tree is then built for the reference runs of that size and every
row of the size runs on its own copy. A size whose copies are three or more
is built for the compiler cache. Verilator keeps every module out of
inlining and runs without localizing, gate and DFG optimisation, the runner
gathers the C++ of each module into one file, and each file is compiled on
its own through ccache, with the cache in ``build/uc_mutants/ccache``.
Other copies keep the inlined build in four groups at ``-O0``. The summary
line gives the number of rows run on the schema and on copies, and
``build/uc_mutants/cpu_steps.txt`` the CPU time of every build and run.

Every row was killed in the last ``make mutants-uc``, by seed 1 of its
test. The line is the one of the draw, and the sets give the size of the
testbench build. The rows and what caught each are listed below.

====  ==============================  =======  ======================  ====  ======================================
Row   Line                            Control  Test                    Sets  Caught by
====  ==============================  =======  ======================  ====  ======================================
1     ``kx_uc_fill.v:367``            yes      ``enable_off``          2     ``STATUS`` open bit at a quiet point
2     ``kx_uc_fill.v:349``            yes      ``random``              2     Fill buffer line count assertion
3     ``kx_uc_lookup_trim.v:51``      no       ``random``              2     Miss format assertion
4     ``kx_uc_tag.v:156``             no       ``random``              32    ``INV_LINES`` assertion
5     ``kx_uc_install_victim.v:117``  yes      ``find4_halves``        2     Place step ways, model
6     ``kx_uc_fill.v:369``            yes      ``smoke``               2     ``STATUS`` read, model
7     ``kx_uc_regs.v:246``            no       ``regs``                2     Register reads, model
8     ``kx_uc_install.v:263``         yes      ``fill_wait_bound``     2     Install end bound, model
9     ``kx_uc_tag.v:145``             no       ``random``              2     Needed parts assertion
10    ``kx_uc_fill.v:160``            no       ``random_err``          2     Install step without a run, model
11    ``kx_uc_install.v:169``         yes      ``replace_held``        2     Place step beside a valid key, model
12    ``kx_uc_fill.v:163``            no       ``random_err``          2     Install step without a run, model
13    ``kx_uc_tag.v:183``             yes      ``random``              2     Tree update assertion
14    ``kx_uc_install.v:305``         no       ``random``              32    Evict step set, model
15    ``kx_uc_fill.v:177``            yes      ``mut_drop_first``      2     Drain at the end of the test
16    ``kx_uc_lookup.v:237``          no       ``random``              2     Push order assertion
17    ``kx_uc_install_victim.v:134``  yes      ``random``              2     Write target assertion
18    ``kx_uc_tag.v:250``             yes      ``random``              2     Install view assertion
19    ``kx_uc_install_victim.v:143``  yes      ``smoke``               2     Drain at the end of the test
20    ``kx_uc_fill.v:338``            yes      ``random``              2     Fill buffer line count assertion
21    ``kx_uc_install.v:257``         yes      ``inv_during_install``  2     Scenario check of the test
22    ``kx_uc_lookup.v:255``          yes      ``random``              2     Push way assertion
23    ``kx_uc_fill.v:198``            yes      ``err_end_offset``      2     Install step without a run, model
24    ``kx_uc_regs.v:106``            no       ``regs``                2     ``PSLVERR`` of ``STATUS``, model
25    ``kx_uc_lookup_trim.v:50``      no       ``random``              2     End offset of a response, model
26    ``kx_uc_tag.v:170``             no       ``random``              2     Needed parts assertion
27    ``kx_uc_regs.v:178``            no       ``epoch_wrap``          2     Counter step assertion
28    ``kx_uc_tag.v:393``             no       ``find1_end_offset``    2     End offset of a response, model
29    ``kx_uc_lookup.v:251``          no       ``random``              2     Push way assertion
30    ``kx_uc_lookup_trim.v:69``      no       ``random``              2     Trim count assertion
====  ==============================  =======  ======================  ====  ======================================

Fourteen rows were caught by an assertion of a bound checker and sixteen by
the model comparison or a check of the test.

Row 21 sets the wait count of an install line to its maximum, so every line
takes the RAM port at once, against the rule of interface section 8.2 that a
line waits up to ``FILL_WAIT`` cycles in which a lookup read uses the port. Only
the scenario check of ``inv_during_install`` catches it, which finds the
install already ended where the test expects it to be still writing, since
the testbench sees the RAM port only through the bound on the install end.
Row 15 drops a first beat that arrives while its thread is dropping. No
other directed test makes that case, and ``random_storm`` catches it only
late in its run. The directed test ``mut_drop_first`` of
``dv/uc/tb/kx_uc_tests_mut.svh`` makes it at both sizes, and the block then
fails to drain at the end of the test. No row is waived.

9.4 Running
-----------

The targets are listed below. ``make coverage`` and ``make mutants`` run the
Kalix-UC campaign beside the Kalix-LP one, and ``make ci`` collects the PASS
and FAIL lines of both in ``build/results/coverage.txt`` and
``build/results/mutants.txt``.

==================  ============================  ======================================
Target              Jobs                          Results
==================  ============================  ======================================
``coverage-uc``     ``COV_JOBS`` (default 2)      ``build/uc_cover/report.txt``
``mutants-uc``      ``MUT_JOBS``                  ``build/uc_mutants/results.txt``
==================  ============================  ======================================

The coverage report holds the unit table, the cover points, the runs of the
instrumented builds, the exclusions with the points that each removed, the
unreached lines and branches, the untoggled nets and the expression points
never hit. A unit without data, a file of ``rtl/uc``
in no unit, a cover point without a record, an exclusion that matches no
point, a failed run that is not in ``dv/uc/known_failures.txt`` and an
unparsed line of any input are FAIL lines. The mutant runner fails a table
that has not 30 rows, not 15 control rows or more than two waivers. A row
keeps the line of the draw and gives the line of its old text in the
current tree, where the fault is applied. The old text must occur exactly
once on that line, or the table fails. The runner reads only the tree and
needs no git history, and an edit that moves a row's line must update the
row.

The times below were measured on a shared machine. The mutant campaign ran
with an empty compiler cache, and its CPU time is user and system time.

===============  ====  =========  ============
Target           Jobs  Wall time  CPU time
===============  ====  =========  ============
``coverage-uc``  2     191 s      not measured
``mutants-uc``   2     210 s      303 s
===============  ====  =========  ============

Of the 303 CPU seconds of ``mutants-uc``, the schema builds took 110 s
(2 sets) and 175 s (full size), and the 44 runs 15 s. Every row ran on the
schema, and Verilator's report on the generate condition of row 25 cost one
more Verilator step of about 1 s. With a copy for each row the campaign
took 1,298 s, 1,191 s of it in builds. The continuous integration runs these
targets with one job per core, which was not measured.

9.5 Limits
----------

* The line and branch figures do not cover continuous assignments, which
  hold much of the logic of ``kx_uc_tag``, ``kx_uc_lookup_trim`` and
  ``kx_uc_install_victim``. The toggle and expression figures do, at 2 sets
  only.
* The unit testbenches are not instrumented, and the 2-set build carries
  toggle and expression coverage alone.
* Fourteen mutants are caught by the assertions of the bound checkers
  rather than by a model comparison.
* A mutant is run against one test and one seed. A change of the random
  streams of the bench can move the cycle at which a random test catches
  its fault, or lose it, and the campaign then reports the row as
  surviving.
