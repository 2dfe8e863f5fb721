.. ===========================================================================
.. design_review.rst : Kalix-TG review findings and their cover
.. ===========================================================================

==========================
Kalix-TG Design Review
==========================

1 Plan review
=============

The architecture plan was reviewed before any design work by a reviewer who
had no part in it and was given the requirements and the plan only. The
reviewer worked concrete cases through the plan and reported the seven
faults below. Every fix is in the plan and in the interface specification,
and each finding has a directed top-level test of its own (``make test-tg``,
``dv/tg/tb/tb.mk``), which runs in the default, macro and small builds.

.. list-table::
   :header-rows: 1
   :widths: 34 10 34 22

   * - Failing case
     - Severity
     - Fix
     - Cover
   * - A commit in cycle 100 mispredicts slot 0 with provider T1. Deciding
       in 101 whether to hold ready low for a tag write in 102 needs the
       record, the rehash of T2 to T4, the valid and useful reads, the
       forwarding of commit 99 and the shortest-free pick ahead of a port
       with 375 ps of output delay.
     - Serious, clock missed
     - The stall is decided from the record, the commit's fields and
       ``CTRL.EN`` alone, and the tag write moves to the end of ``c + 3``
       with the stall in ``c + 2`` (interface sections 8.4 and 8.5).
     - ``stall_from_record``, ``stall_beside_repair``
   * - The use-alternate counter goes from 7 to 8 by a commit in cycle 100.
       A request accepted in 101 reads the tables in P1 before the commit's
       effects but the counter in P2 after them, so it defers where the
       model uses the provider.
     - Serious, model cannot match
     - Every piece of state that a lookup reads, the use-alternate decision
       and ``CTRL.EN`` included, is sampled in P1 (interface section 7.1).
     - ``use_alt_sampled_p1``, ``use_alt_boundary``
   * - Threads A and B are redirected in cycle 10 and share one rotator. A
       is redirected again in 11 and its folds are written after its first
       request is hashed.
     - Serious, wrong repair
     - Each thread has its own redirect lane, rotator and fold trees. A
       repair takes the redirect cycle plus two and a later redirect of the
       same thread restarts it (interface section 5.4).
     - ``repair_both_threads``, ``rdr_both_threads``, ``rdr_in_repair``
   * - Block B's provider is an entry that another thread reallocates before
       B commits. With a 1-bit generation and the useful update unguarded, B
       sets the new owner's useful bit and, after two reallocations, steps
       its counter.
     - Serious, wrong training of another branch
     - Counter and useful updates both need the recorded 2-bit generation
       to match. The aliasing at four reallocations is specified and the
       model follows it (interface sections 8.2 and 8.3).
     - ``generation_two_bits``, ``realloc_in_flight``,
       ``generation_alias``
   * - The ready of the redirect cycle and the squash of ``r - 1`` disagreed,
       so the point itself could be squashed while still in P1 and never
       respond.
     - Minor
     - A request accepted in ``r`` or ``r - 1`` is squashed, ready is low in
       ``r + 1`` and ``r + 2``, and a point that has not responded is the
       protocol error ``rdr_point`` (interface sections 5.4 and 11).
     - ``squash_window``, ``rdr_p2_point``, ``err_rdr_point``
   * - One ready output served a stall of one thread, so a front end that
       holds a request of the repairing thread blocks the other.
     - Minor
     - One registered ready per thread, and a request may be withdrawn while
       its thread's ready is low (interface sections 3.1 and 7.1).
     - ``ready_per_thread``
   * - A block that responded but lies younger than a later redirect point
       keeps its record, so its commit trains from a wrong-path record
       without a flag.
     - Minor
     - The protocol checker marks such blocks dead until their index is
       requested again and flags a commit of a dead record as
       ``cmt_record`` (interface section 11).
     - ``dead_record_commit``, ``err_cmt_record``

2 Specification review
======================

The interface specification departs from the plan in places: the
visibility boundary of a commit is ``c + 3`` and the stall ``c + 2``, the
redirect port has one lane per thread, records carry valid bits, the
alternate table is not recorded, ``m_rsp_alt`` is added and checkpoints and
records are kept for indices below ``FTQ_DEPTH`` only. The specification
was therefore reviewed in the same way, by a reviewer who had no part in it
and read the requirements, the plan, the plan review and the specification
only. The four faults below were reported and fixed in the specification
before the model and the tests were completed.

.. list-table::
   :header-rows: 1
   :widths: 34 10 34 22

   * - Failing case
     - Severity
     - Fix
     - Cover
   * - At ``FTQ_DEPTH`` = 6 the text still made every index below 48 legal
       and checkpointed, so a redirect to index 10 read a checkpoint that
       does not exist and a request at index 13 overwrote bits of the
       window of index 0.
     - Serious, history lost at reduced sizes
     - Every limit is written as ``FTQ_DEPTH``, with 48 only as its
       default (interface sections 3.1, 5.3, 7.4, 8.1, 11 and 12).
     - The small build of every directed and random test,
       ``err_req_index``
   * - A commit accepted in the cycle before ``rst_n`` falls lands its
       allocation and counts after the reset edge, which the text did not
       rule out.
     - Minor
     - The first edge with ``rst_n`` low discards every transaction
       accepted before it (interface section 2).
     - ``reset_traffic``, ``random_reset``
   * - Ready was said to be low while ``rst_n`` is low, though it comes
       from a register, and a request in the first reset cycle had two
       readings.
     - Minor
     - ``rst_n`` acts at the clock edge, the registered outputs show their
       state in the first reset cycle, and no transaction takes place in a
       cycle with ``rst_n`` low (interface sections 2, 3.1 and 7.1).
     - ``reg_reset``, ``reset_ignore``
   * - A block committed in cycle 200 and, in that cycle, a request of its
       index or a redirect to it. Whether the block was still in flight was
       undefined, so ``req_live`` and ``rdr_point`` could fire or not.
     - Minor
     - A block is in flight through the end of its commit cycle, and both
       cases are legal (interface sections 9 and 11).
     - ``cmt_cycle_reuse``

3 Later changes
===============

The workload replay showed that a front end ends a block at slot 0 when a
redirect there resolves it not taken, so the block's commit cannot name
slot 1 without training that branch twice. The specification now lets a
commit clear a slot valid bit of its request, and only a set bit that the
request left clear is the protocol error ``cmt_fields`` (interface sections
8.1 and 11). The change is covered by ``cmt_slot_cleared`` and the workload
runs.
