.. ===========================================================================
.. microarchitecture.rst : Kalix-TG direction predictor microarchitecture
.. ===========================================================================

===================================
Kalix-TG Microarchitecture
===================================

1 Design
========

Kalix-TG is built as a lookup pipeline of three stages beside a commit
pipeline of four, around storage that either pipeline can read in every
cycle. The lookup pipeline (P0 to P2) hashes a request in P0, reads every
bank and the base table in P1 and selects the prediction in P2. The commit
pipeline (C0 to C3) reads the block's metadata record in C0, hashes it again
in C1, reads the entries in C2 and writes the trained entries in C3. The two
pipelines share no register, and the only resource that they contend for is
the single port of each tag RAM, which the allocation stall gives to the
commit pipeline.

The units and their state are listed below.

==================  ==========================================================
Unit                Function and state
==================  ==========================================================
``kx_tg_hist``      Both threads' history buffers, heads, folds and
                    checkpoints, with one rotator and fold tree set per thread
``kx_tg_hash``      Index and tag of every table for one slot, no state
``kx_tg_pred``      Lookup pipeline, ready registers, use-alternate rule and
                    record write
``kx_tg_bank``      One table of one slot: tag RAM, valid, counter, useful
                    and generation flops
``kx_tg_ram``       Single-port tag RAM wrapper
``kx_tg_base``      2,048 base counters with two reads and two writes
``kx_tg_meta``      Record file wrapper with the record valid bits
``kx_tg_update``    Commit pipeline, training rules, allocation, stall and
                    use-alternate counters
``kx_tg_regs``      APB4 slave, control, status and counters
``kx_tg_top``       Instances and wiring
==================  ==========================================================

2 Pipeline timing
=================

The cycles of a request accepted in cycle ``a`` and of a commit accepted in
cycle ``c`` are listed below.

=========  =========  ======================================================
Stage      Cycle      Work
=========  =========  ======================================================
P0         ``a``      Insertion of the request's bits, folds after it, hash
                      of both slots, checkpoint write
P1         ``a + 1``  Bank and base reads from registered indices, sample of
                      ``CTRL.EN`` and of the use-alternate decision
P2         ``a + 2``  Tag compare, provider and alternate, direction and
                      confidence, response, record write
C0         ``c``      Record read
C1         ``c + 1``  Training slots, stall decision, hash from the record
                      folds
C2         ``c + 2``  Entry and base counter reads
C3         ``c + 3``  Forwarding, training rules, allocation choice, writes,
                      event counts
=========  =========  ======================================================

A commit's writes land at the end of C3, the same edge at which a lookup in
P1 samples the state, so a lookup accepted in ``c + 2`` reads the old values
and one accepted in ``c + 3`` the new ones without any forwarding into the
lookup pipeline. The tag write of an allocation is also made in C3, and the
stall raised in C1 keeps the request of ``c + 2`` out, so no lookup reads a
bank in that cycle. Commit ``c + 1`` reads its entries in C2 before commit
``c`` writes them, and C3 forwards the previous commit's writes from a
registered copy. Commit ``c + 2`` already reads the written flops, so one
level of forwarding is enough.

3 Global history (kx_tg_hist)
=============================

3.1 Structure
-------------

kx_tg_hist holds the speculative history of both threads. Each thread has
its own buffer, head pointer, checkpoints, fold registers, repair rotator,
window register and fold trees, so the two threads never share a path and
can be repaired in the same cycles. The logic of one fold is placed in
kx_tg_hist_fold, which is instanced once per thread, table and fold kind
(24 instances). Every other piece of logic is in kx_tg_hist, in one
generate block per thread.

A request is handled in its acceptance cycle P0. The request's bits are
written into the buffer and the folds after the insertion are formed from
the fold registers, the request's count and direction, and the bits that
leave each window. These folds drive ``fold_index`` and ``fold_tag`` and are
written into the fold registers at the end of the cycle. The head after the
insertion is written into the checkpoint of the request's index. A redirect
restores the head from a checkpoint and starts a repair of two cycles that
rebuilds every fold of the thread from the buffer.

3.2 Ports
---------

The ports are listed below. Lane ``t`` of a two-lane field is bit ``t`` or
bits ``6*t+5:6*t``.

==================  ===================  ===  ==========  ============================================
Port                Width                Dir  Peer        Meaning
==================  ===================  ===  ==========  ============================================
``req_accept``      1                    in   pred        A request is accepted this cycle (P0)
``req_thread``      1                    in   top port    Its thread, ``s_req_thread``
``req_index``       6                    in   top port    Its FTQ index, ``s_req_ftq[5:0]``
``req_count``       2                    in   top port    ``s_req_hist_count``
``req_dir``         1                    in   top port    ``s_req_hist_dir``
``fold_index``      ``4*IDX_W``          out  pred        ``FI_i`` of table ``i`` at ``[i*IDX_W +:
                                                          IDX_W]``, after the insertion
``fold_tag``        48                   out  pred        ``FC_i`` of table ``i`` at ``[i*12 +: 12]``,
                                                          after the insertion
``rdr_take``        2                    in   pred        Redirect of thread ``t``, gated after reset
``rdr_index``       12                   in   top port    FTQ index of each lane's point
``repair``          2                    out  regs        Thread ``t`` is in ``r + 1`` or ``r + 2`` of
                                                          a redirect in ``r``, from registers
==================  ===================  ===  ==========  ============================================

``fold_index`` and ``fold_tag`` are combinational and belong to
``req_thread`` in every cycle. They are the lookup folds only in a cycle
with ``req_accept`` high.

3.3 State
---------

The state of one thread is listed below, with ``N = 2**HIST_W``. Every
register except the window is cleared by reset.

==================  ======================  ========  ==========================================
Register            Bits per thread         Default   Content
==================  ======================  ========  ==========================================
``buffer_reg``      ``N``                   256       History buffer ``buf[t]``
``head_reg``        ``HIST_W``              8         Head pointer ``head[t]``
``ckpt_reg``        ``FTQ_DEPTH*HIST_W``    384       Checkpoint per FTQ index below
                                                      ``FTQ_DEPTH``, at ``[e*HIST_W +: HIST_W]``
``fi_reg``          ``4*IDX_W``             32        ``FI_i`` of the four tables
``ft_reg``          48                      48        ``FT_i``, 12 bits each
``fu_reg``          44                      44        ``FU_i``, 11 bits each
``window_reg``      ``LEN4``                120       ``h[0]`` to ``h[LEN4-1]`` at the restored
                                                      head, bit ``j`` is ``h[j]``
``rotate_reg``      1                       1         Rotate cycle ``r + 1``
``tree_reg``        1                       1         Tree cycle ``r + 2``
==================  ======================  ========  ==========================================

Thread ``t`` of each register is at ``[t*W +: W]`` for the per-thread width
``W``, and table ``i`` of a fold register at ``[i*w +: w]`` within it. The
fold bits at and above ``Li`` of a fold wider than its window (``FT_1`` and
``FU_1`` at the default sizes) are held at zero and are removed by
synthesis. The default sizes give 894 flops per thread, of which 887 remain
after the seven constant fold bits are removed. The window register is
loaded before every read and needs no reset.

3.4 Insertion and fold update
-----------------------------

A request of count 1 writes ``req_dir`` at ``head``. A request of count 2 or
3 writes 0 at ``head`` and ``req_dir`` at ``head + 1``. The head advances by
the number of bits. The write enables are decoded from ``head_reg``, and the
request's inputs only gate them.

