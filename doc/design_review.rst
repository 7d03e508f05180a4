===========================
Corcovado-HN Design Review
===========================

.. sectnum::

Result
======

The plan of Corcovado-HN was reviewed before design work, with the
requirements and the plan as the only input. Concrete cases were worked
through it, among them operations meeting on one line, full queues, and errors
and resets in mid-operation, its budgets were recomputed, and only faults
shown by a failing case were reported. A second review found six further
cases. The fixes of both reviews are part of the interface specification or
the microarchitecture.

The covering column names tests as the top-level and unit test lists do,
with unit tests marked. Where no test covers a case yet, the planned test is
described.
The unit proofs of ``make formal`` are named by unit, with their kind and
depth, where one of their assertions covers the case.

First review
============

The findings of the first review are given in the following table.

====  ============================================  ========  ========================================  ==================================
No.   Failing case                                  Severity  Fix                                       Covering test or run
====  ============================================  ========  ========================================  ==================================
1     Two misses to one set enter the pipeline a    high      No two passes to one set are in P1 to P4  sf_interlock (unit), set_misses,
      cycle apart. The second reads the row and               together. A pass records its way at P4    the pipeline model with its
      its busy-way vector before the first records            and the next pass to the set sees it as   cex_no_interlock run, and the
      its way, so both take one invalid way, or               busy. P4 is not forwarded to P3, which    assertion that no two live
      the second recalls the line the first has               would not meet the clock.                 trackers hold one set and way,
      just granted.
                                                                                                        and the cvh_sf unit proof
                                                                                                        (full proof, k-induction depth 1):
                                                                                                        a_one_pass_per_set
2     A tracker waiting to be looked up again       high      Every lookup is compared with the victim  recall_request and random_recall,
      loses its line to a recall started by                   entries still recalling. On a match the   the message model with recall, and
      another miss. Its lookup then misses and it             pass writes nothing and the tracker       the assertion that a recalling
      is granted while the old owner still holds              waits for that entry.                     line has no looked-up tracker,
      the line in M.
                                                                                                        and the cvh_tracker unit proof
                                                                                                        (full, k-induction depth 3):
                                                                                                        a_head_recall
3     A core sends Evict of a line and then         high      Requester obligation 3: no new request    the check of the crossbar model,
      ReadUnique of it on another credit. The read            for a line while its WriteBack or Evict   on in every top-level test
      is served first, and the late Evict removes             waits for Comp.
      the core from P while it holds the line in
      M.
4     A WriteBack lands in a victim entry whose AW  high      A read or write of a line is held while   row_wb, and random_backpressure
      has not gone out. A read of the line misses             any victim entry holds a write of it,     with AW back-pressure from the
      and its AR is issued, because the hold                  queued or issued, until its BRESP.        memory model
      covered only issued writes, and the core
      receives old data.
5     A line is O at core 0 (dirty) and S at        medium    CompUpgrade on an O line is marked        row_mu, sf_random (unit), and the
      core 1. MakeUnique from core 1 invalidates              dirty, so the requester takes M. Data     message model with its
      core 0, and a clean CompUpgrade leaves                  forwarded on SnpUniqueFwd carries the     cex_upgrade_clean run
      core 1 clean. Core 1 never stores and                   dirty state.
      drops the line, so the write is lost.
6     A write still gets an error BRESP after       high      Failed-line table. Reads of a line in it  err_write_fail, err_table_full,
      every retry. The victim entry frees, the                return poison until a later write of the  mem_errors (unit)
      hold ends, and a later read returns the old             line succeeds.
      memory value unmarked.
7     A reset in mid-traffic follows an accepted    high      One clock domain and one reset. The       reset_mid, which checks the
      AW whose W beats have not been sent, and the            crossbar, cores and memory controllers    request sent in the cycle after
      first write after reset pairs with the old              are reset with the home, as the           the first credit
      AW. Cores also keep credits from before the             specification states.
      reset and receive the initial credits again.
8     A set holds 12 dirty lines. A WriteBack of    medium    The drain waits for every looked-up       recover_set, recover_random,
      one has freed its way and waits for its data            tracker with a line in the set, whether   err_recovery
      while a new line fills the way. Recovery                or not it holds a way.
      starts because no tracker holds a way, and
      13 dirty lines come back for 12 reserved
      entries.
