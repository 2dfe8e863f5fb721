.. ===========================================================================
.. verification_plan.rst : Kalix-TG verification plan and results
.. ===========================================================================

==============================
Kalix-TG Verification Plan
==============================

1 Approach
==========

Kalix-TG is verified against one transaction-level reference model in C
(``dv/tg/model/kx_tg_model.c``), written from the Kalix-TG Interface
Specification by an engineer who read no RTL body. The model is called once
per cycle with the port inputs of the cycle and returns every output that
the ports must show in it, so the top-level testbench compares both ready
bits, every response field and every register read in every cycle. Where
the model and the RTL disagreed, the specification decided which was fixed.

The levels of verification are listed below. Each is run by ``make test-tg``
unless the table says otherwise.

===================  ====================================================  =====================
Level                What it checks                                        Where
===================  ====================================================  =====================
Model self-test      The model against values worked out by hand from the  ``dv/tg/model``
                     specification
Unit testbenches     kx_tg_hist and kx_tg_update, the two hardest units,   ``dv/tg/unit``
                     against references written in the bench
Top-level testbench  Directed, review and random tests in three builds,    ``dv/tg/tb``
                     against the model every cycle
Workloads            Kernels on Spike replayed along the predicted path,   ``dv/tg/workload``
                     with the misprediction targets
Bound checkers       Unit rules, the history invariant and the protocol    ``rtl/tg/chk``
                     errors, in every simulation
Formal               Folds after a repair, the history invariant, no       ``make formal-tg``
                     lookup in a tag write cycle, every commit reading
                     its own record
===================  ====================================================  =====================

The model engineer read, besides the specification, a brief of the design
team that summarized the pipeline stages. That brief held no RTL, and the
model follows the specification's timing rules only.

2 Top-level testbench
=====================

The top-level testbench drives every port of ``kx_tg_top`` from SystemVerilog
classes on Verilator and compares every output in every cycle with the C
reference model, which is linked over DPI. The model is written from the
interface specification alone, and every expected value comes from it.

2.1 Structure
-------------

``tb_top`` generates the clock, instantiates the design with the size
parameters of the build and binds nothing of its own beyond a few port
assertions and cover properties. The protocol checker ``u_top_chk`` is bound
into the design by the checker file list, and its ``proto_flag`` vector is
read through the hierarchy. The classes of ``kx_tg_tb_pkg`` are listed
below.

====================  ==========================================================
Class                 Role
====================  ==========================================================
``kx_tg_driver``      Drives the inputs of a cycle and samples the outputs
``kx_tg_scoreboard``  Calls the model once per cycle and compares the outputs
``kx_tg_front``       Front-end state: blocks in flight per thread, FTQ
                      pointers, history carried by the next request, head
                      pointers, repair windows
``kx_tg_cover``       Covergroups of the transaction-level cover points
``kx_tg_bench``       Cycle runner, stimulus, register port and the tests
====================  ==========================================================

Each cycle runs in one order. The bench reads the registered ready bits,
lets the test or the random generator place its transactions, drives them
one time unit after the clock edge and samples the outputs two units later.
The scoreboard then passes the same inputs to ``kx_tg_model_cycle`` and
compares the outputs that the model returns for the cycle. The front-end
state is updated from the inputs and the model's outputs, so the stimulus
stays legal whatever the design does.

2.2 Comparison
--------------

The scoreboard compares the outputs listed below. The comparison starts in
the cycle after the first clock edge with ``rst_n`` low, because the design
starts from random state.

==========================  ==================================================
Output                      Compared
==========================  ==================================================
``s_req_ready``             Both bits, every cycle
``m_rsp_valid``             Every cycle
Response fields             Every field while ``m_rsp_valid`` is high, and
                            zero (in the design and the model) while it is
                            low
``s_apb_pready``            High in every cycle
``s_apb_prdata``,           In every access phase
``s_apb_pslverr``
``u_top_chk.proto_flag``    Against ``kx_tg_model_protocol`` every cycle
==========================  ==================================================

The first mismatch ends the test. The report gives the cycle, the output,
the expected and the seen value, and the inputs and model outputs of the
last six cycles. A test announces each protocol error that it makes. A flag
raised by the checker or the model that the test did not announce fails it,
and so does an announced flag that the model never raises. The runner also
fails a run whose log holds a ``KX_TG_PROTOCOL`` warning that the test did
not announce.

Besides the model comparison, the front-end state checks the model against
the pipeline and ready rules of the specification: a response exactly two
cycles after every request that no redirect squashed, ready low in cycles
``r + 1`` and ``r + 2`` of every redirect, and a single ready bit low only in
a repair. The directed tests add checks of their own intent on the model's
outputs (reported as ``SCENARIO`` lines), so that a test that no longer
reaches its case fails.

2.3 Stimulus
------------

The random generator keeps up to ``FTQ_DEPTH`` blocks in flight per thread
and follows the protocol of the specification. The blocks of a thread
mostly follow a fixed program of twelve block addresses, with a jump to one
of 32 addresses (eight of them shared by the threads) in one block of ten,
so that histories repeat and the tagged tables take part. A request carries
the history bits of the thread's previous block as the front end guessed
them, and after a redirect the resolved bits of the point, from which the
program goes on. Branch outcomes follow fixed patterns per block address
(biased, alternating, short loops and random). A wrong guess is redirected after its
response, and random redirects pick points at every stage: the block in P2
in its response cycle, a recent one, an old one, or the oldest block in
flight. Commits go in order per thread after a random delay, and a thread
whose queue is full waits. The commit of a point whose slot 0 was taken
clears slot 1 in half of the cases, as a front end does for a block that
the redirect ended at slot 0. Register traffic reads every register, writes
``CTRL`` with ``EN`` toggles and ``CLR``, and reaches unmapped addresses.
``pstrb`` and ``pprot`` are random and held through each access.

The loops of the directed repair tests repeat each block address with
the other outcome in their second half, so that the base counters cannot
predict them and the tagged entries, whose history tells the halves apart,
must. A wrong repair then shows as a changed provider. The directed tests
hold the history (``s_req_hist_count`` of 0) while they
aim at one entry, so that its index and tag stay fixed, and use
``kx_tg_model_hash`` and ``kx_tg_model_entry`` to find block addresses that
share an entry or a base counter and to steer the training. A block without
branches serves as an anchor: a redirect to it kills the probe requests
behind it, so probes train nothing.

2.4 Random initial state and watchdog
-------------------------------------

Every run uses ``+verilator+rand+reset+2`` with a fixed seed per test, and
the inputs are random while ``rst_n`` is low. A cycle watchdog in
``tb_top`` fails a run that passes its cycle limit, and the runner fails a
run that exceeds its time-out, crashes, stops on an assertion or leaves no
verdict line.

3 Builds
========

Each build is one Verilator binary shared by all its tests, which select
themselves with ``+test=``. The builds are listed below.

=========  =====================================================  ============
Build      Options                                                Tests
=========  =====================================================  ============
default    Full size, behavioural storage, checkers               All
macro      ``KX_TG_MACRO`` with the behavioural models of         Directed list
           ``fakeram7_256x32`` and ``fakeregfile_128x64``         and one
                                                                  random run
small      ``FTQ_DEPTH=4 IDX_W=3 BASE_W=4 HIST_W=5 LEN1=2         Directed list
           LEN2=3 LEN3=5 LEN4=8``, the sizes of the proofs        and six
                                                                  random runs
=========  =====================================================  ============

Every build uses ``--assert``, ``--x-initial unique --x-assign unique``,
``--timing`` (the tests are sequential tasks that wait on the clock) and
``-fno-dfg-peephole``, two build jobs, ccache when present and ``-O1``. The
peephole pass took more than half of the Verilator time of a full-size
build before the C++ compile. The replay source of the
workload flow is compiled into the default build when it is present, and
only that build has the workload test mode.

