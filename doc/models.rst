==============================
Corcovado-HN Protocol Models
==============================

.. sectnum::

Models
======

The coherence protocol and the slice's tracker and snoop-filter pipeline are
checked in Murphi with rumur before their RTL is relied on. The message
model (``model/cvh_msg.m``) holds cores, crossbar channels, the home and
memory at the level of messages. The pipeline model (``model/cvh_pipe.m``)
holds one slice's trackers, CompAck table, line buffers, pipeline stages,
snoop-filter RAM, shared write queue and set recovery, cycle by cycle, with
two cores around it. Both are exhaustive at the sizes given below.

``make -C model`` generates, compiles (``-O2 -mcx16``) and runs every
configuration in ``build/model`` and prints one line per model with its
state count. The target fails if a model reports an error, leaves a cover
point unhit or runs past 300 seconds. ``make -C model counterexamples``
rebuilds each counterexample of section 5 with its fix removed and passes
only if rumur reports the expected failure.

The configurations are listed in the following table with the result of
``make -C model`` (two verifier threads on a shared 8-core machine under
load). Every run ends with no error and every cover point hit.

============  ================================================  =========  =======
Model         Size                                              States     Seconds
============  ================================================  =========  =======
msg_race      3 cores, 1 line, memory errors                    1,159,448  25
msg_recall    2 cores, 2 lines in one 1-way set, no silent      2,468,646  113
              drop
pipe_ack      2 cores, 2 trackers, 1 line buffer, 1 CompAck     65,374     8
              table entry, 2 lines in one 1-way set, 1 bank
pipe_recover  as pipe_ack, with 1 line in each of 2 sets,       316,572    42
              uncorrectable entries and no WriteBack
pipe_queue    scrubber passes only, 6 sets in 2 banks,          62,719     30
              3 write-queue slots
============  ================================================  =========  =======

Message model
=============

Contents
--------

Each core keeps a MOESI state and a data value per line, at most one
outstanding request, one store-buffer entry and one writeback buffer. A core
can load (ReadShared), store (ReadUnique from I, MakeUnique from S or O, or a
direct write in E or M), drop a clean line silently, and send Evict or
WriteBack. A store that holds permission is written once its data is
present, and it can also be abandoned after the completion, as a failed
store-conditional does. A core holds every snoop response while it has such
a store to any line, which is the longest hold that requester obligation 2
allows. A writeback buffer answers snoops as a dirty copy until an
invalidating snoop, and is never cancelled.

The home keeps one snoop-filter entry per line (state I, S, O or U,
presence vector, forwarder F), one transaction per line, and one victim
entry. Lookup follows the transaction table of the interface specification
row by row, including the two-phase ReadUnique, CompUpgrade marked dirty on
O, the stale WriteBack and both Evict rows. A miss that finds the set full
recalls a way whose line has no live transaction, sends SnpRecall to its
holders and writes returned dirty data to memory. A lookup of a line under
recall waits until the recall has finished. Memory returns either its
stored value or, with ``MEMORY_ERRORS``, a poisoned garbage value that
stands for SLVERR after every retry.

Every channel is an unordered network, except that a Grant reaches its
core before the CompData of the same transaction. The model keeps one slot
per core, line and channel, and asserts on every send that the slot is
empty, so a second message of one kind to one core and line in flight is
reported as an error.

Properties
----------

The checked properties are listed in the following table.

==========================  =================================================
Property                    Rule
==========================  =================================================
single writer               a core in E or M, or holding a Grant, excludes
                            every other valid copy
one dirty copy              at most one core holds M or O
data value                  every valid copy that is not poisoned holds the
                            last value stored, checked in every state and on
                            every CompData received
inclusion                   a valid copy is in the presence vector or still
                            owes a snoop response
forwarder present           in O, F is in the presence vector
completion                  every completion, Grant, WriteDataGo, snoop
                            response and CompAck finds the state that
                            expects it, and a second one is an error