9     Under tracker exhaustion every freed tracker  medium    A minimum of trackers per class, two for  exhaustion, exhaustion_axi and
      is reserved for a retried core. The I/O                 I/O, and a freed tracker is reserved      dma_load (DMA under a core load
      class has no retry path, never gets a                   only for a class it may serve.            with retries)
      tracker, and its per-ID order stalls every
      later DMA write.
10    A reservation holder waits for a way of a     medium    While a reservation holder waits for a    full_set, full_set_retry,
      full set. Each time a way frees, a new miss             way of a set, other misses to that set    exhaustion_full_set (every tracker
      already in the pipeline takes it.                       without a reservation are retried.        in use) and hot_set, which bounds
                                                                                                        the wait of each requester
11    Victim entries live about 170 cycles, and     high      ``VICTIMS`` = 64.                         throughput and victim_full, which
      writebacks, atomics and I/O writes reach 0.3                                                      prints the most victim entries
                                                                                                        held by writes and by recalls in
      lines per cycle, needing about 51 entries.                                                        one slice
      With 32, writebacks and replacement stall.
12    Misses use 0.27 of the 0.3 lines per cycle    high      Atomic and I/O snoops return data from    throughput, which reports tracker
      that 48 reads at 160 cycles allow. Atomic               any holder. The specification fixes the   occupancy and reads in flight,
      and I/O snoops that return only dirty data              hop latency and snoop delays of the       atomic_mix and dma_states
      turn hits on clean lines into memory reads,             throughput test.
      which overload the read pool and the
      trackers.
13    CompAck and snoop responses reach 0.8 to 1.0  medium    ``s_rsp`` carries two messages per        throughput and rsp_pair
      per cycle on a lane that takes one message,             transfer and response collection takes
      adding several cycles of queueing to every              two updates per cycle.
      hit.
14    A Grant that goes through the tracker flag,   medium    P4 loads the ``m_rsp`` output register    latency
      the 64-input arbiter and the egress stage               directly when it is free.
      leaves after 10 cycles, not 8.
15    One slice is about 70,000 cells even at 256   medium    Widths are derived from ``SF_SETS``.      ``make synth-layout`` cell count
      sets, past the 40,000-cell layout limit, and            Layout runs at further reduced sizes or   by unit, and ``make pnr``, which
      the row at 256 sets is wider than the plan              unit by unit, chosen from the             has not passed on this tree
      stated.                                                 synthesized cell count.
====  ============================================  ========  ========================================  ==================================

Second review
=============

The cases of the second review are given in the following table.

====  ============================================  ========  ========================================  ==================================
No.   Failing case                                  Severity  Fix                                       Covering test or run
====  ============================================  ========  ========================================  ==================================
16    A core drops a clean copy without a message   high      Requester obligation 4: MakeUnique only   random_private and random_shared,
      and then sends MakeUnique. It is still in P,            while the core holds a valid copy, which  in which the core models drop
      so it receives CompUpgrade and holds                    it keeps until the completion unless a    clean lines silently
      permission with no data.                                snoop invalidates it. A core without a
                                                              copy sends ReadUnique.
17    A core holds the response to a snoop of one   high      Requester obligation 2 allows a hold      litmus_zfence, litmus_zfence_hold,
      line while its store to another line,                   until every store that holds permission   random_shared with held snoop
      granted without data, waits for memory. The             has been written. Granted data comes      responses, and the message model
      plan allowed a hold only for a store to the             from memory alone, which never waits on
      snooped line, so cores of the relaxed memory            a snoop response, so the hold cannot
      model break the protocol and no argument                close a cycle.
      covered their longer hold.
18    A shared read moves a line from U to O        medium    The forwarder field F. F forwards on a    row_rs_o, row_rs_s (which evicts
      although its holder was clean. Nothing turns            shared read whether clean or dirty, and   F) and throughput
      the line back to S, each later shared read              the entry becomes S when F evicts or
      snoops all holders, none forwards because               writes back.
      none is dirty, and every such hit becomes a
      memory read that the read budget cannot
      afford.
19    The poison bit of a data buffer row has no    high      Each of the four SECDED check fields      inject_poison_bit, which upsets the
      check bits. An upset clears it and corrupt              covers its word and the poison bit, so    poison bit of a clean and of a
      data is delivered unmarked, or sets it and              an upset of the poison bit is corrected.  poisoned line buffer word
      good data is reported poisoned.