A fold ``F`` of width ``w`` over ``L`` bits is updated as below, with
``rotl`` a left rotation within ``w`` bits and ``e(k)`` the one-hot value of
bit ``k``.

=========  ===================================================================
Count      Next fold
=========  ===================================================================
0          ``F``
1          ``rotl(F, 1) ^ dir*e(0) ^ h[L-1]*e(L mod w)``
2, 3       ``rotl(F, 2) ^ dir*e(0) ^ h[L-1]*e((L+1) mod w) ^ h[L-2]*e(L mod w)``
=========  ===================================================================

The bits that leave the window, ``h[L-1] = buf[head - L]`` and
``h[L-2] = buf[head - L + 1]``, are read through two fixed rotations of the
buffer per table, so each is an ``N``:1 select addressed by ``head_reg``
alone. The three candidates of each fold are formed from registers. The
request's count picks one of them with a 3:1 select, and the direction is
then XORed into bit 0. ``FC_i = FT_i ^ (FU_i << 1)`` adds one XOR, and the
thread select is the last 2:1 stage. From the port inputs the P0 path is
therefore the count select, two XOR levels and the thread select before
the hash of kx_tg_pred. From the registers it is the ``HIST_W`` select levels
of the leaving bits and one XOR ahead of the count select.

The fold registers of the request's thread take the new folds at the end of
the acceptance cycle. A request accepted in a redirect cycle also updates
them, and the repair then overwrites them.

3.5 Checkpoints
---------------

A request with an index below ``FTQ_DEPTH`` writes its head after the
insertion into the checkpoint of its thread and index. A request with a
larger index writes none. The write takes place whatever the same cycle's
redirects do.

A redirect of thread ``t`` in cycle ``r`` reads checkpoint ``rdr_index[t]``
through a 64:1 select on the port index (entries at and above ``FTQ_DEPTH``
read zero and are not used) and writes it into ``head_reg`` at the end of
``r``. The read sees the checkpoints as they were at the start of ``r``, so
a request of the same index in ``r`` does not affect it. A redirect with an
index of ``FTQ_DEPTH`` or above keeps the head, which then takes the value
after the insertion of any request of the thread in ``r``. The buffer is
never written by a redirect, and the bits of a request in ``r`` stay in it.

3.6 Repair
----------

A repair of thread ``t`` follows the redirect cycle as listed below.

=========  ==========================================================================
Cycle      Action
=========  ==========================================================================
``r``      ``rdr_take[t]``. The request of the cycle, of either thread, writes its
           bits and checkpoint. ``head_reg`` takes the checkpoint at the end of ``r``.
``r + 1``  ``repair[t]`` and ``rotate_reg[t]`` high. The buffer is rotated right by
           ``head_reg`` in ``HIST_W`` stages of 2:1 selects, and ``h[0]`` to
           ``h[LEN4-1]`` are written into ``window_reg`` at the end of ``r + 1``.
``r + 2``  ``repair[t]`` and ``tree_reg[t]`` high. Every fold is formed from
           ``window_reg`` by a fixed XOR tree (bit ``k`` of a fold of width ``w``
           over ``L`` bits XORs ``window_reg[j]`` for ``j < L``, ``j mod w = k``)
           and written at the end of ``r + 2``.
``r + 3``  ``repair[t]`` low. A request of ``t`` is looked up with the repaired
           folds.
=========  ==========================================================================

kx_tg_pred holds the ready of ``t`` low in ``r + 1`` and ``r + 2``, so
neither the buffer nor the head of ``t`` changes while the repair runs.
``rotate_reg`` takes ``rdr_take`` and ``tree_reg`` takes ``rotate_reg`` in
every cycle, so a further redirect of ``t`` in ``r + 1`` or ``r + 2``
restarts the sequence from its own cycle. The tree write of the earlier
redirect is then overwritten by the later one, and ``repair[t]`` stays high
until two cycles after the last redirect. The tree write takes priority
over a request's update, which cannot occur in ``r + 2``. The other thread
is not affected and can run its own repair in the same cycles.

The deepest tree XORs 15 bits (``FI_4`` over 120 bits), four XOR levels
from the window register. The rotator is ``HIST_W`` levels of 2:1 selects
from the buffer and head registers.

3.7 Reset
---------

Reset clears the buffers, heads, checkpoints, fold registers and both repair
stages, which gives the folds of an all-zero history. A request or redirect
sampled while ``rst_n`` is low is ignored. ``rdr_take`` is gated low in cycle
0 by kx_tg_pred, and a request cannot be accepted in cycle 0.

3.8 Limits
----------

The unit needs the parameter rules below, besides the rule of the
specification that keeps ``2 * FTQ_DEPTH + LEN4 + 2`` at or below ``N``.

* Every length of 2 or more, because the leaving bit ``h[L-2]`` must lie in
  the window.
* ``LEN1``, ``LEN2`` and ``LEN3`` at or below ``LEN4``, which sets the window
  width, and ``LEN4`` below ``N``.
* ``IDX_W`` of 3 or more, because a two-bit rotation needs three fold bits.

3.9 Verification
----------------

kx_tg_hist_chk is bound to kx_tg_hist. It keeps a shadow buffer, head and
checkpoints per thread built from the unit's ports, and a sequence model
of the surviving path per thread, and it checks the properties below. The
sequence property holds for legal traffic only. It is switched off for the
thread until reset by a redirect to an index at or above ``FTQ_DEPTH``, to
an index not requested since a cut below its recorded length, or to a point
whose bits the unit's buffer may have lost because the path reached more
than ``N - LEN4`` bits past it since.

================  ==============================================================  =======
Property          Statement                                                       Formal
================  ==============================================================  =======
accept_repair     No request of a thread is accepted while ``repair`` of the      assumed
                  thread is high
lookup            At every accepted request outside a repair, ``fold_index`` and  proved
                  ``fold_tag`` equal the folds of the shadow after the insertion
repair_window     ``repair[t]`` is high exactly in ``r + 1`` and ``r + 2`` of     proved
                  every redirect ``r`` of ``t``
repair_stages     ``rotate_reg`` and ``tree_reg`` are ``rdr_take`` delayed by     proved
                  one and two cycles
state             Buffer, head and checkpoints equal the shadow                   proved
fold_regs         Outside a repair, the fold registers equal the folds of the     proved
                  unit's buffer at its head
window            In a tree cycle that is not also a rotate cycle,                proved
                  ``window_reg`` holds the ``LEN4`` most recent bits of the
                  buffer at its head
repaired          In the first cycle after a repair the fold registers equal the  proved
                  folds of the shadow history at the restored head
sequence          At every accepted request of a tracked thread, the ``LEN4``     no
                  most recent bits and the head equal those of the surviving
                  path
================  ==============================================================  =======

The proof runs on kx_tg_hist alone at ``FTQ_DEPTH`` 4, ``IDX_W`` 3,
``HIST_W`` 5 and lengths 2, 3, 11 and 13. These lengths cover a window
shorter than, equal to and longer than each fold width (3, 11 and 12). All
inputs are free except for the first cycle, which is a reset, and the rule
that no request of a repairing thread is accepted. The properties are
written once as concurrent assertions in the checker and once as single
expressions in the formal harness. The proof is a one-step k-induction in
which the state, fold register and window properties are the strengthening
invariants, and a cover task shows that the harness reaches a request right
after a repair with history in its folds, a redirect during a repair and
both threads repairing at once.

