==============================
Corcovado-HN Microarchitecture
==============================

.. sectnum::

Block
=====

``cvh_top`` holds eight ``cvh_slice`` instances, eight error units
(``cvh_err``), the register block (``cvh_regs``) and, in a later release,
the I/O bridge (``cvh_iobridge``). Every slice is identical. Its slice number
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
                   busy-way query, release
``cvh_sf``         snoop-filter pipeline P0 to P4, banks, write queues,
                   initialization
``cvh_snoop``      ``m_snp`` sender, ``s_rsp`` decode
``cvh_egress``     ``m_rsp`` arbiter and output register with the fast Grant
``cvh_dsend``      CompData from the line buffer to ``m_dat``
``cvh_mem``        AXI4 master: reads by tracker, writes from victim entries
``cvh_victim``     victim entries, WriteData intake, write ordering and holds
``cvh_databuf``    line buffer and victim data RAMs with SECDED and poison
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
beat is registered and written to the line buffer, and ``rd_done`` follows
two cycles after the beat. The tracker raises ``trk_data_req`` on the next
edge, the CompData sender reads the RAM in that cycle, and the decoded first
beat is in the ``m_dat`` output register 6 cycles after the last R beat. The
top-level test ``latency`` measures 8 cycles for the Grant and 6 for the data
in an idle slice.

Synthesis of one slice (``make synth``: Yosys, ASAP7 RVT slow-corner cells,
RAMs as fake macros, OpenSTA at 2604 ps with 30 % input and output delays,
before placement) gives the figures in the following table at
``SF_SETS`` = 256. The worst setup slack was +256 ps, on the round-robin
masks behind ``m_axi_awready`` and ``m_rsp_ready``. The arbiter mask has
since been rebuilt as a log-depth prefix OR, and that change has not been
timed.

=================  ========  =======
Unit               Cells     Flops
=================  ========  =======
``cvh_tracker``    60,914    10,521
``cvh_sf``         55,470    10,660
``cvh_ingress``    22,484    3,278
``cvh_victim``     20,519    4,331
``cvh_mem``        16,876    2,019
``cvh_snoop``      11,148    190
``cvh_egress``     9,839     150
``cvh_dsend``      9,288     1,577
``cvh_databuf``    5,901     520
slice total        217,105   33,246
=================  ========  =======

A slice is about three times the estimate of 70,000 cells made before design, so layout must run unit by
unit or at sizes reduced further than 256 sets.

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
set recorded by live tracker entries.

Snoop filter result
-------------------

P4 reports one result per pass, registered, with the fields in the following
table.

======================  =====  ===========================================
Signal                  Width  Meaning
======================  =====  ===========================================
``res_valid``           1      result for ``res_trk``
``res_trk``             6      tracker
``res_wait_way``        1      set full: nothing written, replay when an
                               entry holding a way of ``res_set`` releases
``res_hold_way``        1      entry now holds ``res_set`` / ``res_way``
``res_set``             13     set index (width from ``SF_SETS``)
``res_way``             4      way
``res_snp_valid``       1      send snoop ``res_snp_op`` to ``res_snp_targets``
``res_snp_op``          3      snoop opcode
``res_snp_targets``     32     target cores
``res_fwd_valid``       1      after every response of the first snoop has
                               arrived (or at once if there is none), send
                               SnpUniqueFwd to ``res_fwd_core``
``res_fwd_core``        5      that core
``res_grant``           2      0 none, 1 Grant already loaded by P4,
                               2 Grant still to send
``res_rd_now``          1      read memory now
``res_rd_nofwd``        1      read memory if no response was SnpRespFwded
``res_reply``           2      0 CompData from the line buffer once read,
                               1 CompUpgrade after all responses,
                               2 Comp, 3 WriteDataGo then Comp after data