20    Writes keep failing after the failed-line     high      A sticky poison flag per slice. Every     err_table_full and mem_errors
      table is full. Each failing victim entry                later memory read of the slice returns    (unit)
      keeps its line and retries, the victim                  poison, the error is logged, the victim
      buffer fills, writebacks and recalls stop,              entry frees, and only reset clears the
      and every request in the slice eventually               flag.
      hangs.
21    An atomic or partial I/O write finds a held   high      Memory is read when no snooped core       dropped_holders (an atomic and a
      line whose holders all dropped their clean              returns data, and a WriteBack or Evict    partial DMA write to lines whose
      copies without a message. Every snoop                   that empties P writes the entry as I.     holders dropped them)
      response comes back without data and nothing
      reads memory, so the request waits forever.
====  ============================================  ========  ========================================  ==================================

Protocol models
===============

The message model and the pipeline model, described in the document
Corcovado-HN Protocol Models, found the cases given in the following table.
Each model run named here rebuilds the counterexample with its fix removed
and passes only if the property fails. Fix 22 is part of the interface
specification. Fixes 23 and 24 appear there only as the rule that no wakeup
is lost, and fix 25 is internal to the snoop-filter pipeline.

====  ============================================  ========  ========================================  ==================================
No.   Failing case                                  Severity  Fix                                       Covering test or run
====  ============================================  ========  ========================================  ==================================
22    A ReadUnique to a line held by no core gets   high      The home sends the CompData of a granted  cex_grant_order (model run),
      Grant, and its CompData overtakes the Grant             request only after the Grant has been     trk_grant_order (unit),
      on the way to the core, because nothing                 accepted, and the crossbar delivers the
      orders ``m_dat`` behind ``m_rsp``. The late             two in that order (requester obligation
      Grant can then be taken as permission for a             11).
      later request of the same core.
                                                                                                        and the cvh_tracker unit proof
                                                                                                        (full, k-induction depth 3):
                                                                                                        a_handoff_after_grant
23    A request is allocated in the cycle in which  high      The CAM ignores the entry that releases   cex_cam_release (model run),
      the tracker ahead of it on the line                     in the same cycle, so the request is not  chain_at_release (unit),
      releases. The CAM still sees that tracker,              chained.
      chains the request behind it, and the
      release wakes nobody.
                                                                                                        and the cvh_tracker unit proof
                                                                                                        (full, k-induction depth 3):
                                                                                                        a_one_head
                                                                                                        and its lemmas
24    A miss finds its set full while the last      high      A tracker that receives a wait result     cex_wait_recheck (model run),
      tracker holding a way of the set releases               goes on at once when nothing it could     way_wait_release (unit) for the
      between the busy-way query and the result.              wait for is left, counting an entry that  wait for a way,
      The miss starts to wait after the release               frees in that cycle as gone.              victim_recall_wait_release and
      pulse and never replays. Waits for a                                                              victim_free_wait_release (unit)
      recalling or a free victim entry have the                                                         for the victim entry waits
      same window.
25    Passes to three sets of one bank are issued   high      P0 issues a pass only while the queued    cex_queue_credits (model run),
      with the write queue empty. One pass reads              writes and the passes in P1 to P4 of the  sf_wqueue (unit) and the queue
      the bank in the cycle the queue would drain,            bank are fewer than four. Two queue       overflow assertion of the
      and a later pass writes into the full queue,            slots then suffice, and an assertion      snoop-filter store checker
      losing a row.                                           checks that none overflows.               (``a_no_overflow``),
                                                                                                        and the cvh_sf unit proof
                                                                                                        (full proof, k-induction depth 1):
                                                                                                        a_queue_room
====  ============================================  ========  ========================================  ==================================

Third review
============

The changes that followed the slice main path (the CompAck table, the shared
snoop-filter write queue and scrubber, memory retries and the failed-line
table, set recovery and the full-set retry, far atomics and I/O line
operations, and the I/O bridge) were reviewed in the same way, with the
requirements, the specification and the microarchitecture as input. The
findings are given in the following table.