The unit testbench drives kx_tg_hist with a model written from the
specification, a plain buffer and head per thread whose folds are formed
from their definition at every request. It checks ``fold_index`` and
``fold_tag`` at every accepted request and ``repair`` in every cycle. It
emulates the FTQ of each thread, so that the redirect points of its legal
traffic are blocks in flight. The tests are listed below. Each runs at the
default sizes and at a small size (``FTQ_DEPTH`` 8, ``IDX_W`` 5, ``HIST_W``
6, lengths 3, 7, 12 and 30) from random initial state, with the checker
bound.

====================  ==========================================================
Test                  Traffic
====================  ==========================================================
reset_zero            Folds of an empty history after reset from random state
insert_counts         Every count with no redirect over many buffer wraps
count_three           Random traffic with most counts at 3
redirect_distance     A full FTQ of one thread redirected to every distance while
                      the other thread requests
full_oldest           ``FTQ_DEPTH`` blocks of two bits each repaired to the
                      oldest, at varying buffer positions across the wrap
same_cycle            Redirect with a request of its own thread, of the same
                      index and of another, and beside the other thread
both_threads          Both threads redirected in one cycle, with and without a
                      request
back_to_back          Two to four redirects of one thread in consecutive cycles
index_high            Requests and redirects with indices at and above
                      ``FTQ_DEPTH``, with and without a request in the cycle
wrap                  Random traffic of mostly deep redirects across the wrap
reset_traffic         Random traffic with resets at random times, also during
                      repairs
illegal_points        Redirects to never requested, dead and random indices
random                Mixed random traffic, seeds 1 to 4
====================  ==========================================================

The results of the runs are listed below.

==============================  =====================================================
Run                             Result
==============================  =====================================================
Unit testbench                  32 runs (16 per size), 32 passed, 3 min 5 s with
                                one job
Formal proof (prove)            Unbounded proof by k-induction (depth 2, smtbmc with
                                bitwuzla), 79 s
Formal cover (reach)            All three covers reached within 10 cycles, 14 s
Lint                            Verilator ``-Wall`` with and without the checker at
                                the default, formal and small sizes, and slang
                                ``-Werror``, no warning and no waiver
==============================  =====================================================

The times were taken on a shared 8-core machine under load from other jobs.

4 Prediction pipeline
=====================

The prediction pipeline is kx_tg_pred with one kx_tg_pred_slot per slot. It
accepts at most one request per cycle, looks it up in the cycle after
acceptance and responds in the cycle after that. Each stage holds at most
one request, and a stage register is loaded only when a request enters the
stage.

4.1 Stages
----------

The work of each stage is listed below, with ``a`` the acceptance cycle.

=====  =======  ==============================================================
Stage  Cycle    Work
=====  =======  ==============================================================
P0     ``a``    Acceptance, two kx_tg_hash instances on the folds that
                kx_tg_hist gives after the request's insertion, bank order of
                the indices and tags, squash by a redirect of the thread
P1     ``a+1``  Bank and base lookup addressed from the P1 registers, samples
                of ``CTRL.EN`` and the use-alternate decision of the thread,
                record index check, squash by a redirect of the thread
P2     ``a+2``  Tag compare, provider and alternate select, use-alternate
                rule, direction and confidence, response, record write
=====  =======  ==============================================================

Bank ``b`` holds table ``b/2 + 1`` of slot ``b%2``. The hash instances give
their results per slot and table, and P0 reorders them into bank order, so
every P1 address and every P2 compare tag comes straight from one register
field.

4.2 Registers
-------------

The pipeline registers are listed below. Only the valid bits and the ready
state are reset. The data registers are loaded with their stage's valid
condition (``req_accept`` for P1, the P1 valid bit for P2) and are read only
under the matching valid bit.

=======================  ====================  ===============================
Register                 Width                 Content
=======================  ====================  ===============================
``live_reg``             1                     Set at the end of cycle 0
``ready_reg``            2                     Ready of each thread
``rdr_prev_reg``         2                     ``rdr_take`` of the last cycle
``stall_reg``            1                     The cycle is an allocation stall
``p1_valid_reg``         1                     Request in P1, not squashed in P0
``p1_thread_reg``        1                     Thread
``p1_ftq_reg``           7                     FTQ pointer
``p1_slot_valid_reg``    2                     Slot valid bits
``p1_base_index_reg``    2 x ``BASE_W``        Base index per slot
``p1_bank_index_reg``    8 x ``IDX_W``         Index per bank
``p1_bank_tag_reg``      8 x 12                Tag per bank
``p1_fold_index_reg``    4 x ``IDX_W``         ``FI_i`` of the lookup
``p1_fold_tag_reg``      4 x 12                ``FC_i`` of the lookup
``p2_valid_reg``         1                     Request in P2, not squashed
``p2_thread_reg``        1                     Thread
``p2_ftq_reg``           7                     FTQ pointer
``p2_slot_valid_reg``    2                     Slot valid bits
``p2_bank_tag_reg``      8 x 12                Tag per bank
``p2_fold_index_reg``    4 x ``IDX_W``         ``FI_i`` for the record
``p2_fold_tag_reg``      4 x 12                ``FC_i`` for the record
``p2_en_reg``            1                     ``CTRL.EN`` at the end of P1
``p2_alt_allow_reg``     1                     Use-alternate counter of the
                                               thread at 8 or above, at the
                                               end of P1
``p2_record_reg``        1                     FTQ index below ``FTQ_DEPTH``
=======================  ====================  ===============================

The folds are carried to P2 because the record stores the folds that the
request was hashed with, and kx_tg_hist has moved on by then.

4.3 Ready and qualification
---------------------------

The ready bit of thread ``t`` is ``ready_reg[t]`` gated by ``rst_n``. At the
end of every cycle outside reset the register is loaded as the expression
below, and reset clears it.

``ready_reg[t] <= !(rdr_take[t] || rdr_prev_reg[t] || stall_set)``

The ready bit is therefore low in reset, in cycle 0, in the cycle after
``stall_set``, and in the two cycles after ``rdr_take[t]``. A redirect in
either of those two cycles extends the low window from its own cycle. The
gate by ``rst_n`` holds the ready bits low in the first reset cycle of a
reset under traffic, before the register has been cleared.
``req_accept`` is ``s_req_valid`` and the ready bit of ``s_req_thread``.

``rdr_take`` and ``cmt_take`` are ``s_rdr_valid`` and ``s_cmt_valid`` gated
by ``live_reg`` and ``rst_n``, so both are low in reset and in cycle 0.
``stall`` is ``stall_reg``, the registered ``stall_set``.

Because a request is accepted in a stall cycle only if the ready bit is
high, no request is accepted in the cycle after ``stall_set``, and no bank
lookup takes place in the cycle after the stall, which is the cycle of the
allocation's tag write.

4.4 Squash
----------

A redirect of thread ``t`` in cycle ``r`` squashes the request of ``t``
accepted in ``r`` by clearing its P1 valid bit, and the request of ``t`` in
P1 by clearing its P2 valid bit. Both compare ``rdr_take`` with the thread
of the stage. A request squashed in P1 still drives its bank and base
lookup in ``r``, because the lookup enable comes from the P1 valid bit
alone and is kept off the input path of ``s_rdr_valid``. Its entries are
read and ignored. A squashed request gives no response and writes no
record, and the response of a request already in P2 in ``r`` is given.