``make test-tg`` builds all three with ``TG_TB_COVERAGE=1`` in
``build/tg_cover/tb``, so its runs are also the coverage runs of section 10.
These builds add the options below and the cover module
``dv/tg/cover/kx_tg_cover.sv``, which is bound into ``kx_tg_top``. Their
constructors, which register the coverage points, are compiled at ``-O0``
(``OPT_SLOW``), and the rest stays at ``-O1``. They are also built with
``--output-split-cfuncs 2000 --output-groups 2``, which splits the C++ into
functions of at most 2,000 statements and compiles it as two large files
of each kind rather than about a hundred small ones. Every file includes a
precompiled header of about 100 MB, whose load cost more than the compile
of most small files. The unit testbenches of kx_tg_hist and kx_tg_update
use the same two options.

=========  ===================================================================
Build      Coverage options
=========  ===================================================================
default    ``--coverage-line --coverage-user``
macro      ``--coverage-line --coverage-user``
small      ``--coverage-line --coverage-user --coverage-toggle --coverage-expr``
=========  ===================================================================

Toggle and expression coverage are left out of the full-size builds to keep
their build and run times down, so the toggle and expression figures are
those of the small build alone.

4 Tests
=======

4.1 Repair and training
-----------------------

The directed tests of repair and training are listed below.

=======================  =====================================================
Test                     Checks
=======================  =====================================================
``rdr_p2_point``         Redirect to the block in P2 in its response cycle:
                         its response is delivered and the two younger
                         requests are squashed
``rdr_back_to_back``     Two and three redirects of one thread in
                         consecutive cycles, to the same or an older point
``rdr_both_threads``     Both threads redirected in one cycle at the same or
                         different stages, beside commits
``rdr_in_repair``        A second redirect in ``r + 2``, and one in ``r + 3``
                         that squashes the first request after the repair
``rdr_full_ftq``         Full queue of ``FTQ_DEPTH`` two-bit blocks repaired
                         to its oldest block, per thread and for both
``hist_wrap``            Redirects whose restored head lies before the wrap
                         of the history buffer while the head is past it
``cmt_req_boundary``     Requests in ``c`` to ``c + 3`` against a counter
                         step, an allocation (with the stall in ``c + 2``)
                         and a base counter step committed in ``c``
``cmt_back_to_back``     Two commits in a row to one entry: two counter steps,
                         and two allocations that advance the generation
                         twice
``alloc_both_banks``     One commit allocating in bank 0 and bank 1
``alloc_fail``           Rule 3 finding only a useful entry: the failure is
                         counted and the useful bit cleared
``realloc_in_flight``    Provider reallocated once, twice and three times by
                         the other thread while its block is in flight: the
                         block leaves the new owner alone
``generation_alias``     Four reallocations: the block trains the new owner;
                         five: it does not
``use_alt_boundary``     Use-alternate counter from 8 to 7 and back, with
                         probes in every cycle around each boundary
``stall_beside_repair``  Allocation stall while either thread is redirected
                         in a cycle from ``c - 1`` to ``c + 2``, with a
                         ``STATUS`` read beside it
=======================  =====================================================

4.2 Review findings
-------------------

Each finding of the plan review has a test of its own, listed below.

=========================  ===================================================
Test                       Checks
=========================  ===================================================
``stall_from_record``      The stall follows a wrong training slot below T4,
                           also when the allocation fails, and never a right
                           direction, a T4 provider, a slot behind a taken
                           one, or a commit with ``CTRL.EN`` clear
``use_alt_sampled_p1``     Counter from 7 to 8 by a commit in ``c``: requests
                           of ``c + 1`` and ``c + 2`` use the provider in
                           every field, and the other thread's counter is
                           unaffected
``repair_both_threads``    Both threads redirected in ``r``, one again in
                           ``r + 1`` or ``r + 2``; no request of a repairing
                           thread is accepted and the first lookups use the
                           restored history
``generation_two_bits``    Provider reallocated twice: neither its counter
                           nor its useful bit moves
``squash_window``          Requests of ``r - 1`` and ``r`` squashed, the
                           response of ``r`` delivered, and a point in P1
                           flagged
``ready_per_thread``       A request held for a repairing thread withdrawn
                           for the other thread, accepted in ``r + 2``, and a
                           front end that picks its thread from ready
``dead_record_commit``     Commit of a block younger than a later point is
                           flagged and trains from its record
=========================  ===================================================

4.3 Specification review
------------------------

The changes of the specification review have the tests listed below.

=======================  =====================================================
Test                     Checks
=======================  =====================================================
``cmt_cycle_reuse``      Full queue committing its oldest block in the cycle
                         in which the next request reuses the index, and a
                         redirect to a block in its own commit cycle, both
                         legal
``cmt_slot_cleared``     Commits that clear slot 1 of a two-slot request,
                         which trains nothing and raises no flag
=======================  =====================================================

4.4 Protocol errors
-------------------

Each protocol error of the specification has a test, listed below, that
announces its flag and compares the outcome with the model.

===================  =========================================================
Test                 Cases
===================  =========================================================
``err_hist_count``   Count of 3 in a warm loop
``err_req_index``    Indices of ``FTQ_DEPTH`` and above, sent with the queue
                     full so that a write that aliased onto a legal index
                     would reach a block in flight
``err_req_live``     Request of the youngest block's index, a redirect to it,
                     two lookups with the new checkpoint, then a redirect to
                     the oldest block, which makes both blocks of the index
                     dead
``err_rdr_point``    Points never requested, in P1, in P0, dead, committed,
                     and out of range. Which blocks such a point makes dead is
                     not defined, so ``req_live``, ``cmt_record`` and
                     ``cmt_fields`` may follow and are compared like any flag
``err_cmt_record``   Commit in the response cycle, before it, of a squashed
                     block, of a dead block, and out of range
``err_cmt_fields``   Commits with another block address, other offsets, or a
                     slot valid that the request left clear
``err_slot_off``     Both slots at one offset, looked up and trained
===================  =========================================================

4.5 Registers
-------------

The register tests are listed below.

=======================  =====================================================
Test                     Checks
=======================  =====================================================
``reg_reset``            Reset value of every register, ignored address bits,
                         writes to read-only registers, ``CTRL`` fields, and
                         the values after a second reset
``reg_unmapped``         Every unmapped word reads zero with ``PSLVERR`` and
                         takes no write
``reg_counters``         Reads in the landing cycle of ``PRED``, ``PROV``,
                         ``RDR``, ``ALLOC``, ``TRAIN`` and ``MISP`` and in the
                         cycle after
``reg_clr_collision``    ``CLR`` in the cycle before, in and after the landing
                         cycle of response, redirect and commit events
``reg_ctrl_en``          ``EN`` seen by requests and commits accepted in the
                         write's access cycle or later
``reg_status``           ``STATUS.REPAIR`` in ``r`` to ``r + 3`` of each
                         thread and ``STATUS.STALL`` in ``c + 1`` to ``c + 3``
=======================  =====================================================

4.6 Random, reset and workload
------------------------------

The random tests run 20,000 cycles in their short form (``+cycles=``). The
long form runs 1,000,000 cycles on other seeds outside continuous
integration. The tests are listed below.

=========================  ===================================================
Test                       Traffic
=========================  ===================================================
``random``                 Both threads, redirects, commits with delays and
                           register reads
``random_backpressure``    Requests every cycle and slow commits, so queues
                           fill and stalls meet repairs
``random_redirect``        Frequent wrong guesses and random redirects
``random_full``            Commits held until both queues are full, then
                           repairs to the oldest blocks