====  ============================================  ========  ========================================  ==================================
No.   Failing case                                  Severity  Fix                                       Covering test or run
====  ============================================  ========  ========================================  ==================================
26    A ReadUnique is forwarded, its tracker moves  high      The drain of set recovery also waits      recover_ack_table_drain,
      to the CompAck table, and an uncorrectable              until no CompAck table entry holds a      recover_random,
      entry in the same set starts recovery. The              line of the set.
      drain sees no looked-up tracker, and
      SnpInvalidateSet overtakes the forwarded
      CompData at the requester, which then holds
      the line dirty with no filter entry.
                                                                                                        and the cvh_tracker unit proof
                                                                                                        (full, k-induction depth 3):
                                                                                                        a_head_recover
27    With the specified mix, misses alone hold     medium    A tracker whose read has been issued      throughput,
      about 53 trackers at 0.9 requests per cycle,            hands its transaction to the line buffer
      and hits with CompAck take the rest, so 64              of the read once its Grant is accepted
      trackers cannot carry the target.                       and its snoop responses are in. The
                                                              buffer keeps the line hazard and the
                                                              way until the CompAck.
                                                                                                        and the cvh_mem_rd unit proof
                                                                                                        (full proof, k-induction depth 2)
                                                                                                        of the line hold to the CompAck,
                                                                                                        and the cvh_tracker unit proof
                                                                                                        (full, k-induction depth 3):
                                                                                                        a_head_lb and the Grant window
                                                                                                        assertions
28    A tracker in the CompAck table is reused for  low       AtomicData waits while its tracker's      atomic_tracker_ack_due
      an Atomic, whose AtomicData names the                   previous transaction expects a CompAck,
      tracker before the earlier CompAck arrives.             like every other message that names a
                                                              tracker.
29    A third set found uncorrectable by the        low       The scrubber reads again a set that the   recover_scrub_third
      scrubber while two sets are marked is                   sequencer could not record.
      dropped, and is found again only at the next
      lookup of the set or the next scrub pass.
30    The 2,000-cycle recovery target assumes a     low       The specification states the target for   recover_random
      bounded drain. With ``MEM_RETRY`` at 15, an             ``MEM_RETRY`` at most 4 with no other
      early grant whose read keeps failing holds              set in recovery.
      the drain for about 2,600 cycles.
31    The snoop-filter rework reports an            low       The pass parks its tracker for            full_set_retry, recover_set
      uncorrectable pass as a wait for a way, so a            recovery. An uncorrectable pass is
      request without a reservation would be                  never a wait for a way.
      retried again and again.
====  ============================================  ========  ========================================  ==================================

Protocol models after the line buffers
======================================

The pipeline model was extended with the CompAck table, the shared write
queue, set recovery and the line buffers that free a miss's tracker once its
read is issued. Its runs found the case given in the following table. The
run named rebuilds the counterexample with the wait removed and passes only
if the property fails.

====  ============================================  ========  ========================================  ==================================
No.   Failing case                                  Severity  Fix                                       Covering test or run
====  ============================================  ========  ========================================  ==================================
32    ReadUnique to a line held by no core. The     high      The drain of set recovery also waits      cex_recover_buffers (model run),
      Grant is accepted and the read issued, so               until no line buffer holds a line of the  pipe_recover (model run),
      the tracker frees and the line buffer holds             set.                                      recover_live_transactions
      the line. An uncorrectable entry in the set             The recovery sequence of the interface
      then starts recovery. The drain, as the                 specification (step 2) and the DRAIN
      recovery sequence states it, sees no                    state of the microarchitecture name only
      looked-up tracker, and SnpInvalidateSet                 looked-up trackers and recalling victim
      reaches the core while it holds the Grant               entries. Both also name CompAck
      without data. The CompData would then give              table entries (row 26) and line buffers.
      it the line in E with no filter entry.
====  ============================================  ========  ========================================  ==================================

Review of the line buffer hand-off
==================================

The hand-off of a miss's transaction from its tracker to its line buffer
changed the microarchitecture, so it was reviewed in the same way as the
plan. The review worked through a second request to a line whose buffer
holds it, recall and way waits against detached buffers, set recovery with
detached and retried reads, early WriteBacks, atomics and I/O behind a
detached read, htid reuse, lost CompAcks, buffer row errors, reset and full
resources, and recomputed the budgets of reads, buffers and trackers at the
throughput target. It found the faults given in the following table.