4.5 P1 and precomputation
-------------------------

In P1 the lookup addresses come from flops, and P1 adds only the thread
select of the use-alternate counter, its compare with 8, and the compare of
the FTQ index with ``FTQ_DEPTH``, all registered into P2. The entry fields
(valid, counter, useful, generation) and the base counters are registered
inside kx_tg_bank and kx_tg_base at the end of P1, so kx_tg_pred sees them
only in P2, as flop outputs. Their decode into per-table direction,
confidence and new bit takes two to three gates from those flops and
settles while the tag RAM is still being read, so it is off the critical
path although it is done in P2.

4.6 P2 select and critical path
-------------------------------

Each kx_tg_pred_slot compares the four bank tags with the P2 tags. A table
hits when its entry is valid, its tag is equal and ``p2_en_reg`` is set, so
with ``CTRL.EN`` clear no table hits and the provider and the alternate are
the base counter. The hit vector is scanned from T4 down into two one-hot
selects. The provider is the first hit, and the alternate is a hit with
exactly one hit above it. The base counter is the provider when no table
hits and the alternate when at most one does. Provider code, generation,
new bit, directions and confidences are then AND-OR selects over four
tables and the base.

The alternate decides when the provider is new and ``p2_alt_allow_reg`` is
set. Direction and confidence of the slot are then a two-way mux of the
alternate's and the provider's values. The response fields are the slot
values gated by the slot valid bit and the P2 valid bit, and every response
field is 0 without a response.

The critical path starts at the tag RAM output, about 220 ps after the clock,
and runs through the 12-bit compare, the provider scan, the new-bit select,
the direction mux and the slot gate to ``m_rsp_dir`` and ``m_rsp_conf``,
which must leave 375 ps of output delay. The record write to kx_tg_meta
follows the same compare and select but ends at a register file input. The
P0 path is the input delay, the fold update in kx_tg_hist and the hash XOR,
and kx_tg_pred adds no logic to it beyond the hash instances. The timed
margins of these paths are given in section 14.

4.7 Record
----------

The record written in P2 holds both slots' lookups whatever their valid
bits. Its fields are listed below for slot ``s``, at bit ``9*s`` plus the
offset given.

======  =====  ===============================================================
Offset  Width  Field
======  =====  ===============================================================
0       3      Provider code (0 for the base, 1 to 4 for T1 to T4)
3       2      Provider entry's generation, 0 for the base
5       1      Provider new (tagged, counter 3 or 4, useful clear)
6       1      The alternate decided
7       1      Provider direction
8       1      Alternate direction
======  =====  ===============================================================

Table ``i`` (0 for T1) follows at bit ``18 + i*(IDX_W + 12)``, ``FI_i`` in
the low ``IDX_W`` bits and ``FC_i`` above. ``meta_wr_en`` is the P2 valid
bit and ``p2_record_reg``, so an FTQ index of 48 or above responds and
writes nothing.

4.8 Checker
-----------

The bound checker kx_tg_pred_chk keeps its own history of the port signals
and its own copy of each accepted request's tags and folds, and checks the
properties listed below.

=========================  ===================================================
Property                   Rule
=========================  ===================================================
``a_ready``                Ready equals the reset, cycle 0, stall and redirect
                           rule in every cycle, reset included
``a_accept``               ``req_accept`` is the valid bit and the ready bit
                           of the request's thread
``a_rdr_take``,            Port valids gated low in reset and cycle 0
``a_cmt_take``
``a_stall``                ``stall`` is high in the cycle after ``stall_set``
``a_lookup``,              Lookup exactly in the cycle after an acceptance
``a_base_lookup``          that was not squashed in P0
``a_lookup_after_stall``   No bank lookup two cycles after ``stall_set``
``a_response_reset``       No response after a clock edge with ``rst_n`` low
``a_response_given``       A request not squashed responds two cycles after
                           acceptance with its thread, pointer and slot bits
``a_response_origin``      Every response belongs to such a request
``a_squash``               A squashed request gives no response and no record
``a_response_idle``        Every response field is 0 without a response
``a_record_index``,        Record written exactly for a response whose index
``a_record_write``         is below ``FTQ_DEPTH``
``a_record_block``         Record thread, index and folds of the lookup
``a_provider_longest``     Recorded provider is the longest hit and its
                           generation that of the provider entry
``a_provider_port``        ``m_rsp_provider`` is the recorded provider for a
                           valid slot
``a_provider_dir``         Recorded provider direction from the provider
                           counter
``a_alternate_dir``        Recorded alternate direction from the second
                           longest hit, or the base counter
``a_alternate_rule``       New bit and alternate decision follow the rule
``a_slot_dir``             Direction and ``m_rsp_alt`` follow the record
``a_slot_idle``            Every field of an invalid slot is 0
``a_record_width``         ``REC_W`` matches the record layout
=========================  ===================================================

5 Storage
=========

5.1 Storage map
---------------

Every piece of state that a commit updates from its own current value is
held in flops, so a counter or a useful bit can be read and written in any
cycle. The tags are written only by an allocation, which knows the whole new
word, so they sit in single-port RAM. The metadata records are written once
per response and read once per commit, which a 1R1W register file serves.
The storage at the default sizes is listed below.

==========================  ============  ===============  ===================  =====
State                       Unit          Size             Storage              Reset
==========================  ============  ===============  ===================  =====
Tags                        kx_tg_bank    8 x 256 x 12     8 tag RAMs           no
Valid, counter, useful,     kx_tg_bank    8 x 256 x 7      flops (14,336)       0
generation
Lookup entry registers      kx_tg_bank    8 x 7            flops                0
Base counters               kx_tg_base    2,048 x 2        flops (4,096)        1
Base lookup registers       kx_tg_base    2 x 2            flops                1
Metadata records            kx_tg_meta    2 x 48 x 98      register file pair   no
Record valid bits           kx_tg_meta    2 x 48           flops                0
Read valid register         kx_tg_meta    1                flop                 0
==========================  ============  ===============  ===================  =====

The tag RAMs and the records are never used without a valid entry or a
valid record, so they need no reset. Note that reset does not change them,
so a tag written before a reset is read back unchanged after it.

5.2 Macro mapping
-----------------

With ``KX_TG_MACRO`` defined the RAMs map to the ASAP7 platform macros
below. The simulation build uses behavioural arrays with the same port
timing.

==================  ======================  ================================  ==============
Wrapper             Macro                   Word                              Use of macro
==================  ======================  ================================  ==============
``kx_tg_ram``       1 x fakeram7_256x32     one 12-bit tag per 32-bit word,   256 of 256
                    per bank                upper 20 bits written as zero     words
``kx_tg_meta``      2 x fakeregfile_128x64  one 98-bit record per 128-bit     96 of 128
                    side by side            pair, upper 30 bits written as    words
                                            zero
==================  ======================  ================================  ==============

Neither macro has a write mask in use (the register file's mask is tied to
all ones), so every write stores the whole word and the spare bits are never
read. A bank smaller than 256 entries (``IDX_W`` below 8) keeps the
macro and drives its top address bits with zero. The record address is
``{thread, index}``, so thread 1 starts at word 64 and words 48 to 63 and
112 to 127 stay unused. A shape that no macro holds (``IDX_W`` above 8, or
a record wider than 128 bits) stops the macro build at an undefined module
rather than falling back to flops.

