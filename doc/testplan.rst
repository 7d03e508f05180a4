=========================
Corcovado-HN Test Plan
=========================

.. sectnum::

Suite
=====

The top-level testbench drives all eight slices through their ports. It
holds 32 core models behind a crossbar model, one AXI4 memory model per
slice, an AXI4 master on ``s_axi`` and an APB4 driver on ``s_apb``. A
transaction-level reference model follows every request from its ``s_req``
handshake to its end and checks each snoop, completion, data beat and memory
access against the transaction table, the ordering rules and the shadow
memory. The scenarios are listed in the top-level test list, and ``make
test`` runs every entry not marked long at three builds: 256 sets, 8,192 sets
and the layout configuration. ``LONG=1`` adds the long entries.

Cover points
============

A cover point is a named event that the testbench counts when it sees it.
Each point is named in the terms of the interface specification and is taken
at the ports or in the reference model, never from signals inside the RTL.
Every run prints the count of each point it reached as a ``COVER`` line, and
a scenario may name points that it must reach, so that it fails when its
case was not set up.

After a run of the whole list, ``make test`` merges the ``COVER`` lines of
every test that passed and prints each point of the plan with its hits and
the number of tests that reached it. The self-check run with a seeded memory
fault and the tests of the known-failing list are not counted. The plan check
fails when a point below has fewer hits than its count, unless the point is
excluded from the gate by name (section `Points outside the gate`_). ``make
coverage`` runs the same builds and suite without the unit testbenches, and
``make coverage-report`` prints the plan and the RTL figures again from the
logs of the last run.

The Count column gives the hits that the check requires of each point, one for
every point today. The Tests column names the tests planned to reach each
point, which are the directed test that lists the point among those it must
reach, where there is one, and other tests expected to reach it. A3, F9 and
F10 have no planned test, and the check counts their hits from every passed
test like those of any other point. The check prints each point with its hits,
its count and the number of tests that reached it, and names a point that was
reached only by tests other than its planned ones, without failing.

Plan
====

Transaction table
-----------------

The reference model counts each row of the transaction table at the lookup
of the request, from the snoop-filter state that it keeps for the line. Rows
that differ in their snoop targets or in the state they write are split, as
given in the following table.

=====  ==============================================  ======================================  ======
Point  Cover name                                      Tests                                   Count
=====  ==============================================  ======================================  ======
T1     ReadShared on I or P-R empty                    row_rs_i, err_inject_repeat             1
T2     ReadShared on S                                 row_rs_s, err_inject_repeat             1
T3     ReadShared on U                                 row_rs_u, err_inject_repeat             1
T4     ReadShared on O, F not R                        row_rs_o, err_inject_repeat             1
T5     ReadShared on O, F = R                          row_rs_o_fr, err_inject_repeat          1
T6     ReadUnique on I or P-R empty                    row_ru_i, err_inject_repeat             1
T7     ReadUnique with one other holder                row_ru_one, err_inject_repeat           1
T8     ReadUnique with two or more other holders       row_ru_many, random_shared              1
T9     MakeUnique R in P                               row_mu, random_shared                   1
T10    MakeUnique R in P, state O                      row_mu, random_shared                   1
T11    MakeUnique served as ReadUnique                 race_make_unique, random_shared         1
T12    WriteBack on U                                  row_wb, err_inject_repeat               1
T13    WriteBack on O                                  row_wb, race_writeback,                 1
                                                       err_inject_repeat
T14    WriteBack stale                                 race_writeback, random_shared           1
T15    Evict R in P                                    row_evict, err_inject_repeat            1
T16    Evict R = F in O                                row_rs_s, err_inject_repeat             1
T17    Evict R not in P                                race_evict, err_inject_repeat           1
T18    Atomic on an unheld line                        atomic_ops                              1
T19    Atomic on a held line                           atomic_ops, dropped_holders             1
T20    AtomicData                                      atomic_ops                              1
=====  ==============================================  ======================================  ======

Ordering races
--------------