====  ============================================  ========  ========================================  ==================================
No.   Failing case                                  Severity  Fix                                       Covering test or run
====  ============================================  ========  ========================================  ==================================
33    A WriteDataGo waits in the ``m_rsp`` output   high      The home sequencer sees the victim        victim_write_data_go_held,
      register under back-pressure while an                   offer only while no WriteDataGo waits     hop_wdgo_copy (unit)
      atomic's copy becomes ready. The sequencer              in the output register, and a checker
      takes the entry the WriteDataGo names, the              asserts that the two allocations never
      WriteBack gets the next entry, its                      coincide.
      WriteData is dropped and the line stays in
      the write hold, so every later access to it
      hangs.
34    The read limit is full and a new read waits   high      A new read that finds the limit full      mem_read_retry_limit_full,
      in the check stage of the read unit. Every              leaves the check stage as on a hold       mem_retry_full (unit)
      counted read then fails its first attempt.              hit, and is picked again later. A
      The retries cannot enter the check stage                checker asserts that a waiting retry
      behind the new read, no read completes, so              enters the check stage within two
      the limit never frees and the slice hangs.              cycles.
35    Three sets of one slice fail together and     low       A read of a set that the sequencer        recover_sf_uncorr_counted_once,
      the third is found while both recovery slots            refuses counts nothing, and a read        and sf_count_once,
      are held. It is not marked, so the lookup               parked on a mark counts no corrected      sf_count_slots_full and
      that finds it again after the first release,            entry either, so both entries are         sf_count_corrected_row (unit)
      and every scrub read of it, counts its                  counted by the read that marks the set.
      uncorrectable entry again. A corrected entry            The specification states the rule for
      in a row that also holds an uncorrectable               both cases and a checker asserts it.
      one is counted by every pass over the row
      until the recovery, because the row is not
      written back.
====  ============================================  ========  ========================================  ==================================

Review of the home operations' data waits
=========================================

The waits of the home sequencer for the two data ports it shares were reviewed
against the RTL before the fixes. The findings are given in the following
table. Finding 36 did not reproduce at the slice, because the slice already
held the CompData picks while AtomicData was offered, but nothing specified or
asserted the bound. The top-level tests ``atomic_mdat_busy`` and
``io_sdat_busy`` are written from the specification's bounds, and each
assertion named was seen to fail on a copy of the RTL broken on purpose in the
build folder (deliberate test bugs: the credit hold removed, credits returned
during the hold, the hold kept until the next operation, and CompData picks
left running while AtomicData waits). These were one-off runs, not kept as
rows of a fault table.

====  ============================================  ========  ========================================  ==================================
No.   Failing case                                  Severity  Fix                                       Covering test or run
====  ============================================  ========  ========================================  ==================================
36    AtomicData is taken only when the CompData    low       ``cvh_dsend`` itself starts no CompData   atomic_mdat_busy,
      pipeline of ``cvh_dsend`` is empty, which               while AtomicData is offered, so it waits  hop_mdat_busy (unit), and the
      sustained CompData on ``m_dat`` could                   at most 8 cycles with ``m_dat_ready``     assertion that AtomicData waits at
      prevent for good. Every far atomic and I/O              high. The specification bounds a far      most 8 cycles with ``m_dat_ready``
      line operation of the slice would then                  atomic on an unheld line at 48 cycles     high
      stall behind it until the tracker timeout.              from its last R beat to AtomicData.
      Before the fix, AtomicData followed its
      last R beat by 16 to 18 cycles under a
      CompData stream (``hop_mdat_busy``).
37    The sequencer's victim data write yields to   medium    Once the write has lost 4 cycles, the     io_sdat_busy, hop_sdat_busy
      the WriteData intake for as long as the                 victim unit returns no ``s_dat`` credit   (unit), and the assertions that the
      intake writes. The WriteData of 48                      until both beats are written, so the      write waits at most 15 cycles and
      WriteBacks sent as one burst keeps the port             crossbar runs dry within four messages    the credit hold lasts at most 13
      busy for 96 cycles, and an atomic and a                 and the write waits at most 15 cycles.    cycles
      partial I/O write copied inside it                      Credits are held rather than
      completed 83 cycles after their last R beat             ``s_dat_ready``, because a credited beat
      before the fix (``hop_sdat_busy``).                     is never stalled. The specification
      Under sustained WriteData the wait has no               bounds the atomic and a one-line
      bound.                                                  partial I/O write at 48 cycles from the
                                                              last R beat.