The flow gets the pins and timing of both macros from their LEF and Liberty
files. The platform's Verilog model of fakeregfile_128x64 has the pin names
of a single-port RAM, which do not match its LEF, so it is not used. The
macro build is simulated and linted with models of the two macros in the
testbench tree, written from the Liberty pins and read timing (section 7).

6 kx_tg_hash
============

kx_tg_hash forms the base index and the index and tag of every tagged table
for one slot from the block address ``pc``, the slot offset ``off``, the
thread and the table folds. It holds no state and is a single level of XOR
gates of three or four inputs. kx_tg_pred has two instances in P0 on the
folds after the request's insertion, and kx_tg_update two in C1 on the folds
of the record.

With ``p = {pc, off}`` (PC bits 38:1) and ``t`` the thread, the outputs are
the ones below, for table ``i`` = 1 to 4 at bits ``(i-1)*IDX_W`` of
``index`` and ``(i-1)*12`` of ``tag``.

==============  ==============================================================
Output          Value
==============  ==============================================================
``base_index``  ``p[BASE_W-1:0] ^ p[2*BASE_W-1:BASE_W] ^ (t << (BASE_W-1))``
``index`` i     ``p[IDX_W-1:0] ^ p[IDX_W+i +: IDX_W] ^ FI_i ^ (t << (IDX_W-1))``
``tag`` i       ``p[11:0] ^ p[12+2*i +: 12] ^ FC_i ^ (t << 11)``
==============  ==============================================================

At the default sizes the hashes read bits 31:0 of ``p``, so PC bits 38:33
do not take part, and the lint waiver of the unused bits says so.

7 kx_tg_bank
============

7.1 Design
----------

A bank holds the 256 entries of one table for one slot. The valid bit,
counter, useful bit and generation of every entry are flops, and the tag is
in a kx_tg_ram behind one port. The bank has a lookup port, a combinational
commit read port and one write port, and every write lands at the end of its
cycle, so both read ports see the entries as they stood at the start of the
cycle.

7.2 Timing
----------

The ports of a bank work in the cycles below.

=============  =========  =====================================================
Port           Cycle      Behaviour
=============  =========  =====================================================
Lookup         P1         ``lk_index`` selects an entry, whose flop fields are
                          registered at the end of P1 while the tag RAM reads
                          the same index
Lookup         P2         ``lk_valid``, ``lk_ctr``, ``lk_useful`` and
                          ``lk_gen`` come from the lookup register and
                          ``lk_tag`` from the RAM's output register
Commit read    C2         ``cr_*`` of the entry at ``cr_index``, combinational
Write          C3         ``wr_en`` writes the four flop fields of
                          ``wr_index`` at the end of the cycle. ``wr_tag_en``
                          also writes ``wr_tag`` into the RAM
=============  =========  =====================================================

The lookup register is loaded only in a cycle with ``lk_en`` and is reset
to zero. A write in the lookup cycle to the looked-up entry is not seen by
that lookup, and a commit read in the write cycle returns the old entry.
Outside the cycle after a lookup ``lk_tag`` has no meaning.

Every port decodes its index in two halves of 16 lines each, so each entry
needs one two-input AND per port. A read port ORs the selected bits of each
of the 7 fields over the 256 entries, which synthesizes to about a quarter
fewer cells than a multiplexer tree per bit.

7.3 Tag RAM port
----------------

The RAM is enabled in a cycle with ``lk_en`` or ``wr_tag_en`` and writes in a
cycle with ``wr_tag_en``. The allocation stall keeps every lookup out of a
tag write cycle, so the address is chosen by ``lk_en`` (``lk_index`` when it
is set, ``wr_index`` otherwise). That gives the same address in every cycle
that uses the RAM as a choice by ``wr_tag_en``, and it keeps the late
allocation decision of C3 off the macro's address pins. ``wr_tag_en`` still
drives the enable and write enable. A cycle with both enables is a
violation that the bound checker flags.

7.4 Checker
-----------

kx_tg_bank_chk keeps a shadow copy of the flop fields and of every tag
written since reset. It asserts the rules below.

==============================  ==============================================
Assertion                       Rule
==============================  ==============================================
``a_no_lookup_in_tag_write``    ``lk_en`` and ``wr_tag_en`` are never high
                                together
``a_tag_with_write``            ``wr_tag_en`` is high only with ``wr_en``
``a_valid_with_tag``            A write that makes an invalid entry valid
                                writes its tag
``a_lookup_entry``              The P2 fields equal the shadow entry at the
                                lookup
``a_lookup_tag``                The P2 tag equals the last tag written to the
                                entry, once one has been written since reset
``a_commit_entry``              The commit read equals the shadow entry
==============================  ==============================================

The controls, and the data of every enabled port, must also be known.

8 kx_tg_ram
===========

The wrapper has the parameters ``DEPTH`` and ``WIDTH`` and the ports
``clk``, ``ram_ce``, ``ram_we``, ``ram_addr``, ``ram_wdata`` and
``ram_rdata``. A cycle with ``ram_ce`` and ``ram_we`` writes the whole word
at ``ram_addr``. A cycle with ``ram_ce`` alone reads it into an output
register, so the word is on ``ram_rdata`` in the next cycle. The behavioural
array keeps its output register until the next read, while the macro
defines no output after a write or an idle cycle. The design reads
``ram_rdata`` only in the cycle after a read. With ``KX_TG_MACRO`` defined
the array maps to one fakeram7_256x32 for ``DEPTH`` up to 256 and
``WIDTH`` up to 32 (section 1.2).

9 kx_tg_base
============

The base table holds 2**``BASE_W`` two-bit counters in flops, each reset
to 1. Its ports are listed below.

=============  =========  =====================================================
Port           Cycle      Behaviour
=============  =========  =====================================================
Lookup         P1         Both slots' counters at ``lk_index`` are registered
                          at the end of P1 with ``lk_en``
Lookup         P2         ``lk_ctr`` from the lookup register, reset to 1
Commit read    C2         ``cr_ctr`` of both slots, combinational
Write          C3         ``wr_en`` of each slot writes its counter at the end
                          of the cycle
=============  =========  =====================================================

Slot 1 is written after slot 0, so on an equal index the counter takes
slot 1's value. Each of the two write ports and four read ports decodes its
index in halves of 5 and 6 bits, so each counter needs one AND per port. A
read port ORs the selected bits of the 2,048 counters. kx_tg_base_chk keeps a shadow table with
the same write order and asserts that every lookup and commit read returns
its counter.

10 kx_tg_meta
=============

10.1 Design
-----------

kx_tg_meta holds one 98-bit record (``REC_W`` = 18 + 4 x (``IDX_W`` + 12))
per thread and FTQ index below ``FTQ_DEPTH``, and a valid bit per record in
flops. The valid bits are cleared by reset and set by a write, and a write
to an index of ``FTQ_DEPTH`` or above is dropped. The record storage is not
reset.

10.2 Timing
-----------

The ports are listed below.

==========  =========  ========================================================
Port        Cycle      Behaviour
==========  =========  ========================================================
Write       P2         ``wr_data`` is stored and the record's valid bit set at
                       the end of the cycle
Read        C0         ``rd_en`` with ``rd_thread`` and ``rd_index``
Read        C1         ``rd_data`` from the read register of the storage, and
                       ``rd_valid`` from a flop
