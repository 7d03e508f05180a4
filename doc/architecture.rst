==============================
Corcovado-HN Microarchitecture
==============================

.. sectnum::

Block
=====

``cvh_top`` holds eight ``cvh_slice`` instances, eight error units
(``cvh_err``), the register block (``cvh_regs``) and the I/O bridge
(``cvh_iobridge``). Every slice is identical. Its slice number
is a constant input port (``slice_id``) rather than a parameter, so that
simulation and hierarchical synthesis build one slice module for all eight.
All logic runs on ``clk`` and is reset synchronously by ``rst_n``. RAMs sit
behind ``cvh_ram_1rw`` (snoop filter) and ``cvh_ram_1r1w`` (data buffers).
Each wrapper holds a behavioural model and, under the define ``CVH_ASAP7``,
a tiling of the ASAP7 fake macros (``fakeram7_*`` for one-port arrays,
``fakeregfile_*`` for 1R1W arrays).

A slice is divided into the units in the following table.

=================  ==========================================================
Module             Job
=================  ==========================================================
``cvh_ingress``    input buffers per class, credits, hash check, tracker
                   pick, RetryAck and PCrdGrant with reservations
``cvh_tracker``    64 entries, hazard CAM and per-line chain, flow flags,
                   busy-way query, release, CompAck table, hand-off to the
                   line buffer, timeouts
``cvh_sf``         snoop-filter pipeline P0 to P4, initialization,
                   scrubber, injection
``cvh_sf_store``   the four snoop-filter banks, their shared write queue and
                   the choice of the row read in P2
``cvh_snoop``      ``m_snp`` sender, ``s_rsp`` decode
``cvh_egress``     ``m_rsp`` arbiter and output register with the fast Grant
``cvh_dsend``      CompData from the line buffers to ``m_dat``
``cvh_mem``        AXI4 master: the read unit with the line buffer table
                   (``cvh_mem_rd``), the write unit for the victim entries
                   (``cvh_mem_wr``), retries and the failed-line table
                   (``cvh_mem_flt``)
``cvh_victim``     victim entries, WriteData intake, write ordering and holds
``cvh_databuf``    line buffer and victim data RAMs with SECDED and poison
``cvh_homeop``     far atomics (``cvh_atomic``) and I/O line operations at
                   the slice, with their input buffer and payload RAMs
``cvh_recover``    set recovery sequencer
=================  ==========================================================

Timing
======

One clock of 2604 ps at the ASAP7 slow corner. A stage holds one wide
compare tree, one 64-input arbiter, one SECDED decode or one adder.

The path of a permission-only grant in an idle slice is given in the
following table. Cycle 0 is the edge at which ``s_req`` is accepted.

=====  =================================================================
Edge   Registered at the end of the stage
=====  =================================================================
0      request in the ingress acceptance register
1      ingress: class check, tracker pick, allocation request register
2      tracker: entry written, hazard CAM result, new lookup candidate
3      P0: arbitration, bank select, interlock, queue match
4      P1: RAM read, busy-way query
5      P2: SECDED decode of 12 entries
6      P3: tag compare, hit way, victim choice
7      P4: transition; Grant loaded into the ``m_rsp`` output register
=====  =================================================================

Data for an early-granted request reaches ``m_dat`` as follows. The last R
beat is registered and written to the line buffer, and the read completes
two cycles after the beat. The line buffer, to which the tracker has handed
the transaction while the read was outstanding, sets its done bit on the
next edge and asks the CompData sender, which reads the RAM in that cycle.
The decoded first beat is in the ``m_dat`` output register 6 cycles after
the last R beat. The top-level test ``latency`` measures 8 cycles for the
Grant and 6 for the data in an idle slice.

Synthesis
---------

``make synth`` maps one slice to ASAP7 RVT slow-corner cells with the RAMs as
fake macros and times it with OpenSTA at 2604 ps, with 30 % of the period as
input and output delay, before placement. It also maps the top level with
the slices left as black boxes, and one slice by unit, each unit kept as a
module so that no optimization crosses a unit boundary. ``make
synth-layout`` maps only the two reduced slices of the following table and
reports the units at the layout configuration (16 trackers, 16 victim
entries, 12 reads). The results are given in the following table.

====================================================  =======  ===========  ==========
Configuration                                         Cells    Worst slack  Run time
====================================================  =======  ===========  ==========
one slice, 256 sets, release sizes                    356,645  +333 ps      16 min
one slice, 256 sets, 16 trackers, 16 victim entries,  174,094  +607 ps      4 min
12 reads (layout configuration)
one slice, 256 sets, 8 trackers, 16 victim entries,   154,257  +660 ps      4 min
8 reads
top level without the slices                          140,627  +335 ps      5 min
====================================================  =======  ===========  ==========

All three slices were mapped from this tree, with the snoop filter as two
units (section Layout) and the entry numbers sized from the parameters, the
release-size slice by the steps of ``make synth`` for its first
configuration and the reduced slices by ``make synth-layout``. In the reduced
slices the worst path runs from ``inj_interval`` to the write data of the
victim data RAM, outside the snoop filter. The top level was mapped again with 8-bit htids by the top-level step of
``make synth``. The 8,192-set slice was not mapped again. Run times are
synthesis and timing on a shared, loaded machine.

The line buffer table added about 54,000 cells to the release-size slice
(302,468 cells at +385 ps before it). At the layout configuration the memory
unit, which holds the table, grew from 14,354 to 25,648 cells and the
tracker, which holds the compares against it, from 30,552 to 32,601. The worst path of the release-size slice runs from the
victim unit's reservation count through the egress and the home sequencer's
copy pick to the line register of a victim entry, 44 cells deep. Before the predecessor search was moved a cycle later (section Victim
entries) the victim unit's worst path had +103 ps. Every path has more than
the 10 % of the period (260 ps) that placement is expected to take.
``make synth`` also times the whole top level, with the interface logic of
the 8,192-set slice under each of the eight slice instances, so the paths
between the slices and the I/O bridge, register block and error units are
timed together. The 8,192-set slice missed the 10 % margin by 25 ps (+235.0
ps) until the in-flight tracker of the ingress pick became a register
(+343.3 ps after it).

Layout
------

No whole slice fits the 40,000 cells that one layout run takes, even with
8 trackers, because the snoop filter alone maps to about 42,000 cells, and
the home sequencer with its buffers and the I/O input add about 23,000 cells
that do not scale with the trackers either. Layout therefore runs unit by
unit at the layout configuration. The snoop filter is built as two units for
that reason, the pipeline (``cvh_sf``) and the banks with their write queue
(``cvh_sf_store``), described in section `Banks and write queue`_.

Both reduced slices keep 16 victim entries, because set recovery reserves
12 entries (one per way) and 8 entries could never complete that
reservation. Eight trackers still cover the seven that the class minimums
of section Ingress set aside. The reduced sizes are elaborated, mapped and
timed, and the top-level tests run at both (builds ``l16`` and ``l8`` of
``make test``, the second only with ``LONG=1``).

Tracker, victim entry and line buffer numbers inside a slice are as wide as
``TRACKERS``, ``VICTIMS`` and ``LINE_BUFS`` need. The fields that carry them
out of the slice keep their release widths: the htid of every message and
error report, and the AXI IDs. A number is zero-extended into such a field.
An htid that names an entry past the last one of a reduced slice is treated
as naming a free entry, and a response whose AXI ID names no line buffer or
victim entry is dropped. At the release sizes both checks always pass.
``make lint`` runs Verilator and slang at the release sizes and at both
reduced configurations, with no waiver.

The cells and flops by unit at the layout configuration are given in the
following table, from ``make synth-layout``, before the snoop filter was
divided and on this tree, on which the entry numbers are also sized from
the parameters.

=====================  ======  ======  ======  ======  ==========
Unit                   Cells   Flops   Cells   Flops   Fits
                       before  before  after   after   after
=====================  ======  ======  ======  ======  ==========
``cvh_sf``             43,494  5,544   19,040  2,700   yes
``cvh_sf_store``                       22,516  2,846   yes
``cvh_tracker``        32,601  4,107   31,200  4,057   yes
``cvh_mem``            25,648  4,069   24,468  4,057   yes
``cvh_ingress``        21,161  3,337   20,618  3,329   yes
``cvh_victim``         17,528  1,782   17,925  1,744   yes
``cvh_homeop``         10,749  1,166   10,705  1,164   yes
``cvh_databuf``        9,453   632     9,552   632     yes
``cvh_dsend``          8,167   1,468   8,147   1,464   yes
``cvh_io_in``          5,683   1,260   5,683   1,260   yes
``cvh_hop_snpbuf``     4,305   549     4,353   545     yes
``cvh_snoop``          3,854   173     3,804   165     yes
``cvh_hop_payload``    2,053   280     2,053   280     yes
``cvh_slice`` wiring   1,867   0       2,133   0       yes
``cvh_recover``        1,560   85      1,590   85      yes
``cvh_egress``         1,012   58      1,000   54      yes
=====================  ======  ======  ======  ======  ==========

Every unit fits one layout run, the largest being the tracker at 31,200
cells. The two snoop-filter units together map to 41,556 cells, 1,938 fewer
than the single unit, which is close to the spread between runs of section
Area, and have two flops more, the copy of the P2 bank in
``cvh_sf_store``. Neither depends on the tracker or victim counts. Most of
their cells are the row-wide paths of the write queue and of P2 to P4 (12
ways of 78 bits), which section Area keeps.

Paths through a unit
--------------------

A path from an input to an output with no register between them runs
through three units of the layout. The port budgets of the layout units
(Corcovado-HN Implementation, section Port budgets) give it the time between
the crossing times of its two ports, which is its delay in the slice plus a
share of the slack in proportion to that delay, so such a path is kept short
or registered. ``syn/pnr/unit_ports.tcl`` lists the worst of them for a unit
from the netlist of its layout run.

The tracker registers ``trk_home_hold`` and ``rty_room`` (section `Full
sets`_ for the retry room), because without the registers a path ran from
``cvh_homeop`` and ``cvh_ingress`` through the release arbiter of the tracker
to the hand-off outputs (``det_valid``, ``det_txn`` and the other ``det_``
fields) into ``cvh_mem`` and ``cvh_recover``.

Area
----

The cells and flops by unit at the release sizes before and after the
changes of this section are given in the following table, from the run by
unit of ``make synth``. The sum exceeds the flat figure of section
Synthesis, because no optimization crosses the unit boundaries in this run.

=====================  =======  =======  =======  =======
Unit                   Cells    Flops    Cells    Flops
                       before   before   after    after
=====================  =======  =======  =======  =======
``cvh_tracker``        99,930   12,257   99,911   12,257
``cvh_victim``         77,118   7,187    64,536   5,188
``cvh_sf``             42,288   5,553    44,190   5,553
``cvh_mem``            24,060   3,611    25,744   3,611
``cvh_ingress``        23,717   3,387    21,443   3,387
``cvh_homeop``         20,320   2,173    14,837   1,600
``cvh_snoop``          21,372   269      13,586   269
``cvh_dsend``          11,582   1,578    11,582   1,578
``cvh_databuf``        9,501    640      9,509    640
``cvh_io_in``          5,682    1,260    5,683    1,260
``cvh_slice`` wiring   808      0        5,199    0
``cvh_hop_snpbuf``     4,738    597      4,768    597
``cvh_egress``         8,288    150      3,651    108
``cvh_recover``        2,749    85       2,749    85
``cvh_hop_payload``    2,048    280      2,048    280
sum                    354,201  39,027   329,436  36,413
=====================  =======  =======  =======  =======

The five changed units lost 32,762 cells and 2,614 flops together
(``cvh_victim`` includes ``cvh_victim_recall``, and ``cvh_homeop`` includes
``cvh_atomic``). The slice wiring gained 4,391 cells with the one 64-to-1
line multiplexer that replaces the two in the egress and the home
sequencer. ``cvh_sf`` and ``cvh_mem`` did not
change, and their difference of up to 1,900 cells between the two runs
shows how far the mapping of an unchanged unit moves from run to run. The
run by unit took 26 minutes before and 14 minutes after.

The changes are listed in the following table. Each keeps the throughput and
the latency of its unit.

=======================  ====================================================
Unit                     Change
=======================  ====================================================
``cvh_victim``           The predecessor of an allocated entry is found one
                         cycle after the allocation, from a registered copy
                         of the line (timing, 49 flops added).
``cvh_victim``           The line check of incoming data selects the result
                         of the per-entry compare that set recovery already
                         makes, instead of a 64-to-1 multiplexer of 42-bit
                         lines.
``cvh_victim``           Reservation and collection write entry lines
                         through one shared multiplexer, because they are
                         separate states of the recovery sequencer.
``cvh_victim_recall``,   The line and targets of each SnpRecall sit in a
``cvh_snoop``            64 by 74 ``cvh_ram_1r1w`` register file read by the
                         snoop sender, which replaces 2,048 target flops and
                         the sender's 64-to-1 multiplexers of victim lines
                         and targets.
``cvh_egress``,          The tracker line of a victim allocation is read
``cvh_homeop``           once in the slice from the allocating tracker. The
                         egress loses its 42-bit line register and both units
                         lose a 64-to-1 line multiplexer.