The races of section Ordering and races of the specification are counted
where the core model answers a snoop or where the reference model accepts a
request, as given in the following table. A request served ahead of an
earlier one to its line is one of another class accepted first. A request
of one class passes an earlier one of its class to its line only when the
earlier one is answered with RetryAck, so the point is counted when the later
one is served while that RetryAck has not yet crossed ``m_rsp``. A request
sent before the CompAck of the previous one to its line is counted by the
requester monitor at its ``s_req`` handshake, when its core still owes the
slice a CompAck for a transaction on that line.

=====  ==============================================  ======================================  ======
Point  Cover name                                      Tests                                   Count
=====  ==============================================  ======================================  ======
O1     snoop invalidates a writeback buffer entry      race_writeback, random_shared           1
O2     SnpSharedFwd answered from the writeback        race_writeback, random_shared           1
       buffer
O3     snoop crosses an Evict                          race_evict, err_inject_repeat           1
O4     request to a line under a permission-only       race_grant, litmus_zfence, hot_set      1
       grant
O5     request served ahead of an earlier request to   order_class_pass                        1
       its line
O6     request passed by a later one of its class      order_class_same                        1
O7     request sent before the CompAck of the          requester_ack_late,                     1
       previous one to its line                        requester_ack_late_l16
=====  ==============================================  ======================================  ======

Recall races
------------

Recalls are counted at the SnpRecall that the reference model checks, and the
races with them at the cores and at acceptance, as given in the following
table. The victim with a pending Grant cannot occur, so its point is a recall
in a set whose Grant still waits for its data, which shows that the granted
way was not chosen. Recalls take the highest free victim entry, so a request
that waits for a recall in one of the four lowest entries is counted apart,
at the port, from the htid of the SnpRecall.

=====  ==============================================  ======================================  ======
Point  Cover name                                      Tests                                   Count
=====  ==============================================  ======================================  ======
C1     SnpRecall                                       recall_request, hot_set                 1
C2     SnpRecall of an O or U line                     random_recall, recall_grant, hot_set    1
C3     SnpRecall of an S line                          random_recall                           1
C4     request to a line in recall                     recall_request, hot_set                 1
C5     request accepted ahead of a recall of its line  random_recall_hot, hot_set              1
C6     SnpRecall answered from the writeback buffer    recall_writeback, hot_set               1
C7     SnpRespData dirty to SnpRecall                  recall_writeback, hot_set               1
C8     SnpRecall crosses an Evict                      race_evict_recall                       1
C9     recall in a set whose Grant waits for data      recall_grant                            1
C10    request to a line in recall in victim entry     recall_low_entries                      1
       0 to 3
=====  ==============================================  ======================================  ======

Races of atomics and I/O accesses
---------------------------------

A late snoop response is counted when an atomic or an I/O write is accepted
while a snoop response for an earlier transaction on its line is outstanding.
A late SnpRespData to an I/O write snoop is counted when a holder answers the
SnpUnique of a partial write after the merged line has been seen, and carries
the line as it was before the write. An answer to the SnpUnique of a far
atomic is counted as late when it arrives after the atomic's AtomicData.
A queued victim write is counted at the BRESP of a write that an atomic or an
I/O access of the same line waits for. The points are given in the following
table.

=====  ==============================================  ======================================  ======
Point  Cover name                                      Tests                                   Count
=====  ==============================================  ======================================  ======
A1     atomic behind an outstanding snoop response     atomic_late_snoop                       1
A2     I/O write behind an outstanding snoop response  dma_late_snoop                          1
A3     atomic waits for a queued victim write of its                                           1
       line
A4     I/O access waits for a queued victim write of   race_queued_write                       1
       its line
A5     late SnpRespData to an I/O write snoop          dma_late_owner, late_dma_atomic,        1
                                                       late_shared_dma
A6     SnpRespData to the SnpUnique of an atomic       late_atomic_owner, late_atomic_dma,     1
       after its AtomicData                            late_atomic_atomic