drain                       after the cores stop issuing, every path ends
                            with every request completed and every channel
                            empty, checked as deadlock freedom
==========================  =================================================

Poison is checked through the data value property. A poisoned line holds a
value that no store writes, so a copy that loses its poison mark fails the
check.

The drain property is checked with a ``drain`` flag that the model may set
in any state. From then on the cores start nothing new, and a state that
has no enabled rule and is not quiescent is reported by rumur's deadlock
check.

Cover points confirm that each configuration reaches an early Grant, a
snoop held by a store, a snooped writeback buffer, a MakeUnique on O, a
two-phase ReadUnique (three cores), a recall that returns dirty data (two
lines) and a poisoned copy (memory errors).

Left out
--------

The following are not modelled: atomics, I/O reads and writes, set
recovery, RetryAck and PCrdGrant (a miss on a full set waits instead of
being retried), credits, SECDED errors other than poisoned memory data,
and more than one request in flight per core. The two message
configurations split the size because 3 cores with 2 lines ran past five
minutes. msg_recall leaves out memory errors for the same reason, so poison
is carried through WriteBack and forwarding in msg_race but never through a
recall. msg_recall also leaves out the silent drop of a clean copy (Evict
still drops one), because with it the run took over 300 seconds on the
loaded machine. A stale presence bit still arises there from an Evict or
WriteBack in flight.

The home has one transaction per line and names no tracker, line buffer or
CompAck table entry, so the htid rules are checked in the pipeline model
only. At this level a line buffer changes no message: a Grant is still
followed by one CompData, sent after the Grant has been accepted, and the
line stays busy until the CompAck.

Pipeline model
==============

Contents
--------

Each firing of the rule ``cycle`` is one clock. Its inputs are at most one
allocation from the ingress with the free tracker it takes, the tracker
picked among the pending replays, the tracker picked among those ready to
release, the end of the recall in progress, a scrubber pass and an
uncorrectable entry found by the lookup in P3. Every choice among trackers
is free, which covers the round-robin of the RTL. A pass is in P0 in cycle *n* and in P1 to
P4 in cycles *n*\ +1 to *n*\ +4. Everything outside the slice happens
between two clocks as rules of its own, in any order and any number per
cycle: a core's request, store and CompAck, the snoop and its response,
the acceptance of a Grant, the memory read into a line buffer, the CompData
of the line buffer, the forwarded CompData of a snooped core and the answer
of every core to SnpInvalidateSet.

The model contains:

* tracker allocation with the hazard compare against the trackers, the
  CompAck table and the line buffers, and the chain of waiting entries
* a release per cycle among the ready trackers, which frees the tracker,
  moves it to the CompAck table or hands its line to its line buffer, and
  passes the waiting successor on to the table entry or line buffer
* the hold of snoops and Grants while the tracker has a table entry
* one line buffer per memory read, which sends CompData once the Grant has
  been accepted and keeps the line and its way until the CompAck
* the recovery pass, the replays and the ``new`` candidate at P0, in that
  order, under the same-set interlock and the bank budget
* the bank read and the write-queue match at P1, the matched slot read at
  P2, and the busy-way vector at P1 from the trackers, table entries and
  line buffers
* tag compare, the choice of an invalid way or a victim outside the
  busy-way vector, and the recall and recovery-mark checks at P3
* the row push at P4 into three age-ordered slots shared by the banks,
  every bank that is not read writing its oldest row in the cycle
* the P4 result, registered and applied by the tracker one cycle later
* set recovery: the mark, parking, the drain of the set's looked-up
  trackers, table entries, line buffers and recalling victim, the answers
  to SnpInvalidateSet, the recovery pass and the wake of parked trackers

Each snoop-filter way holds a tag and one owner core, which stands for the
presence vector. A read that hits a line owned by another core snoops that
core. A read that misses, or that finds the line owned by its own core,
gets a Grant and reads memory. Data values are reduced to one bit per line
that says whether memory holds the last store. A core writes its copy to
memory when it sends WriteBack, when a recall reaches it and when it
answers SnpInvalidateSet.