``cvh_homeop``           The payload RAM is read in the cycle before its row
                         is used, which removes the 576-bit payload register.
``cvh_atomic``           The unused ``out_valid`` output is removed.
``cvh_ingress_retry``    Each per-core retry and reservation count is written
                         from one shared incremented and one shared
                         decremented value instead of an adder per core.
=======================  ====================================================

The structures in the following table were examined and kept.

=======================  ====================================================
Structure                Reason
=======================  ====================================================
victim entry lines in    Six compares read every entry each cycle
flops                    (allocation, recall, read hold, recovery and data
                         check, tracker hazard, lookup query).
victim entry owner in    384 bits, which would occupy a 64 by 64 register
flops                    file macro.
tracker field            The snoop sender, the egress and the home sequencer
multiplexers in          each read their own pick in the same cycle from the
consumers                flat vectors that the tracker exports.
snoop-filter write       A bank drains in any cycle in which it is not read,
queue drain per bank     and up to three banks drain together. One shared
                         drain would let the queue fill after a blocked
                         drain and stall P0.
ingress class buffers    An idle class passes its request from the acceptance
in flops                 register to allocation in the same cycle, which a
                         register file read would delay.
I/O input payload slots  Two entries, below the smallest register file.
recall pending masks     Up to three entries clear a bit in one cycle, and
per entry                every entry's mask is tested for empty each cycle.
=======================  ====================================================

Slice interfaces
================

Internal interfaces use single-cycle valid pulses unless a ready is listed.
Per-tracker fields are exported as flat vectors with entry *t* in bits
``[t*W +: W]``. A unit that serves a per-tracker request flag arbitrates
among the flags itself, reads the fields it needs from the flat vectors and
reports back with a pulse naming the tracker.

Ingress to tracker
------------------

Allocation is one request per cycle, registered in the ingress. The signals
are listed in the following table.

===================  =====  ===============================================
Signal               Width  Meaning
===================  =====  ===============================================
``alloc_valid``      1      write entry ``alloc_trk``
``alloc_trk``        6      entry, chosen by the ingress from the free vector
``alloc_class``      2      request class
``alloc_opcode``     4      request opcode
``alloc_la``         42     line address
``alloc_src``        5      requesting core
``alloc_txn``        8      requester's transaction ID
``trk_free``         64     entries that are neither valid nor releasing
``rel_valid``        1      an entry is released this cycle
``rel_trk``          6      released entry
``rel_class``        2      its class
===================  =====  ===============================================

The tracker releases at most one entry per cycle. The ingress keeps the
per-class counts, a reservation count per core and class, and the retry
queues. A class head that finds no tracker waits up to 16 cycles before it
is answered with RetryAck, and a new request passes waiting requesters only
while the spare trackers outnumber them.

Tracker to snoop filter
-----------------------

The tracker offers two lookup candidates. ``new`` is the entry allocated on
the previous edge when its hazard check found no older entry for the line.
``rep`` is chosen round-robin among entries whose lookup is pending
(replays and new entries that P0 did not take). Each has the fields in the
following table and its own ready from P0.

=================  =====  ============================================
Signal             Width  Meaning
=================  =====  ============================================
``*_valid``        1      candidate present
``*_ready``        1      P0 takes it this cycle
``*_trk``          6      tracker
``*_opcode``       4      request opcode
``*_la``           42     line address
``*_src``          5      requester
=================  =====  ============================================

A ``new`` candidate that is not taken in its cycle becomes a pending lookup.
The busy-way query is ``bw_set`` (set index, driven in P1) and
``bw_ways`` (12 bits, registered, valid one cycle later): the ways of that
set recorded by live tracker entries, CompAck table entries and detached
line buffers.

Snoop filter result
-------------------

P4 reports one result per pass, registered, with the fields in the following
table.

=======================  =====  ===========================================
Signal                   Width  Meaning
=======================  =====  ===========================================
``res_valid``            1      result for ``res_trk``
``res_trk``              6      tracker
``res_wait_way``         1      set full: nothing written, replay when an
                                entry holding a way of ``res_set`` releases
``res_wait_free``        1      no recall entry free: nothing written, replay
                                when a victim entry frees
``res_wait_recall``      1      line still recalling in entry
                                ``res_wait_vic``: nothing written, replay
                                when that entry ends its recall
``res_wait_vic``         6      victim entry of ``res_wait_recall``
``res_wait_park``        1      set recovering: the lookup is parked until
                                the set has been rewritten
``res_hold_way``         1      entry now holds ``res_set`` / ``res_way``
``res_set``              13     set index (width from ``SF_SETS``)
``res_way``              4      way
``res_snp_valid``        1      send snoop ``res_snp_op`` to ``res_snp_targets``
``res_snp_op``           3      snoop opcode
``res_snp_targets``      32     target cores
``res_fwd_valid``        1      after every response of the first snoop has
                                arrived (or at once if there is none), send
                                SnpUniqueFwd to ``res_fwd_core``
``res_fwd_core``         5      that core
``res_grant``            2      0 none, 1 Grant already loaded by P4,
                                2 Grant still to send
``res_rd_now``           1      read memory now
``res_rd_nofwd``         1      read memory if no response was SnpRespFwded
``res_reply``            2      0 CompData from the line buffer once read,
                                1 CompUpgrade after all responses,
                                2 Comp, 3 WriteDataGo then Comp after data
``res_gstate``           2      granted state of home CompData
``res_dirty``            1      CompUpgrade dirty
``res_need_ack``         1      CompAck expected
``res_recall_valid``     1      a recall of the victim below starts
``res_recall_la``        42     victim line address
``res_recall_state``     2      victim state as recorded
``res_recall_presence``  32     victim presence vector
=======================  =====  ===========================================

A CompData reply is sent only if memory was read. When the data was
forwarded, the tracker only waits for the CompAck.

The fast Grant is offered by P4 on ``fg_valid`` with ``fg_trk``; the egress
answers ``fg_ready`` in the same cycle when its output register can take it.

Tracker flags and service pulses
--------------------------------

The tracker exports the request flags and fields in the following table.

======================  ========  =========================================
Signal                  Width     Meaning
======================  ========  =========================================
``trk_la``              64 x 42   line address
``trk_src``             64 x 5    requester
``trk_txn``             64 x 8    requester's transaction ID
``trk_dirty``           64        CompUpgrade dirty
``trk_snp_req``         64        a snoop is waiting to be sent
``trk_snp_op``          64 x 3    its opcode
``trk_snp_targets``     64 x 32   its targets
``trk_rd_req``          64        a memory read is waiting to be issued
``trk_msg_req``         64        an ``m_rsp`` message is waiting
``trk_msg_op``          64 x 3    its opcode (Grant, CompUpgrade, Comp,
                                  WriteDataGo)
``trk_acking``          64        the previous transaction of the tracker
                                  waits for CompAck in the CompAck table
======================  ========  =========================================

Units report service with the pulses in the following table.

===============================  =====  ======================================
Signal                           Width  Meaning
===============================  =====  ======================================
``snp_sent_valid`` / ``_trk``    1 / 6  snoop accepted on ``m_snp``
``rsp_valid``                    2      per ``s_rsp`` slot: a snoop response
``rsp_fwded``                    2      per slot: it was SnpRespFwded
``ack_valid``                    2      per slot: a CompAck
``rsp_trk``                      2 x 6  per slot: tracker named by the htid
``rsp_src``                      2 x 5  per slot: sending core
``drsp_valid`` / ``_trk``        1 / 6  SnpRespData for a tracker
``drsp_src``                     5      its sending core
``dfirst_valid`` / ``_trk``      1 / 6  first beat of a SnpRespData for a
                                        tracker, in the intake register
``dfirst_src``                   5      its sending core
``dfirst_taken``                 1      out: the tracker takes that message
``rd_issue_valid`` / ``_trk``    1 / 6  AR accepted
``rd_done_valid`` / ``_trk``     1 / 6  both beats written to the line buffer
                                        of a tracker that has not handed off
``msg_sent_valid`` / ``_trk``    1 / 6  tracker ``m_rsp`` message accepted
``fg_sent_valid`` / ``_trk``     1 / 6  fast Grant accepted on ``m_rsp``
``wdata_done_valid`` / ``_trk``  1 / 6  WriteData complete in the victim entry
===============================  =====  ======================================

The tracker hands an entry off to its line buffer only once the Grant of
the entry, fast or not, has been accepted, and the buffer sends CompData only
after the hand-off, so CompData never overtakes its Grant. The tracker
releases at most one entry per cycle. The hazard compare of a new request ignores the
entry that releases in the same cycle, and a wait for a way starts only
while another live entry still holds a way of the set, so no wakeup is lost.

Victim entries
--------------

WriteDataGo needs a free victim entry. The egress sends it only when
``vic_free_valid`` is high, and on acceptance pulses ``vic_alloc_valid`` with
the tracker. The slice reads the tracker's line once for the egress and the
home sequencer's copier, whichever allocates. The message's ``htid`` is the
entry, top bit set. The
victim unit writes the two WriteData beats into the entry's data rows,
reports ``wdata_done`` for the owning tracker, and offers the entry to the
memory port. An entry issues its write only after every older entry of the
same line has completed its write, retries included (``wr_done`` without
``wr_done_retry``). A memory read is held while
``hold_hit`` reports an occupied entry of its line (``hold_la``).

An entry taken through ``vic_alloc_valid`` is occupied, given its line and
made the tail of that line on the allocation edge. Its predecessor, the
previous tail of the line, is found in the next cycle by comparing a
registered copy of the line with every entry, so that neither the
requester's pick nor the line read reaches the compare. The new entry cannot
request its write in that cycle, because its data is not complete, and an
entry of the same line filled by a recall or by set recovery in that cycle
finds it as the tail. This is the same one-cycle step that a recall entry
already takes between ``recall_take`` and its fill.

Data buffer
-----------

The line buffer RAM holds rows ``2b`` and ``2b+1`` for line buffer *b*, the
victim data RAM rows ``2v`` and ``2v+1`` for entry *v*. A row is 289 bits: four 64-bit
words, four 8-bit check fields and one poison bit. Each check field is a
SECDED code over its word and the poison bit, so an upset of the poison bit
is corrected like any other. Reads return data two cycles after the
request, decoded, with poison and error flags. With the flags come the row
that was read, the first word with the worst error and that word's decoder
syndrome. Each RAM has its own ``cvh_inject``, which XORs the flip into the
row after encoding, so the shared poison bit is bit 64 of every word's
codeword.

Ingress
=======

Each request class has an input buffer (``cvh_fifo``) whose depth equals the
initial credits of the class, so a credited request always finds a slot and
``s_req_ready`` stays high. An accepted request is registered, checked for
its class and slice, and passed straight to allocation when its class buffer
is empty. Allocation takes one class head per cycle, picks a free tracker
round-robin and registers the allocation. A credit is returned two cycles
after its request leaves the buffer. The read class may take a tracker only
while the free trackers outnumber the unmet minimums of the other classes,
which sets aside up to seven trackers (write-evict 4, atomic 1, I/O 2) when
those classes hold none.

Under the throughput mix the read class waits at the head of its buffer for
a tracker, so its credits stay in the slice. The credit loop itself is
about four cycles, well inside the eight read credits, and the credits were
not changed.

Tracker
=======

A tracker entry lives from allocation to release. Allocation writes the
request fields and runs the hazard compare against the youngest live entry
of the line (the tail bit), against the CompAck table and against the
detached line buffers. An entry with no hazard is offered to P0 in the next
cycle. An entry with a hazard waits for its predecessor, for a CompAck table
entry, for a line buffer, for a recalling victim entry or for a way, and
each wait ends in a replay through the round-robin ``rep`` candidate. The
entry state, the hazard compare, the waits and the busy-way query are kept
in ``cvh_tracker_entry``. The flow flags in ``cvh_tracker_flow`` track
snoops, responses, the memory read, ``m_rsp`` messages and CompAck, and one
entry per cycle is released.

Snoop answers
-------------

Each entry keeps the cores that still owe it an answer rather than a count.
The targets register of the snoop serves as this mask, because it is no
longer read once the snoop has gone out. From then until the entry is
released, an answer on ``s_rsp`` or ``s_dat`` from a core whose bit is set
clears the bit, and the entry goes on when the mask is empty. SnpUniqueFwd
after a first phase of invalidations loads the mask again with the
forwarding core.

An answer from a core whose bit is clear changes nothing and is reported as
protocol error 5. This covers a core that was not snooped, a second answer
from a core that has answered, an answer before the snoop has gone out and
an answer to an entry without a snoop. The sender compare is a one-hot
decode per source shared by all entries, followed by a 32-bit AND-OR per
entry and source, and it feeds only the entry's own flags and the error
register.

A SnpRespData is judged when its first beat is in the intake register of
``cvh_hop_snpbuf`` (``dfirst_valid``, ``_trk``, ``_src``), which is the
cycle its header arrives. The verdict (``dfirst_taken``) is held until the
``drsp`` pulse of the message, which comes two cycles after the transfer of
the second beat, and takes effect there, when the bit is cleared. The second
beat may follow the first after idle cycles, so the pulse comes two or more
cycles after the verdict. Because the beats of two messages are not
interleaved, the next first beat reaches the intake no earlier than the
``drsp`` pulse of the message before it, and one held verdict is enough.
Answers from one core to one entry are ordered as follows.