``random_reset``           Resets of one to four cycles under traffic
``random_regs``            Register traffic with ``EN`` toggles and ``CLR``
``random_ready``           Thread chosen from ready, one thread redirected
                           often
``reset_traffic``          Resets in every phase of a block
``reset_ignore``           Random inputs in reset and in cycle 0
``workload``               Replay of a workload stream (workload flow)
=========================  ===================================================

4.7 Coverage holes
------------------

The tests below close holes that the coverage of section 10 showed. They
run in all three builds.

=======================  =====================================================
Test                     Checks
=======================  =====================================================
``base_sweep``           Every base counter trained once by a right
                         not-taken commit from each slot, with ``TRAIN[0]``
                         rising by two per block and ``MISP[0]`` unchanged
``both_t4``              Both slots of one block with a T4 provider, and
                         ``PROV[4]`` rising by two in one response, per thread
``use_alt_two_up``       Both slots of one commit with a new T1 provider over
                         a base counter at 1, resolved as the alternate, so
                         ``USE_ALT`` of the thread rises by two, per thread
``alloc_fail_both``      Both slots of one commit wrong below T4 while the T4
                         entries at their indices are useful, so rule 3 fails
                         in both and ``FAIL[t]`` rises by two, per thread
=======================  =====================================================

5 Cover points
==============

The cover points of the testbench are listed below. The covergroups are
sampled by the bench, and the cover properties are placed in ``tb_top``.
Every bin of a covergroup is a cover point of its own.

===========================  ===================================================
Cover point                  Bins
===========================  ===================================================
``cg_slot``                  Provider 0 to 4, alternate deciding or not,
                             direction and confidence per valid slot, and the
                             provider of each tagged table with the alternate
                             deciding or not
``cg_redirect``              Point stage (response cycle, recent, old, oldest)
                             and kind (single, both threads, in repair, with a
                             commit, full queue)
``cg_ready``                 Repair of one or both threads, stall, stall beside
                             a repair
``cg_proto``                 Each protocol flag
``cg_apb``                   Each register group and unmapped, read and write,
                             and their cross
``cg_commit``                One or two live slots, wrong direction, in the
                             response cycle of its own record, with a redirect
                             of its thread
``cg_depth``                 Queue empty, partly full and full per thread
``c_rdr_both``               Redirects of both threads in one cycle
``c_rdr_restart_1/2``        Redirect in ``r + 1`` and ``r + 2``
``c_rdr_with_response``      Point responding in the redirect cycle
``c_rdr_with_request``       Request squashed in its acceptance cycle
``c_ready_one_thread``       One thread ready and the other not
``c_commit_with_response``   Commit in the response cycle of its record
``c_rdr_with_commit``        Redirect and commit of one thread in one cycle
``c_apb_error``              Access with ``PSLVERR``
===========================  ===================================================

The cover module ``kx_tg_cover`` adds the cover properties below on ports
and nets of ``kx_tg_top``. A point in a generate loop is counted over all
its slots or threads, because Verilator merges the instances of a loop into
one point.

===========================  ===================================================
Cover point                  Condition
===========================  ===================================================
``c_provider_base`` to       Valid slot with each provider
``c_provider_t4``
``c_alt_decides``            Valid slot whose alternate decides
``c_conf_0`` to              Valid slot with each confidence
``c_conf_3``
``c_alloc_t1`` to            Allocation into each tagged table
``c_alloc_t4``
``c_alloc_both_banks``       Allocation from both slots in one cycle
``c_alloc_fail``             Commit whose rule 3 found no entry
``c_gen_mismatch``           Tagged provider trained with another generation
``c_gen_alias``              Tagged provider reallocated after the block's
                             lookup and trained with an equal generation
``c_gen_wrap``               Allocation into an entry of generation 3
``c_stall``                  Allocation stall
``c_stall_beside_repair``    Stall while a thread repairs
``c_rdr_both_threads``       Redirects of both threads taken in one cycle
``c_rdr_in_repair``          Redirect of a thread during its repair
``c_hist_wrap``              Insertion that wraps the history head
``c_hist_restore_wrap``      Restore across the wrap of the head
``c_use_alt_0``, ``_7``,     Use-alternate counter at 0, 7, 8 and 15
``_8``, ``_15``
``c_hist_count_0`` to        Accepted request with a history count of 0, 1
``c_hist_count_2``           and 2
``c_proto_<flag>``           Each of the seven protocol flags
``c_clr_collision``          ``CTRL.CLEAR`` in a cycle with a counter event
===========================  ===================================================

6 Running
=========

The make targets of ``dv/tg/tb/tb.mk`` are listed below. Runs go in
parallel up to ``TB_JOBS`` (2 by default).

=============  ===============================================================
Target         Action
=============  ===============================================================
``build``      The three builds, in ``build/tg_tb/<build>/obj``
``test``       The three builds, then every test of continuous integration,
               with one line per run in ``build/tg_tb/results.txt``
               (``make test-tg`` runs it with ``TG_TB_COVERAGE=1`` in
               ``build/tg_cover/tb``)
``test-long``  The long random forms on the default build, with lines in
               ``build/tg_tb/results_long.txt``
=============  ===============================================================

A run is named after its test, with ``_s`` and the seed for random tests and
the build as a prefix outside the default build (``small_random_s2``). A
failing run listed in the known-failures list of the block is reported as
``KNOWN`` with its reason and does not fail the target. The plusargs of the
bench are listed below.

=====================  =======================================================
Plusarg                Meaning
=====================  =======================================================
``+test=``             Test to run
``+seed=``             Seed of the stimulus (with ``+verilator+seed+``)
``+cycles=``           Length of the random tests, 20,000 by default
``+max_cycles=``       Watchdog limit, by default 20 cycles per random cycle
                       plus 200,000
``+trace``             Inputs and model outputs of every cycle in the log
``+model_only``        Stimulus against the model alone, which never passes
``+stream=``,          Workload mode: streams, kernel name and correct-path
``+kernel=``,          block limit of the replay
``+limit=``
=====================  =======================================================

7 Workloads
===========

7.1 Flow
--------

The workloads drive ``kx_tg_top`` with the fetch blocks of real programs,
along the path that a front end would follow with the block's own
predictions. Each kernel is built with ``riscv64-unknown-elf-gcc`` (``-O2
-march=rv64gc -mabi=lp64d -mcmodel=medany -nostdlib -ffreestanding``)
against the start code and linker script of ``dv/tg/workload`` and run on
Spike with ``--isa=rv64gc --log-commits``. Spike's exit code is the kernel's
own self-check, so a kernel that computes a wrong result stops the flow
before any replay.

The converter ``kx_tg_stream.py`` turns the commit log and the kernel image
into a block stream. The test ``workload`` of the top-level testbench opens
the stream through the replay ``kx_tg_replay.c``, which is called in every
cycle with the outputs that the block shows and returns the inputs of the
same cycle. The testbench compares the design with the reference model in
every cycle, the bound checkers check the design's history against the port
transactions, and the replay checks the history that every correct-path
request is looked up with.

7.2 Kernels
-----------

The kernels are listed below with their dynamic conditional branches. The
loop kernels belong to Kalix-LP and are used from ``dv/tests/cases`` as they
are. Every kernel lies in ``dv/tests/cases``.

==============  ===========  ============================================================
Kernel          Branches     Content
==============  ===========  ============================================================
``tg_sort``     289,344      Insertion sort of 16-record runs, then bottom-up merges, of
                             1,024 records with keys from 0 to 47, in 6 passes
``tg_search``   163,228      Binary search and tree lookup of 40 keys in a fixed order
                             over 512 sorted keys, in 64 passes
``tg_corr``     194,854      Branch pairs on one random bit, 3 and 22 loop trips apart,
                             and a third branch on the exclusive or of two bits