====  ============================================  ========  ========================================  ==================================

Read unit under a read storm
============================

The top-level test ``atomic_read_storm`` found the case given in the
following table on the RTL before the fix. The assertions named were seen to
fail on a copy of the RTL with the old pick in the build folder (a deliberate
test bug). This was a one-off run, not kept as a row of a fault table.

====  ============================================  ========  ========================================  ==================================
No.   Failing case                                  Severity  Fix                                       Covering test or run
====  ============================================  ========  ========================================  ==================================
38    28 cores keep 224 ReadShared in flight to     high      A new read is picked only when the pool   atomic_read_storm,
      one slice, so its 64 line buffers stay                  will have a free buffer and a free read   atomic_mdat_busy, and the
      taken and one frees every second cycle                  for it in the check stage, so no pick is  assertions that a new read in the
      behind a busy ``m_dat``. The read unit                  dropped for a full pool and the           check stage finds the pool free
      picked new reads round-robin into the full              round-robin pointer moves only with a     and that a tracker's read issues
      pool and dropped them, moving the pointer               read that issues or hits a victim hold.   after at most 64 new reads of other
      on, so some trackers always reached the                 A tracker's read then issues after at     trackers,
      check stage in a cycle without a free                   most 64 reads of other trackers.
      buffer. A far atomic had no AR for 3,000
      cycles and slice 2 recorded 34 TIMEOUT
      errors, against reason 1 of the
      specification's progress rules.
                                                                                                        and the cvh_mem_rd unit proof
                                                                                                        (full proof, k-induction depth 2):
                                                                                                        invariant i_trk, a new read finds
                                                                                                        a free buffer
====  ============================================  ========  ========================================  ==================================

Formal harness
==============

The model of the cores in the slice proof raised the two cases given in the
following table. Requester obligation 12 of the interface specification
settles both.

====  ============================================  ========  ========================================  ==================================
No.   Failing case                                  Severity  Fix                                       Covering test or run
====  ============================================  ========  ========================================  ==================================
39    A core holds two transactions with one        low       Requester obligation 12: no ``txn`` of a  the requester monitor in every
      ``txn``. A Grant, CompData or Comp then                 core is used by two requests that wait    top-level test and
      cannot be matched to its request, and a                 for a completion. The checker's Grant     requester_breach_txn, and
      checker that follows a Grant to its                     table and the slice proof's core model    cvh_owner_chk and the slice proof,
      CompAck by ``tgt`` and ``txn`` follows                  rely on it.                               which assume it
      the wrong one.
40    A core sends a second request to a line       low       Requester obligation 12 allows it. The    requester_ack_late,
      while it still owes the CompAck of the                  slice proof's core model allows one       requester_ack_late_l16 (plan point
      first. Nothing in the requester                         transaction per core and line, from the   O7) and requester_breach_ack
      obligations forbids it, and the hazard                  request to its CompAck, so the proof
      chain then orders the two requests of one               excludes the case.
      core.
====  ============================================  ========  ========================================  ==================================


Second dirty SnpRespData for one recall
=======================================

The top-level test ``proto_second_dirty``, written from the specification's
protocol errors, found the case given in the following table on the RTL
before the fix. The three assertions named were seen to fail at seed 145 on a
copy of the RTL without the fix in the build folder (a deliberate test bug).
This was a one-off run, not kept as a row of a fault table.

====  ============================================  ========  ========================================  ==================================
No.   Failing case                                  Severity  Fix                                       Covering test or run
====  ============================================  ========  ========================================  ==================================
41    A recall of an O line from its owner and a    medium    The data intake of ``cvh_victim`` takes   proto_second_dirty, and the
      sharer takes the owner's dirty SnpRespData.             SnpRespData for a recall only while the   assertions that a recall counts one
      A second SnpRespData marked dirty then                  entry holds no dirty data or the message  dirty SnpRespData, that recall data
      arrives from the sharer for the same entry              is clean. A second dirty one is not       is written once per beat and that a
      and line. The slice writes its data over                written, not counted as an answer and     second dirty one is recorded as
      the owner's and counts it as the sharer's               is recorded as PROTO code 7 in unit 9     code 7
      answer, so the recall ends before the                   with the entry's htid. Its credit is
      sharer's SnpResp, memory gets the second                returned as for any message.
      line, and no PROTO record is made.