* In one cycle, ``s_rsp`` slot 0 comes before slot 1 and both come before
  the first beat of ``s_dat``. The later ones are refused.
* A first beat that is taken holds the core's answer. An ``s_rsp`` answer
  from that core to that entry is refused from the cycle after it up to and
  including its ``drsp`` pulse.
* A ``drsp`` pulse whose first beat was refused is refused, even if the core
  owes an answer by then.

The snoop data buffer of the home operations writes a SnpRespData only when
``dfirst_taken`` is high for its first beat, so the buffer and the tracker
always take the same answer, and data of a refused SnpRespData never supplies
the old line of an atomic or the line of an I/O operation. The held verdict
costs one register of tracker and core number, a hold bit and a veto bit.

A CompAck is taken only from the requester. The tracker compares the sender
with the requester of the named tracker per ``s_rsp`` slot, the CompAck
table compares it with the requester it kept at the release, and the
response intake compares a CompAck to a line buffer with the buffer's
``lb_src``. A CompAck from any other core is refused as error 5 and leaves
the transaction waiting. The tracker's compare selects the requester by the
slot's tracker number in parallel with the table compare, so the release
decision that waits for both is not made deeper.

A live entry takes a CompAck only once a completion naming it has gone out
and before its CompAck has arrived. A flag per entry is set when its
CompUpgrade is accepted on ``m_rsp`` or its SnpSharedFwd or SnpUniqueFwd is
accepted on ``m_snp``, because the snooped core may forward CompData from
then on. It is cleared when the answers show that nothing was forwarded and
the entry reads memory, since the CompAck then names the line buffer. An
earlier CompAck from the requester is refused as error 5, naming the tracker,
and the entry keeps waiting.

The report of the tracker's refusals and the report of the response intake
each take every field (unit, code and htid) from the first refused message
of the cycle, ``s_rsp`` slot 0 before slot 1. The count of each report holds
every message it refused in the cycle, so the PROTO counter grows by one per
refused message.

CompAck table
-------------

An entry whose only remaining wait is CompAck (completion sent, every snoop
response in, no read or message pending) is released into the CompAck table
(``cvh_tracker_ack``, 16 entries) when the table has room and the CompAck
does not arrive in that cycle. The table entry keeps the tracker number, the
line and the held way. The tracker is freed at once and may be allocated
again. The following rules keep the port behaviour of a tracker that waits
for its own CompAck.

* A request to the line of a table entry waits for that entry to free, so a
  later request to the line is still looked up only after the CompAck.
* A successor chained behind an entry that moves to the table is passed on
  to the table entry.
* The table entry keeps its way in the busy-way query and in the set-held
  check of a wait for a way. Waiters on the set wake when it frees.
* ``trk_acking`` marks the trackers with a table entry. For these trackers
  the tracker holds back ``trk_snp_req`` and ``trk_msg_req``, the egress
  refuses a fast Grant, which then goes out through the message path, and
  the slice holds AtomicData back from ``cvh_dsend`` (section Sequencer). A
  new transaction of the tracker may be looked up and read memory, but names
  its htid on no port before the previous CompAck has arrived. A CompAck from
  the requester that names a tracker with a table entry therefore belongs to
  that entry, and the entry keeps the requester for this compare. A CompAck from the new transaction's
  requester finds no completion of the new transaction sent, so it is
  refused as error 5 and does not end either transaction.

A lost CompAck no longer times out its own transaction once it is in the
table. It is reported as a timeout of the next transaction of that tracker
that has to send, or of the next request to its line.

Line buffer table
-----------------

The slice has 64 line buffers (parameter ``LINE_BUFS``, default
``TRACKERS``), a pool kept by the read unit ``cvh_mem_rd`` apart from the
trackers. The read unit takes the lowest free buffer in the check stage,
when it commits a tracker's read to the AR register, so a read dropped by the
hold check takes none. ARID is the buffer with bit 6 clear. At most
``MEM_READS`` (48) reads are outstanding, counted from the first AR to the
completion of the last attempt, however long the buffers stay taken.

New reads are picked round-robin over the trackers, and only in a cycle
after which the pool will still have a free buffer and a free read for the
pick, counting a new read already in the check stage as issued
(``pool_next``). The prediction uses a second free buffer, a buffer freeing
in the cycle and a read completing in the cycle. It may hold a pick back for
one cycle when the read in the check stage is dropped on a hold hit or a
buffer frees with its tracker's release, and is otherwise exact. A new
read therefore never finds the pool full in the check stage, and every pick
that moves the round-robin pointer issues unless it hits a victim hold. A
tracker's read issues after at most 64 new reads of other trackers, counted
from its request or from its own last drop on a hold hit, and
``cvh_mem_rd_chk`` asserts both the pool room and that bound.
Before, a new read was picked into a full pool and dropped, which moved the
pointer on. With buffers freeing every second cycle behind a busy ``m_dat``
some trackers always reached the check stage in a cycle without a free
buffer, and under 224 reads in flight to one slice a read waited over 3,000
cycles (top-level test ``atomic_read_storm``).

The fields of a buffer are given in the following table.

=================  ==========  ================================================
Field              Written     Meaning
=================  ==========  ================================================
valid              check       buffer taken
line, tracker      check       line read and the tracker that reads it
attempts, beat 0   check, R    retry state (section `Read retries`_)
again              R           a retry is waiting
detached           hand-off    holds the transaction of a freed tracker
src, txn, state    hand-off    CompData header
need-ack           hand-off    the CompData asks for CompAck
hold, set, way     hand-off    the snoop-filter way held by the transaction
done               R           both beats of the final attempt are in
sent, acked        CompData,   second CompData beat accepted, CompAck taken
                   CompAck
=================  ==========  ================================================

A tracker whose read has been issued hands the transaction to its buffer
once its Grant, fast or by message, has been accepted, every snoop response
is in and no message is left to send (``handoff`` of
``cvh_tracker_flow``). The hand-off is a release. In the grant cycle of the
release arbiter the tracker writes the fields of the hand-off into the
buffer, and the tracker frees in the next cycle. From then on the buffer
acts for the transaction as follows.