Properties
----------

The checked properties are listed in the following table.

=======================================  ==========================================
Property                                 Rule
=======================================  ==========================================
single writer                            a core holding a copy or a Grant excludes
                                         every other copy and Grant of the line
stale CompData                           CompData from a line buffer carries the
                                         last store
lookup order                             a pass that holds or releases a line
                                         finds no CompAck owed for it and no other
                                         live transaction of it
CompAck                                  a CompAck finds the table entry, the
                                         tracker or the line buffer that expects
                                         it, and a table entry of its tracker
                                         belongs to the same line and core
one tag per set                          no two valid ways of a set hold one line
one line per way                         the trackers, table entries and line
                                         buffers that hold one way hold one line
newest row                               every pass in P3 and P4 holds the row last
                                         written for its set
interlock                                no two passes of one set in P1 to P4
rows per bank                            at most two rows of one bank are queued
write queue                              a push finds a free slot, and a matched
                                         slot is still there at P2
Grant only in I                          a Grant is given only for a line that no
                                         other core holds in the newest row and
                                         that is not under recall
recalled line has no live transaction    no tracker in service, table entry or
                                         line buffer holds the recalled line
no lost wakeup                           every waiting entry waits on a live
                                         holder of its line, of a way of its set,
                                         on the victim entry or on a marked set
deadlock                                 after the cores stop, every path ends
                                         quiescent
=======================================  ==========================================

The deadlock check uses rumur's stuttering detection, because the clock rule
is always enabled. A ``drain`` flag that the model may set in any state
stops new requests and stores. A state in which no rule changes anything is
then a deadlock unless every tracker, table entry, line buffer, pass,
queued row, recall and recovery has ended, where the flag clears.

Cover points confirm a queue bypass, a recall, waits for a way, a recall,
a predecessor, a table entry and a line buffer, a tracker reused while it
has a table entry, a Grant held by a table entry, a parked lookup, a
recovery drain waiting for a table entry and for a line buffer, a recovery
pass, rows of two banks queued and a full queue.

Left out
--------

Each configuration leaves out what its size cannot reach. pipe_ack has one
set and no errors. A second line buffer changes nothing there, because the
one way of the set is held until the CompAck, and the size with 2 lines in
one set and 1 line in another ran past five minutes. pipe_recover has one
line per set, so no recall and no wait for a way. It also has no WriteBack,
because with WriteBack it ran for over three minutes on the loaded machine.
The scrubber's error is found without its pass, by a rule that marks a set
while no pass of the set is in flight. pipe_queue issues scrubber passes that push their row
unchanged, with no requests, so its rows never change.

The model has one victim entry, one recovery mark (a second set found
meanwhile is not recorded), no initialization, no RetryAck, no atomics or
I/O operations and no memory errors. A request is ReadUnique or WriteBack,
with at most one in flight per core. WriteDataGo and WriteData are not
modelled. The WriteBack data reaches memory as the request leaves the
core, which stands for the hold of a read behind a queued write of its
line. The busy-way query of a reservation holder (``bw_full``) is not
modelled.

Decisions
=========

The models take the following readings where the interface or
microarchitecture specification leaves a choice, or where a model abstracts
the design.

Message model
-------------

1. A Grant reaches its core before the CompData of the same transaction
   (requester obligation 11). Section 5.1 shows why this order is needed.
2. In the two-phase ReadUnique on an O line with F = R, X is the lowest
   core of P - R, as in S. F has dropped its copy in this case, and the
   copy was clean.
3. The ReadShared rows overlap for an O line with P = {R}. The first row,
   "I, or P - R empty", is used.
4. A writeback buffer keeps answering as a dirty copy after SnpSharedFwd
   (M becomes O) and answers SnpResp after an invalidating snoop. The model
   asserts that no WriteDataGo reaches an invalidated buffer.