====  ============================================  ========  ========================================  ==================================


R beat with no read in flight
=============================

The read unit of the memory port had the fault given in the following table.
The unit test ``mem_stray_beat`` was seen to fail with 30 errors on a copy of
the RTL without the fix in the build folder (a deliberate test bug), with the
bound checkers left out so that the test ran to its end. This was a one-off
run, not kept as a row of a fault table.

====  ============================================  ========  ========================================  ==================================
No.   Failing case                                  Severity  Fix                                       Covering test or run
====  ============================================  ========  ========================================  ==================================
42    Memory sends an R beat with SLVERR and RLAST  medium    Each line buffer has a flag for a read    mem_stray_beat (unit),
      whose RID names a free line buffer. The read            in flight, set at the AR handshake and    mem_stray_rbeat, and the
      unit takes it as the end of a read, sets the            cleared by the beat with RLAST. A beat    assertions that a stray beat
      retry bit of the free buffer, which                     whose RID names no read in flight is      writes no buffer and is recorded
      allocation does not clear, and later sends a            accepted, dropped and recorded as PROTO   once, that a retry is set only by
      retry AR with the stale line of that buffer.            code 8 in unit 4. Allocation clears the   its buffer's last beat and that a
      An OKAY beat to a free buffer reports a                 retry bit.                                free buffer has no read in flight
      completion to the buffer's former tracker.                                                        or retry
====  ============================================  ========  ========================================  ==================================


Paths through the tracker
=========================

The layout by unit found the fault given in the following table. The two
assertions named were seen to fire on copies of the RTL in the build folder
(deliberate test bugs), one that ignores the registered hold and one whose
ingress pops the retry queue once in 64 cycles. These were one-off runs, not
kept as rows of a fault table.

====  ============================================  ========  ========================================  ==================================
No.   Failing case                                  Severity  Fix                                       Covering test or run
====  ============================================  ========  ========================================  ==================================
43    The home-operation hold and the retry room    low       Both inputs are registered inside the     ``syn/pnr/unit_ports.tcl`` on the
      enter the tracker's release arbiter, whose              tracker. The hold rises the cycle after   flow's synthesis of every unit,
      grant drives ``det_valid`` and ``det_txn``              allocation, long before an entry has its  ``a_hold_blocks_release``,
      toward the memory port. The path runs from              lookup result, and a retried entry is     ``a_retry_room``, latency,
      ``cvh_homeop`` and ``cvh_ingress`` through              released only when the cycle before       throughput, ``retry_queue_full``
      the tracker to ``cvh_mem`` with no                      released no retried entry, so the late
      register, uses two neighbour budgets and                room is never stale.
      missed setup by -3.8 ps after global
      routing.
====  ============================================  ========  ========================================  ==================================


Snoop data with idle cycles between its beats
=============================================

The home operations had the fault given in the following table. The unit
test ``hop_snoop_gap`` was seen to fail on a copy of the RTL without the fix
in the build folder (a deliberate test bug), with missing AtomicData and I/O
completions, and ``a_dat_snoop_line_whole`` was seen to fire there. The unit
test ``hop_snoop_gap_repeat`` was seen to fail on a copy whose tracker held
the first-beat verdict for a fixed two cycles, where ``a_first_one_answer``
fired on a SnpResp taken between the beats. These were one-off runs, not kept
as rows of a fault table.

====  ============================================  ========  ========================================  ==================================
No.   Failing case                                  Severity  Fix                                       Covering test or run
====  ============================================  ========  ========================================  ==================================
44    A core answers the SnpUnique of a far atomic  high      The snoop data buffer keeps its capture   snpdata_gap_atomic,
      with dirty SnpRespData and leaves                       open from a kept beat 0 until the next    snpdata_gap_io_write,
      ``s_dat_valid`` low for a cycle between the             beat of a SnpRespData for a tracker,      snpdata_gap_io_read, hop_snoop_gap
      beats. The snoop data buffer keeps beat 1               which is beat 1 of the same message. The  and hop_snoop_gap_repeat (unit),
      only in the cycle after beat 0, so the line             tracker holds its first-beat verdict      and the assertions that a
      is never marked present. The tracker has                until the drsp pulse of the message       tracker's SnpRespData is counted
      counted an answer with data, so no memory               rather than for a fixed two cycles. The   after its own first beat and that
      read follows and the atomic never ends. A               latency with back-to-back beats is        a line kept at the first beat is
      partial I/O write and an I/O read of a dirty            unchanged.                                present at the drsp pulse
      line hang in the same way.
