==============================
Corcovado-HN Protocol Models
==============================

.. sectnum::

Models
======

The coherence protocol and the snoop-filter pipeline are checked in Murphi
with rumur before their RTL is relied on. The message model
(``model/cvh_msg.m``) holds cores, crossbar channels, the home and memory at
the level of messages. The pipeline model (``model/cvh_pipe.m``) holds one
slice's trackers, pipeline stages, snoop-filter RAM and write queue, cycle
by cycle. Both are exhaustive at the sizes given below.

``make -C model`` generates, compiles and runs every configuration in
``build/model`` and prints one line per model. The target fails if a model
reports an error, leaves a cover point unhit or runs past 300 seconds.
``make -C model counterexamples`` rebuilds each counterexample of section 5
with its fix removed and passes only if rumur reports the expected failure.

The configurations are listed in the following table with the result of
``make -C model`` (two verifier threads on a shared 8-core machine). Every
run ends with no error and every cover point hit.

============  ============================================  =========  =======
Model         Size                                          States     Seconds
============  ============================================  =========  =======
msg_race      3 cores, 1 line, memory errors                1,159,448  23
msg_recall    2 cores, 2 lines in one 1-way set             5,258,638  192
pipe          3 trackers, 2 lines in set 0 and 1 in set 1,  320,832    26
              1 way, write-queue depth 2, 1 victim entry
============  ============================================  =========  =======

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
recall.

Pipeline model
==============

Contents
--------

Each firing of the rule ``cycle`` is one clock. Its inputs are at most one
new request (a read that allocates on a miss, or a release that removes the
line), at most one tracker release and the end of the recall in progress.
A pass is in P0 in cycle *n* and in P1 to P4 in cycles *n*\ +1 to *n*\ +4.

The model contains:

* tracker allocation with the hazard CAM, a chain pointer per entry and
  replay of the next entry when its predecessor releases
* the ``new`` candidate and the replays at P0, replays first and in any
  order, which covers the round-robin
* the same-set interlock over P1 to P4
* the write-queue match at P0, which copies the newest queued row of the
  set, and the bank read at P1 for a pass without a match
* the busy-way vector formed at P1 from the tracker set and way records
* tag compare, choice of an invalid way, or else a victim among the ways
  that are not busy, and the recalling-victim check at P3
* the row write at P4 into the write queue, which drains one row in every
  cycle in which the bank is not read
* the P4 result, registered, and applied by the tracker one cycle later

Properties
----------

The checked properties are listed in the following table.

====================================  ==========================================
Property                              Rule
====================================  ==========================================
one tag per set                       no two valid ways of a set hold one line
one tracker per way                   no two trackers in service record one
                                      set and way
newest row                            every pass in P2 to P4 holds the row last
                                      written for its set
interlock                             no two passes of one set in P1 to P4
Grant only in I                       a Grant is given only for a line absent
                                      from the newest row and not under recall
recalled line has no live tracker     no tracker in service holds the line of
                                      the active recall
one entry per line in service         the chain lets one tracker per line past
                                      lookup
write queue                           a push never finds the queue full
no lost wakeup                        a chained entry waits on a live entry of
                                      its line, and an entry waiting for a way
                                      or a recall has something that will wake
                                      it
====================================  ==========================================

Cover points confirm a queue bypass, a recall, a Grant with recall, a wait
for a way, a wait for a recall and a chained request.

Left out
--------

The model has one bank, one victim entry, no scrubber, no initialization
and no set recovery. The snoop-filter state of a line is reduced to present
or absent. Only set 0 can fill, so two recalls from different sets never
compete for the victim entry. In the RTL a pass in P3 can see a victim entry
as free while a pass of another set in P4 is claiming it, and the P3 count
of free entries must include that claim.

Two lines in a 2-way set never fill the set, so the model uses one way. The
choice between an invalid way and a victim, the busy-way vector and recall
are all reached at this size.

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

1. A pass that copies a queued row at P0 does not read the bank at P1, so
   the queue may drain in that cycle.
2. Every pass writes its row at P4 except one that waits for a way, for a
   recall or for a free victim entry.
3. The busy-way vector is sampled from the tracker records in P1. A result
   is applied by the tracker in the cycle after P4, and the victim entry
   becomes active in the same cycle.
4. A request that arrives while its line is under recall and no tracker
   holds the line waits for the victim entry without a lookup.
5. Every miss that finds every way busy waits with ``res_wait_way``, as a
   reservation holder does. RetryAck on a full set is not modelled.
6. The fixes of sections 5.2 to 5.4 are in the model as the options
   ``CAM_SKIPS_RELEASE``, ``WAIT_RECHECK`` and ``QUEUE_CREDITS``.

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
``m_rsp`` busy waits on ``trk_msg_req`` while ``trk_data_req`` is served on
its own. The fix is that the home sends the CompData of an early-granted
request only after the Grant has been accepted on ``m_rsp``, and that the
crossbar delivers the two to the core in that order (requester obligation
11). The tracker must therefore hold ``trk_data_req`` until the Grant's
``msg_sent_valid``.

Lost chain wakeup at release (cex_cam_release)
----------------------------------------------

Initial state: tracker 0 in service for line A, holding its way. In the
cycle in which tracker 0 releases, a new request for A is allocated to
tracker 2. The CAM still sees tracker 0 as valid and chains tracker 2
behind it. The release wakes only entries that were already chained, so
tracker 2 waits forever and times out.

The suggested fix is that the CAM ignores the entry named by ``rel_trk`` in
the same cycle, or treats a match on it as no match.

Lost wakeup of a way wait (cex_wait_recheck)
--------------------------------------------

Initial state: set 0 is full and tracker 0 holds its way in service.
Tracker 2 misses on line B in set 0. Its busy-way query at P1 sees the way
busy, and tracker 0 releases in the same cycle (any cycle up to the one in
which the result is applied fails the same way). P4 reports
``res_wait_way``, and tracker 2 starts to wait after the release pulse has
passed. Unless another request of the set arrives, tracker 2 never replays.
The waits for a recalling victim entry and for a free victim entry have the
same window.

The suggested fix is that a tracker that receives ``res_wait_way`` replays
at once when no other live entry holds a way of ``res_set``, counting the
entry that releases in that cycle as gone. A wait for a victim entry
replays at once when that entry has finished or finishes in that cycle.

Write-queue overflow (cex_queue_credits)
----------------------------------------

Size: three sets in one bank, queue depth 1, no credit count. Passes A, B
and C to sets 0, 1 and 2 are issued at P0 in cycles 1, 2 and 5, each with
an empty queue. A writes its row at the end of cycle 5. In cycle 6, C reads
the bank at P1, so the queue cannot drain, and B writes its row into the
full queue.

"A full write queue stalls P0" is not enough, because up to four passes
already in P1 to P4 will each write. The suggested fix is that P0 issues a
pass only while the queued writes plus the passes in P1 to P4 are fewer
than the queue depth.

Faults put back in
------------------

Two known faults are put back in to show that the properties can fail.
``cex_upgrade_clean`` sends CompUpgrade on an O line without the dirty mark.
The requester abandons its store and drops its clean copy, and its next
read receives stale data from memory. ``cex_no_interlock`` removes the
same-set interlock and fails the interlock property.

Directed tests
==============

The following directed tests follow from section 5. Each expected outcome is
the one after the suggested fix.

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
====================  ============================================  ==========================================
