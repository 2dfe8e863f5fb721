.. ===========================================================================
.. microarchitecture.rst : Kalix-UC units, pipelines and unit ports
.. ===========================================================================

=============================
Kalix-UC Microarchitecture
=============================

1 Units
=======

The block is split into the units below. Every unit has its own file in
``rtl/uc`` and its own bound checker in ``rtl/uc/chk``. ``kx_uc_top`` holds
only instances, wiring and the observation nets.

================  ==========================================  =========================
Unit              Function                                    State
================  ==========================================  =========================
kx_uc_tag         Line metadata, lookup compare of the three  256 line entries, 32
                  parts, install view of a set, kills,        trees of 7 bits
                  pseudo-LRU
kx_uc_lookup      L0 to L3, issue queue, part sequencing,     L1 to L3 registers,
                  RAM reads, trim, held ways, squash          2-entry issue queue
kx_uc_rsp         Response queue, room count, squash, held    ``RSP_DEPTH`` entries
                  ways of queued lines
kx_uc_fill        Beat handling, run assembly, drop causes,   8 lines, 4 run headers,
                  fill buffer, install queue                  assembly state
kx_uc_install     Replace, place and evict steps, RAM port    Install state
                  arbitration, writes, commit
kx_uc_inval       Kill decode, mode changes, epochs           Epochs, previous mode
kx_uc_ram         Single-port RAM wrapper                     Data RAM
kx_uc_regs        APB4 slave, control, status, counters       Registers, counters
================  ==========================================  =========================

2 Conventions
=============

``SET_W`` is ``$clog2(SETS)``, ``TAG_W`` is ``39 - SET_W``, ``LINE_IDX_W``
is ``$clog2(FILL_LINES)``, and a RAM address is ``{set, way}`` of
``SET_W + 3`` bits. A way is given as a 3-bit index where one way is meant
and as an 8-bit mask where several are. The per-part fields are packed with
part ``p`` at ``[W*p +: W]``. Every signal between units is named below,
and a unit drives only the signals that it owns.

Unless a row says otherwise, an output is combinational from the unit's
registers and the inputs of its own cycle, and acts at the end of the
cycle.

3 Unit ports
============

3.1 kx_uc_tag
-------------

kx_uc_tag holds the line entries and the trees. A compare in cycle ``c``
reads the entries as they were at the start of ``c``. Kills, install frees
and the commit are written at the end of the cycle, and the tree takes the
compare touch first and the commit touch after it.

=====================  ===================  ===  ====================  ====================================
Port                   Width                Dir  Peer                  Meaning
=====================  ===================  ===  ====================  ====================================
``cmp_valid``          1                    in   lookup                A request is compared this cycle (L1)
``cmp_enable``         1                    in   lookup                ``CTRL.EN`` at its acceptance
``cmp_thread``         1                    in   lookup                Thread
``cmp_set``            SET_W                in   lookup                Set
``cmp_tag``            TAG_W                in   lookup                Tag
``cmp_entry``          5                    in   lookup                Entry offset
``cmp_exit``           5                    in   lookup                Exit offset
``cmp_hit``            1                    out  lookup                Hit (section 5.1 of the interface)
``cmp_need``           3                    out  lookup                Needed parts, contiguous from part 0
``cmp_way``            3*3                  out  lookup                Way of each part
``cmp_end``            6                    out  lookup                End offset when the last needed line
                                                                       has no micro-op past the exit
``view_set``           SET_W                in   install               Set of the install view
``view_valid``         8                    out  install               Valid bits of the set
``view_thread``        8                    out  install               Thread of each way
``view_tag``           8*TAG_W              out  install               Tag of each way
``view_entry``         8*5                  out  install               Entry offset of each way
``view_lru``           7                    out  install               Tree of the set
``free_valid``         1                    in   install               Replace or evict step frees ways of
                                                                       ``view_set``
``free_ways``          8                    in   install               Ways freed
``commit_valid``       1                    in   install               Run becomes valid in ``view_set``
``commit_lines``       2                    in   install               Lines of the run, 1 to 3
``commit_way``         3*3                  in   install               Way of each part
``commit_thread``      1                    in   install               Thread
``commit_tag``         TAG_W                in   install               Tag
``commit_entry``       5                    in   install               Entry offset
``commit_end``         6                    in   install               Run end offset
``commit_first``       3*5                  in   install               First offset of each part
``commit_final``       3*5                  in   install               Last offset of each part
``kill_inv_valid``     1                    in   inval                 Invalidation this cycle
``kill_inv_line``      38                   in   inval                 Line address
``kill_thread``        2                    in   inval                 Threads flushed this cycle
``kill_part``          1                    in   inval                 Kill lines outside their owner's half
``inv_lines``          5                    out  regs                  Valid lines matched by the
                                                                       invalidation, 0 to 16
