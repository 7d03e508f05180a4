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
``cvh_mem``        AXI4 master: reads by tracker, writes from victim entries,
                   retries and the failed-line table (``cvh_mem_flt``)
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

These figures were taken before the memory retries, the failed-line table,
the error detail and the timer register file were added. The same script
(``syn/run_synth.sh`` at 256 sets, as ``make synth`` runs it) was run on the
release before those changes and after them, with the results in the
following table. Its counts differ from the table above, which came from an
earlier version of the script.

=================  ==================  ==================
Unit               Cells (flops)       Cells (flops)
                   before              after
=================  ==================  ==================
``cvh_mem``        13,710 (735)        25,192 (1,320)
``cvh_databuf``    6,458 (190)         8,817 (231)
``cvh_victim``     58,028 (2,590)      58,413 (2,590)
``cvh_dsend``      9,609 (574)         9,609 (574)
``cvh_tracker``    81,075 (4,050)      78,136 (3,840)
slice total        283,317 (13,400)    294,386 (13,800)
worst slack        +461 ps             +607 ps
=================  ==================  ==================

The timer's register file saves about 2,900 cells in the tracker. The memory
port grows by the per-entry attempt counters with their incrementers, the
table compares and the report registers, and the data buffer by its two
injection units and the error detail. No area was recovered from the units
named in the table above.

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
same line has completed its write, retries included (``wr_done`` without
``wr_done_retry``). A memory read is held while
``vic_hold`` reports any occupied entry of the line.

Data buffer
-----------

The line buffer holds rows ``2t`` and ``2t+1`` for tracker *t*, the victim
data rows ``2v`` and ``2v+1`` for entry *v*. A row is 289 bits: four 64-bit
words, four 8-bit check fields and one poison bit. Each check field is a
SECDED code over its word and the poison bit, so an upset of the poison bit
is corrected like any other. Reads return data two cycles after the
request, decoded, with poison and error flags. With the flags come the row
that was read, the first word with the worst error and that word's decoder
syndrome. Each RAM has its own ``cvh_inject``, which XORs the flip into the
row after encoding, so the shared poison bit is bit 64 of every word's
codeword.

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
entry makes its pass write nothing and wait as well.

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

Memory errors
=============

Read retries
------------

``cvh_mem`` keeps three fields per tracker for the read in flight: the
attempts made (5 bits), the response of beat 0 and whether the line was in
the failed-line table when the AR left. Both beats of every attempt are
written to the line buffer, with poison set for an error response, a table
hit or the slice poison flag. The outcome is decided in the cycle after the
last beat, when the line buffer write of that beat takes place, from the
stored beat 0 response and the beat 1 response. It is given in the following
table.

==============================================  ==========================================
Last attempt                                    Action
==============================================  ==========================================
both beats OKAY                                 ``rd_done``; MEM_RECOVERED if attempts > 1
SLVERR, no DECERR, attempts <= ``MEM_RETRY``    no ``rd_done``, the tracker's retry flag is set
SLVERR past the retries, or any DECERR          ``rd_done``; MEM_RD_FAIL
==============================================  ==========================================

``rd_done`` keeps its timing of two cycles after the last beat, so the data
latency is unchanged. A retry flag joins the tracker requests at the read
arbiter. The picked retry skips the hold check and the pool check, because
it already holds its place in the pool and no victim entry of its line can
appear while its tracker is live, and its AR is not reported on
``rd_issue``. An early Grant is untouched: the tracker waits for ``rd_done``
as before and the CompData beats carry the poison of the last attempt.

The line address of a report comes from the arbiter's line mux. A report
pending in the cycle after the decision takes the mux for that cycle and
blocks the pick, so no second 64-to-1 line mux is built.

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
clears, SLVERR past the retries, DECERR, three retries and none, a failed
write entering the table, a poisoned read of that line, its removal by an
OKAY write, and the ninth failed line setting the poison flag. The top-level
tests ``mem_read_retry`` and ``mem_read_retry_random`` check that reads
failing once arrive clean, early-granted ones included. Write retries and
the table are not yet tested at the top level.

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
``htid``        7      tracker or victim entry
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
8      memory read                  MEM_RECOVERED, MEM_RD_FAIL
9      memory write                 MEM_RECOVERED, MEM_WR_FAIL, FLT_FULL
10     tracker timeout              TIMEOUT
11     ingress                      PROTO
12     snoop response intake        PROTO
13     tracker response intake      PROTO
14     data intake                  PROTO
=====  ===========================  ==================================

The error unit registers the bus, takes for each class the report of the
lowest slot as the first record and adds the counts of every report of the
class to its counter. OVERFLOW is set when the record was already valid or
when the class counted more than one error in the cycle.

The reports of slots 4 to 14 carry the detail in the following table.

=====  ==========================================================================
Slot   Detail
=====  ==========================================================================
4-7    syndrome and word of the first word with the worst error, beat, the
       tracker (line buffer) or victim entry (victim data) as htid; the line
       address for victim data only, taken from the write being sent
8      syndrome {attempts, 00, worst response of the last attempt}, tracker
9      syndrome {attempts, 00, BRESP of the last attempt}, victim entry
10     syndrome the six wait flags, tracker
11     one error per report, no detail
12     count 1 or 2 (one per bad ``s_rsp`` slot), no detail
13     one report per cycle however many responses were surplus, no detail
14     count 1 or 2 (a bad data message and a bad recall response in one
       cycle), code 6 or 5, htid of the data message
=====  ==========================================================================

The line buffer is read by the CompData sender, which has no line address
in reach without another 64-to-1 mux of 42 bits, so a line buffer record
carries the tracker only. The attempts field saturates at 15.

Injection controls reach every slice from the register block. ``inj_arm``
of a slice is high while INJ_CTRL ARM is set, the slice is selected and it
has not yet made its single injection. Each target instantiates
``cvh_inject``, which counts the target's writes, picks the position and
returns the flip to apply to the codeword being written. The line buffer
and the victim data are armed when TARGET is 1 and 2, and the slice's
``inj_done`` is the OR of their done pulses.