``loop_limit``  983,101      Kalix-LP, loops of 16,383 and 16,384 iterations
``loop_long``   480,031      Kalix-LP, a two-instruction loop of 16,000 iterations
``loop_break``  421,143      Kalix-LP, loops left early through a break or a return
``loop_trips``  321,901      Kalix-LP, counted loops with trip counts from 3 to 1,000
``loop_nest``   259,626      Kalix-LP, nested loops of a filter, a matrix product and a
                             solve
==============  ===========  ============================================================

In ``tg_sort`` equal keys are common, so the tag compare follows the key
compare before it, and every third pass repeats the data of the pass before
it. ``tg_sort`` checks that the result is ordered by key and tag and holds
every record once. In ``tg_search`` one query in four is an odd key and
therefore absent. The kernel checks that both searches agree with each
other and with the query's kind, and counts the hits. ``tg_corr`` reads its
flags back through volatile arrays, so the compiler keeps every test of a
pair as a branch of its own, and it checks every sum against a branch-free
reference.

7.3 Block stream
----------------

The stream is a text file of the lines below.

=======================================  ===================================================
Line                                     Content
=======================================  ===================================================
``S <pc>``                               Entry point, the first fetch address
``M <pc> <size> <kind> <target>``        Static branch map, in address order: every branch
                                         and jump of the image with its size in bytes, kind
                                         and static target (``-`` for an indirect jump)
``B <pc> <kind> <taken> <target>``       Every retired control transfer in program order,
                                         with its outcome and the address that it went to
                                         (the static target for a branch not taken)
=======================================  ===================================================

The kind is ``cond``, ``jump``, ``call`` or ``ret``. A ``jal`` or ``jalr``
that writes ``x1`` or ``x5`` is a call, and a ``jalr`` to ``x0`` from ``x1`` or
``x5`` is a return, compressed forms included. The map is decoded from a
linear sweep of the image's executable sections, so it also holds branches
that never execute and the wrong path can find its slots. Every executed
instruction must have the encoding that the sweep found at its address.
The trace starts at the entry point, which leaves out Spike's boot code, and
ends at the first instruction that is its own successor, the exit jump of
the start code, which is kept as the last record.

7.4 Front-end model
-------------------

A fetch block starts at an address and spans at most to the end of its
32-byte window. Its slots are the first two conditional branches of the map
from the start address on, in address order, before any unconditional jump
of the window. After the response the block ends at the first slot whose
final direction is taken, or else at the window's jump, or after slot 1 when
a third conditional branch follows in the window, or at the window's end.
The replay acts as an ideal target buffer, so only conditional directions
come from the block under test. On the correct path the next address is
taken from the trace. On the wrong path it is the static target, the last
target that the correct path took through an indirect jump, or the next
instruction for an indirect jump never taken.

Each request carries the history bits of its thread's previous block by
that block's final directions. A thread whose previous block has a slot
requests only after that block's response, and the request is driven in the
response cycle. A block without a slot is followed by the next request in
the next cycle. A request is taken when it is valid and the ready bit of its
thread is high, and a request that is not taken may be changed in the next
cycle.

At the response of a correct-path block the predicted direction of each
slot up to the block's end is compared with the trace. A slot that differs
is a misprediction. The thread then fetches the wrong path from the
predicted next address, with the history bits of the predicted directions,
for 2 to 12 cycles drawn from the seed. In the last of those cycles it
redirects to the mispredicted block, and a wrong-path request in that cycle
is squashed with the one before it. Every wrong-path response is dropped.
The first request after the redirect starts after the mispredicted branch
and carries the resolved bits of the point block up to that branch.

Correct-path blocks commit in order, one per cycle over both threads, 4 to
30 cycles after their response (drawn from the seed), and a point block
commits only after its redirect. A commit carries the request's block
address, slot valid bits and offsets, because the specification makes any
difference a protocol error. Its resolved directions are the trace's for
the slots up to the block's end and 0 beyond. Slot 1 of a point block whose
slot 0 resolved not taken still trains under the specification's live rule,
so it carries the outcome that the same branch takes next in the trace.

Each thread uses FTQ pointers 0 to 47 with a wrap bit and keeps at most 48
blocks in flight, counting the wrong path. An index is used again only after
its block has committed or died in a redirect. Kernels run on thread 0. A
stream list of two files separated by a comma runs the second one on
thread 1, and the threads then take the request and commit ports in turn.

7.5 Checks
----------

In the cycle after a correct-path request is taken, the replay reads the
model's history bits 0 to 119 of the thread and the twelve folds that the
request was looked up with, and compares them with the correct-path
outcomes before the request's block (zero before the first outcome). Any
difference fails the check. The replay also fails a run whose response
comes from another FTQ pointer or not exactly two cycles after acceptance,
whose trace disagrees with the map, or that takes no request and commits no
block for 20,000 cycles.

A run passes only with the testbench's own ``PASS`` line, exit code 0, no
simulator error and no ``KX_TG_PROTOCOL`` warning, because the replay never
makes a protocol error. ``kx_tg_replay_report`` returns the failed checks
plus 1 when Kalix-TG does not mispredict fewer branches than gshare, and the
testbench fails on any non-zero value. A crash, a time-out or a missing
verdict is a failure.

7.6 Figures
-----------

The baseline is the gshare model of the Kalix-LP flow with 16,384 counters
and 14 history bits, predicted and trained in program order on exactly the
correct-path conditional branches that the replay resolves. A branch is
counted once, in the block that resolves it. The figures of each run are
listed below, each as a line ``FIGURE <kernel> <name> <value>``.

=============================  ===============================================================
Figure                         Meaning
=============================  ===============================================================
``branches``                   Correct-path conditional branches resolved
``tg_mispredicts``, ``_mpki``  Slots whose Kalix-TG direction differed from the trace, and
                               the same per thousand branches
``gshare_mispredicts``,        The same for the gshare baseline
``_mpki``
``reduction_pct``              Kalix-TG mispredictions below gshare's, in percent of gshare's
``wrong_path_blocks``          Wrong-path requests taken, squashed ones included
``redirects``                  Redirects, one per misprediction
``history_checks``,            Correct-path requests checked and those that failed
``history_failures``
``order_failures``             Response, trace and progress checks that failed
=============================  ===============================================================

The targets are fewer mispredictions than gshare on every kernel and at
least 20% fewer over all kernels. The flow sums the figures of the kernels
whose runs passed into ``FIGURE total`` lines and a ``PASS`` or ``FAIL``
line ``workload_tg_total``, which fails when any kernel lacks figures.

7.7 Short and full forms
------------------------

The make targets are listed below.

============================  ===================================================================
Target                        Runs
============================  ===================================================================
``test-tg-workload``          Short form, the first 20,000 correct-path blocks of each kernel
                              (``WL_LIMIT=20000``), two runs at a time, 600 s per run
``test-tg-workload-full``     Full form, every block (``WL_LIMIT=0``), 3,600 s per run, outside
                              continuous integration
============================  ===================================================================

Both write ``build/tg_workload/results.txt`` and
``build/tg_workload/figures.txt``. ``TGW_SEED`` selects the seed and
``TGW_PAIRS`` adds two-thread runs named ``<kernel0>__<kernel1>``, which are
left out of the totals.

7.8 Results
-----------

The figures of seed 1 on the RTL and replay of this tree are listed below,
from ``make test-tg`` and ``make test-tg-workload-full``.

==============  ======================  ======================  ======================
Kernel          Short form, MPKI        Full form, MPKI         Reduction, short /
                Kalix-TG / gshare       Kalix-TG / gshare       full