* It asks the CompData sender to send once it is detached and done, and the
  CompData names htid ``{2'b10, b}``. The completion of its read no longer
  reaches the tracker, which may already serve another request.
* It frees after its CompData when no CompAck is needed, and otherwise on
  the CompAck quoting its htid. One buffer frees per cycle, the lowest.
* It takes that CompAck only from its requester and only once its sent bit
  is set, two cycles after the second CompData beat is accepted. A CompAck
  that arrives earlier is refused as error 5 naming the buffer, and the
  buffer keeps the line and waits for the next one. A CompAck cannot
  arrive legally before the sent bit, because it needs a crossbar hop each
  way after the second beat.
* It keeps the line. An allocation to the line waits on the buffer, and a
  successor chained behind the tracker is passed on to the buffer. The wait
  is a level on the detached bit, so a wait that starts after the free ends
  at once.
* It keeps its way in the busy-way query and in the set-held check of a wait
  for a way. A freed-way pulse wakes the waiters on the set in the cycle the
  buffer leaves the set-held compare, as for the CompAck table.
* Set recovery waits for it as for a CompAck table entry. Its detached bits
  and lines are appended to those of the CompAck table at ``cvh_recover``.
* A second timer watches it from the hand-off (section `Tracker timeouts`_).

The signals between the tracker, the buffer table and the units that serve
the buffers are given in the following table.

==================================  ========  ===================================
Signal                              Width     Meaning
==================================  ========  ===================================
``trk_buf``                         64 x 6    buffer of each tracker's read
``det_valid`` / ``_trk``            1 / 6     hand-off in the release grant cycle
``det_src``, ``_txn``, ``_gstate``  5, 8, 2   CompData header
``det_need_ack``                    1         the CompData asks for CompAck
``det_hold``, ``_set``, ``_way``    1, 13, 4  way held by the transaction
``lb_held``                         64        buffer holds a transaction
``lb_line_hit`` / ``_idx``          1 / 6     ``alloc_la`` matches a held buffer
``lb_bw_ways``, ``lb_set_held``     12, 1     busy-way and set-held answers
``lb_free_hold`` / ``_set``         1 / 13    freed-way pulse
``lb_wait_flags``                   64 x 6    wait flags for the buffer timer
``lb_data_req``                     64        CompData to send
``lb_src``, ``_txn``, ``_gstate``   per buf.  CompData header
``data_sent_valid`` / ``_buf``      1 / 6     second CompData beat accepted
``lb_acking``                       64        buffer has sent CompData and
                                              expects a CompAck
``lb_ack_valid`` / ``_buf``         2 / 2x6   per ``s_rsp`` slot: CompAck taken
==================================  ========  ===================================

Reads of far atomics and I/O line operations stay with their tracker, which
never hands off. The sequencer reads the rows of the tracker's buffer, and
the buffer frees when the tracker releases. A transaction ends in its buffer
rather than moving into the CompAck table, because the buffer already holds
the line and the way and is the entry that the CompAck names, and because the
16-entry table would not hold the misses of a loaded slice.

The buffer table adds three 64-entry compares to the tracker's paths: the
line compare against ``alloc_la`` beside the hazard CAM, and the set compares
of the busy-way query and of the set-held check. Section `Synthesis`_ gives
the cells it adds.

``rtl/chk/cvh_mem_rd_chk.sv`` checks that AR is stable until accepted and
names a taken buffer, that at most ``MEM_READS`` ARs are outstanding, that a
buffer is never taken twice or completed twice, that a hand-off names a
buffer its tracker owns, that CompData of a buffer is sent once and only
after its hand-off, that a CompAck is taken only by a buffer that expects
one and only after its CompData (``a_ack_after_data``), that a buffer frees
only when its transaction has ended and that no two detached buffers hold
one line. The tracker testbench ``tb_tracker`` (``make test``, tests
``trk_*``) plays the read unit, the CompData sender and the CompAck for
detached buffers. It checks that a hand-off comes only after the Grant and
the snoop responses and carries the entry's fields, that a later request to
the line waits for the buffer, that the buffer's way counts in the busy-way
answer, and that a buffer left without its CompAck times out with its own
htid. ``tb_mem`` checks the buffer side of one hand-off.

``rtl/chk/cvh_mem_rd_hit_chk.sv`` repeats the line compare from ``lb_held``
and ``lb_la`` and asserts that ``lb_line_hit`` is high when, and only when, a
held buffer holds ``alloc_la`` (``a_lb_hit_any``), and that ``lb_line_idx``
then names the highest such buffer (``a_lb_hit_idx``).

The read unit relies on the rules of its neighbours given in the following
table. ``rtl/chk/cvh_mem_rd_env_chk.sv`` asserts each rule on the unit that
keeps it, and the unit proof of the line buffer hold assumes the same rules.

===============  ===========================================================
Unit             Rule
===============  ===========================================================
``cvh_tracker``  A tracker asks for one read per transaction and keeps its
                 line from the request to its release or hand-off. It asks
                 only for a line that no other tracker with a read and no
                 buffer it has handed off holds. It releases a transaction
                 with a read only after ``rd_done``, hands off only after
                 ``rd_issue``, and is never released in its hand-off cycle.
``cvh_dsend``    ``data_sent_valid`` names a buffer whose ``lb_data_req`` is
                 asserted.
``cvh_snoop``    A CompAck reaches a buffer only if ``lb_acking`` was
                 asserted for it in the cycle before, because the decoder
                 registers the CompAck.
===============  ===========================================================

The memory is outside the block. The proof assumes that an R beat with a
read ID answers an accepted AR of that ID, two beats to an AR with RLAST on
the second. ``rtl/chk/cvh_mem_axi_rd_chk.sv`` is bound to ``cvh_mem`` and
asserts these rules on the memory port in every simulation. Bursts of
different IDs may interleave beat by beat and bursts of one ID return in
order, so the checker counts open ARs and received beats per ID. Its
assertions are given in the following table.

===================  =========================================================
Assertion            Rule
===================  =========================================================
``a_ar_line_len``    ARLEN is 1 while ARVALID is high
``a_ar_count_room``  no AR is accepted while 255 ARs of its ID are open,
                     the limit of the checker's counter
``a_r_id_open``      RVALID is high only with an RID that has an accepted AR
                     not yet ended by RLAST
``a_r_last``         RLAST is high on the second beat of a burst and on no
                     other beat
===================  =========================================================

An R beat in the cycle in which its AR is accepted breaks ``a_r_id_open``,
because AXI4 lets RVALID rise only after the AR handshake.

Tracker life by phase
---------------------

The probe ``dv/top/cvh_trk_probe.sv`` is bound into the top-level testbench
only. With the plusarg ``+trk_probe`` it prints, per slice, the mean cycles
of each phase per opcode and snoop-filter state at lookup. The phases end at
the lookup result, the last snoop sent, the last snoop response, the last
completion or CompData beat sent, CompAck, and release. The queue column is
the time from ``s_req`` to allocation and is not part of the life.

The figures below were taken by the test ``throughput_hop4`` (the
throughput scenario at 4-cycle hops with no held snoop responses, no longer
in the test list), as the sum of all eight slices over the whole run. Before the CompAck table the
mean life per phase was as given in the following table.

==========  ==  ======  =====  ======  =====  ====  =====  ====  ===  =====
Opcode      SF  Count   Queue  Lookup  Snoop  Resp  Send   Ack   Rel  Life 
==========  ==  ======  =====  ======  =====  ====  =====  ====  ===  =====
ReadShared  I   5,352   10.0   6.2     0.0    0.0   188.0  13.6  2.5  210.2
ReadShared  S   439     10.4   6.1     3.2    47.0  0.0    3.7   2.2  62.1
ReadShared  O   12,937  10.2   6.1     3.1    42.2  0.0    3.7   2.1  57.3
ReadShared  U   14,467  10.1   6.1     3.1    36.1  0.0    3.7   2.2  51.3
ReadUnique  I   3,656   10.3   6.2     0.0    0.0   187.5  12.9  2.5  209.0
ReadUnique  O   8,628   10.2   6.1     50.7   42.7  0.0    3.9   2.2  105.7
ReadUnique  U   9,556   10.1   6.1     3.1    35.9  0.0    3.7   2.1  51.0
MakeUnique  O   806     10.1   6.1     3.1    43.4  4.0    42.5  2.5  101.8
WriteBack   O   333     2.0    6.1     0.0    0.0   19.1   0.0   2.9  28.1
WriteBack   U   647     2.0    6.1     0.0    0.0   19.1   0.0   2.9  28.1
Evict       O   809     2.0    6.1     0.0    0.0   3.0    0.0   2.9  12.1
all             58,121  9.9    6.1     9.8    31.8  29.5   5.6   2.2  85.1
==========  ==  ======  =====  ======  =====  ====  =====  ====  ===  =====

With the CompAck table the mean life per phase is as given in the following
table.

==========  ==  ======  =====  ======  =====  ====  =====  ====  ===  =====
Opcode      SF  Count   Queue  Lookup  Snoop  Resp  Send   Ack   Rel  Life 
==========  ==  ======  =====  ======  =====  ====  =====  ====  ===  =====
ReadShared  I   5,392   9.8    6.2     0.0    0.0   188.2  0.0   2.8  197.2
ReadShared  S   390     10.4   6.1     4.6    50.0  0.0    0.5   2.8  64.0
ReadShared  O   13,245  10.1   6.1     4.2    44.8  0.0    0.5   2.8  58.5
ReadShared  U   14,661  9.9    6.1     4.1    38.4  0.0    0.5   2.8  51.9
ReadUnique  I   3,605   9.9    6.2     0.0    0.0   187.4  0.0   2.8  196.5
ReadUnique  O   8,812   10.1   6.1     54.9   45.6  0.0    0.6   2.8  110.1
ReadUnique  U   10,007  10.0   6.1     4.2    38.8  0.0    0.5   2.8  52.5
MakeUnique  O   853     10.3   6.1     4.0    48.0  4.1    0.0   3.3  65.4
WriteBack   O   354     2.0    6.1     0.0    0.0   20.2   0.0   3.1  29.4
WriteBack   U   658     2.0    6.0     0.0    0.0   19.6   0.0   3.1  28.8
Evict       O   957     2.0    6.1     0.0    0.0   3.6    0.0   3.2  12.9
all             59,407  9.7    6.1     11.1   34.0  28.9   0.4   2.8  83.4
==========  ==  ======  =====  ======  =====  ====  =====  ====  ===  =====

The CompAck wait leaves the life of a tracker (5.6 cycles on average, 13 on
a miss and 43 on a MakeUnique), and the mean life falls from 85.1 to 83.4
cycles. The slowest slice accepts 0.680 requests per cycle against 0.671
before, and the target of 0.9 is missed. This scenario's mix is 84 % hits
to lines held by other cores, so most requests need a snoop and two ``s_rsp``
messages. Its ``s_rsp`` lane carries about one transfer a cycle
with 1.3 messages, and the snoop and response phases of a hit (about 45
cycles against 12 for the hops) are waits in the crossbar for that lane.
With every transfer packed with two messages (``--pack 1.0``) and memory
without jitter, the slowest slice reaches 0.863 (0.846 before), and
``m_snp`` then becomes the busy lane. About 54 of 64 trackers are valid on
average in both runs, close to the 57 that the class minimums leave to the
read class while the write-evict class holds none.

With the hand-off to the line buffer and the read pick of section `Line
buffer table`_, the test ``throughput`` (``make test``, seed 65, plusarg
``+trk_probe``) gives the mean life per phase in the following table, as the
sum of all eight slices over the whole run. A miss now leaves its tracker
once its AR is out, and the CompData, the CompAck and most of the memory
read fall outside the life. The release phase of a miss (123 to 124 cycles)
is the wait for one of the 48 reads, which are almost all in flight (46.8 on
average), so the memory read limit rather than the trackers now sets the
miss rate.

==========  ==  ======  =====  ======  =====  ====  =====  ====  =====  =====
Opcode      SF  Count   Queue  Lookup  Snoop  Resp  Send   Ack   Rel    Life
==========  ==  ======  =====  ======  =====  ====  =====  ====  =====  =====
ReadShared  I   19,097  11.7   8.4     0.0    0.0   0.0    0.0   123.3  131.7
ReadShared  S   925     10.9   9.2     3.0    13.4  0.0    2.6   6.8    35.0
ReadShared  O   2,122   11.1   9.0     3.0    13.3  0.0    2.6   6.7    34.5
ReadShared  U   10,524  11.3   8.8     3.0    13.3  0.0    2.5   6.5    34.1
ReadUnique  I   7,231   11.8   8.4     0.0    0.0   0.0    0.0   124.0  132.4
ReadUnique  S   378     10.8   9.2     6.3    13.5  0.0    2.7   7.5    39.2
ReadUnique  O   798     11.0   9.0     17.2   13.5  0.0    2.6   7.1    49.4
ReadUnique  U   4,123   11.3   8.7     3.0    13.3  0.0    2.5   6.5    33.9
MakeUnique  S   1,476   10.9   9.1     1.2    5.2   4.7    2.6   5.9    28.6
MakeUnique  O   5,619   11.0   8.8     2.8    12.5  4.8    2.3   5.2    36.4
WriteBack   O   1,729   3.9    8.8     0.0    0.0   24.9   0.0   8.3    41.9
WriteBack   U   13,024  4.0    8.6     0.0    0.0   24.7   0.0   8.0    41.2
Evict       S   1,022   4.0    8.8     0.0    0.0   3.7    0.0   8.8    21.4
Evict       O   3,469   3.9    8.8     0.0    0.0   3.6    0.0   8.3    20.8
Evict       U   6,842   3.9    8.4     0.0    0.0   3.6    0.0   7.9    19.9
all             78,379  9.0    8.6     1.1    4.2   5.6    0.8   46.2   66.6
==========  ==  ======  =====  ======  =====  ====  =====  ====  =====  =====

In the same run each slice holds 50.9 of its 64 line buffers on average
(50.6 to 51.2 across the slices), 48.9 of them detached, close to the
0.27 x 190 = 51 expected for 0.9 requests per cycle. About 56 trackers are
valid, most of them misses waiting for a read. The slowest slice accepts
0.944 requests per cycle and the mean of the eight is 0.960, against the
target of 0.9. Before the read pick waited for pool room the same run gave
0.959 and 0.972, with a release phase of 116 to 118 cycles for a miss.

Area
----

The following changes were made against the synthesis figures of section
`Timing`_.

* ``tail_reg`` and ``hold_reg`` lose their reset. Both are read only with the
  entry's valid bit.
* The egress reads ``trk_src`` and ``trk_txn`` through one index, the fast
  Grant's when one is offered and the picked tracker's otherwise, instead of
  one 64-to-1 multiplexer per source.
* The message and snoop output registers, the pick indices and the response
  tracker numbers in the egress and the snoop sender lose their reset. Each
  is read only with its valid bit.

The CompAck table adds 16 entries of line, tracker, set and way with their
compares, the ``trk_acking`` vector and five bits per tracker for the table
wait, about 1,400 flops in all.

``make synth`` of the design with these changes gives 283,169 standard cells
and 38,147 flops per slice at 256 sets, with a worst setup slack of
+581 ps. That run flattens the slice, so it gives no figure per unit, and
the unit figures of section `Timing`_ come from an earlier design. The
change of each unit has therefore not been measured on its own.

The following structures were kept.

* Line address, set, way and predecessor stay in flops, because every entry
  compares them in every cycle (hazard compare, busy-way query, wake-ups).
* The snoop targets (64 x 32 bits) are read by the snoop sender alone, by
  index, and are the first candidate for a ``cvh_ram_1r1w`` register file.
  They stay in flops because the second-phase targets are written by every
  entry whose first-phase responses complete, several in one cycle. Moving
  them needs the SnpUniqueFwd target rebuilt from the forwarder field in the
  snoop sender.
* The 64-to-1 multiplexers of ``trk_la``, ``trk_src`` and ``trk_txn`` in the
  snoop sender, the egress, the CompData sender and the memory port serve
  different trackers in the same cycle and cannot be shared.

Egress
======

The ``m_rsp`` output register takes, in order of priority, the fast Grant
offered by P4, then tracker messages and ingress messages in turn. The
tracker messages (Grant, CompUpgrade, Comp, WriteDataGo) are picked
round-robin into a pick register one cycle ahead, and a picked tracker stays
out of the arbiter until its ``msg_sent``. A WriteDataGo waits in the pick
register until a victim entry is offered. The ingress messages (RetryAck,
Comp for a bad request, PCrdGrant) come from a four-entry queue in the
ingress. A fast Grant offer takes the output cycle even when it is refused
for a tracker marked in ``trk_acking``. At most one message leaves per
cycle.

Snoop filter
============

Each of the four banks is one ``cvh_ram_1rw`` of ``SF_SETS``/4 rows by 12
SECDED-coded entries. Set *s* is row *s*/4 of bank *s* mod 4. Every lookup
makes one read-modify-write pass through P0 to P4, and the scrubber makes
passes of its own. P0 holds a candidate whose set matches a pass in P1 to P4
and may issue the other candidate meanwhile. P0 prefers a replay to a new
candidate, and the scrubber takes a cycle only when neither is offered. After
reset the initialization engine writes the zero row into every row, one row
per bank per cycle. The zero row holds 12 invalid entries with valid check
bits, so it needs no encoder.

An allocating miss that finds no invalid way outside the busy-way vector
chooses a victim in P3 among the valid ways outside it, S before O and U,
searching from a way picked by a 16-bit LFSR. The new line takes the way in
the same pass. P4 takes the recall entry that ``cvh_victim`` offers
(``recall_take``) and reports the victim on ``res_recall_valid``,
``res_recall_la`` (the slice bits rebuilt from ``slice_id``),
``res_recall_state`` and ``res_recall_presence``. A pass writes nothing and
reports one wait when every way is held (``res_wait_way``), when no recall
entry is free (``res_wait_free``), or when its line matches an entry that is
still recalling (``res_wait_recall`` with ``res_wait_vic``). That match is
looked up in P1 (``rc_query_line``) and registered into P2. An uncorrectable
entry makes its pass write nothing and park its tracker (section Set
recovery).

Write queue
-----------

A pass that writes an entry or has corrected one pushes the whole coded row
from P4 into a write queue of three slots shared by the banks. A bank writes
its oldest queued row in every cycle in which it is not read, so up to three
banks drain in one cycle. The slots do not move, and an age matrix of three
bits per slot orders them. P0 issues a pass to a bank only while that bank's
queued rows and its passes in P1 to P4 are fewer than four. Because a bank
that is not read always drains, this budget keeps at most two rows of one
bank and three rows in all waiting, which is why three slots are enough. The
bound checkers assert both bounds, the one per bank at ``cvh_sf`` and the
total at ``cvh_sf_store``. The room of each bank is found from the stage
registers for every possible queue count, and ``queue_count`` from the store
only selects one, because the count is late and the room decides
``rcv_row_done`` in the same cycle.

A push writes the valid bit, bank, row and age bits of the lowest free slot.
The data bits are loaded differently. Every slot that is free after the
drains of the cycle loads the row of P4 in every cycle, whether or not it is
pushed, so that the push valid (``wr_valid``) never drives the enable of the
row-wide flops, which are the late end of the P4 crossing into the store.
The data of a free slot is never used. A bank drains only a valid slot, the
bank write data is zero in a cycle without a drain, the P1 match compares
valid slots only, and the row read in P2 is defined only for a pass in P2.

A read whose set matches a queued row takes the newest such row, matched in
P1 against the queue as it stands in that cycle. Only the slot number is
registered into P2, where the slot is read in place of the RAM output. The
slot cannot drain in the P1 cycle, because its bank is being read, so it is
neither refilled nor loaded with new data before P2 has read it. The same-set interlock keeps a
newer row of that set from being pushed in between.

Banks and write queue
---------------------

The banks, the write queue and the choice of the row read in P2 form
``cvh_sf_store``, a unit of the slice beside ``cvh_sf``, so that each of the
two fits one layout run. ``cvh_sf`` keeps P0 to P4 with the decoder, the
initialization engine, the scrubber and injection, and drives the reads, the
row writes and the initialization of the banks. The store registers the
bypass flag, the slot number and the bank of the P1 read itself, so that the
select of the row multiplexer in P2 stays inside the store. The signals of
``cvh_sf_store`` are given in the following table, with widths at 256 sets.
The ports of ``cvh_sf`` that carry them are ``init_active``, ``init_row``,
``row_rd_*``, ``row_wr_*`` and ``queue_count``.

================  =====  =====  ==============================================
Signal            Dir    Width  Meaning
================  =====  =====  ==============================================
``init_active``   in     1      initialization writes the zero row
``init_row``      in     6      row written in every bank
``rd_valid``      in     1      a pass in P1 reads its set
``rd_set``        in     8      set of that pass
``rd_data``       out    936    coded row in P2, from the RAM or from the
                                newest queued row of the set
``wr_valid``      in     1      P4 pushes a row
``wr_set``        in     8      set of that row
``wr_data``       in     936    coded row, after the injected flip
``queue_count``   out    8      queued rows per bank, two bits each
================  =====  =====  ==============================================

Every signal keeps the cycle it had when the snoop filter was one unit.
Three paths cross between the units without a register: the row from the
RAM outputs and the queue slots into the decoder of P2, the row of P4 into a
queue slot, and the queue counts into the bank budget of P0. They are timed
in the flat synthesis of the slice, and a layout of the two units must
budget them at the boundary.

Entry code
----------

An entry holds the fields in the following table, lowest bit first, followed
by the check bits. At 8,192 sets an entry is 65 bits with 8 check bits, and
at 256 sets it is 70 bits with 8 check bits.

==============  ==================  ==========================================
Field           Width               Meaning
==============  ==================  ==========================================
tag             39 - log2(SF_SETS)  ``LA[41:3+log2(SF_SETS)]``
state           2                   I, S, O or U
presence        32                  cores that may hold the line
forwarder       5                   F, meaningful in state O
check           8                   extended Hamming code over the fields
==============  ==================  ==========================================

Data bit *k* takes the *k*-th codeword position from 3 upward that is not a
power of two, Hamming check bit *c* covers position 2\ :sup:`c`, and the top
check bit makes the parity of the whole codeword even. The syndrome is the
parity error in bit 7 and the Hamming syndrome in bits 6 to 0. A single
flipped bit at position *p* therefore gives ``0x80 | p``, with *p* = 0 for
the parity bit, and two flipped bits give bit 7 clear and a nonzero
Hamming syndrome. An entry in state I is all zero.

P2 decodes the 12 entries and corrects the check bits in place, from the
syndrome, as well as the data bits. The corrected codewords are registered
into P3, whose tag compare uses their data bits, and carried to P4, which
writes them back without encoding them again. Only the entry that the
transition writes is encoded in P4.

Errors of a pass
----------------

P2 registers the correctable and uncorrectable flags and the syndrome of
each entry. P3 counts the flagged entries of each kind and picks the first,
the one in the lowest way. P4 writes the corrected row back unless the row
holds an uncorrectable entry, in which case nothing is written and a lookup
pass parks its tracker (``res_wait_park``, section Set recovery). The reports are registered
with the result and fill the slots given in the following table.

=====  ===================  ==========  =======================================
Slot   Source               Class       Count
=====  ===================  ==========  =======================================
0      lookup pass          SF_CORR     corrected entries of the row, 1 to 12
1      lookup pass          SF_UNCORR   uncorrectable entries of the row
2      scrubber             SF_CORR     corrected entries of the row
3      scrubber             SF_UNCORR   uncorrectable entries of the row
=====  ===================  ==========  =======================================

Each report carries unit 0 for a lookup pass and 1 for the scrubber, the
syndrome and way of the first entry of its class, and the line address of
that entry, with ``LA[2:0]`` rebuilt from ``slice_id``. The tag of an
uncorrectable entry is reported as read, so only the set bits of that
address are certain. A lookup pass names its tracker in ``htid`` with
``htid_valid`` set. A scrub pass names none.

A pass or scrub read that finds an uncorrectable entry also pulses
``recover_valid`` with the set on ``recover_set``, in the cycle of its
report, for the set recovery sequencer (section Set recovery). The row is left
as found until the sequencer writes it, so a later pass over the set finds
the entry again. Such a pass sees the mark in P3 and still pulses
``recover_valid``, which the sequencer ignores, but it sends no SF_UNCORR or
SF_CORR report, because the pass that marked the set has already counted the
entries of the row. A pass or scrub read whose set the sequencer refuses
(``rcv_drop``, section Set recovery) sends neither report either, because
the read that later marks the set counts its entries.

Scrubber
--------

``cvh_sf_scrub`` counts cycles while ``ctrl_scrub_en`` is set and
``ctrl_scrub_rate`` is not zero, and makes one read due every
``ctrl_scrub_rate`` cycles. A read that is still waiting when the next falls
due absorbs it. The reads visit the sets in ascending order and wrap after
the last, so one full pass takes ``SF_SETS`` reads. A scrub read enters P0
only in a cycle in which no lookup candidate is offered, and it obeys the
same-set interlock and the bank budget like any pass. In P4 it sends no
result, no Grant and no recall, writes the row back only when it corrected
an entry, and reports in slots 2 and 3. The register reset values
(enabled, 1,024 cycles) start the scrubber after initialization.

Injection
---------

``cvh_inject`` sits on the P4 write path with 12 words of one codeword each.
A slice arms it while ``INJ_CTRL`` selects the slice and TARGET is 0. It
counts the rows pushed into the write queue, by lookup passes and by scrub
write-backs, and flips the selected bits of the selected way in the row
being pushed, after that row has been coded. Initialization writes are not
counted. The flipped row is read back through the same bypass and decoder
as any other, so the next pass over the set reports it.

Interface of the snoop filter
-----------------------------

The ports of ``cvh_sf`` added for errors, the scrubber and injection are
given in the following table. The former error pulses (``err_corr_valid``,
``err_uncorr_valid`` and ``err_set``) have been removed.

======================  =====  =====  ============================================
Signal                  Dir    Width  Meaning
======================  =====  =====  ============================================
``scrub_en``            in     1      ``CTRL.SCRUB_EN``
``scrub_rate``          in     16     ``SCRUB_RATE.RATE``
``inj_arm``             in     1      injection armed for this target
``inj_double``          in     1      ``INJ_CTRL.DOUBLE``
``inj_repeat``          in     1      ``INJ_CTRL.REPEAT``
``inj_random``          in     1      ``INJ_CTRL.RANDOM``
``inj_interval``        in     16     ``INJ_INTERVAL.N``
``inj_bit``             in     7      ``INJ_POS.BIT``
``inj_word``            in     4      ``INJ_POS.WORD``, the way
``inj_done``            out    1      the single injection has been made
``err_reports``         out    304    slots 0 to 3 of the slice report bus
``recover_valid``       out    1      a set holds an uncorrectable entry
``recover_set``         out    13     that set (width from ``SF_SETS``)
======================  =====  =====  ============================================

Area of the snoop filter
------------------------

The figures of this section are those of the snoop filter as one unit,
before the banks and the write queue became ``cvh_sf_store``. The synthesis
of one slice at 256 sets before this release gave ``cvh_sf`` 55,470 cells and
10,660 flops. Two slots per bank held eight whole rows, P1
registered a whole bypassed row for P2, and P3 held the decoded row only to
encode all 12 entries again for P4. The changes and what each saves at 256
sets, where a coded row is 936 bits, are given in the following table.

=============================================  ================================
Change                                         Saving
=============================================  ================================
three shared queue slots instead of two per    five rows of flops and the slot
bank                                           shift multiplexers
slot number instead of the bypassed row        one row of flops
registered into P2
check bits corrected in the decoder            12 entry encoders, for 96 more
                                               flops in P3
zero row written by initialization             an encoder of constants, which
                                               synthesis had folded already
no reset on registers read only under a        reset gating of P1 to P4 and of
valid bit                                      the result fields
=============================================  ================================

The same synthesis (``make synth``, SF_SETS=256) gives the figures in the
following table after these changes. Flops are counted from the cell report
of the unit (``stat_units.txt``). The slice has a worst setup slack of
+400 ps with no failing endpoint, on a path from ``inj_interval`` through
``cvh_inject`` to ``inj_done``.

==============  ========  =======
``cvh_sf``      Cells     Flops
==============  ========  =======
before          55,470    10,660
after           41,443    5,544
==============  ========  =======

Only the valid bits of P1 to P4, of the result, of the reports and of the
recovery pulse are reset, together with the control state (queue slots,
initialization, LFSR, scrubber and injection counters). The forwarder of the
transition defaults to the one an exclusive request would use, because it is
read only with ``res_fwd_valid``.

Some structures were kept. Every write is a whole row, because the RAM
macros have no write mask. The queue keeps one drain per bank and cycle,
with a data select per bank, because a single shared write port lets rows
of a bank that is not read wait behind another bank's row, and three slots
would then no longer be enough. P4 keeps its own copy of the row, because
a queue slot cannot be taken before P4 knows whether the pass writes. The
syndromes of all 12 entries are registered into P3, so that picking the
first one stays out of the decode stage, and P4 keeps the hit entry's
fields in registers of their own, so that no way select sits in front of
the transition on the Grant path.

Unit tests
----------

The snoop-filter testbench connects ``cvh_sf`` and ``cvh_sf_store`` as the
slice does and runs the tests in the following table in ``make test``, next
to the transaction-table tests. Its reference keeps the
flipped bits of every stored codeword and predicts each report from them
with the code of section `Entry code`_.

===============  ===============================================================
Test             Checks
===============  ===============================================================
``sf_ecc``       one to four corrected entries per pass, data and check bits,
                 counted per entry, each report's way, syndrome and address,
                 the write-back, and a corrected and an uncorrectable entry in
                 one pass
``sf_scrub``     one read every RATE cycles in ascending set order, the
                 write-back of corrected rows, rate 0 and a cleared enable,
                 scrub reads among lookups, uncorrectable entries reported
                 again by the next pass
``sf_inject``    a single flip on the next write with ``inj_done``, a check bit,
                 a bit past the codeword, two adjacent bits, and a flip on
                 every seventh write under traffic followed by a full scrub
                 pass
``sf_count_*``   with the bench as the recovery sequencer, an uncorrectable
                 entry counted once over two lookups and a scrub read, a set
                 found while both marks are held counted by the read that
                 marks it, and a corrected entry in a row with an
                 uncorrectable one counted with it
===============  ===============================================================

Random positions (``INJ_CTRL.RANDOM``) are not tested at this level.

Recall
======

``cvh_victim`` keeps two offers among its free entries: the lowest for
WriteDataGo, which may take it only while more than four entries are free,
and the highest for a recall. The WriteDataGo offer is loaded only while
more than four entries stay free after this cycle's recall takes (five when
the current offer is being taken), because an offer that cannot be used
would hide one of the four kept entries from the recall offer. The home
sequencer's copier takes the same offer and obeys the same rule.
``cvh_victim_recall`` holds the recall state of each entry: the SnpRecall
request, a pending mask of the cores that still owe an answer (loaded from
the presence vector) and whether dirty data has arrived. The line and
targets of each SnpRecall are written into a ``cvh_ram_1r1w`` register file
when the entry is filled. ``cvh_snoop`` reads
it every cycle at the index its victim pick register will hold, so the row
is ready when the pick is sent, and it takes the line of a SnpInvalidateSet
from the recovery sequencer. ``cvh_snoop`` alternates SnpRecall from victim
entries with tracker snoops. A response whose htid names a victim entry is passed
to the recall entries only while that entry is recalling and its SnpRecall
has gone out. Any other response to a victim entry is dropped by the
response intake and counted as a protocol error there (unit 8).