=====================  ===================  ===  ====================  ====================================

3.2 kx_uc_lookup
----------------

=====================  ===================  ===  ====================  ====================================
Port                   Width                Dir  Peer                  Meaning
=====================  ===================  ===  ====================  ====================================
``s_req_*``                                 in   top port              Request port, ``s_req_ready`` out
``s_rdr_valid``        1                    in   top port              Redirect
``s_rdr_thread``       1                    in   top port              Thread of the redirect
``cfg_en``             1                    in   regs                  ``CTRL.EN``
``cmp_*``                                        tag                   Compare of L1, section 3.1
``rd_request``         1                    out  install               L2 wants the RAM port this cycle
``rd_addr``            SET_W+3              out  install               ``{set, way}`` of the read, from
                                                                       flops
``rd_grant``           1                    in   install               The read takes place this cycle
``ram_rdata``          417                  in   ram                   Word of the read of the cycle before
``push_valid``         1                    out  rsp                   L3 writes one response
``push_thread``        1                    out  rsp                   Thread
``push_ftq``           6                    out  rsp                   FTQ pointer
``push_hit``           1                    out  rsp                   Hit
``push_last``          1                    out  rsp                   Last response of the request
``push_count``         3                    out  rsp                   Micro-ops
``push_uop``           384                  out  rsp                   Payloads, zero at and above count
``push_uop_off``       30                   out  rsp                   Offsets, zero at and above count
``push_end``           6                    out  rsp                   End offset, zero unless last of a hit
``push_set``           SET_W                out  rsp                   Set of the line, for held ways
``push_way``           3                    out  rsp                   Way of the line
``rsp_free``           $clog2(RSP_DEPTH)+1  in   rsp                   Free queue entries, from registers
``held_set``           SET_W                in   install               Set queried for held ways
``lookup_held``        8                    out  install               Ways of ``held_set`` held in L1's
                                                                       result, the issue queue, L2 and L3
``ev_req_valid``       1                    out  regs                  A request is accepted
``ev_req_thread``      1                    out  regs                  Its thread
``ev_hit_valid``       1                    out  regs                  The request in L1 hits
``ev_hit_thread``      1                    out  regs                  Its thread
=====================  ===================  ===  ====================  ====================================

The L1 result is registered into the issue queue, so the ways of the
request in L1 are held from the next cycle. The lookup drops a push of a
thread redirected in the same cycle and counts the response entries that
its L3 stage will write against ``rsp_free``.

3.3 kx_uc_rsp
-------------

=====================  ===================  ===  ====================  ====================================
Port                   Width                Dir  Peer                  Meaning
=====================  ===================  ===  ====================  ====================================
``push_*``                                  in   lookup                Section 3.2
``m_rsp_*``                                      top port              Response port
``s_rdr_valid``        1                    in   top port              Redirect
``s_rdr_thread``       1                    in   top port              Thread of the redirect
``rsp_free``           $clog2(RSP_DEPTH)+1  out  lookup                Free entries, from registers
``held_set``           SET_W                in   install               Set queried
``rsp_held``           8                    out  install               Ways of ``held_set`` held by queued
                                                                       hit responses
``ev_uops_valid``      1                    out  regs                  A response completes its handshake
``ev_uops_thread``     1                    out  regs                  Its thread
``ev_uops_count``      3                    out  regs                  Its count
=====================  ===================  ===  ====================  ====================================

A redirect removes every queued entry of its thread at the end of its
cycle, after the handshake of that cycle.

3.4 kx_uc_fill
--------------

=====================  ===================  ===  ====================  ====================================
Port                   Width                Dir  Peer                  Meaning
=====================  ===================  ===  ====================  ====================================
``s_fill_*``                                in   top port              Fill port
``cfg_en``             1                    in   regs                  ``CTRL.EN``
``mode_both``          1                    in   inval                 Both threads active
``mode_owner``         1                    in   inval                 Active thread when not both
``epoch_next``         16                   in   inval                 Epochs after this cycle's advances
``queue_valid``        1                    out  install               A completed run is at the head
``queue_thread``       1                    out  install               Its thread
``queue_set``          SET_W                out  install               Set
``queue_tag``          TAG_W                out  install               Tag
``queue_entry``        5                    out  install               Entry offset
``queue_ticket``       8                    out  install               Ticket
``queue_lines``        2                    out  install               Lines, 1 to 3
``queue_end``          6                    out  install               End offset
``queue_first``        3*5                  out  install               First offset of each line
``queue_final``        3*5                  out  install               Last offset of each line
``queue_part``         2                    in   install               Line of the head run to read
``queue_word``         417                  out  install               RAM word of that line, from flops
``queue_release``      1                    in   install               The head's install ends, release it
``ev_drop``            16                   out  regs                  Drops of this cycle, bit
                                                                       ``8*thread + cause``