==============  ======================  ======================  ======================
``tg_sort``     64.326 / 91.154         69.150 / 79.348         29.43% / 12.85%
``tg_search``   171.420 / 230.798       55.242 / 156.389        25.73% / 64.68%
``tg_corr``     69.243 / 144.605        80.358 / 129.697        52.12% / 38.04%
``loop_limit``  0.400 / 1.550           0.070 / 0.106           74.19% / 33.65%
``loop_long``   0.250 / 1.400           0.073 / 0.121           82.14% / 39.66%
``loop_break``  10.588 / 27.671         6.922 / 22.358          61.74% / 69.04%
``loop_trips``  7.569 / 19.600          2.687 / 9.124           61.38% / 70.55%
``loop_nest``   11.839 / 33.757         2.785 / 19.998          64.93% / 86.07%
Total           41.107 / 66.768         15.832 / 29.379         38.43% / 46.11%
==============  ======================  ======================  ======================

Both targets are met in both forms. Every run passed through the testbench
with no history check or order check failed and no protocol warning. Both
forms ran on the default coverage build of ``make test-tg``, and the full
form took 2,656 CPU seconds (1,917 s with two runs at a time). The replay
against the reference model alone (``+model_only``) was not repeated for
these figures.

8 Top-level formal proofs
=========================

Three properties of the whole block are proved with SymbiYosys on
``kx_tg_top`` at the small sizes, beside the proof of kx_tg_hist alone. The
harness ``kx_tg_fv_top`` instantiates the block with the behavioural builds
of the RAM wrappers (``KX_TG_MACRO`` undefined), so the eight tag banks and
the record file stay arrays, which the solvers take without flattening.

8.1 Sizes
---------

The proofs run at the sizes below, which are those of the small lint and
testbench build (``TG_SMALL``).

=============  =====  =========================================
Parameter      Value  Effect
=============  =====  =========================================
``FTQ_DEPTH``  4      4 checkpoints and 4 records per thread
``IDX_W``      3      8 entries per tagged bank
``BASE_W``     4      16 base counters
``HIST_W``     5      32-bit history buffer per thread
``LEN1``       2      History length of T1
``LEN2``       3      History length of T2
``LEN3``       5      History length of T3
``LEN4``       8      History length of T4
=============  =====  =========================================

At these sizes a record is 78 bits and the record file holds 2 x 4 records.
The lengths give windows shorter than, equal to and longer than the 3-bit
index fold, but shorter than both tag folds, so a tag fold that wraps is
covered only by the proof of kx_tg_hist, which runs at lengths up to 13.

8.2 Properties
--------------

Each property is written once as one expression in an immediate assertion
of the harness, which is proved, and once as a concurrent assertion in
``kx_tg_fv_props``, which is bound to ``kx_tg_top`` and runs in Verilator.
The properties are listed below.

==============  ====================================================================  ====================
Task            Statement                                                             Concurrent form
==============  ====================================================================  ====================
lookup_write    No bank of ``u_top.g_bank[b].u_bank`` has ``lk_en`` and               ``a_lookup_write``
                ``wr_tag_en`` high in one cycle
record          A commit in cycle ``c`` whose thread and FTQ pointer (wrap bit        ``a_record_own``
                included) are those of the last response written to its record,
                given before ``c``, and with no response to that record in ``c``,
                reads a valid record in ``c + 1`` whose data equal exactly what
                that response wrote
record          The record write port of kx_tg_pred writes exactly at the             ``a_record_write``
                responses of accepted requests that no redirect squashed and
                whose index is below ``FTQ_DEPTH``, to their thread and index
folds           At every handshake of the request port, the folds at the              ``a_lookup_folds``
                inputs of kx_tg_pred (``fold_index``, ``fold_tag``) equal ``FI_i``
                and ``FC_i`` recomputed from the history buffer and head of
                kx_tg_hist after the insertion of the request's bits
==============  ====================================================================  ====================

The record property states the specification's rule that every commit
trains from the record of its own block. A legal commit refers to a block
that responded before the commit cycle, was not squashed and whose record
has not been overwritten, so the last response written to its thread and
index is its own and the guard of the property holds. The guard leaves out
the dead and committed conditions, because the record file acts on neither
a redirect nor a commit, so commits of dead and already committed blocks
are checked as well. The response is judged from the shadow of the lookup
pipeline built from the request and redirect ports, so a squashed block is
never taken as the owner of a record.

The fold property covers the connection of kx_tg_hist to kx_tg_pred. That
the buffer and head themselves follow the ports, and that the folds after a
repair equal those of the restored history, is proved on kx_tg_hist alone.

8.3 Shadows
-----------

The record shadow keeps, for every thread and index below ``FTQ_DEPTH``, a
written bit, the 7-bit FTQ pointer and the record data of the last response
to it. The response cycle and pointer come from a shadow of the two lookup
stages, fed by the request handshake and cleared by a redirect of the
request's thread in its acceptance cycle or the next one. The data are
taken from ``meta_wr_data`` of kx_tg_pred in that cycle. A commit is taken
from ``s_cmt_valid``, and the record read from ``meta_rd_valid`` and
``meta_rd_data`` of kx_tg_update one cycle later. The port inputs are
judged only from cycle 1 after reset, as the block ignores them in cycle 0.

The fold reference forms the window of the ``LEN4`` most recent bits from
``buffer_reg`` and ``head_reg`` of kx_tg_hist after the request's insertion
(0 and then ``s_req_hist_dir`` for counts 2 and 3), and XORs it with
constant masks, one per fold bit.

8.4 Assumptions
---------------

The only assumption is that the first cycle of every trace has ``rst_n``
low, since the block is defined only after a reset. Every other input is
free in every cycle, reset included: request, commit, redirect and APB
traffic, indices at and above ``FTQ_DEPTH``, and every protocol error of the
specification. No traffic assumption is needed. Property lookup_write must
hold for any input, and the record property carries its legality condition
in its guard, so illegal commits stay in the traffic and are simply not
judged.

8.5 Strengthening invariants
----------------------------

The record and fold tasks prove the invariants below beside their
property, so that the induction closes in one or two steps. They reference
registers inside the block and have no concurrent form.

======  ======================================================================
Task    Invariant
======  ======================================================================
record  The lookup pipeline registers of kx_tg_pred (``live_reg``, valid,
        thread, pointer and record-range bits of P1 and P2) equal the shadow
record  ``m_rsp_valid``, ``m_rsp_thread`` and ``m_rsp_ftq`` equal the shadow
record  The record read port takes the commit's thread and index
record  The valid bit of every record in kx_tg_meta equals the shadow's
        written bit, and every written record equals the shadow's data
folds   ``rotate_reg`` of kx_tg_hist equals ``rdr_prev_reg`` of kx_tg_pred,
        and no ready bit is high while its thread repairs
folds   Outside a repair the fold registers of each thread equal the folds of
        its buffer at its head
folds   In a tree cycle that is not also a rotate cycle, ``window_reg`` holds
        the ``LEN4`` most recent bits of the buffer at its head
======  ======================================================================

8.6 Covers
----------

The reach task shows that the harness reaches the traffic that the
properties are about. The covers are listed below with the step in which
each was reached (step 0 is the reset cycle).

=================================================================  ====
Cover                                                              Step
=================================================================  ====
An allocation write on any bank                                    9
An allocation write in the cycle after a request was held by a     9
low ready
A commit of a block with its own record, read valid                7
A request accepted in the first cycle after its thread's repair,   6
with non-zero index and tag folds
=================================================================  ====

8.7 Running
-----------

``make formal-tg-top`` runs the four tasks of ``dv/tg/formal/kx_tg_top.sby``
with at most two at once. Each task runs under the sby time-out of 600 s,
and an outer time-out of 660 s catches a hung sby. Each task leaves one
line in ``build/tg_formal/<task>.result``, either ``PASS formal_tg_<task>``
with its time or ``FAIL formal_tg_<task>`` with the reason, and the target
fails unless every line is a PASS. A proof task passes only on a
k-induction proof. A time-out, an undecided or failed proof, an unreached
cover, and a missing sby or solver are failures.