=====  ==============================================  ======================================  ======

Recovery races
--------------

The testbench makes a snoop-filter entry uncorrectable through a hook on the
RAM write, so the moment of the upset is known to it. A request to a
recovering set is counted when it is accepted between the SnpInvalidateSet
and the last SnpResp to it, and a stale WriteBack or an Evict when it is
looked up after the release of a recovery that began after its acceptance.
The points are given in the following table.

=====  ==============================================  ======================================  ======
Point  Cover name                                      Tests                                   Count
=====  ==============================================  ======================================  ======
V1     SnpInvalidateSet                                recover_set,                            1
                                                       recover_sf_uncorr_counted_once
V2     request to a set in recovery                    recover_random,                         1
                                                       recover_sf_uncorr_counted_once
V3     uncorrectable entry in a set under a Grant      recover_races                           1
V4     SnpInvalidateSet answered from the writeback    recover_races                           1
       buffer
V5     WriteBack stale after set recovery              recover_races                           1
V6     Evict after set recovery                        recover_races                           1
V7     dirty line returned by set recovery             recover_races,                          1
                                                       recover_live_transactions
=====  ==============================================  ======================================  ======

Errors and poison
-----------------

An error class is counted when a read of its COUNT register through
``s_apb`` returns a nonzero value. The outcome of each memory error is counted
in the reference model at the last attempt of the read or write, and poison
is counted where it crosses a port. The points are given in the following
table, in the order of the error response table of the specification.

=====  ==============================================  ======================================  ======
Point  Cover name                                      Tests                                   Count
=====  ==============================================  ======================================  ======
E1     SF_CORR counted                                 err_inject, err_inject_repeat           1
E2     SF_UNCORR counted                               recover_sf_uncorr_counted_once,         1
                                                       recover_uncorr_two_lookups
E3     DB_CORR counted                                 err_inject, inject_poison_bit           1
E4     DB_UNCORR counted                               dberr_buffer, dberr_victim              1
E5     poisoned CompData delivered                     inject_poison_bit                       1
E6     CompData poisoned on one beat                   beat_poison                             1
E7     memory read SLVERR cleared by a retry           err_transient                           1
E8     MEM_RECOVERED counted                           err_transient                           1
E9     memory read SLVERR delivered poisoned after     err_slverr_grant, mem_read_retry        1
       its retries
E10    memory read DECERR delivered poisoned           err_decerr                              1
E11    MEM_RD_FAIL counted                             err_decerr                              1
E12    memory write retried                            flt_used_after_write_retry,             1
                                                       err_table_full
E13    memory write error cleared by a retry           flt_used_after_write_retry,             1
                                                       err_transient
E14    memory write failed into the failed-line table  err_write_fail                          1
E15    MEM_WR_FAIL counted                             err_write_fail                          1
E16    failed line written again                       err_write_fail,                         1
                                                       flt_used_after_write_retry
E17    memory write failed with the failed-line table  err_table_full                          1
       full
E18    FLT_FULL counted                                err_table_full                          1
E19    poisoned beat sent by a core                    beat_poison, err_poison_paths           1
E20    poisoned beat written to memory                 err_poison_paths                        1
E21    I/O read of a poisoned beat answered SLVERR     dma_poison                              1
E22    atomic on a poisoned operand                    atomic_poison                           1
E23    TIMEOUT counted                                 err_timeout                             1
E24    upset row of recall data written to memory      dberr_recall, dberr_recall_l16          1
E25    upset row of recovery data written to memory    dberr_recovery, dberr_recovery_l16      1
E26    upset row merged by a partial I/O write         dberr_io_merge, dberr_io_merge_l16      1
E27    upset row of an atomic's victim copy            dberr_home_copy, dberr_home_copy_l16    1
E28    upset row of an I/O write's victim copy         dberr_home_copy, dberr_home_copy_l16    1
E29    upset row of a retried memory write             dberr_write_retry,                      1
                                                       dberr_write_retry_l16
