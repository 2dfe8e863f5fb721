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