An answer clears the bit of its sender in the pending mask. Dirty
SnpRespData is written into the entry's data rows. Once the mask is empty
and the SnpRecall has gone out, the entry writes its data to memory if any
was dirty, joining the write order of its line, and otherwise frees.

An answer whose sender has a clear bit, such as one from a core that was not
snooped or a second answer from a core that has already answered, changes
nothing and is recorded as code 5. A refused SnpResp is recorded with unit
8 and names the victim entry. A refused SnpRespData is recorded with unit 9,
and its data is not written. Up to three answers reach the entries in one
cycle, two ``s_rsp`` slots and one SnpRespData. When two of them come from one core to one entry, the
SnpRespData counts first, then slot 0, and the other is refused. A second
dirty SnpRespData from a core whose bit is still set is dropped as code 7
and leaves the bit set, so that the sender's own answer still ends the
recall.

``cvh_snoop`` registers the sender of each ``s_rsp`` slot with the slot's
entry. The sender of ``s_dat`` is decoded to one bit per core at intake, so
the test of the masks for incoming data runs beside the line check rather
than behind it. The test of the ``s_rsp`` slots feeds only the error report.

A request allocated while its line is recalling is compared against the
recalling entries in the allocation cycle, next to the tracker's hazard
compare, and waits for that entry (``wvic``) instead of being offered to P0.
The entry index is the OR of the indices of the matching entries, which is
exact because at most one recalling entry holds a line (``a_alloc_one_match``
of ``cvh_victim_recall_chk``). ``rtl/chk/cvh_victim_recall_hit_chk.sv``
repeats the compare from ``recalling`` and the entry lines and asserts the
hit (``a_recall_hit_any``) and the entry it names (``a_recall_hit_vic``).
The waits for a recalling entry and for a free entry are levels, so a wait
that starts after its event ends at once.