=====  ==============================================  ======================================  ======

Protocol errors
---------------

Requests that are protocol errors are counted by the reference model when
they are accepted, and each code of the protocol error table is counted when
a read of the PROTO record through ``s_apb`` returns it valid. Two answers
from one core naming one entry in the two slots of an ``s_rsp`` transfer are
counted at the port, and so are a SnpResp and a SnpRespData from one core to
one entry in one cycle. Two faults in one transfer are counted when the PROTO
record read after them is valid. The points are given in the following table.

=====  ==============================================  ======================================  ======
Point  Cover name                                      Tests                                   Count
=====  ==============================================  ======================================  ======
P1     request to another slice                        err_protocol, err_protocol_records      1
P2     unknown request opcode                          err_protocol, err_protocol_records      1
P3     malformed atomic                                atomic_protocol                         1
P4     PROTO counted                                   err_protocol, err_protocol_records      1
P5     PROTO code 0 recorded                           err_protocol_records                    1
P6     PROTO code 1 recorded                           err_protocol_records                    1
P7     PROTO code 2 recorded                           atomic_protocol                         1
P8     PROTO code 3 recorded                           err_protocol_records, proto_ack_victim  1
P9     PROTO code 4 recorded                           err_protocol_records, proto_ack_victim  1
P10    PROTO code 5 recorded                           proto_stray_buffer,                     1
                                                       proto_invalidate_stranger,
                                                       proto_invalidate_repeat,
                                                       proto_upgrade_stranger,
                                                       proto_upgrade_repeat,
                                                       proto_unique_stranger,
                                                       proto_unique_stranger_data,
                                                       proto_unique_repeat,
                                                       proto_unique_repeat_data,
                                                       proto_ack_stranger_buffer,
                                                       proto_ack_stranger, proto_ack_repeat,
                                                       proto_ack_early_buffer,
                                                       proto_two_acks_tracker,
                                                       proto_sweep_repeat,
                                                       proto_sweep_late_data,
                                                       proto_recall_stranger,
                                                       refuse_recall_stranger_data,
                                                       refuse_recall_pair,
                                                       refuse_ack_reused,
                                                       refuse_invset_late_data
P11    PROTO code 6 recorded                           proto_stray_buffer                      1
P12    PROTO code 7 recorded                           proto_second_dirty                      1
P13    two answers from one core to one entry in one   refuse_recall_pair                      1
       transfer
P14    record of one of two faults in one transfer     refuse_two_faults,                      1
                                                       refuse_two_faults_swap,
                                                       refuse_two_faults_opcode
P15    s_rsp and s_dat answers from one core to one    refuse_unique_pair_dirty,               1
       entry in one cycle                              refuse_unique_pair_poison,
                                                       refuse_unique_pair_dirty_last,
                                                       refuse_unique_pair_poison_last
=====  ==============================================  ======================================  ======

Corner cases
------------

The five corner cases of the requirements are given in the following table:
a recall victim with a Grant waiting for data, SLVERR after the Grant, a far
atomic or DMA write against a late snoop response on the same line, an
uncorrectable entry in a set with live trackers, and a retry reservation
taken while the memory port is saturated. The memory port counts as saturated
when every one of the 48 reads of the slice is in flight.

=====  ==============================================  ======================================  ======
Point  Cover name                                      Tests                                   Count
=====  ==============================================  ======================================  ======
K1     recall in a set whose Grant waits for data      recall_grant                            1
K2     poisoned CompData after Grant                   err_slverr_grant                        1
K3     atomic behind an outstanding snoop response     atomic_late_snoop                       1
K4     I/O write behind an outstanding snoop response  dma_late_snoop                          1
K5     uncorrectable entry in a set with live          recover_races, recover_random           1
       trackers
K6     PCrdGrant while the memory port has every read  retry_saturated                         1
       in flight
K7     reservation used while the memory port has      retry_saturated                         1
       every read in flight
=====  ==============================================  ======================================  ======

Reset
-----