8.8 Results
-----------

The results of the proof runs are listed below.

============  ================  =====  ==============================  ======
Task          Engine            Depth  Result                          Time
============  ================  =====  ==============================  ======
lookup_write  smtbmc yices      3      Unbounded proof by k-induction  10 s
record        smtbmc yices      3      Unbounded proof by k-induction  15 s
folds         smtbmc bitwuzla   2      Unbounded proof by k-induction  18 s
reach         smtbmc boolector  12     All four covers reached         39 s
============  ================  =====  ==============================  ======

The four tasks took 55 s of wall time with two at once, on a shared 8-core
machine under load from other jobs. lookup_write needs depth 3 because it
holds no strengthening invariant, and the induction must span the two
registers between the stall decision and the bank write. The covers run on
boolector, which reached them in under a minute where yices took six
minutes and bitwuzla over three.

Each property was also run against one-line faults in a copy of the RTL,
as listed below. The testbench runs used the small build with random
traffic, and left out the unit checker that holds the same rule, so that
the concurrent form was the first to judge the fault.

============================================================  =========  =======================================
Fault                                                         Proof      Testbench run
============================================================  =========  =======================================
The allocation stall left out of the ready register           Failed     Stopped first by the ready comparison
The bank lookup enable also raised by the tag write           Not run    ``a_lookup_write`` failed
P2 of the lookup not squashed by a redirect                   Failed     Not run
The record read takes the other thread's record               Not run    ``a_record_own`` failed
The fold outputs of kx_tg_hist swapped between the threads    Failed     ``a_lookup_folds`` failed
============================================================  =========  =======================================

``kx_tg_fv_props`` was compiled with the block and both checker file lists
by ``verilator --lint-only -Wall --assert`` at the default and small sizes,
with no warning, and by slang with ``-Werror``. It holds one inline waiver
(``PROCASSINIT``) for ``armed_reg``, which starts at 0 by its declaration
so that the cycles before the first reset edge, whose state is random, are
never judged. Every assertion is checked from the cycle after the first
reset edge on, through later resets as in the proof.

The module was also built into the small and default testbench builds
outside the regression and run with the tests below, on seed 1 unless
another is given, from random initial state. Every run passed with no assertion failure.

=======  ==========================================================================
Build    Tests
=======  ==========================================================================
small    The 32 directed tests of the small build, random, random seed 2,
         random_backpressure, random_redirect, random_full and random_reset
         (38 runs)
default  random seeds 1 to 3, random_redirect seeds 1 and 2, random_backpressure,
         random_full, random_reset, random_regs, random_ready, cmt_req_boundary,
         use_alt_boundary, generation_two_bits, realloc_in_flight,
         dead_record_commit, err_req_live, err_cmt_record, err_rdr_point,
         reset_traffic, alloc_both_banks and stall_beside_repair (21 runs)
=======  ==========================================================================

Every testbench build of ``make test`` now holds ``kx_tg_fv_props`` beside
the two checker file lists, so the whole test list also runs these
concurrent forms.

9 History proof of kx_tg_hist
=============================

``make formal-tg-hist`` proves on kx_tg_hist alone, with free inputs, that
the folds after a repair equal the folds recomputed from the restored
history and that the folds of every accepted request equal the folds of the
buffer at its head after the insertion. It runs at ``FTQ_DEPTH`` 4,
``IDX_W`` 3, ``HIST_W`` 5 and lengths 2, 3, 11 and 13, so that tag folds
wrap, as a one-step k-induction with bitwuzla, and a reach task shows a
request right after a repair, a redirect during a repair and both threads
repairing at once. The proof passed in 36 s and the reach task in 10 s on
the loaded machine. The only assumption is that no request of a thread is
accepted during its repair, which ``a_accept_repair`` of the history
checker asserts in every simulation.

10 Coverage and mutants
=======================

10.1 Coverage data
------------------

Coverage is measured on the top-level testbench. ``make test-tg`` builds
the default, macro and small builds with the coverage options of section 3
and runs every test and seed of their test lists with random initial state
and assertions on, so the test runs are the coverage runs and the suite
runs once. Each run writes ``coverage.dat`` in its run folder, and
``verilator_coverage`` merges the files of all three builds. The workload
replay runs on the default coverage build, and its data stay in
``build/tg_workload/run`` and are not merged. The unit testbenches and the
model self-test are not instrumented.

10.2 Lines and branches
-----------------------

Lines and branches are counted as ``verilator_coverage --write-info``
counts them, from the line and branch points alone. Verilator's line
points cover procedural blocks, the arms of every ``if`` and ``case`` and
the ``?:`` operators, and each arm is a branch. A continuous assignment
without ``?:`` carries no line point, so ``kx_tg_hash`` and ``kx_tg_top``
have none and are measured by toggles and expressions only. The figures are
summed over the instances and the three builds. The ``KX_TG_MACRO`` branch
of ``kx_tg_ram`` is measured in the macro build alone.

The target is 90% of lines and 90% of branches for every unit and for the
block, and a figure below it is a FAIL line. The units and their files are
listed below.

================  =============================================================
Unit              Files
================  =============================================================
``kx_tg_hist``    ``kx_tg_hist.v``, ``kx_tg_hist_fold.v``
``kx_tg_hash``    ``kx_tg_hash.v``
``kx_tg_pred``    ``kx_tg_pred.v``, ``kx_tg_pred_slot.v``
``kx_tg_bank``    ``kx_tg_bank.v``
``kx_tg_ram``     ``kx_tg_ram.v``
``kx_tg_base``    ``kx_tg_base.v``
``kx_tg_meta``    ``kx_tg_meta.v``
``kx_tg_update``  ``kx_tg_update.v``, ``kx_tg_update_slot.v``
``kx_tg_regs``    ``kx_tg_regs.v``
``kx_tg_top``     ``kx_tg_top.v``, wiring only
================  =============================================================

The line and branch exclusions of ``dv/tg/cover/kx_tg_cov_exclude.txt`` are
listed below.