I/O bridge
==========

``cvh_iobridge`` serves ``s_axi``. It cuts every burst into line operations,
gives each a tag from one pool of 64 shared by reads and writes, and keeps it
in a tag table until its slice has completed it. A line operation waits in the
table until the issue arbiter sends it to the request slot of its slice, so
operations to idle slices pass operations to busy ones. The bridge is built
from the modules in the following table.

=======================  ===================================================
Module                   Job
=======================  ===================================================
``cvh_iobridge``         tag table, issue arbiter, request slots, completion
                         intake
``cvh_iobridge_wr``      AW intake, burst table, same-ID chains, W line
                         assembly, line RAM, BRESP
``cvh_iobridge_rd``      AR queues, read splitter, reorder buffer, return
                         walker, R output
``cvh_iobridge_beat``    next beat or line address of a burst, byte lanes
=======================  ===================================================

The storage of the bridge is given in the following table.

======================  ==================  ==========================================
Storage                 Size                Contents
======================  ==================  ==========================================
Tag table               64 entries, flops   busy, pending, held, write, line address,
                                            slice, burst
Line RAM                64 x 576 bits       write strobes and line data by tag
                        (``cvh_ram_1r1w``)
Reorder buffer          2 x 64 x 257 bits   one RAM per half line: data and poison by
                        (``cvh_ram_1r1w``)  tag
Request slots           8 x 626 bits        one ``io_req`` register per slice
Burst table             16 entries          write bursts from AW to BRESP
Split queue             4 entries           AR bursts waiting for the splitter
Return queue            32 entries          AR bursts waiting for their R beats
Read order queue        64 x 6 bits         read tags in issue order
======================  ==================  ==========================================

Bursts
------

Beat addresses follow the AXI burst equations and are stepped within the
4 KB page of the start address. Bits 47:12 are taken from AxADDR, because an
AXI burst never crosses a page. A line operation is a run of consecutive
beats in one line. A WRAP burst whose wrap region spans more than one line
and that starts inside a line comes back to that line at its end, so the
line is sent twice, each time with the bytes of its own beats.

A burst that the port cannot serve is an error burst. It accesses nothing
and is answered with SLVERR on every R beat or in BRESP. Error bursts are
FIXED bursts, the reserved burst type, AxSIZE above 5 and WRAP bursts whose
length is not 2, 4, 8 or 16.

The read splitter takes one line operation per cycle from the head of the
split queue. It steps a whole line at a time and counts the beats that the
line covers, so a narrow burst costs one cycle per line. The write side
merges one W beat per cycle into a 64-byte line buffer under its strobes.
Strobes outside the byte lanes of the beat are ignored. When the last beat of
a line is taken and any strobe of the line is set, the line and its strobes
are written into the line RAM at the tag of the new operation. ``wready`` is
held low on the last beat of a line while no tag is free, and until the AW of
the burst has been accepted.

Issue and completions
---------------------

Reads take the lowest free tag and writes the highest, and a read takes one
only while two are free, so both can allocate in one cycle. A 64-input
round-robin arbiter picks one pending, unheld operation per cycle whose
slice slot is empty or is handing its operation over in that cycle. The pick
reads the line RAM, and the slot loads in the next cycle. A slot is not
offered while its load is in flight, so one slice takes an operation at most
every second cycle while eight slices together take one per cycle.

Completions enter on two lanes, each a round-robin arbiter over the eight
slices with a registered output. One lane takes write completions and read
beats 0, the other read beats 1, so two beats can enter per cycle. A write
completion frees its tag and decrements the count of its burst.

Write ordering and responses
----------------------------

A write burst takes a burst table entry when its AW is accepted. Its AWID is
compared in that cycle with the youngest live burst of the same ID, and on a
match the new burst waits on that one. The waiting burst's W beats are
assembled and its line operations stored as usual, but they are held in the
tag table. A burst is released when the BRESP of the burst it waits on is
accepted, and its held operations one cycle later. A burst is complete when
all its beats have been taken, all its operations have completed and it
waits on no burst. The complete bursts share one BRESP register in
round-robin order. Because a burst is released only after the BRESP before
it, responses of one AWID leave in order, and writes of different AWIDs
proceed in parallel up to the 16 entries of the table.

Reads and the reorder buffer
----------------------------

An AR is accepted while the split queue and the return queue both have room.
The splitter pushes the tag of every read operation into the read order
queue. Completion beats are written into the reorder buffer row of their tag
and half, and a flag is set per tag and half. The return walker serves the
bursts of the return queue in the order their AR was accepted, whatever
their ARID, one beat per cycle. It steps the beat address as the splitter
did, so its line changes match the order queue. A beat waits until its half
has arrived. The last beat of a line operation also waits for the other
half, because the slice always returns both and the tag is retired with that
beat. The RAM read takes one cycle, and the beat then enters a two-beat
output queue that drives R. Every beat carries the whole 32-byte half line,
and RRESP is SLVERR when the half was poisoned.

Reset and initialization
------------------------

``awready`` and ``arready`` stay low until ``init_done_all``, which
``cvh_top`` drives as the AND of the slices' ``s_req_ready``. All control
state is reset synchronously. The RAM contents are not reset, and a row is
read only under its tag's flags.

Throughput and verification
---------------------------

The unit testbench ``tb_iobridge`` drives ``s_axi`` with random INCR, WRAP,
FIXED and reserved bursts of every size, narrow and unaligned, with sparse
and stray strobes, against eight slice models that complete in random order
after random delays and poison half lines at random. It checks every line
operation against a model of the burst split written from the AXI equations,
the slice of every line, tag reuse, same-AWID order at the slice models,
BRESP and R data per ID, and back-pressure on every channel, with resets in
mid-traffic and an access in the first cycle after reset. The figures it
measures are given in the following table.

=======================================  ===========  ==========================
Figure                                   Measured     Test (``make test``)
=======================================  ===========  ==========================
Read line operations issued per cycle,   1.0          ``io_rate``
one-beat bursts over all slices
Line operations in flight, at most       64           ``io_tags``
=======================================  ===========  ==========================

R carries one beat per cycle, so full-line reads return at most one line every
two cycles, and W limits full-line writes in the same way. The bridge is
synthesized in the top-level step of ``make synth``, and the top-level tests
``dma_*`` run it against the slices.

Set recovery
============

``cvh_recover`` recovers one snoop-filter set at a time. It takes
``recover_valid`` with ``recover_set`` from the snoop filter, which a lookup
pass and the scrubber share, and marks the set. The mark has two slots.
Slot 0 holds the set in recovery and slot 1 a set found meanwhile, which is
recovered next. A set found while both slots are full is not recorded, and
the sequencer answers ``det_drop`` in the cycle of the report, which
suppresses both reports of that read. A lookup that found it stays parked
until the next release and is looked up again. When the read came from the
scrubber, the scrubber sets its counter back to that set, so the set is read
again at the next scrub read. The read that finally marks the set counts its
entries.

P3 compares the set of each pass with both slots, and P4 turns a marked set
or an uncorrectable entry into a pass that writes nothing and reports
``res_wait_park`` without ``res_wait_way``. A request with or without a
reservation is therefore neither retried nor left waiting for a way because
of the error. The same-set interlock keeps every later pass of the set
behind the one that found the error, so each of them sees the mark. The
tracker keeps such an entry parked (``park_reg``) until the sequencer raises
``rcv_wake``, and then queues it as a pending lookup. Woken entries take the
round-robin order of replays, so entries of different lines do not keep
their arrival order. Entries of one line keep it through the hazard chain,
because only the head of a line is ever looked up.

The sequencer steps through the states in the following table.

==========  ==================================================================
State       Leaves when
==========  ==================================================================
DRAIN       four cycles have passed, no looked-up tracker has a line in the set
            (``trk_looked`` with ``trk_la``), no CompAck table entry or held
            line buffer has one (``acking_la`` and ``lb_la``) and no recalling
            victim entry has one (``vic_recalling`` with ``vic_la``)
RESERVE     ``cvh_victim`` reports 12 reserved entries (``rsv_done``)
SNOOP       SnpInvalidateSet has been accepted on ``m_snp``
COLLECT     no core owes its SnpResp to SnpInvalidateSet (``rcv_owed`` low)
SETTLE      four cycles have passed, so that SnpRespData still in the
            ``s_dat`` intake has reached its entry
WRITE       P0 has taken the recovery pass (``row_done``)
==========  ==================================================================

While RESERVE lasts, ``cvh_victim`` offers no entry for WriteDataGo or recall
and reserves one free entry per cycle, never one of the two offered entries.
The first reserved entry names the recovery. Its line field holds the snoop
address, whose set bits are the set, whose tag is zero and whose ``LA[2:0]``
hash to the slice. The entry raises a snoop request on the recall path with
all 32 targets, and ``vic_snp_inv_set`` makes ``cvh_snoop`` send it as
SnpInvalidateSet.

When SnpInvalidateSet is accepted on ``m_snp``, ``cvh_victim`` sets a mask
of the 32 cores that owe their SnpResp (``rcv_owed_reg``). A SnpResp that
quotes the first entry while the sequencer collects clears its sender's bit
and is kept out of the recall masks. The sequencer leaves COLLECT when the
mask is empty. A SnpResp from a core whose bit is clear, such as a second
answer from a core that has already answered or one that arrives before the
snoop has gone out, changes nothing and is recorded as code 5 with unit 8,
naming the first entry. It shares the record of the refused recall answers,
and the first refused slot gives the htid. When both ``s_rsp`` slots carry
a SnpResp from one core in one cycle, slot 0 counts and slot 1 is refused.
The mask is kept in ``cvh_victim`` because the slot senders and the decoded
``s_dat`` sender are already registered there, so the sequencer reads only
the OR of 32 flops.

A SnpRespData that quotes the first entry is steered by its ``s_dat_addr``.
Its first beat takes the lowest unused reserved entry, the first entry last,
and the entry then becomes an ordinary write of that line. It joins the write
order behind older entries of the line and holds reads of the line until its
BRESP. A message that is not dirty, names a line outside the set, comes from
a core whose bit in the mask is clear or finds no reserved entry left is
dropped. The dirty cases are recorded as code 5 with unit 9 at the second
beat, and their data is not written. The Corcovado-HN Interface
Specification (section Requester obligations, rule 9) places every
SnpRespData of a core ahead of its SnpResp, so the bit of a sender is still
set when its first beat is tested.

The row is written by a recovery pass. P0 offers it ahead of replays and new
lookups, under the same-set interlock and the bank budget, so it queues
behind every older write of the set and the three-slot bound of the write
queue holds as for any other pass. The recovery pass ignores the row it
reads, reports nothing and writes zeros in P4. All zeros is a codeword of the
entry code, and every way is then invalid. In the cycle P0 takes the pass the
sequencer clears the mark, frees the unused reserved entries and releases
the first entry unless it holds a write. ``rcv_wake`` stays high for four
cycles, so that a pass that read the mark before it cleared is also woken.
Passes of the set that are woken behind the recovery pass wait at the
interlock and then read the new row from the queue.

The ports of ``cvh_sf`` used by recovery and by the full-set retry are given
in the following table. Set widths are those of 8,192 sets.

==================  =====  =====  ================================================
Signal              Dir    Width  Meaning
==================  =====  =====  ================================================
``rcv_park_valid``  in     2      marks in use, slot 0 the set in recovery
``rcv_park_set``    in     26     sets of both marks
``rcv_drop``        in     1      the set on ``recover_set`` was not recorded
``rcv_row_req``     in     1      recovery pass requested
``rcv_row_set``     in     13     set of the recovery pass
``rcv_row_done``    out    1      P0 has taken the recovery pass
``res_wait_park``   out    1      the lookup is parked until ``rcv_wake``
``bw_trk``          out    6      tracker of the pass in P1
``bw_full``         in     1      every way of the set counts as busy
==================  =====  =====  ================================================

The outputs of the sequencer are listed in the following table.

=================  =====  ====================================================
Signal             Width  Meaning
=================  =====  ====================================================
``recovering``     1      a set is marked (``status_recovering`` of the
                          slice, SLICE_STATUS RECOVERING)
``time_valid``     1      pulse one cycle after a release
``time_cycles``    16     cycles from the report to the release, saturating
=================  =====  ====================================================