==========  =========  ========================================================

``rd_valid`` is set in C1 only for a read in C0 for which all of the
following hold: the record's valid bit was set at the start of C0, the index
is below ``FTQ_DEPTH``, and no write to the same thread and index took place
in C0. The read of a record that is written in the same cycle is therefore
invalid, whatever data it returns, and the register file may return
unknown data for it. ``rd_data`` has meaning only with ``rd_valid``.

In the simulation build each thread has an array of ``FTQ_DEPTH`` records
with a read register loaded in a cycle with ``rd_en``. In the macro build
the register file pair reads on the clock edge that samples ``raddr_in``,
as its Liberty file times it (218 ps clock to output).

10.3 Checker
------------

kx_tg_meta_chk keeps a shadow copy of every record written since reset. It
asserts that no write has an index of ``FTQ_DEPTH`` or above, that
``rd_valid`` is set exactly when the shadow predicts it, and that every read
with ``rd_valid`` returns the record last written to that thread and index.

11 Macro models
===============

The macro build of the testbench and of lint uses models of
fakeram7_256x32 and fakeregfile_128x64 written from their LEF pins and
Liberty read timing. Both start with random contents and have no reset. The
output register is loaded on the clock edge that samples the address. The
cases that the Liberty files leave undefined give unknown read data, as
listed below.

======================  =====================================================
Model                   Read data unknown after
======================  =====================================================
fakeram7_256x32         a write cycle or a cycle without ``ce_in``
fakeregfile_128x64      a cycle without ``ren_in``, or a read of the word
                        written at the same edge
======================  =====================================================

The register file model writes the bits selected by ``wmask_in``. Its
collision check assumes that ``rclk`` and ``wclk`` are the same clock, as
they are in kx_tg_meta.

12 Commit pipeline
==================

The commit pipeline is kx_tg_update with one kx_tg_update_slot per slot. It
takes one commit per cycle in four stages (C0 to C3), each holding at most
one commit, and trains both slots of a block in its last stage. Only the
valid bits, the training decisions and the use-alternate counters are reset.
The data registers are loaded in every cycle and are used only under the
valid bits of their stage.

12.1 Stages
-----------

The work of each stage is listed below, with ``c`` the cycle of
``cmt_take``.

=====  =======  ==============================================================
Stage  Cycle    Work
=====  =======  ==============================================================
C0     ``c``    ``meta_rd_en`` with the thread and FTQ index of the port,
                commit fields registered
C1     ``c+1``  Training slots from ``meta_rd_valid``, ``ctrl_en``, the slot
                valid bits and the outcomes, predicted direction, rule 3
                decision and ``stall_set``, provider decode, two kx_tg_hash
                instances on the record folds and the committed address
C2     ``c+2``  ``bank_cr_index`` and ``base_cr_index`` from the C2
                registers, entry and counter reads registered, forwarding
                index compares, use-alternate case of each thread
C3     ``c+3``  Forwarding select, rules 1 to 3 and the allocation choice in
                kx_tg_update_slot, ``bank_wr_*`` and ``base_wr_*``,
                use-alternate update, events
=====  =======  ==============================================================

Every write of a commit lands at the end of C3. A lookup reads the entries
at the end of its P1, so a request accepted in ``c + 2`` sees the old values
and one accepted in ``c + 3`` the new ones. The use-alternate counters are
updated at the same edge and are read by kx_tg_pred at the same boundary.

12.2 Registers
--------------

The pipeline registers are listed below. The registers marked reset are
cleared by ``rst_n``, and the others are data that only a reset register
qualifies.

=========================  ==================  =====  ==========================
Register                   Width               Reset  Content
=========================  ==================  =====  ==========================
``c1_valid_reg``           1                   yes    Commit in C1
``c1_*_reg``               1 + 34 + 2 + 8 + 2  no     Thread, block address,
                                                      slot valid bits, offsets,
                                                      outcomes
``c2_valid_reg``,          1                   yes    Commit in C2 and C3
``c3_valid_reg``
``c2_train_reg``,          2                   yes    Training slots
``c3_train_reg``
``c2_misp_reg``,           2                   yes    Mispredicted training
``c3_misp_reg``                                       slots
``c2_need_reg``,           2                   yes    Rule 3 applies (the slot
``c3_need_reg``                                       raised the stall)
``c2_alt_up_reg``,         2 + 2               yes    Use-alternate step of each
``c2_alt_down_reg``                                   slot
``c3_alt_case_reg``        2 x 6               yes    Use-alternate case of each
                                                      thread
``c*_prov_table_reg``      2 x 4               no     Tagged provider, one-hot
``c*_base_prov_reg``       2                   no     Base provider
``c*_longer_reg``          2 x 4               no     Tables longer than the
                                                      provider
``c*_gen_reg``             2 x 2               no     Recorded generation
``c*_useful_write_reg``,   2 + 2               no     Provider and alternate
``c*_useful_value_reg``                               differ, provider right
``c2_index_reg``,          8 x ``IDX_W``       no     Index per bank
``c3_index_reg``
``c2_tag_reg``,            8 x 12              no     Tag per bank
``c3_tag_reg``
``c2_base_index_reg``,     2 x ``BASE_W``      no     Base index per slot
``c3_base_index_reg``
``c3_read_*_reg``          8 x 7 + 2 x 2       no     Entries and base counters
                                                      read in C2
``c3_fwd_match_reg``       8                   no     C2 index equals the C3
                                                      index, per bank
``c3_base_match_reg``      2 x 2               no     Base index of each slot
                                                      equals that of each C3
                                                      slot
``c3_base_same_reg``       1                   no     Both slots on one base
                                                      counter
``fwd_en_reg``,            8 + 2               yes    Bank and base writes of
``fwd_base_en_reg``                                   the last cycle
``fwd_*_reg``              8 x 7 + 2 x 2       no     Fields of those writes
``use_alt_reg``            2 x 4               8      Use-alternate counters
=========================  ==================  =====  ==========================

12.3 Training slots and the stall
---------------------------------

In C1 a slot trains when the commit is valid, ``meta_rd_valid`` and
``ctrl_en`` are set, and the slot is live (slot 0 when valid, slot 1 when
valid and slot 0 is not both valid and taken). The predicted direction is
the recorded alternate direction when the alternate decided and the
recorded provider direction otherwise. A training slot whose predicted
direction differs from its outcome is mispredicted, and rule 3 applies to
it when its recorded provider is not T4. ``stall_set`` is the OR of that
rule 3 decision over both slots.

``stall_set`` is formed from the record fields and the C1 registers alone,
beside the hash, and never waits for the allocation choice of C3. It is
therefore raised for a failing allocation as well, as section 8.4 of the
Kalix-TG Interface Specification requires. The same decision is carried to
C3 as ``c3_need_reg``, so every slot that raised the stall ends C3 with
exactly one of an allocation and a failure.

The provider code is decoded in C1 into a one-hot tagged provider, a base
flag and the mask of longer tables, so that C3 starts from flops.

12.4 Forwarding
---------------

Commit ``c + 1`` reads its entries in C2 in cycle ``c + 3``, the cycle in
which commit ``c`` writes them, so its reads miss that write. Commit ``c + 2``
reads in ``c + 4`` and sees the written flops. One level of forwarding
therefore covers every case.