``open``               2                    out  regs                  Thread open or dropping
=====================  ===================  ===  ====================  ====================================

3.5 kx_uc_install
-----------------

=====================  ===================  ===  ====================  ====================================
Port                   Width                Dir  Peer                  Meaning
=====================  ===================  ===  ====================  ====================================
``queue_*``                                      fill                  Section 3.4
``view_*``                                       tag                   Section 3.1
``free_*``, ``commit_*``                    out  tag                   Section 3.1
``held_set``           SET_W                out  lookup, rsp           Same value as ``view_set``
``lookup_held``        8                    in   lookup                Held ways
``rsp_held``           8                    in   rsp                   Held ways
``mode_both``          1                    in   inval                 Both threads active
``mode_owner``         1                    in   inval                 Active thread when not both
``epoch``              16                   in   inval                 Epochs (registers)
``epoch_next``         16                   in   inval                 Epochs after this cycle's advances
``cfg_fill_wait``      4                    in   regs                  ``FILL_WAIT``
``rd_request``         1                    in   lookup                Read wanted
``rd_addr``            SET_W+3              in   lookup                Read address
``rd_grant``           1                    out  lookup                Read takes place
``ram_ce``             1                    out  ram                   RAM access
``ram_we``             1                    out  ram                   RAM write
``ram_addr``           SET_W+3              out  ram                   RAM address
``ram_wdata``          417                  out  ram                   Write word
``ev_install_valid``   1                    out  regs                  A run becomes valid
``ev_stale_valid``     1                    out  regs                  An install ends as stale
``ev_end_thread``      1                    out  regs                  Thread of either
``busy``               1                    out  regs                  ``STATUS.BUSY``
``obs_*``                                   out  top                   Observation nets of the interface
=====================  ===================  ===  ====================  ====================================

``rd_grant`` is ``rd_request`` unless the install takes the port, which it
decides from its own registers only, so no path runs from ``rd_request``
back into ``rd_request``.

3.6 kx_uc_inval
---------------

=====================  ===================  ===  ====================  ====================================
Port                   Width                Dir  Peer                  Meaning
=====================  ===================  ===  ====================  ====================================
``s_inv_*``                                 in   top port              Invalidation port
``s_flush_*``                               in   top port              Flush port
``cfg_active``         2                    in   regs                  ``CTRL.ACTIVE``
``kill_*``                                  out  tag                   Section 3.1
``mode_both``          1                    out  fill, install         Both threads active
``mode_owner``         1                    out  fill, install         Active thread when not both
``epoch``              16                   out  install, regs, port   Epoch registers, ``m_epoch``
``epoch_next``         16                   out  fill, install         Epochs after this cycle's advances
``ev_inv_valid``       1                    out  regs                  An invalidation
=====================  ===================  ===  ====================  ====================================

3.7 kx_uc_regs
--------------

=====================  ===================  ===  ====================  ====================================
Port                   Width                Dir  Peer                  Meaning
=====================  ===================  ===  ====================  ====================================
``s_apb_*``                                      top port              APB4 slave
``cfg_en``             1                    out  lookup, fill          ``CTRL.EN``
``cfg_active``         2                    out  inval                 ``CTRL.ACTIVE``
``cfg_fill_wait``      4                    out  install               ``FILL_WAIT``
``ev_*``                                    in   units                 Counter events of this cycle
``inv_lines``          5                    in   tag                   Lines killed by the invalidation
``busy``               1                    in   install               ``STATUS.BUSY``
``open``               2                    in   fill               ``STATUS.OPEN0`` and ``OPEN1``
``epoch``              16                   in   inval                 ``STATUS.EPOCH0`` and ``EPOCH1``
=====================  ===================  ===  ====================  ====================================

3.8 kx_uc_ram
-------------

The wrapper has the parameters ``DEPTH`` and ``WIDTH`` and the ports
``clk``, ``ram_ce``, ``ram_we``, ``ram_addr``, ``ram_wdata`` and
``ram_rdata``. A read in cycle ``c`` gives its word on ``ram_rdata`` in
cycle ``c + 1``. ``ram_rdata`` has no meaning in other cycles. The
behavioural model is used in simulation. With ``KX_UC_RAM_MACRO`` defined
the wrapper maps the array to two ``fakeram7_256x256`` macros at 256 words,
or two ``fakeram7_64x256`` at 64 words, each written whole.