The top-level test ``recover_set`` flips two bits of one entry of a set held
by nine cores, six of them dirty, through a testbench hook on the RAM model.
The set was released 58 cycles after the report, against the 2,000-cycle
target, with 4-cycle crossbar hops (``make test``, test ``recover_set``). The
dirty lines were read back from memory afterwards. In test
``recover_two_sets`` two sets of one slice fail together and were released
after 61 and 117 cycles, the second after waiting for the first. Test
``recover_random`` runs random loads, stores and flushes from 16 cores to
three sets of one slice and upsets an entry of one of them every 1,000
cycles. It saw 10 releases, the longest 103 cycles after its report, with
SnpInvalidateSet also answered from writeback buffers. ``recover_random_bp``
repeats it with random hops and back-pressure. In test ``recover_scrub`` no
request touches the set after its entry is upset, so the scrubber finds it
at its reset rate. The set was released 57 cycles after that report, and the
lines read back afterwards were checked. In test ``recover_scrub_third`` the
scrubber finds a third set while lookups hold both marks. The sequencer
answered ``det_drop``, the scrubber read the set again at its next read, and
the three sets were released after 58, 115 and 60 cycles, the third about
1,000 cycles after the first read. In test
``recover_sf_uncorr_counted_once`` three sets of one slice each hold an
uncorrectable and a corrected entry, and six lookups of the third arrive
while both slots are held. The counters read 3 for SF_UNCORR and 3 for
SF_CORR afterwards, against 9 for SF_UNCORR before the refused and parked
reads stopped counting. The unit test ``sf_count_once`` does the same with
the slots modelled by the testbench and also covers the scrub reads of a
refused set.

Full sets
=========

The ingress passes ``alloc_resv`` with each allocation, set when the request
used a reservation. An allocating miss whose pass reports ``res_wait_way``
without a reservation is marked for retry (``retry_reg``) and released once
the ingress has room (``rty_room``), with ``rel_retry``, ``rel_src`` and
``rel_txn``. The ingress queues these in a four-entry FIFO and sends
RetryAck in a cycle when its message queue takes nothing else, entering the
core in the age order of its class.

The tracker registers ``rty_room`` for the same reason as the home-operation
hold. A retried entry is released only when no retried entry was released
in the previous cycle, because the registered room does not yet count that
entry's push. The FIFO then still has a free entry when the new one is
pushed, and
``cvh_tracker_chk`` asserts that ``rty_room`` is asserted at every retry
release (``a_retry_room``). Retries therefore leave at most every other
cycle.

No test of the suite fills the retry queue, because the ingress sends each
RetryAck within a few cycles. The rule was checked on a copy of the tree in a
build folder whose ingress pops the queue once in 64 cycles (deliberate test
bugs). There ``full_set_retry`` passes at the layout configuration, and
``a_retry_room`` fires when the tracker drops the rule or ignores the room.

A request with a reservation that finds the set full waits for a way as
before and marks itself as a waiting holder (``hwait_reg``) until it gets a
result that is not a wait. The busy-way query then answers ``bw_full`` for a
pass of that set whose tracker (``bw_trk``) has no reservation, and P3 treats
every way as busy, so that pass is retried even if a way is free.

The top-level test ``full_set_retry`` sends 20 exclusive requests to one set
of one slice at once and sees RetryAck and resent requests with reservations.

Memory errors
=============

Read retries
------------

``cvh_mem_rd`` keeps three fields per line buffer for the read in flight:
the attempts made (5 bits), the response of beat 0 and whether the line was
in the failed-line table when the AR left. Both beats of every attempt are
written to the line buffer, with poison set for an error response, a table
hit or the slice poison flag. The outcome is decided in the cycle after the
last beat, when the line buffer write of that beat takes place, from the
stored beat 0 response and the beat 1 response. It is given in the following
table.

==============================================  ==========================================
Last attempt                                    Action
==============================================  ==========================================
both beats OKAY                                 ``rd_done``; MEM_RECOVERED if attempts > 1
SLVERR, no DECERR, attempts <= ``MEM_RETRY``    no ``rd_done``, the buffer's retry flag is set
SLVERR past the retries, or any DECERR          ``rd_done``; MEM_RD_FAIL
==============================================  ==========================================

``rd_done`` keeps its timing of two cycles after the last beat, so the data
latency is unchanged. Retry flags have their own round-robin arbiter over
the buffers, which goes ahead of the tracker arbiter. The picked retry takes
its line from the buffer, skips the hold check and the pool check, because
it already holds its place in the pool and no victim entry of its line can
appear while the buffer holds the line, and its AR is not reported on
``rd_issue``. A new read enters the check stage only when the pool has room
for it, so it never occupies the stage waiting for a buffer or a read, and a
retry of a read in the pool always finds the stage free within two cycles.
The retry keeps its buffer and ARID, so a tracker that has
handed off is not involved. An early Grant is untouched, and the CompData
beats carry the poison of the last attempt.

The line address of a report comes from the buffer, and the record names
the buffer as htid.

Write retries and the failed-line table
---------------------------------------

B responses pass two stages. B1 reads the attempts of the entry and decides
between a retry and completion. When the entry completes with an error,
after a retry, or while the failed-line table holds any line, B1 takes the
write arbiter's line mux for one cycle to fetch the entry's line. B2 updates
the table and drives ``wr_done``, which now comes one cycle later than
before, so a read held by the entry is released only once the table shows
the line. A retried entry gets ``wr_done`` with ``wr_done_retry`` set:
``cvh_victim`` clears its issued bit and keeps it occupied, so it requests
again with the same victim data and keeps holding reads of its line. Its
successor in the write order still waits for it.

``cvh_mem_flt`` holds 8 lines with a valid bit each. A final failure enters
the line unless it is already present, an OKAY write of a present line
removes it, and a failure with all 8 valid sets the sticky ``poison_all``
flag instead (FLT_FULL). The AR check stage compares its line against the
table in the cycle of the hold check. Reads of a line in the table have both
beats poisoned, and while ``poison_all`` is set every R beat is poisoned.
``status_poison_all`` and ``status_flt_used`` feed SLICE_STATUS.

The unit testbench ``tb_mem`` (``make test``, test ``mem_errors``) runs
``cvh_mem`` alone against directed read and write responses: a retry that
clears, SLVERR past the retries, DECERR, three retries and none, two reads
in flight on two buffers, a hand-off with its CompData request, CompAck and
freed way, a failed write entering the table, a poisoned read of that line,
its removal by an OKAY write, and the ninth failed line setting the poison
flag. The top-level
tests ``mem_read_retry`` and ``mem_read_retry_random`` check that reads
failing once arrive clean, early-granted ones included. Write retries, the
failed-line table and the poison flag are covered at the top level by
``err_transient``, ``err_write_fail`` and ``err_table_full``.

Tracker timeouts
================

``cvh_tracker_timer`` counts ticks of 256 cycles in one 16-bit counter and
writes the tick of each allocation into a 64 x 16 register file. A pointer
visits one entry per cycle, so every entry is checked four times per tick.
The check subtracts in one stage and compares against ``TIMEOUT.LIMIT`` in
the next, and a reallocation of the entry while it is in this pipeline
cancels the check. A live entry whose age has reached the limit, that has
not been reported since its allocation, is reported with its wait flags
while ``TIMEOUT_EN`` is set and the limit is not zero. A report arrives
between (LIMIT - 1) x 256 + 1 and LIMIT x 256 + 67 cycles after allocation.
The wait flags come from ``cvh_tracker_flow`` as six bits per entry
(``wait_flags``): lookup, snoop responses, memory read, data to send, write
data and CompAck.

A second timer of the same design watches the detached line buffers. It
writes the birth tick at the hand-off, times a buffer while it holds a
transaction and reports it with the buffer's htid and the wait flags memory
read, data to send and CompAck. It gives way to the tracker timer: a buffer
whose report falls in a cycle in which a tracker is reported is not marked
and is reported on the next visit, 64 cycles later, so the two never share
the report slot.

Only live trackers are timed. An entry that moves into the CompAck table has
ended its allocation, so the timer stops watching it there, and the next
allocation of the tracker writes a new birth tick and clears the reported
bit. A late CompAck is therefore never charged to the next transaction. If
the CompAck never arrives, the next transaction of that tracker cannot send
and times out in its own right, with the CompAck flag set because
``cvh_tracker`` ORs ``trk_acking`` into bit 5. An entry held by the home
sequencer (``home_hold``) shows the data-to-send flag.

I/O bridge to slice
===================

``cvh_iobridge`` splits ``s_axi`` bursts into line operations and sends each
to the slice that owns the line. Every slice has one request port and one
completion port towards the bridge, with the signals in the following
table. Both are valid/ready. The bridge gives every line operation a tag
that is unique among its operations in flight, and it has room for the
completion of every tag it has sent.

======================  =====  =====  ===============================================
Signal                  Dir    Width  Meaning
======================  =====  =====  ===============================================
``io_req_valid``        in     1      line operation offered
``io_req_ready``        out    1      the slice's I/O input buffer takes it
``io_req_write``        in     1      1 write, 0 read
``io_req_la``           in     42     line address
``io_req_tag``          in     6      bridge tag, echoed in the completion
``io_req_strb``         in     64     write: byte strobes of the line
``io_req_data``         in     512    write: line data, byte *i* in bits
                                      ``[8i+7:8i]``
``io_cpl_valid``        out    1      completion beat offered
``io_cpl_ready``        in     1      the bridge takes it
``io_cpl_tag``          out    6      tag of the line operation
``io_cpl_write``        out    1      write completion, one beat, no data
``io_cpl_beat``         out    1      read: beat index, 0 then 1
``io_cpl_data``         out    256    read: half line of this beat
``io_cpl_poison``       out    1      read: this beat is poisoned
======================  =====  =====  ===============================================

A read completes with two beats, beat 0 first, and a write with one beat. The
beats of two completions of one slice are not interleaved. A slice returns
a completion once its tracker has finished the line operation, as the
specification's section on the I/O-coherent bridge states, so the bridge
sees a write as complete when the slice has put its line into a victim
entry.

Error reports
=============

Every unit that finds an error reports it to the slice's error unit
(``cvh_err``) in a slot of the bus ``err_reports``. A slot carries one
report per cycle, and a source that can find errors of two classes in one
cycle has a slot for each. The fields of a report are given in the following
table, lowest bit first.

==============  =====  ======================================================
Field           Width  Meaning
==============  =====  ======================================================
``valid``       1      report present
``class``       4      error class (specification, section Errors and poison)
``count``       4      errors of the class in this report, 1 to 15
``unit``        4      unit code of the record
``syndrome``    8      syndrome of the first error
``htid``        8      tracker, victim entry or line buffer
``htid_valid``  1      ``htid`` is meaningful
``way``         4      snoop-filter way, or word of a data row
``beat``        1      beat of a data row
``la``          42     line address
==============  =====  ======================================================

The slots, in order of priority for the first record of a class, are given in
the following table.

=====  ===========================  ==================================
Slot   Source                       Classes
=====  ===========================  ==================================
0      snoop-filter pass            SF_CORR
1      snoop-filter pass            SF_UNCORR
2      scrubber                     SF_CORR
3      scrubber                     SF_UNCORR
4      line buffer read             DB_CORR
5      line buffer read             DB_UNCORR
6      victim data read             DB_CORR
7      victim data read             DB_UNCORR
8      memory read                  MEM_RECOVERED, MEM_RD_FAIL, PROTO
9      memory write                 MEM_RECOVERED, MEM_WR_FAIL, FLT_FULL
10     tracker timeout              TIMEOUT
11     ingress                      PROTO
12     snoop response intake        PROTO
13     tracker response intake      PROTO
14     data intake                  PROTO
15     recall response intake       PROTO
=====  ===========================  ==================================

A slot carries only the classes listed for it, and the error unit looks for
each class only in those slots. The error unit registers the bus, takes for
each class the report of the lowest slot as the first record and adds the
counts of every report of the class to its counter. OVERFLOW is set when the record was already valid or
when the class counted more than one error in the cycle.

The reports of slots 4 to 15 carry the detail in the following table.

=====  ==========================================================================
Slot   Detail
=====  ==========================================================================
4-7    syndrome and word of the first word with the worst error, beat, the
       line buffer or victim entry as htid; the line address for victim data
       only, taken from the write being sent
8      syndrome {attempts, 00, worst response of the last attempt}, line
       buffer and its line, or for an R beat with no read in flight PROTO
       with syndrome 8, the line buffer named by the RID and line zero
9      syndrome {attempts, 00, BRESP of the last attempt}, victim entry
10     syndrome the six wait flags, tracker or line buffer
11     one error per report, code 0 (misrouted, checked first), 1 or 2
12     count 1 or 2 (one per bad ``s_rsp`` slot), code 3, 4 or 5 of the first
       bad slot (3 for opcode 3 alone; for a victim entry 4 when it is not
       recalling, else 5 for a SnpResp before its SnpRecall has gone out, a
       SnpRespFwded or a CompAck; for a line buffer 5 when it holds a
       transaction but expects no such message, a CompAck before its
       CompData included, else 4; 4 for htid kind 3); a code 5 record of a
       line buffer gives its htid
13     count 1 to 3 (one per refused ``s_rsp`` slot and SnpRespData), code 4
       when the first names a tracker that is neither live nor in the
       CompAck table, else 5; the htid of the first refused ``s_rsp`` slot,
       else of the SnpRespData, which alone is recorded as unit 9
14     one error per report, code 6, 7 or 5 (5 for SnpRespData that a recall
       or a set recovery does not expect), htid of the data message
15     count 1 or 2 (one per refused ``s_rsp`` slot of a recall or of set
       recovery), code 5, htid of the victim entry of the first refused slot
=====  ==========================================================================

The line buffer is read by the CompData sender, which has no line address
in reach without another 64-to-1 mux of 42 bits, so a line buffer record
carries the buffer only. The attempts field saturates at 15.