A reset after the first is counted by the state it interrupts, and the first
access to each port after a reset by the test that checks its timing, as
given in the following table. The one-edge tests hold ``rst_n`` low for a
single rising edge at power-up and again in mid-traffic, with every
assertion enabled from release. ``reset_one_edge_poison`` applies the second
reset while the slice poison flag is set and then checks that the flag and
the failed-line table are clear and that reads of the slice carry no poison.

=====  ==============================================  ======================================  ======
Point  Cover name                                      Tests                                   Count
=====  ==============================================  ======================================  ======
S1     reset during initialization                     reset_init                              1
S2     reset with transactions in flight               reset_mid, reset_early, reset_late,     1
                                                       reset_recall
S3     reset with memory transfers in flight           reset_mid, reset_late                   1
S4     first s_req transfer after reset                reset_first_access, reset_first_full    1
S5     first s_rsp transfer after reset                reset_first_access                      1
S6     first s_dat transfer after reset                reset_first_access                      1
S7     first s_axi read after reset                    reset_first_io                          1
S8     first s_apb slice window access after reset     reset_first_access                      1
S9     reset of one clock edge                         reset_one_edge, reset_one_edge_init,    1
                                                       reset_one_edge_poison
=====  ==============================================  ======================================  ======

Litmus tests
------------

Each litmus round is counted by the outcome that its check found allowed, as
given in the following table. The forbidden outcomes fail the test.

=====  ==============================================  ======================================  ======
Point  Cover name                                      Tests                                   Count
=====  ==============================================  ======================================  ======
L1     MP flag seen set after the fence                litmus_mp, litmus_zfence,               1
                                                       litmus_zfence_hold
L2     SB both loads saw the other store               litmus_sb                               1
=====  ==============================================  ======================================  ======

Other behaviour
---------------

The remaining points cover flow control, victim entries, the memory port, the
I/O bridge and the cases of the design review, as given in the following
table. CompData after an I/O write is counted when a CompData carries bytes of
an I/O write that the reference model has not yet matched to a memory write.
A clean write of the line to memory is matched at once, so the point is
reached only where the written line keeps a poisoned beat.
A retried request counts as waiting for its RetryAck from the ``s_req_crd``
pulse that frees its input buffer entry, taken in arrival order, until the
RetryAck is accepted on ``m_rsp``. The point is counted once per stretch in
which four or more wait.

A SnpRespData with beats apart is counted once the far atomic, I/O write or
I/O read that it answers has completed with the holder's data. Its test
requires AtomicData or BRESP within 48 cycles of the last beat, the bound of
the interface specification with that beat in place of the last R beat of
the memory read. The points of a late CompAck and of a request held behind
AtomicData are counted once the test has seen AtomicData after the CompAck,
which it requires within the same 48 cycles, or the request served only after
the AtomicData handshake. An atomic line
written before its AtomicData is counted when the reference model matches a
memory write to an atomic whose AtomicData has not gone out.

=====  ==============================================  ======================================  ======
Point  Cover name                                      Tests                                   Count
=====  ==============================================  ======================================  ======
F1     RetryAck                                        full_set_retry, exhaustion_full_set,    1
                                                       hot_set
F2     PCrdGrant                                       exhaustion_full_set, hot_set            1
F3     request resent with a reservation               exhaustion_full_set, hot_set            1
F4     two responses to one tracker in one transfer    rsp_pair, random_shared                 1
F5     tracker free before the CompAck                 random_recall_hot,                      1
                                                       recover_ack_table_drain,
                                                       err_inject_repeat
F6     every victim entry in use                       victim_full                             1
F7     posted writes hold all entries open to them     victim_full                             1
F8     recall while posted writes hold all open        victim_full                             1
       entries
F9     memory read claimed by the completion that                                              1
       followed it
F10    memory read before the request it serves is                                             1
       known
F11    read failed with the read limit full and a      mem_read_retry_limit_full               1
       miss waiting