5. A store to a poisoned line leaves the line poisoned.
6. A victim entry and WriteData are written to memory when their data
   arrives. This stands for the holds of the memory port, under which a
   read never passes a queued write of its line.
7. The home takes the second-phase snoop, the memory-read decision, the
   CompUpgrade and the release in the step in which their conditions become
   true. Every delay that matters is in the channels.

Pipeline model
--------------

1. Every pass reads its bank at P1, so a bank with a pass in P1 does not
   drain in that cycle, and a matched slot is read at P2. A freed slot may
   be filled again at the same edge, the lowest free slot first.
2. Every pass writes its row at P4 except one that waits or is parked.
3. The busy-way vector is sampled in P1. A result is applied by the
   tracker in the cycle after P4, and the victim entry becomes active in
   the same cycle.
4. A request that arrives while its line is under recall and no entry holds
   the line waits for the victim entry without a lookup.
5. Every miss that finds every way busy waits with ``res_wait_way``.
6. The hazard compare of a new request sees the CompAck table entry and
   line buffer written in the same cycle by the release of the last
   tracker of the line, and ignores those that free in that cycle. It
   otherwise sees the trackers at the start of the cycle, less the one
   that releases.
7. A successor chained behind a tracker whose read was issued is passed on
   to its line buffer, as one behind a tracker that moves to the table is
   passed on to the table entry. Waiters for a way of the set wake when a
   table entry or a line buffer frees.
8. A tracker whose previous transaction is in the table may be looked up
   and may issue its read. Its snoop and its Grant wait for the CompAck.
   The Grant of such a tracker goes out through the message path, which
   the model does not tell apart from the fast Grant.
9. The line buffer is taken when the read is issued, and the tracker frees
   in a later cycle once its Grant has been accepted and every snoop
   response is in. The two beats arrive together with the CompData send,
   since the CompData waits for both.
10. A snoop response reaches the home in the step in which the snooped
    core answers, and its forwarded CompData reaches the requester in a
    later step. A CompAck therefore never arrives ahead of the snoop
    response it follows.
11. Parked trackers are woken after the results of the cycle in which P0
    takes the recovery pass, which stands for the four cycles of
    ``rcv_wake``.
12. The fixes of sections 5.2 to 5.7 are options of the model
    (``CAM_SKIPS_RELEASE``, ``WAIT_RECHECK``, ``QUEUE_CREDITS``,
    ``RECOVERY_WAITS_ACKS``, ``RECOVERY_WAITS_BUFFERS`` and
    ``BUFFER_KEEPS_WAY``), all on in the checked configurations.

Counterexamples
===============

Each counterexample is reproduced by ``make -C model counterexamples``
under the name given.

Grant overtaken by its CompData (cex_grant_order)
-------------------------------------------------

Initial state: line X in I, every core in I. Core 0 sends ReadUnique X. The
home sends Grant on ``m_rsp`` and reads memory, then sends CompData E on
``m_dat``. The CompData reaches core 0 first. Core 0 completes, sends
CompAck and writes its store. The Grant then arrives with no exclusive
request outstanding. If core 0 had meanwhile lost X and sent a new
ReadUnique, it would take the old Grant as permission for the new request.

``m_dat`` and ``m_rsp`` are separate channels, and a Grant that finds
``m_rsp`` busy waits on ``trk_msg_req`` while the CompData request is served
on its own. The fix is that the home sends the CompData of an early-granted
request only after the Grant has been accepted on ``m_rsp``, and that the
crossbar delivers the two to the core in that order (requester obligation
11). The tracker therefore hands the transaction to its line buffer, whose
``lb_data_req`` asks for the CompData, only once the Grant has been accepted
(``msg_sent_valid`` or ``fg_sent_valid``).

Lost chain wakeup at release (cex_cam_release)
----------------------------------------------