``res_gstate``          2      granted state of home CompData
``res_dirty``           1      CompUpgrade dirty
``res_need_ack``        1      CompAck expected
======================  =====  ===========================================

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
``trk_gstate``          64 x 2    granted state of home CompData
``trk_dirty``           64        CompUpgrade dirty
``trk_snp_req``         64        a snoop is waiting to be sent
``trk_snp_op``          64 x 3    its opcode
``trk_snp_targets``     64 x 32   its targets
``trk_rd_req``          64        a memory read is waiting to be issued
``trk_data_req``        64        line buffer full, CompData to send
``trk_msg_req``         64        an ``m_rsp`` message is waiting
``trk_msg_op``          64 x 3    its opcode (Grant, CompUpgrade, Comp,
                                  WriteDataGo)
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
``drsp_valid`` / ``_trk``        1 / 6  SnpRespData for a tracker
``rd_issue_valid`` / ``_trk``    1 / 6  AR accepted
``rd_done_valid`` / ``_trk``     1 / 6  both beats written to the line buffer
``data_sent_valid`` / ``_trk``   1 / 6  second CompData beat accepted
``msg_sent_valid`` / ``_trk``    1 / 6  tracker ``m_rsp`` message accepted
``fg_sent_valid`` / ``_trk``     1 / 6  fast Grant accepted on ``m_rsp``
``wdata_done_valid`` / ``_trk``  1 / 6  WriteData complete in the victim entry
===============================  =====  ======================================

The tracker raises ``trk_data_req`` only once the Grant of the entry, fast or
not, has been accepted, so CompData never overtakes its Grant. It releases
at most one entry per cycle. The hazard compare of a new request ignores the
entry that releases in the same cycle, and a wait for a way starts only
while another live entry still holds a way of the set, so no wakeup is lost.

Victim entries
--------------

WriteDataGo needs a free victim entry. The egress sends it only when
``vic_free_valid`` is high, and on acceptance pulses ``vic_alloc_valid`` with
the tracker and line. The message's ``htid`` is the entry, top bit set. The
victim unit writes the two WriteData beats into the entry's data rows,
reports ``wdata_done`` for the owning tracker, and offers the entry to the
memory port. An entry issues its write only after every older entry of the
same line has received its BRESP. A memory read is held while
``vic_hold`` reports any occupied entry of the line.

Data buffer
-----------

The line buffer holds rows ``2t`` and ``2t+1`` for tracker *t*, the victim
data rows ``2v`` and ``2v+1`` for entry *v*. A row is 289 bits: four 64-bit
words, four 8-bit check fields and one poison bit. Each check field is a
SECDED code over its word and the poison bit, so an upset of the poison bit
is corrected like any other. Reads return data two cycles after the
request, decoded, with poison and error flags.

Snoop filter
============

Each of the four banks is one ``cvh_ram_1rw`` of ``SF_SETS``/4 rows by 12
SECDED-coded entries. An entry is tag, state, presence and forwarder. Every
request makes one read-modify-write pass. P0 holds a candidate whose set
matches a pass in P1 to P4 and may issue the other candidate meanwhile.
Writes wait in a per-bank queue of two slots and drain in cycles when the
bank is not read. A read whose set matches a queued write takes the newest
queued row, matched in P1 against the queue as it stands in that cycle. P0
issues a pass to a bank only while its queued writes and its passes in P1 to
P4 are fewer than four, which keeps the two slots from overflowing. P0
prefers a replay to a new candidate. After reset the initialization engine
writes every row as invalid with valid check bits, one row per bank per
cycle.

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
entry makes its pass write nothing and park its tracker (section `Set
recovery`_).

Recall
======

``cvh_victim`` keeps two offers among its free entries: the lowest for
WriteDataGo, which may take it only while more than four entries are free,
and the highest for a recall. ``cvh_victim_recall`` holds the recall state
of each entry: the SnpRecall request and targets, the count of responses
still due and whether dirty data has arrived. ``cvh_snoop`` alternates
SnpRecall from victim entries with tracker snoops. A response whose htid
names a victim entry is counted there, and dirty SnpRespData is written into
the entry's data rows. Once every response has arrived the entry writes its
data to memory if any was dirty, joining the write order of its line, and
otherwise frees.