F12    SnpInvalidateSet held for a store with          recover_invset_hold                     1
       permission
F13    SnpInvalidateSet held by a delayed core for a   snoop_delay_invset                      1
       store with permission
F14    WriteDataGo held while an atomic or I/O write   victim_write_data_go_held               1
       took a victim entry
F15    atomic on a tracker whose CompAck was due       atomic_tracker_ack_due                  1
F16    SnpRespData to SnpUnique of an atomic           atomic_ops                              1
F17    SnpCopy of an I/O read                          dma_states, dma_cross                   1
F18    I/O write snoop                                 dropped_holders, dma_producer           1
F19    CompData after an I/O write                     dma_write_compdata                      1
F20    I/O read of contents replaced before its data   dma_cross                               1
       returned
F21    I/O write observed before its BRESP             dma_producer                            1
F22    part of a burst seen on a line it reaches       dma_bursts                              1
       twice
F23    request queued behind an I/O access             dma_late_snoop                          1
F24    SnpInvalidate of a request during an I/O burst  order_io_grant                          1
F25    memory read during an I/O burst claimed by an   order_io_grant                          1
       atomic
F26    memory read during an I/O burst claimed by its  dma_late_snoop                          1
       CompData
F27    tracker of a Grant freed by a read during an    order_io_grant                          1
       I/O burst
F28    four retried requests waiting for RetryAck      retry_queue_full, retry_queue_full_l16  1
F29    atomic served by SnpRespData with beats apart   snpdata_gap_atomic                      1
F30    I/O write served by SnpRespData with beats      snpdata_gap_io_write                    1
       apart
F31    I/O read served by SnpRespData with beats       snpdata_gap_io_read                     1
       apart
F32    AtomicData after a late CompAck on its tracker  atomic_after_late_compack,              1
                                                       atomic_after_late_compack_l16
F33    request held behind AtomicData at m_dat         atomic_mdat_held_order                  1
F34    atomic line written before its AtomicData       atomic_after_late_compack,              1
                                                       atomic_mdat_held_order
=====  ==============================================  ======================================  ======

Points outside the gate
=======================

Every point of the plan is in the gate. ``dv/top/coverage.py`` can leave a
point out by name (``PLAN_EXCLUDED``), with a reason that the gate prints on
every run, but no point is left out.

The testbench also counts eight points that are not in the plan, and the check
lists those that were reached as covers outside the plan. The point "run kept
going for a refill" marks a run that a core's late refill kept from ending. It
is an event of the testbench itself. The point "SB one load saw the other
store" is not planned, because ``litmus_sb`` starts its two threads at most 9
cycles apart and every round of its run saw both stores.

Three of them are cases that a directed test must reach, so that the test
fails without them, and they are not repeated in the plan. They are "recall
answer refused" (``proto_recall_stranger``), "stray R beat on a buffer that a
later read takes" (``mem_stray_rbeat``) and "SnpUnique of an atomic or a
partial I/O write" (``atomic_io_meet`` and ``late_meet_owner``). The points
"atomic served ahead of a partial I/O write on its line" and "partial I/O
write served ahead of an atomic on its line" record the order that the
reference model found for an atomic and a partial I/O write that share one
SnpUnique. The specification allows either order, so neither is planned.

The point "upset row of a home operation's line from s_dat or s_axi" is
reached by no test. ``dberr_home_rows`` and ``dberr_home_rows_l16`` must reach
it, but INJ_CTRL with the line-buffer target does not land on the line that a
far atomic, a partial I/O write or an I/O read takes from SnpRespData, nor on
the line of a full I/O write. Both tests therefore fail and are in the
known-failing list, which the plan check does not count (Corcovado-HN
Verification, section Test limits). The point is left out of the plan,
because every point in the gate must be reached.

Each plan point is taken from the testbench models, so a point can be reached
while the RTL path behind it is not, and the reverse. The RTL figures of the
256-set build, their exclusions and the first unreached expression points are
given in the Corcovado-HN Verification, section RTL coverage.