Initial state: tracker 0 in service for line A, holding its way. In the
cycle in which tracker 0 releases, a new request for A is allocated to
tracker 1. The CAM still sees tracker 0 as valid and chains tracker 1
behind it. The release wakes only entries that were already chained, so
tracker 1 waits forever and times out.

The suggested fix is that the CAM ignores the entry named by ``rel_trk`` in
the same cycle, or treats a match on it as no match.

Lost wakeup of a way wait (cex_wait_recheck)
--------------------------------------------

Initial state: set 0 is full and tracker 0 holds its way in service.
Tracker 1 misses on line B in set 0. Its busy-way query at P1 sees the way
busy, and tracker 0 releases in the same cycle (any cycle up to the one in
which the result is applied fails the same way). P4 reports
``res_wait_way``, and tracker 1 starts to wait after the release pulse has
passed. Unless another request of the set arrives, tracker 1 never replays.
The waits for a recalling victim entry and for a free victim entry have the
same window.

The suggested fix is that a tracker that receives ``res_wait_way`` replays
at once when no other live entry holds a way of ``res_set``, counting the
entry that releases in that cycle as gone. A wait for a victim entry
replays at once when that entry has finished or finishes in that cycle.

Write-queue overflow (cex_queue_credits)
----------------------------------------

Size: six sets in two banks, three shared slots, and P0 stalls only on a
full queue. Scrubber passes to sets 0, 2 and 4 of bank 0 are issued in
turn, one per cycle as the interlock allows. Bank 0 is read at P1 in every
cycle, so it never drains, and every pass leaving P4 pushes another row of
bank 0. The third queued row of bank 0 fails "rows per bank", and the next
one finds no free slot.

A full queue alone is not a stall condition, because up to four passes in
P1 to P4 will each push. The budget of the write queue (a bank's queued
rows and passes in P1 to P4 fewer than four) keeps at most two rows of one
bank queued, which pipe_queue confirms.

Set recovery ahead of the forwarded CompData (cex_recover_acks)
---------------------------------------------------------------

Initial state: line X in set 1 held by core 0. Core 1 sends ReadUnique X,
which hits, and core 0 answers SnpUniqueFwd with CompData to core 1 and
SnpRespFwded to the home. The tracker now waits only for the CompAck and
moves to the CompAck table. The scrubber finds an uncorrectable entry in
set 1. A drain that counts only looked-up trackers ends at once, and every
core answers SnpInvalidateSet before the forwarded CompData reaches core 1.
The row is written as all invalid, and core 1 then takes X in E with no
filter entry. A later ReadUnique X from core 0 misses and is granted while
core 1 holds the line, which fails "single writer".

The drain must also wait for the CompAck table entries of the set. This is
row 26 of the Corcovado-HN Design Review, and the RTL of the sequencer has
the wait (``acking_valid`` with ``acking_la``).

Set recovery ahead of an early grant's data (cex_recover_buffers)
-----------------------------------------------------------------

Initial state: line X in set 0 held by no core. Core 0 sends ReadUnique X.
The pass misses and the Grant is accepted on ``m_rsp``. The read is
issued into a line buffer, so the tracker frees. The scrubber finds an
uncorrectable entry in set 0. A drain that counts looked-up trackers and
table entries ends at once, and SnpInvalidateSet reaches core 0 while it
holds the Grant and no data, which the model reports as "SnpInvalidateSet
to a granted core". Core 0 would answer SnpResp, the row would be written
as all invalid, and the CompData from the line buffer would then give
core 0 the line in E with no filter entry.

The drain must also wait for the line buffers of the set, as step 2 of the
recovery sequence of the interface specification now says (row 32 of the
Corcovado-HN Design Review).

Line buffer without its way (cex_buffer_way)
--------------------------------------------