==================================  ===========================================
Exclusion                           Reason
==================================  ===========================================
``rtl/tg/chk/*``                    Bound checkers, not design logic
``dv/*``                            Testbench, model, proof properties, macro
                                    models and cover module
``rtl/tg/kx_tg_hist_fold.v:33-39``  Body of the constant function
                                    ``tree_mask``, which runs at elaboration
==================================  ===========================================

10.3 Toggles and expressions
----------------------------

Toggles and expressions are measured in the small build alone (section 3),
so their figures are those of the small sizes. A toggle point is one
direction of one bit. A net is a control net when it is one bit wide or
when its name, without ``_reg`` or ``_next``, is one of the flag names of
the report script (``valid``, ``ready``, ``en``, ``sel``, ``train``,
``misp``, ``alloc``, ``fail``, ``hit``, ``tree``, ``rotate``, ``cases`` and
the others listed there). Every bit of every other net is data.

Every control net with a bit that never toggles in the suite fails the
report unless an exclusion names it with its reason. The control
exclusions are listed below. Each names the bits that are constant by
construction.

=====================================  ========================================
Net                                    Reason
=====================================  ========================================
``seen_any``, ``seen_one`` bit 4 of    Tie-off above T4 of the provider scan,
``kx_tg_pred_slot``                    constant 0
``alt_sel`` bit 3 of                   T4 as the alternate needs a hit above
``kx_tg_pred_slot``                    T4, so it is constant 0
``s_apb_pready`` of ``kx_tg_regs``     Tied high, because the register map
and ``kx_tg_top``                      has no wait states
``event_slot1`` bits 11 and 18 of      Slot 1 events of the ``RDR`` counters,
``kx_tg_regs``                         tied 0, because a thread takes one
                                       redirect per cycle
``step_two`` of ``g_count[11]`` and    Two-event step of the ``RDR`` counters,
``g_count[18]``                        whose slot 1 event is tied 0
=====================================  ========================================

Data nets whose bits never toggle are listed in the report. Wide data
fields may be excluded as a group with a reason, and the groups are the
fold bits at or above the history length of their table (held at zero by
the fold masks), single history bits shifted to a fixed position, bit 1 of
a base confidence, the loop variable of the provider encoder, the
read-as-zero bits of ``CTRL``, ``STATUS`` and ``USE_ALT``, and the upper
bits of the 32-bit event counters with the read data that only they drive.
Twenty-two data nets outside these groups also keep bits that never toggle,
all of them fold values and record data, and they are listed without a
verdict.

Expression coverage has no target. Its figures are given per unit, and the
report lists every term never hit. In the last run these were 29
combinations of history bits in the XOR tree of ``kx_tg_hist_fold`` (data,
whose folds are proved for every buffer content by the history proof of
section 9), the terms of the tie-off above T4 in ``kx_tg_pred_slot``, and
the terms of the ``RDR`` counters in which slot 1 is 1, tied 0 as above.

10.4 Cover points
-----------------

Every cover point of section 5 must be hit at least once in the suite, and
a point without a record fails the report. The cover properties of the
bound checkers and of ``kx_tg_fv_props`` are listed in the report for
information and are not part of the verdict.

10.5 Results
------------

The figures below were measured by ``make test-tg`` and ``make
coverage-tg-report`` on the RTL of this tree, over 148 runs that all
passed. Lines and branches come from the three builds, toggles and
expressions from the small build.

================  =====  ========  ========  ========  =======  ======  =====  ======
Unit              Lines  Hit       Branches  Hit       Toggles  Hit     Terms  Hit
================  =====  ========  ========  ========  =======  ======  =====  ======
``kx_tg_hist``    37     100.0%    53        100.0%    7,028    89.8%   113    74.3%
``kx_tg_hash``    0      none      0         none      402      99.5%   0      none
``kx_tg_pred``    65     100.0%    56        100.0%    3,462    97.1%   157    96.2%
``kx_tg_bank``    12     100.0%    16        100.0%    488      100.0%  150    100.0%
``kx_tg_ram``     6      100.0%    8         100.0%    276      100.0%  0      none
``kx_tg_base``    13     100.0%    16        100.0%    618      100.0%  106    100.0%
``kx_tg_meta``    18     100.0%    26        100.0%    862      99.1%   36     100.0%
``kx_tg_update``  119    100.0%    147       100.0%    3,784    99.9%   237    100.0%
``kx_tg_regs``    18     100.0%    7         100.0%    4,398    87.9%   238    97.5%
``kx_tg_top``     0      none      0         none      2,008    96.0%   0      none
Block             288    100.0%    329       100.0%    23,326   93.8%   1,037  96.0%
================  =====  ========  ========  ========  =======  ======  =====  ======

No control net is open, and all 121 cover points were hit (41 of the
cover module, 9 of ``tb_top`` and 71 covergroup bins). The four tests of
section 4.7 close the holes that earlier measurements left:
the base counters of the small build (``base_sweep``), two T4 providers in
one response (``both_t4``), the use-alternate case of two up steps of
thread 0 (``use_alt_two_up``) and the two-event step of ``FAIL[t]``
(``alloc_fail_both``).

10.6 Mutants
------------

Thirty one-line faults of the RTL are kept in
``dv/tg/mutants/kx_tg_mutants.csv`` as file, line of the draw, current line,
control or data, test, old text, new text and notes. Every row is a
deliberate test bug, and ``dv/tg/mutants/kx_tg_mutants.py`` applies it to a
copy of ``rtl/tg``, ``dv/tg`` and ``dv/model`` under ``build/tg_mut`` and
never to the product.

The lines were drawn once. The eligible lines are the logic lines of the
unit files, 538 on the RTL of commit b999577, shuffled by ``shuf`` with a
random source of ``yes kalix-tg``, and the table's header gives the
command. Lines were taken in the order of the draw until 15 control and 15
data lines were held, which passed over three data lines once the data half
was full. The draw took no line of ``kx_tg_bank``, ``kx_tg_hash`` or
``kx_tg_top``.

Every row runs on the small build except row 2, whose line of
``kx_tg_ram`` is compiled only in the macro build at full size. Each row
names the first test that killed it when the tests of its build ran in the
order of their run time in the small build of the unchanged tree. A mutant
is killed by a FAIL line of the testbench, the cycle watchdog included, or by
a simulator error such as a failed assertion. A build error, a crash without
either and a wall-clock time-out are no kill. At most two rows may be
waived, each with its reason in the table.

The rows of one build are compiled together, as a mutant schema, into one
copy under ``build/tg_mut/schema_<build>``. In that copy the right-hand side
of each row's line, or the condition of its ``if``, is replaced by
``((kx_mut_sel == N) ? (new) : (old))``, where N is the row's number. Each
module that holds a row declares the integer ``kx_mut_sel`` after its
header and loads it at time 0 from the plusarg ``+kx_mut``, with 0 when the
plusarg is absent. The copy's ``schema.txt`` lists every guarded line. Row
24 lies in the constant function that builds the fold masks, which cannot
read a variable, so in the schema copy the mask parameters that call it are
wires of the same range. The schema copy of the small build, linted once
by hand with ``verilator --lint-only -Wall`` at the small sizes, gave no
warning, as the product does.

A schema build is made like the test build of its configuration, with the
same checkers, ``kx_tg_fv_props`` and X options, but without coverage,
with its C++ at ``-O0`` and one job, and with width warnings turned back on
(``TG_TB_XFLAGS=-Wwarn-WIDTH``). Its named tests run first with
``+kx_mut=0``, which selects the unchanged design and is the reference of
the campaign. Each row then runs its own named test on the same build with
``+kx_mut`` set to its number, and only where that test passed with 0.

Only a kill is taken from the schema. A row goes to a copy of its own,
built and run as before the schema, when its line has neither form, another
row holds the line, the schema build gives an error or a width warning on
its line, the schema build fails, its test fails with ``+kx_mut=0`` or its
schema run ends without a kill. A schema build that fails with an error on
a guarded line is made once more without that row. The copy holds only
that row's fault, and its named test must then pass on an unchanged copy
built the same way, which is built once per configuration and only when a
row needs it. The summary line gives the number of rows on the schema and
on copies, and ``TG_MUT_FLOW=copy`` puts every row on a copy of its own.

Every row was killed on the schema in the last ``make mutants-tg``, and
none is waived or went to a copy. Each row failed the same check at the
same cycle as in the last campaign that built one copy per row. The rows
and what caught each are listed below.

====  ==========================  =======  ===========================  ============================================
Row   Line                        Control  Test                         Caught by
====  ==========================  =======  ===========================  ============================================
1     ``kx_tg_base.v:137``        no       small ``alloc_fail``         Model comparison of ``m_rsp_dir``
2     ``kx_tg_ram.v:40``          no       macro ``reg_reset``          ``a_lookup_tag`` of the bank checker
3     ``kx_tg_update.v:136``      yes      small ``reg_ctrl_en``        ``a_stall_rule`` of the update checker
4     ``kx_tg_pred_slot.v:128``   no       small ``alloc_fail``         Model comparison of ``m_rsp_provider``
5     ``kx_tg_pred_slot.v:124``   no       small ``cmt_back_to_back``   Model comparison of ``m_rsp_conf``
6     ``kx_tg_hist.v:230``        no       small ``alloc_fail``         ``a_state`` of the history checker
7     ``kx_tg_update.v:318``      yes      small ``alloc_fail``         ``a_use_alt_step`` of the update checker
8     ``kx_tg_hist.v:107``        no       small ``hist_wrap``          ``a_state`` of the history checker
9     ``kx_tg_meta.v:149``        no       small ``alloc_fail``         ``a_read_data`` of the record checker
10    ``kx_tg_regs.v:147``        yes      small ``alloc_fail``         ``a_count_step`` of the register checker
11    ``kx_tg_pred.v:329``        no       small ``alloc_both_banks``   ``a_record_block`` of the lookup checker
12    ``kx_tg_regs.v:186``        yes      small ``reg_clr_collision``  ``a_count_clear`` of the register checker
13    ``kx_tg_pred_slot.v:142``   no       small ``alloc_fail``         Model comparison of ``m_rsp_dir``
14    ``kx_tg_hist.v:91``         yes      small ``alloc_both_banks``   ``a_state`` of the history checker
15    ``kx_tg_update_slot.v:72``  yes      small ``alloc_fail``         ``a_write_kind`` of the update checker
16    ``kx_tg_update.v:190``      yes      small ``alloc_fail``         Model comparison of ``m_rsp_conf``
17    ``kx_tg_hist.v:244``        no       small ``alloc_both_banks``   ``a_fold_regs`` of the history checker
18    ``kx_tg_hist_fold.v:52``    no       small ``hist_wrap``          ``a_lookup_folds`` of ``kx_tg_fv_props``
19    ``kx_tg_hist_fold.v:50``    no       small ``alloc_both_banks``   ``a_lookup_folds`` of ``kx_tg_fv_props``
20    ``kx_tg_pred.v:133``        yes      small ``alloc_fail``         ``a_stall`` of the lookup checker
21    ``kx_tg_pred.v:303``        no       small ``alloc_fail``         ``a_provider_longest`` of the lookup checker
22    ``kx_tg_regs.v:152``        yes      small ``alloc_fail``         ``a_count_step`` of the register checker
23    ``kx_tg_update_slot.v:68``  no       small ``alloc_fail``         ``a_write_alloc`` of the update checker
24    ``kx_tg_hist_fold.v:39``    no       small ``hist_wrap``          ``a_fold_regs`` of the history checker
25    ``kx_tg_update.v:187``      yes      small ``realloc_in_flight``  ``a_write_provider`` of the update checker
26    ``kx_tg_update.v:252``      yes      small ``alloc_fail``         ``a_use_alt_step`` of the update checker
27    ``kx_tg_meta.v:40``         yes      small ``alloc_fail``         ``a_read_data`` of the record checker
28    ``kx_tg_pred.v:235``        yes      small ``err_req_index``      ``a_record_index`` of the lookup checker
29    ``kx_tg_pred.v:190``        yes      small ``hist_wrap``          ``a_lookup`` of the lookup checker
30    ``kx_tg_update.v:255``      yes      small ``alloc_fail``         ``a_event_valid`` of the update checker
====  ==========================  =======  ===========================  ============================================

Five rows were caught by the model comparison and twenty-five by an
assertion of a bound checker or of ``kx_tg_fv_props``. Row 24 changes the
constant function that builds the fold masks, which the line figures
exclude because it runs at elaboration, and the fold checker still sees
its effect.

10.7 Running
------------

The targets are listed below. ``make coverage`` and ``make mutants`` run
them beside those of the other blocks, through the prerequisites
``coverage-reports: coverage-tg-report`` and ``mutants: mutants-tg`` of
``dv/tg/tg.mk``, and ``make ci`` collects their PASS and FAIL lines.

========================  ====================================================  ===================================
Target                    Action                                                Results
========================  ====================================================  ===================================
``coverage-tg``           ``test-tg-top``, then ``coverage-tg-report``          ``build/tg_cover/report.txt``
``coverage-tg-report``    Merge and report of the data of the last test runs,   ``build/tg_cover/report.txt``
                          which it never runs again
``mutants-tg``            The 30 rows on one schema build per configuration,    ``build/tg_mut/results.txt``
                          ``TG_MUT_JOBS`` builds at once (``MUT_JOBS`` by
                          default)
========================  ====================================================  ===================================

The report holds the unit tables, the nets with a bit that never toggles,
the expression terms never hit, the cover points, the runs of the
instrumented builds, the exclusions with the points that each removed and
the unreached lines and branches. A build without data, a file of
``rtl/tg`` in no unit, a cover point without a record, an exclusion that
matches no point, a failed run that is not in ``dv/tg/known_failures.txt``
and an unparsed line of any input are FAIL lines. The mutant runner fails a
table that has not 30 rows or not 15 control rows, more than two waivers,
and a row whose old text is not found exactly once on its current line.

The costs below were measured with two jobs while other builds ran beside
them. A cold cache is an empty ccache folder, and a warm one holds the
objects of an earlier run of the same sources.

=============================  =====  ==========  ========
Run                            Cache  CPU         Wall
=============================  =====  ==========  ========
``make test-tg`` of commit     cold   1,487 s     1,495 s
fe4bd3d, without coverage
``make test-tg`` with the      cold   1,968 s     1,833 s
coverage builds
``make coverage-tg-report``           31 s        34 s
``make mutants-tg``            cold   153 s       104 s
``make mutants-tg``            warm   55 s        47 s
``make mutants-tg`` of commit  cold   1,375 s     1,259 s
8834f32, one copy per row
``make -j2 test-tg`` of        cold   2,190 s     3,089 s
commit 8834f32
``make -j2 test-tg`` with the  cold   1,602 s     1,898 s
split options of section 3
=============================  =====  ==========  ========

The split options of section 3 cut the default build, Verilator and C++
together, from 514 to 315 CPU seconds, the macro build from 537 to 319 and
the small build from 234 to 159, and the default runs took 168 s against
222 before. The three unit builds took 233 s against 253. The Verilator
front end takes 44 s of each full-size build and 12 s of the small one.

The coverage builds and the four tests of section 4.7 add 481 CPU seconds
to ``make test-tg``.

A schema campaign makes two Verilator builds, and they take nearly all of
its CPU time. With a cold cache the macro build of row 2 took 97 s and the
small build of the other 29 rows 53 s, while the 39 runs took 3 s. A warm
cache holds only when neither ``rtl/tg`` nor the testbench has changed
since the last campaign. A row that goes to a copy adds a small build of
about 40 s, or a full-size one of about 200 s for row 2, and the first
such row of a configuration adds the unchanged copy of that size as well.
The campaign of one copy per row made 31 builds, two of them at full size,
and each compiled nearly all of its C++ again, because every file of the
Verilated model includes the model's headers and a fault can change one of
them.

10.8 Limits
-----------

* Line and branch points do not cover continuous assignments without
  ``?:``, which hold the hash and the wiring and much of the selects.
  Toggles and expressions cover them in the small build only, so logic
  that exists only at full size (the long folds, the upper index bits, the
  full-size record and RAM macros) has no toggle or expression figure.
* A cover point inside a generate loop counts all its slots or threads
  together, because Verilator merges the instances of a loop.
* The 22 data nets outside the groups of section 10.3 keep bits that never
  toggle, and no test was written for them.
* A mutant is run against one test and one seed. A change of the tests or
  of the random streams of the bench can lose a kill, and the campaign
  then reports the row as not killed. Sixteen rows rely on ``alloc_fail``.
* Twenty-five of the thirty rows are caught by assertions of the bound
  checkers rather than by the model comparison.
* A row killed on the schema is never run on a copy of its own. That the
  guards leave the design unchanged with ``+kx_mut=0`` is checked only by
  the named tests of each configuration and by the width warnings of the
  schema build on the guarded lines.
