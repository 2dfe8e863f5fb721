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
     - TBD
   * - 2
     - The mispredicted branch commits while its own rewind still walks
       younger records, so the walk never finds its record and the
       correction is lost.
     - Serious
     - The correction belongs to the redirect. The walk or the retiring lane
       hands the record over, and the redirect is ordered before the commits
       of its cycle (sections 6.4 and 10).
     - TBD
   * - 3
     - A walk write and an allocation of one way land on one edge, or a
       flush invalidates an entry during a rewind and the other thread
       allocates the way, so a stale undo writes into the new owner.
     - Serious
     - Kills by entry number cover both logs, the rewind group, the
       correction register and the prediction pipeline. Every allocation and
       invalidation inverts the generation, and an allocation's count reset
       wins (sections 4.5, 7.3 and 8).
     - TBD
   * - 4
     - Thread 1 is set active while thread 0 holds 4 ways of a set against a
       quota of 2, and a thread set idle keeps its ways.
     - Serious
     - Planned: a thread set idle is flushed, and a quota drop invalidates
       the excess ways of every set, lowest age first. Not built in this
       revision (interface section 15).
     - Not yet covered
   * - 5
     - Thread 0 allocates in cycle c and a thread 0 flush in c + 1 compares
       entries that do not yet hold the new one.
     - Serious
     - A flush is applied after everything accepted before it. An allocation
       in flight that matches is written invalid (section 8).
     - TBD
   * - 6
     - With 48 blocks in flight, a redirect at the block before the oldest
       compared the youngest block as not younger and squashed nothing.
     - Serious
     - A pointer is younger when it lies 1 to 48 positions after the other
       (section 4.2).
     - TBD
   * - 7
     - Taking the main direction at acceptance misaligns the override with a
       main predictor whose direction comes from its third stage.
     - Serious
     - The main direction and confidence are sampled in P2, and the bump
       values for both are computed ahead (sections 3.2 and 5.1).
     - TBD
   * - 8
     - A redirect of thread 1 one cycle after a full-log redirect of thread 0
       finishes about 27 cycles after it arrived.
     - Serious
     - Not adopted. Each rewind meets its bound from its own start, and a
       second set of eight count write ports would cost about 15,000 cells
       for two nearly simultaneous deep redirects. The back-to-back figure is
       measured and reported.
     - TBD
   * - 9
     - The P2 count chain and the T2 two-lane chain are one-cycle
       recurrences of about 27 and 28 levels against 21 to 24.
     - Serious
     - Lookahead: the bump values for both main directions and lane 1's
       outcomes are computed ahead, and the late inputs only select.
     - TBD
   * - 10
     - Retiring in T2 let 47 blocks plus the retire lag exceed 96 records, so
       one thread stalled its sibling.
     - Minor
     - Records retire in the commit's acceptance cycle, and the log-room
       term of ready looks only at the requesting thread (section 5.4).
     - TBD
   * - 11
     - The squash of the two youngest requests could hit the redirect point.
     - Minor
     - A redirect names only a block whose response was delivered in an
       earlier cycle, checked by an assertion in every run.
     - TBD
   * - 12
     - Control fields read late saw a register write one transaction early.
     - Minor
     - Fields are captured at acceptance, and a counter clear ignores the
       increments of older commits (sections 10 and 11).
     - TBD
   * - 13
     - The model could not tell which squashed predictions respond.
     - Minor
     - Squashed requests get no response (section 5.3), and the scoreboard
       compares every delivered response.
     - TBD
   * - 14
     - Forwarding served slot 0 only, so a block with a forward branch in
       slot 0 and the loop branch in slot 1 counted at half rate.
     - Minor
     - Bumps are forwarded from either slot into both by entry.
     - TBD
   * - 15
     - The cell estimate omitted the count writes, log reads and debug read.
     - Minor
     - About 150,000 cells, layout at a reduced size.
     - TBD