Injection controls reach every slice from the register block. ``inj_arm``
of a slice is high while INJ_CTRL ARM is set, the slice is selected and it
has not yet made its single injection. Each target instantiates
``cvh_inject``, which counts the target's writes, picks the position and
returns the flip to apply to the codeword being written. The line buffer
and the victim data are armed when TARGET is 1 and 2, and the slice's
``inj_done`` is the OR of the done pulses of all three targets. A victim
data injection applies to the next write of the RAM, which may be a copy
written by the home sequencer as well as WriteData or recall data.

Far atomics and I/O line operations
===================================

A far atomic and an I/O line operation are tracker transactions that the slice
executes itself. Each is looked up like any request, takes its old line from
the first SnpRespData or from memory, is applied on a copy of the line, and
writes the result to memory through a victim entry. None allocates a way. The
units in the following table are added to the slice for them.

===================  ==========================================================
Module               Job
===================  ==========================================================
``cvh_io_in``        I/O class input buffer of two entries from ``io_req``
``cvh_hop_payload``  atomic operand queue and payload RAM, one row per tracker
``cvh_hop_snpbuf``   first SnpRespData of each operation, one line per tracker
``cvh_homeop``       per-tracker flags, sequencer, merge, AtomicData and
                     ``io_cpl`` completions
``cvh_atomic``       atomic ALU, two stages
===================  ==========================================================

Requests and payloads
---------------------

The ingress accepts an Atomic whose atop is 0 to 6 and whose offset is a
multiple of its size, and answers the others with Comp and a protocol error.
The operand, compare value, atop, size and offset of an accepted Atomic wait in
a two-entry queue beside the atomic class buffer. The queue pops whenever the
class head leaves its buffer, so it stays in step with the buffer, and the
operands of an allocated head are written into the payload RAM in the
allocation cycle.

The head of ``cvh_io_in`` joins the round-robin of the ingress class pick as a
fourth class. It takes a tracker whenever the spare trackers exceed the unmet
minimums of the other classes, is never retried and needs no credit, because
``io_req_ready`` is low while both entries are full. Its own minimum of two
counts the I/O trackers held. The tracker opcode is 8 for a read, 9 for a
partial write and 10 for a write with all 64 strobes set, and the bridge tag is
kept in the tracker's transaction ID. The strobes and data of a write go into
the payload RAM in the allocation cycle. The payload RAM is one
``cvh_ram_1r1w`` of 64 rows by 576 bits (line data and strobes, or the 138
operand bits of an atomic).

Lookup
------

The transition of ``cvh_sf_xform`` for these requests is given in the
following table. Every row has no CompAck and a reply that the tracker holds
back (``res_reply`` 0 with the home flag set).

================  ==========  ==============================  ==========  ============
Request           Entry       Snoop                           Memory      Written
================  ==========  ==============================  ==========  ============
Atomic            absent      none                            now         nothing
Atomic            S, O, U     SnpUnique to P                  if no data  I
I/O read          U           SnpCopy to the holder           if no data  nothing
I/O read          O           SnpCopy to F                    if no data  nothing
I/O read          S, absent   none                            now         nothing
I/O write, part   absent      none                            now         nothing
I/O write, part   S, O, U     SnpUnique to P                  if no data  I
I/O write, full   absent      none                            never       nothing
I/O write, full   S, O, U     SnpInvalidate to P              never       I
================  ==========  ==============================  ==========  ============

"If no data" is the existing deferred read (``res_rd_nofwd``). The tracker
flow takes a SnpRespData for a home operation as it takes SnpRespFwded, so
memory is read only when every response has arrived and none carried data.
The memory read passes the read hold of the victim entries like every read.
An I/O read that finds the entry in U or O holds its way while it is live,
because the entry is left unchanged.

Tracker flags
-------------

The tracker and ``cvh_homeop`` exchange the per-tracker vectors in the
following table.

=================  =====  ====  ==================================================
Signal             Width  Dir   Meaning
=================  =====  ====  ==================================================
``trk_home``       64     in    entry is an atomic or I/O operation; its memory
                                read raises no CompData request
``trk_home_hold``  64     in    entry may not release, the operation is not done
``trk_rsp_done``   64     out   entry has been looked up and every snoop
                                response has arrived
=================  =====  ====  ==================================================

The tracker registers ``trk_home_hold`` before its release logic, so that no
path runs from ``cvh_homeop`` through the release arbiter to the hand-off
outputs. The hold is asserted in the cycle after allocation, while the entry
still waits for its lookup result, so an entry never settles under a hold
that the tracker has not yet seen. An operation that ends is released one
cycle later than the port alone would allow. ``cvh_tracker_chk`` asserts that
no live entry is ready to leave while ``trk_home_hold`` is asserted
(``a_hold_blocks_release``). The assertion fires in the unit tests
``hop_atomic`` and ``hop_io`` on a copy of the tracker that ignores the hold
(a deliberate test bug in a build folder).

Snoop data
----------

``cvh_hop_snpbuf`` watches ``s_dat`` beside ``cvh_victim``. A SnpRespData for
a tracker that wants a line and has none yet, and that the tracker takes at its
first beat (section `Snoop answers`_), is written into the tracker's two rows,
and the line is then marked present. A kept beat 0 opens the capture, and it
stays open over any idle cycles until the next beat of a SnpRespData for a
tracker reaches the intake, which is beat 1 of the same message. Beat 1 is
written only while the capture is open for its tracker, and it closes the
capture. Later copies are not kept. The rows are coded like the line
buffer (four SECDED words over data and poison), and their corrected and
uncorrectable reads are reported as line-buffer errors. Memory data stays in
the line buffer, so the two sources never share a write port.

Sequencer
---------

``cvh_homeop`` serves one operation at a time. A round-robin arbiter over the
64 trackers picks a copy (an atomic or a write whose line is present, or a
full write once looked up, and only while a victim entry is offered), an I/O
read whose line is present, or a write completion. A copy takes the victim
entry in the pick cycle. The offer is withheld from the copier while a
WriteDataGo in the egress output register names it, because the egress
allocates that entry only when the message is accepted. The copier and the
egress therefore never allocate in the same cycle. The steps are as follows.

1. Read the two rows of the line from the snoop buffer or from the line
   buffer, and the payload row. A line-buffer read holds the CompData sender
   off its pick for the cycle before and the two cycles of the read.
2. An atomic applies ``cvh_atomic`` to the aligned 64-bit word that holds the
   operand. A write merges its data under the strobes. A beat whose 32 strobes
   are all set loses its poison, and a full write ignores the old line.
3. Write both beats into the victim entry's data rows in cycles that the
   WriteData intake leaves free, then mark the entry's data complete
   (``cp_done_valid``), which starts its memory write in the line's write
   order.
4. An atomic hands AtomicData to ``cvh_dsend``. A write waits for
   ``trk_rsp_done`` and then sends its one-beat completion. A read sends its
   two beats with their poison marks instead of steps 2 and 3.

An I/O operation ends at its last ``io_cpl`` handshake, which hands the read
data or the write completion to the bridge. The line operation has then
completed as the interface specification defines it (section I/O-coherent
bridge), even though its R beats or BRESP may leave the bridge later. An
atomic ends at the ``m_dat`` handshake of its AtomicData rather than when
``cvh_dsend`` takes the beat into its output register, because a later
request to the line must not be looked up while the beat still waits at
``m_dat``. ``cvh_dsend`` reports the handshake in the next cycle
(``at_sent_valid`` with the tracker), and the sequencer ends the tracker's
operation on that report. The sequencer itself is free once ``cvh_dsend`` has
taken the beat, so it may serve the next operation meanwhile, and no path runs
from ``m_dat_ready`` to the tracker flags.

The AtomicData valid is gated in the slice while ``trk_acking`` marks the
operation's tracker, because AtomicData and the CompAck still owed both quote
its htid. The ``at_ready`` that the sequencer sees carries the same gate, so
the sequencer lets go of the beat only in a cycle in which ``cvh_dsend`` takes
it.

The intake has the victim data port first, but only for a bounded time. Once
the copy has lost 4 cycles to it, ``vd_hold`` stops ``cvh_victim`` from
returning ``s_dat`` credits until both beats are written. The crossbar can
then send only the messages it already holds credits for, at most four, so
the copy loses at most 15 cycles in all and the credits stay held for at most
13. The credits held back are returned afterwards one a cycle. Holding the
credits rather than ``s_dat_ready`` keeps the rule that a credited beat is
never stalled.

AtomicData has a bounded turn on ``m_dat`` in the same way. While it is
offered, ``cvh_dsend`` picks no new line buffer, so only the beats already
started are ahead of it: at most five, since a pick needs room for its two
beats in the four-entry skid queue with the output register. The read
pipeline empties three cycles after the last pick, and AtomicData is taken
after at most 8 cycles with ``m_dat_ready`` high. Under a CompData stream an
atomic sends AtomicData 16 to 18 cycles after the last R beat of its read
(unit test ``hop_mdat_busy`` of ``make test``). Against a WriteData burst on
``s_dat`` an atomic sends it after 29 cycles, and a partial I/O write
completes on ``io_cpl`` after 27 (``hop_sdat_busy``, same target).

The tracker releases once the operation is done and its own flags allow it,
so an atomic frees after the AtomicData handshake on ``m_dat``, the copy and
all snoop responses, and a write completes only when its line is in the victim
entry and all responses have arrived.

The ALU registers the aligned old value, operand and compare value in its
first stage, with signed operands turned into unsigned order by flipping the
sign bit. The second stage holds the 64-bit adder, the magnitude compare and
the CAS equality side by side, the result select and the insertion of a 32-bit
result into its half of the word. If the beat holding the operand is
poisoned, the word is left unchanged and AtomicData is poisoned.

Shared ports
------------

The operations reach units owned by others through the ports in the following
table.

================================  ===============  ==================================
Port                              Unit             Rule
================================  ===============  ==================================
``cp_rd_valid``, ``cp_rd_row``    ``cvh_databuf``  line buffer read, returned on
                                                   ``lb_rd_data`` with
                                                   ``cp_rd_data_valid``; never
                                                   together with ``lb_rd_valid``
``cp_wr_*``                       ``cvh_databuf``  victim data write, only while
                                                   ``vd_wr_valid`` is low
``vic_alloc_*``                   ``cvh_victim``   shared with WriteDataGo; while a
                                                   copy waits the egress sees no
                                                   offer, and while a WriteDataGo
                                                   waits in the output register
                                                   the copier sees none
``cp_done_valid``, ``_vic``       ``cvh_victim``   data of a copied entry complete
``vd_hold``                       ``cvh_victim``   no ``s_dat`` credit returned
                                                   while high (as ``crd_hold``)
``pick_hold``                     ``cvh_dsend``    no new CompData pick this cycle
``at_valid``, ``at_ready``,       ``cvh_dsend``    AtomicData beat, taken when no
``at_trk``, ``at_data``,                           CompData beat is queued or on its
``at_poison``                                      way from the line buffer; no new
                                                   CompData pick while offered;
                                                   valid and ready both gated by
                                                   ``trk_acking`` of the tracker
``at_sent_valid``, ``_trk``       ``cvh_dsend``    AtomicData accepted on ``m_dat``
                                                   in the cycle before; ends the
                                                   atomic at its tracker
================================  ===============  ==================================

The bound checker ``cvh_homeop_chk`` asserts the exclusive use of the shared
ports, the victim offer, the ``io_cpl`` and AtomicData handshakes and beat
order, the bound of 15 cycles on the copy's wait, and the credit hold of at
most 13 cycles with no credit pulse in it. It also asserts that the sequencer
lets go of AtomicData exactly when ``cvh_dsend`` takes it (``a_at_taken``) and
that an atomic keeps its tracker held until its AtomicData handshake
(``a_at_end``). ``cvh_dsend_chk`` asserts the bound of 8 cycles with
``m_dat_ready`` high on the wait of AtomicData, and that ``at_sent_valid``
follows exactly the AtomicData handshakes (``a_at_sent``).

Verification and limits
-----------------------

The unit testbench ``tb_homeop`` drives one slice with a memory model, a
holding core and the bridge port. Its tests ``hop_atomic``, ``hop_io``,
``hop_snoop`` and ``hop_mix`` check every AtomicData value and poison mark,
every I/O completion and the memory image against a reference, with several
operations per line in flight in ``hop_mix``. ``hop_sdat_busy`` sends the
WriteData of 48 WriteBacks as one burst while an atomic or a partial I/O write
copies its line, and ``hop_mdat_busy`` streams CompData of 640 ReadShared
while ten atomics run. Both check the results and the bound of 48 cycles from
the last R beat of the operation's read. ``hop_acking_atomic`` lands an atomic
on a tracker whose forwarded ReadUnique still waits for its CompAck and checks
that AtomicData follows that CompAck. ``hop_mdat_hold`` holds ``m_dat_ready``
low while a ReadUnique follows an atomic to the same line and checks that the
reader receives nothing before the AtomicData handshake, and then the atomic's
result. At the top level the tests ``atomic_*`` issue atomics and the tests
``dma_*`` drive ``io_req`` through the I/O bridge.

The sequencer serves one operation at a time per slice, so a burst of atomics
or line operations is limited by its step count rather than by the trackers.
A line-buffer error found in a copy read in the same cycle as one in a
snoop-buffer read is counted once.