At the end of every cycle the write fields of every bank and of both base
ports are copied into the ``fwd_*`` registers, with their enables. The
indices need no copy, because in C2 the commit behind compares its own bank
indices with ``c3_index_reg``, which holds the indices of the commit now
writing, and registers the result. In C3 the forwarding select of bank
``b`` is ``c3_fwd_match_reg[b] & fwd_en_reg[b]``, two flops and one gate,
and the entry view is a two-way mux of the copy and the C2 read. The base
counter of each slot compares with both base writes of the previous commit,
and slot 1's write takes priority when both match, as the base table itself
gives slot 1's write on a shared counter.

12.5 Rules and allocation choice
--------------------------------

Each kx_tg_update_slot applies the rules of its slot to the entry view of
its four banks (bank ``2*(i-1) + s`` for table ``Ti`` of slot ``s``), so the
two slots never write one bank. The outcome for the table of each bank is
listed below. A bank that matches no row is not written.

======================================  ======================================
Condition                               Write
======================================  ======================================
Training, tagged provider in this       Counter one step toward the outcome,
table, view generation equals the       useful bit set to "provider right"
recorded one                            when the two recorded directions
                                        differ, valid and generation kept
Rule 3, this table is the lowest set    Valid, counter 4 when taken and 3
bit of the free mask                    otherwise, useful clear, generation
                                        plus one, tag written
Rule 3, free mask empty, this table     Useful clear, other fields kept
longer than the provider
======================================  ======================================

The free mask is the longer-table mask ANDed with ``!(valid & useful)`` of
the view, and its lowest set bit (``free & -free``) is the shortest free
table. The three rows are exclusive for one bank because rules 1 and 2
touch the provider's table and rule 3 only longer ones. The tag enable is
the allocation alone. A base provider steps the slot's base counter from
its view. When both slots step one base counter, slot 0's write enable is
dropped in C3 (from ``c3_base_same_reg``), so the base table receives only
slot 1's result, formed from the value before the commit.

12.6 Use-alternate counters
---------------------------

A slot steps the use-alternate counter of the commit's thread when it
trains, its provider is tagged and new, and the recorded directions differ,
up when the alternate direction equals the outcome and down otherwise.
Slot 0's step is applied before slot 1's, each saturating at 0 and 15.
To avoid two chained saturating adders in C3, C2 folds the two steps into
one of six cases per thread, listed below, and C3 selects the case's value,
computed in parallel from the counter.

==============  ==================================================
Case            Result for counter ``x``
==============  ==================================================
One up          ``x + 1``, 15 stays 15
One down        ``x - 1``, 0 stays 0
Up, up          ``x + 2``, 15 at 14 or above
Down, down      ``x - 2``, 0 at 1 or below
Up then down    ``x``, except 14 at 15
Down then up    ``x``, except 1 at 0
==============  ==================================================

12.7 Events
-----------

The event outputs are valid in C3, and kx_tg_regs counts them at the end of
that cycle. They are listed below.

==============  ============================================================
Signal          Meaning in C3
==============  ============================================================
``ev_valid``    A commit is in C3, whatever it trains
``ev_thread``   Its thread
``ev_train``    Training slots
``ev_misp``     Mispredicted training slots
``ev_alloc``    Slots that allocated an entry
``ev_fail``     Slots whose rule 3 found no free entry
==============  ============================================================

12.8 Critical paths
-------------------

The C1 path starts at the register file output, about 220 ps after the
clock. ``stall_set`` takes the predicted-direction mux, the compare with the
outcome, the AND with the training condition and the provider check, and
an OR of the two slots, about six gates, before kx_tg_pred's ready register
adds its own NOR. The hash is a three-input exclusive or per bit into the
C2 registers.

C2 has the bank read mux inside kx_tg_bank, addressed from flops, and the
index compares of this unit (8 and 11 bits), which end at registers.

C3 starts entirely from flops. Its longest paths are the forwarding select,
entry mux, free mask, lowest-bit pick and field mux to ``bank_wr_ctr`` and
``bank_wr_useful``, and the use-alternate select. A depth check was run by
mapping the unit alone to two-input gates and muxes with Yosys (``abc -g``,
then ``ltp -noff``): the longest combinational path is 12 gates, from
``c3_fwd_match_reg`` to ``fwd_ctr_reg`` through ``bank_wr_ctr``, and it
bounds the C1 and C2 paths of the unit as well. The write decode and data
mux inside kx_tg_bank follow ``bank_wr_*`` in the same cycle and add two to
three gates. The timed margins of the whole block are given in section 14.

12.9 Checker
------------

The bound checker kx_tg_update_chk keeps its own copy of every commit's
fields, record decisions, hashed indices and tags through C1 to C3, its own
copy of the entries read in C2 and of the last cycle's writes, and forms
its own entry view. It checks the properties listed below.

=========================  ===================================================
Property                   Rule
=========================  ===================================================
``a_controls_known``       No control output is unknown outside reset
``a_stall_rule``           ``stall_set`` is exactly the record rule of C1
``a_read_index``           C2 read addresses are the C1 hashes of the commit
``a_event_valid``,         ``ev_valid`` and ``ev_thread`` follow the commit in
``a_event_thread``         C3
``a_event_train``          Training and misprediction events match the C1
                           decision
``a_event_rule3``          Every slot that raised the stall ends with exactly
                           one of an allocation and a failure, and no other
                           slot with either
``a_writes_in_commit``     No write without a commit in C3
``a_alloc_choice``         Tag enables of a slot are the lowest longer table
                           whose view entry is invalid or not useful, and none
                           without rule 3
``a_alloc_event``          ``ev_alloc`` and ``ev_fail`` agree with the tag
                           enables and the free tables
``a_write_index``          Every bank write goes to its slot's C1 index
``a_write_kind``           Every bank write is exactly one of a provider
                           update, an allocation or a clear
``a_write_provider``,      Field values of each kind of write, and the tag of
``a_write_alloc``,         an allocation
``a_write_clear``
``a_base_write``,          Base writes only for a training base provider, to
``a_base_trained``         its index, one step from the view, and dropped for
                           slot 0 only when slot 1 writes the same counter
``a_base_once``            No base counter written twice in one cycle
``a_use_alt_reset``        Both counters are 8 after reset
``a_use_alt_step``         A counter moves by at most the number of stepping
                           slots of its thread's commit, so never wraps
=========================  ===================================================

12.10 Unit testbench
--------------------

The testbench (tb_kx_tg_update) instantiates kx_tg_update with the real
kx_tg_hash and behavioural models of the eight banks, the base table and the
record file written in the testbench. Outside a commit the record file
drives random valid and data bits. A reference of the training rules,
written from the Kalix-TG Interface Specification, keeps its own entries,
base counters and use-alternate counters and applies each commit in order at
its C3 edge. The scoreboard compares every entry and counter that a commit
or a direct write touched in the following cycle, the whole state every 512
cycles and at the end, the use-alternate counters in every cycle,
``stall_set`` in every cycle and the events of every commit. Directed tests
also check their own hand-computed values. The tests are listed below.

=====================  =======================================================
Test                   Case
=====================  =======================================================
``rule1``              Counter steps on every table and the base, saturating
``rule2_useful``       Useful bit set, kept and cleared
``use_alt``            Steps from one and both slots, both threads, no step
                       for a provider not new or equal directions, a
                       generation mismatch still steps
