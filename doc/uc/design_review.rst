.. ===========================================================================
.. design_review.rst : Kalix-UC review findings and their cover
.. ===========================================================================

==========================
Kalix-UC Design Review
==========================

1 Plan review
=============

The architecture plan was reviewed before any design work by a reviewer who
had no part in it and was given the requirements and the plan only. The
reviewer worked concrete cases through the plan and reported the five faults
below, each with its failing case. Every fix is in the plan and in the
interface specification, and each finding has a directed top-level test of
its own (``make test``, ``dv/uc/tb/tb.mk``).

.. list-table::
   :header-rows: 1
   :widths: 34 10 34 22

   * - Failing case
     - Severity
     - Fix
     - Cover
   * - A run ends after a 4-byte branch at offset 20, so its end is 24. No
       metadata field or RAM word held the end, so a later hit with exit 31
       could not return 24, and with compressed instructions the end is not
       derivable from the last start offset. The front end resumes at a
       wrong byte.
     - Serious, wrong instruction stream
     - Every line holds the run end offset (6 bits), returned on the last
       response of a hit (interface sections 4.3 and 5.2).
     - ``find1_end_offset``
   * - An invalidation reaches the cache in cycle 10 and the instruction
       cache in cycle 14. A miss in cycle 11 takes the new epoch as its
       ticket, the instruction cache returns the old bytes in cycle 12 and
       the fill installs. After fence.i every hit returns the old micro-ops.
     - Serious, stale code executed
     - The epochs are outputs. The fetch unit samples its thread's epoch in
       the cycle of the instruction-cache read and returns it as the ticket,
       and the integrator applies an invalidation to this cache no earlier
       than to the instruction cache (interface section 9.4). The miss
       response carries no ticket.
     - ``find2_stale_ticket``, ``inv_during_install``,
       ``inv_commit_cycle``
   * - A run of the upper window of line L ends with a 4-byte instruction at
       offset 30 whose tail lies in line L+1. An invalidation of L+1
       compares only the sets of L+1, so the run survives and returns old
       micro-ops.
     - Serious, stale code executed
     - A fill whose end offset passes the end of its 64-byte line is dropped
       and counted as ``CROSS``. A crossing inside one line is kept, because
       that line's invalidation kills both of its windows (interface section
       7.3).
     - ``find3_cross_line``, ``drop_causes``
   * - Thread 0 owns all 8 ways and places a 3-line run in ways 3, 4 and 5.
       Both active bits are set, the kill removes ways 4 and 5 and leaves
       part 0 in way 3, and a later hit finds parts 1 and 2 missing.
     - Serious, broken run, hang or wrong end
     - Every line of a run lies in one half of its set, also when one thread
       owns all 8 ways, so a kill by half removes whole runs (interface
       section 8.1).
     - ``find4_halves``, ``mode_change_install``, ``random_mode``
   * - L1 selected 8 ways of 54 bits from 256 flop entries and compared 42
       bits, then in the same cycle drove the RAM address, derived
       ``s_req_ready`` from the compare and fed the victim exclusion, about
       1.9 to 2.3 ns against 1,876 ps.
     - Serious, clock missed
     - L1 only compares and registers its result into a 2-entry issue queue,
       L2 drives the RAM address from flops, ``s_req_ready`` comes from a
       register, and the victim exclusion uses registered held masks. A step
       does not see the request in L1, which holds its ways from the next
       cycle, so the install never waits for a compare. The first response comes 4
       cycles after acceptance (interface section 5.4).
     - ``find5_timing``, ``make synth-uc``

2 Specification and RTL review
==============================