Size: pipe_ack, with the way of a line buffer freed when its tracker frees.
Core 0 sends ReadUnique A, which misses in the one-way set, gets a Grant
and reads memory into the line buffer. The tracker frees. A ReadUnique B
from core 1 to the same set then finds the way free, recalls A and is
granted, while A's CompData and CompAck are still to come. This fails
"recalled line has no live transaction". The line buffer must keep its way
in the busy-way query until the CompAck, as the specification's tracker
classes require.

Faults put back in
------------------

Known faults are put back in to show that the properties can fail, and
each is reproduced under the name given.

* ``cex_upgrade_clean`` sends CompUpgrade on an O line without the dirty
  mark. The requester abandons its store and drops its clean copy, and its
  next read receives stale data from memory.
* ``cex_no_interlock`` removes the same-set interlock and fails the
  interlock property.
* ``cex_ack_hazard`` leaves the CompAck table out of the hazard compare. A
  ReadUnique to a line whose previous transaction is in the table is
  looked up before that CompAck, which fails the lookup order property
  ("lookup while another transaction of the line is live").
* ``cex_ack_names`` lets a tracker with a table entry send its snoop at
  once. The tracker is reused for a hit on another line, its forwarded
  CompData names it, and that CompAck finds the table entry of the earlier
  transaction ("CompAck for another transaction").

Directed tests
==============

The following directed tests were planned from section 5. Each expected
outcome is the one after the suggested fix. Only ``chain_at_release`` and
``way_wait_release`` are in a test list under these names, as tracker unit
tests with scripted lookup results, and the tests built for the other cases
are named in the covering column of the Corcovado-HN Design Review.

====================  ============================================  ==========================================
Test                  Stimulus                                      Expected outcome
====================  ============================================  ==========================================
grant_order           ReadUnique to a line held by no core. The     The Grant is accepted on ``m_rsp`` before
                      crossbar holds ``m_rsp_ready`` low from the   any beat of the CompData appears on
                      cycle of the Grant until 50 cycles after the  ``m_dat``. The core receives Grant then
                      last memory R beat.                           CompData and sends one CompAck.
chain_at_release      Core 0 ReadShared A. Core 1 ReadShared A is   Both requests complete, the second one
                      sent so that it is allocated in the cycle in  with CompData S, and ``irq_timeout`` stays
                      which core 0's tracker releases, swept over   low.
                      a window of CompAck delays.
way_wait_release      A set filled with lines held by live          The waiting request replays, recalls a
                      trackers. A miss to the set from a            way and completes. ``irq_timeout`` stays
                      reservation holder, with the last holder's    low.
                      CompAck timed to land in each cycle from its
                      P1 to its result. No other request to the
                      set follows.
queue_overflow        ReadShared hits to distinct sets of one bank  No write-queue overflow assertion fires,
                      from several cores, one per cycle, for at     and a later ReadShared to each set sees
                      least the queue depth plus five cycles.       the presence written by the hit.
upgrade_on_o          Line M at core 0, ReadShared from core 1      Core 1 receives CompUpgrade with
                      (core 0 to O), MakeUnique from core 1, which  ``m_rsp_dirty`` set, takes M and gives
                      then stores nothing and gives the line up.    the line up with WriteBack. A later read
                      Core 2 then reads the line.                   from core 2 returns the value core 0
                                                                    wrote.
recover_early_grant   ReadUnique to a line held by no core. The     SnpInvalidateSet is sent only after the
                      crossbar holds ``m_dat_ready`` low from the   CompAck of the ReadUnique. The core then
                      Grant's acceptance for 200 cycles, and an     answers it with its line, and a later
                      uncorrectable entry is upset in the line's    read of the line returns the value the
                      set through the RAM hook meanwhile.           core stored.
recover_forwarded     ReadUnique to a line held M by another core.  SnpInvalidateSet is sent only after the
                      The crossbar delays the forwarded CompData    CompAck, and the requester answers it with
                      by 200 cycles, and an uncorrectable entry is  SnpRespData.
                      upset in the line's set meanwhile.
====================  ============================================  ==========================================