====  ============================================  ========  ========================================  ==================================


End of a far atomic
===================

The two faults of the AtomicData handshake given in the following table were
found on the RTL before the fixes. The top-level and unit tests named fail
there, and each assertion named was seen to fire on a copy of the RTL outside
the tree with its fix taken out (a deliberate test bug). These were one-off
runs, not kept as rows of a fault table.

====  ============================================  ========  ========================================  ==================================
No.   Failing case                                  Severity  Fix                                       Covering test or run
====  ============================================  ========  ========================================  ==================================
45    A far atomic takes a tracker whose previous   high      The ``at_ready`` that the sequencer sees  atomic_after_late_compack,
      transaction, a ReadUnique served by                     carries the same ``trk_acking`` gate as   atomic_after_late_compack_l16,
      SnpUniqueFwd, still waits for its CompAck.              the valid, so the sequencer lets go of    hop_acking_atomic (unit), and the
      The slice holds AtomicData back from                    AtomicData only in a cycle in which       assertion that the sequencer lets
      ``cvh_dsend`` for that CompAck, but the                 ``cvh_dsend`` takes it.                   go of AtomicData exactly when
      sequencer saw the ready of ``cvh_dsend``                                                          ``cvh_dsend`` takes it
      without the gate, let go of the beat and
      ended the operation. No AtomicData followed
      the CompAck, and later requests to the line
      were served.
46    ``m_dat_ready`` is low while a far atomic to  medium    ``cvh_dsend`` reports the AtomicData      atomic_mdat_held_order,
      a line in I completes, and a ReadUnique to              handshake in the next cycle with its      hop_mdat_hold (unit), and the
      the line follows. The atomic ended when                 tracker, and the atomic ends on that      assertions that an atomic keeps
      ``cvh_dsend`` took AtomicData into its                  report. The sequencer moves on once       its tracker held until its
      output register, so its tracker freed and               ``cvh_dsend`` has taken the beat, so no   AtomicData handshake and that the
      the ReadUnique was looked up and granted                path runs from ``m_dat_ready`` to the     sent report follows exactly that
      while the AtomicData still waited at                    tracker flags.                            handshake
      ``m_dat``. The Grant reached its core first
      and ``a_grant_line_no_data`` stopped the
      run.
====  ============================================  ========  ========================================  ==================================


Checkers across a reset of one edge
===================================

The interface specification allows ``rst_n`` to be low for a single rising
edge. Two bound checkers stopped such a run at the first edge after release,
as given in the following table. Both were seen to fire in
``reset_one_edge_poison`` at seed 233 on a copy of the tree with the former
checkers, ``a_poison_sticky`` at the release size and
``a_sf_wait_vic_known`` at ``l16``. These were one-off runs, not kept as rows
of a fault table.

====  ============================================  ========  ========================================  ==================================
No.   Failing case                                  Severity  Fix                                       Covering test or run
====  ============================================  ========  ========================================  ==================================
47    ``rst_n`` is low for one rising edge with     low       The sticky check takes the flag of the    reset_one_edge,
      the assertions on. ``a_poison_sticky``                  cycle before only with ``rst_n`` high in  reset_one_edge_init,
      compares the slice poison flag with its                 that cycle. The victim entry is checked   reset_one_edge_poison and their
      ``$past`` value, which is still the value               only with ``res_valid`` and               ``l16`` entries
      from before the reset edge, so a reset that             ``res_wait_recall``. The RTL is
      clears a set POISON_ALL flag fails it. At               unchanged.
      the reduced size ``a_sf_wait_vic_known``
      checks ``res_wait_vic``, a register without
      reset, in every cycle and fails on its
      power-up bits.
====  ============================================  ========  ========================================  ==================================