The interface specification, the microarchitecture and the RTL of every
unit were reviewed by a reviewer who had no part in them. The checkers were
not read line by line. The reviewer worked concrete cases through the
specification and the RTL cycle by cycle: an invalidation and an install step
in one cycle, a replace step of a run held in every lookup stage, a flush
during a three-line response stream with ``m_rsp_ready`` low, an evict of a run
hit in L1, two stale drops in one cycle, mode changes in every install phase, a
redirect in the cycle of the last handshake, interleaved fill beats with a
restart, a full fill buffer with both threads, ``FILL_WAIT`` at 0 and 15 under
reads in every cycle, reset in mid-install and mid-response, the epoch wrap,
runs of one to three lines with the exit in each part, and end offsets 31, 32,
33 and 63 in both windows. The timing of the critical paths was recomputed
from the synthesis report of ``make synth-uc``. Every group meets 1,876 ps
before placement, with a worst slack of 318.6 ps from ``s_inv_line`` to the
``INV_LINES`` step register. The other cases held. The findings are listed
below. The first three were shown by directed runs of the top-level testbench,
and the model agreed with the RTL in each, so the faults lay in the
specification. Each now has a directed test of its own in ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 34 10 34 22

   * - Failing case
     - Severity
     - Fix
     - Cover
   * - Thread 0 installs a run of 18 micro-ops in ways 0 to 2 and a one-line
       run in way 3, hits the first run and installs another one-line run in
       the set. The touches of ways 0, 1 and 2 in part order leave the
       pseudo-LRU way on way 0, so the evict removes the run just hit and
       keeps the cold one. The same holds after every commit of a three-line
       run in ways 0, 1 and 2 or 0, 1 and 3.
     - Serious, hit rate
     - A hit or commit touches its whole run as one mask. Every node with a
       line of the run below it points to its side with fewer lines of the
       run, so the pseudo-LRU way of the half never belongs to the run
       (interface section 8.4, model, kx_uc_tag).
     - ``plru_three_line``
   * - With the run of the case above hit in every cycle, its lines are held
       and the install of the next run of thread 0 in that half waits,
       although a cold run lies in the same half. Thread 1's runs queue
       behind it and its fills drop as ``SPACE``. In 4,504 cycles no install
       of thread 0 took place, thread 1 installed one run and dropped 278.
     - Serious, progress and thread isolation
     - The fix above removes the common case. A held candidate is replaced
       by the lowest-numbered valid run of the half with no held line, and
       the install waits only when every run of the half is held, at most
       until the responses that hold them complete (interface section 8.1,
       model, kx_uc_install).
     - ``evict_hot_run``
   * - A run of thread 1 completes with a current ticket and waits in the
       install queue behind an install of thread 0 that waits as above.
       Thread 1 is flushed 256 times, its epoch returns to the ticket, and
       the run installs when it reaches the head, although every flush came
       after its bytes were read.
     - Moderate, stale install
     - Each fill header keeps a stale bit, set in every cycle with an
       advance of its thread after the last beat, and a run with the bit set
       ends as stale (interface section 8.5, model, kx_uc_fill,
       kx_uc_install).
     - ``epoch_wrap_queued``
   * - An install whose thread's epoch advances in a cycle "may" end as stale
       in that cycle (interface section 8.5). A model can end it at once,
       while the RTL still takes its replace or evict step in that cycle and
       ends in the next, so a run freed by that step differs between them.
     - Minor, ambiguous specification
     - The specification states that the install may end as stale in any
       cycle from that of the advance and may still take the step of the
       advance cycle. The model takes the cycle from the observation nets.
     - ``inv_during_install``, ``mode_change_install``, ``random_mode``
   * - ``m_rsp_valid`` and ``m_epoch`` show the random initial state in the
       first reset cycle, while only ``s_req_ready`` is specified as low in
       reset (interface section 2). A checker of the outputs in reset fails.
     - Minor, ambiguous specification
     - The specification states that ``m_rsp_valid`` and ``m_epoch`` hold
       their reset values from the first clock edge with ``rst_n`` low
       (interface section 2).
     - None, a statement of the specification that no test checks in the
       reset cycle
   * - The microarchitecture gives 104.5 ps of slack from ``s_inv_line`` to
       the ``INV_LINES`` counter and proposes a register that the RTL already
       has, and its slack tables of the lookup, tag and install units differ
       from the synthesis report of the current RTL.
     - Minor, document
     - The per-unit slack tables are removed from the microarchitecture. The
       figures of ``make synth-uc`` are given once, in the README.
     - ``make synth-uc``
   * - The microarchitecture says that a move of the single owner to the
       other thread advances no epoch, while its mode-change table and
       kx_uc_inval advance the old owner's epoch. With that advance the
       early stale end of a thread without ways cannot occur except after an
       epoch wrap.
     - Minor, document
     - The sentence is corrected. The term stays as a guard beside the
       stale bit.
     - ``mode_back_to_back``

3 Install throughput change
===========================

The install was changed after the reviews above so that a run takes its
first step in the cycle in which it reaches the head of the install queue
(interface section 8.6). The change was worked through cycle by cycle by its
designer. The cases were a release
and a completion in one cycle with the queue otherwise empty, a release with
a run queued behind the head, a run that reaches the head in the cycle after
a commit to its own set, a stale run that reaches the head, a mode change in
the first cycle at the head, and reset with runs queued. They held, and the
findings that led to the change are listed below.

A review of the change by an engineer other than its designer read the
RTL, the checkers and the formal invariant against interface sections 8.2
and 8.6 and ran directed sweeps outside the test list: a second run
completing before, in and after the end of the first (90 cases), a flush of
either thread in each cycle of an install (60 cases), reset in each of 8
cycles of an install, and a request in the cycle before a freeing step. It
found no fault. It found that no mutant row covers the new set register of
kx_uc_fill (a fault there that names the wrong set in the head's first
step is caught only by ``a_queue_set`` in ``smoke`` and ``install_rate``, and
by the scoreboard in ``random``), that the install unit bench does not fail
a due step that is missing (``a_head_acts`` and the top-level model do),
and that ``evict_hot_run`` no longer runs a fill with no delay after the
first hits. The ten proof and reach tasks of ``make formal-uc`` passed on
the changed invariant.

.. list-table::
   :header-rows: 1
   :widths: 34 10 34 22

   * - Failing case
     - Severity
     - Fix
     - Cover
   * - Two one-line runs of thread 0 complete in cycles 10 and 11. The
       install spends cycle 11 registering the first run's set and commits
       it in cycle 14, then spends cycle 15 in the same way and commits the
       second run in cycle 18. A run of ``n`` lines takes ``n + 3`` cycles,
       and fills that arrive meanwhile find the buffer full and drop as
       ``SPACE``.
     - Moderate, install throughput
     - kx_uc_fill registers the set of the next head in ``queue_set_reg``,
       and the state of an empty queue is the step state, so the two runs
       commit in cycles 13 and 16 and queued runs take ``n + 2`` cycles
       each. The view multiplexer still starts at a flop.
     - ``a_head_acts``, ``a_queue_set``, ``c_back_to_back``, ``make
       test-uc``, ``make synth-uc``
   * - The specification let a stale install end in any cycle from the
       advance of its epoch on, so neither the model nor a checker could
       tell a stale run left waiting at the head from one that ends.
     - Minor, ambiguous specification
     - The stale end is exact: in the end cycle when the advance falls in
       it, otherwise in the cycle after the advance or in the first cycle at
       the head, whichever is later (interface section 8.6).
     - ``a_stale_end``, ``inv_during_install``, ``epoch_wrap_queued``