``use_alt_saturate``   Saturation at 15 and 0 from either slot and from both
``gen_mismatch``       Rules 1 and 2 skipped, rule 3 still allocates
``gen_alias``          One reallocation misses, four alias and train
``alloc_tables``       Allocation into every table above every provider,
                       skipping useful entries, taking invalid ones
``alloc_fail``         Useful bits cleared and a failure, and no rule 3 for T4
``alloc_both``         Both slots allocate in one cycle
``forward_1``,         Commits in ``c`` and ``c + 1`` (``c + 2``) to one entry:
``forward_2``          counter, allocation, new owner's generation, useful
                       bit and base counter
``forward_slots``      Back-to-back commits of different slots on one base
                       counter, and a shared counter read by the next commit
``base_shared``        Both slots on one base counter in one commit
``en_clear``           ``ctrl_en`` low in C1 only, and low in C0 and C2 only
``record_invalid``     Invalid record and an index of 48 or above
``slot1_live``         Slot 1 dropped behind a taken slot 0 and trained
                       otherwise
``stall``              T4 misprediction, misprediction through the alternate,
                       right through the alternate, failing allocation
``random``             100,000 cycles of random commits over small address
                       and entry pools, seeds 1 to 3
``random_dense``       The same on one entry per table and two addresses
``reset_traffic``      60,000 cycles with resets of 1 to 4 cycles every 150
                       to 400 cycles
=====================  =======================================================

The random runs fail unless they reach allocations, failures, forwarding at
distances 1 and 2, a shared base counter, up, down and saturated
use-alternate steps and generation mismatches, and ten resets where resets
are run.

The testbench is run by the ``test`` target of its makefile, which builds
it with Verilator 5.052 (assertions on, random initial state) together with
the bound checker and runs every test once and each random test on seeds 1
to 3. Every run writes one PASS or FAIL line to ``results.txt``, and a
failed build, a failed assertion, a crash or a time-out is a FAIL. The
results of the last run are listed below.

=====================  ====  ========  ======================================
Tests                  Runs  Passed    Commits per run
=====================  ====  ========  ======================================
Directed (17)          17    17        1 to 21
``random``             3     3         58,730 to 63,209
``random_dense``       3     3         58,730 to 63,209
``reset_traffic``      3     3         34,077 to 39,129, with 210 to 219
                                       resets
=====================  ====  ========  ======================================

13 Register block
=================

The register block is kx_tg_regs. It holds the ``CTRL.EN`` flop, nineteen
32-bit event counters and the APB4 read multiplexer. ``STATUS`` and
``USE_ALT`` hold no state of their own and show the repair and stall signals
of kx_tg_hist and kx_tg_pred and the use-alternate counters of kx_tg_update
as they stand in the access cycle.

13.1 Access
-----------

The slave decodes the word address (``s_apb_paddr[11:2]``) with one
comparator per register, so the selects are one-hot and the read word is an
OR of masked values. ``s_apb_pready`` is tied high, and every access
completes in its access cycle. The read path is combinational from flops
through the decode and the OR, and a write to ``CTRL`` is taken into the
flop at the end of the access cycle. An access while ``rst_n`` is low reads
zero and raises no error. ``PSTRB``, ``PPROT`` and address bits 1:0 take no
part in the decode.

13.2 Counters
-------------

The counters and their events are listed below. Each takes at most one event
per slot in a cycle, so it advances by 0, 1 or 2.

=====  ==================  ==============================================
Index  Counter             Event sources
=====  ==================  ==============================================
0-4    ``PROV[k]``         ``rsp_valid``, ``rsp_slot_valid``,
                           ``rsp_provider`` of each slot
5-11   Thread 0            ``PRED``, ``ALT``, ``TRAIN``, ``MISP``,
                           ``ALLOC``, ``FAIL``, ``RDR`` in map order
12-18  Thread 1            As thread 0
=====  ==================  ==============================================

The response events are the P2 outputs of kx_tg_pred and the training
events are the C3 outputs of kx_tg_update, so both arrive late in their
cycle. To keep the add off that path, ``count + 1`` and ``count + 2`` are
formed from the counter flops at the start of the cycle (the second as an
increment of bits 31:1), and the two event bits of the counter pick one of
them or the held value. Only a two-level select lies between the last event
and the flop.

13.3 Timing
-----------

The cycle in which each update lands is listed below.

================================  ===========================================
Update                            Lands at the end of
================================  ===========================================
``PRED``, ``ALT``, ``PROV``       The response cycle ``a + 2``
``TRAIN``, ``MISP``, ``ALLOC``,   The C3 cycle ``c + 3``
``FAIL``
``RDR``                           The redirect cycle ``r``
``CTRL`` write                    The access cycle
``CTRL.CLR``                      The access cycle, over every event of it
================================  ===========================================

A read in cycle ``x`` sees every count that landed in ``x - 1`` or earlier.
A clear zeroes all nineteen counters at the end of its access cycle and
takes priority over the events of that cycle, which are lost. Writing
``CTRL`` with ``CLR`` set also writes ``EN`` from the same word.

13.4 Checkers
-------------

kx_tg_regs_chk is bound to kx_tg_regs. It checks the APB4 master protocol
(setup before access, address, direction, data, strobes and protection
stable through the access), ``s_apb_pready`` high, ``s_apb_pslverr``
exactly on unmapped addresses, every read value against the registers and
the sources, the ``CTRL`` write and hold, the reset values, and that every
counter steps by the events of the previous cycle or is zero after a clear.

kx_tg_top_chk is bound to kx_tg_top and sees the ports only. It follows
every block per thread and FTQ index (up to four blocks per index, oldest
first) through request, squash, response, redirect kill and commit, numbers
requests in acceptance order, and raises the bit of ``proto_flag`` and a
``KX_TG_PROTOCOL`` warning for each protocol error. Bit 0 is ``hist_count``
and bit 6 ``slot_off``, in the order of the protocol error table. A commit
takes the oldest block of its index that is not committed, and its record
is its own only when the block responded before the commit's cycle, is not
dead and was the last to write the record. The checker also asserts the
ready rules seen from outside, the response two cycles after every
acceptance that is not squashed, zero fields for idle responses and invalid
slots, and that every commit of a block's own record follows a response that
was seen at the port.

14 Synthesis
============

The block is synthesized at full size with the macros by ``make synth-tg``
and timed at 1,876 ps at the slow corner with 375 ps of input and output
delay on every port. That run gave 155,313 cells, 21,891 flops, 8
fakeram7_256x32 and 2 fakeregfile_128x64, and every path group met timing.
The worst slack of the main groups is listed below. A group is named by
its start and end, with ``in`` and ``out`` for ports.

==================  ==========  ==================================================
Group               Slack (ps)  Path
==================  ==========  ==================================================
``in_out``          +600.3      APB address to read data
``ram_out``         +657.9      Tag RAM output through the P2 select to a response
``pred_out``        +780.2      P2 registers to a response
``ram_regs``        +843.9      Tag RAM output to the counters of kx_tg_regs
``bank_out``        +912.7      Bank entry registers to a response
``in_hist``         +960.0      Request history bits to the fold registers
``hist_pred``       +968.0      Folds through the P0 hash to the P1 registers
``in_pred``         +968.6      Request address through the P0 hash
``update_bank``     +1,013.8    C3 rules and allocation to the bank flops
``rf_update``       +1,422.9    Record file output through the C1 hash
==================  ==========  ==================================================