A request allocated while its line is recalling is compared against the
recalling entries in the allocation cycle, next to the tracker's hazard
compare, and waits for that entry (``wvic``) instead of being offered to P0.
The waits for a recalling entry and for a free entry are levels, so a wait
that starts after its event ends at once.

Set recovery
============

``cvh_recover`` recovers one snoop-filter set at a time. It takes the
uncorrectable-entry report of the snoop filter (``err_uncorr_valid`` with
``err_set``), which a lookup pass and the scrubber share, and marks the set.
The mark has two slots. Slot 0 holds the set in recovery and slot 1 a set
found meanwhile, which is recovered next. A set found while both slots are
full is not recorded. Its lookup stays parked until the next release, is
looked up again and reports the entry a second time.

P3 compares the set of each pass with both slots, and P4 turns a marked set
or an uncorrectable entry into a pass that writes nothing and reports
``res_wait_park``. The same-set interlock keeps every later pass of the set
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
            (``trk_looked`` with ``trk_la``) and no recalling victim entry has
            one (``vic_recalling`` with ``vic_la``)
RESERVE     ``cvh_victim`` reports 12 reserved entries (``rsv_done``)
SNOOP       SnpInvalidateSet has been accepted on ``m_snp``
COLLECT     32 SnpResp quoting the first reserved entry have been counted
SETTLE      four cycles have passed, so that SnpRespData still in the
            ``s_dat`` intake has reached its entry
WRITE       the snoop filter has queued the all-invalid row (``row_done``)
==========  ==================================================================

While RESERVE lasts, ``cvh_victim`` offers no entry for WriteDataGo or recall
and reserves one free entry per cycle, never one of the two offered entries.
The first reserved entry names the recovery. Its line field holds the snoop
address, whose set bits are the set, whose tag is zero and whose ``LA[2:0]``
hash to the slice. The entry raises a snoop request on the recall path with
all 32 targets, and ``vic_snp_inv_set`` makes ``cvh_snoop`` send it as
SnpInvalidateSet. SnpResp messages that quote the entry are counted by the
sequencer and kept out of the recall counters.

A SnpRespData that quotes the first entry is steered by its ``s_dat_addr``.
Its first beat takes the lowest unused reserved entry, the first entry last,
and the entry then becomes an ordinary write of that line. It joins the write
order behind older entries of the line and holds reads of the line until its
BRESP. A message that is not dirty, names a line outside the set, or finds no
reserved entry left is dropped, and the dirty cases are reported as protocol
errors.

For the row write the snoop filter holds new passes in P0 until P1 to P4 are
empty and then pushes an all-invalid row with valid check bits into the bank
queue, behind every older write of the set. In the same cycle the sequencer
clears the mark, frees the unused reserved entries and releases the first
entry unless it holds a write. ``rcv_wake`` stays high for four cycles, so
that a pass that read the mark before it cleared is also woken.

The outputs of the sequencer are listed in the following table.

=================  =====  ====================================================
Signal             Width  Meaning
=================  =====  ====================================================
``recovering``     1      a set is marked; ``cvh_slice`` output
                          ``sf_recovering``, for SLICE_STATUS RECOVERING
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
repeats it with random hops and back-pressure. The scrubber path has not
been run, because the scrubber is not built.

Full sets
=========

The ingress passes ``alloc_resv`` with each allocation, set when the request
used a reservation. An allocating miss whose pass reports ``res_wait_way``
without a reservation is marked for retry (``retry_reg``) and released once
the ingress has room (``rty_room``), with ``rel_retry``, ``rel_src`` and
``rel_txn``. The ingress queues these in a four-entry FIFO and sends
RetryAck in a cycle when its message queue takes nothing else, entering the
core in the age order of its class.

A request with a reservation that finds the set full waits for a way as
before and marks itself as a waiting holder (``hwait_reg``) until it gets a
result that is not a wait. The busy-way query then answers ``bw_full`` for a
pass of that set whose tracker (``bw_trk``) has no reservation, and P3 treats
every way as busy, so that pass is retried even if a way is free.

The top-level test ``full_set_retry`` sends 20 exclusive requests to one set
of one slice at once and sees RetryAck and resent requests with reservations.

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
