=====================================
Corcovado-HN Interface Specification
=====================================

.. sectnum::

Overview
========

Corcovado-HN is the directory home node of a 32-core cluster. Eight slices
each own one eighth of the physical address space. Each slice keeps an
inclusive snoop filter, 64 transaction trackers and an AXI4 master to one
memory controller. Cores reach a slice through the cluster crossbar on three
inbound and three outbound channels. An exclusive request to a line that no
core holds is answered with a permission-only grant (Grant) as soon as the
snoop-filter lookup resolves, and the line data follows when memory returns
it. Every later request to that line waits until the requester has
acknowledged the data.

The block has one clock (``clk``) and one synchronous active-low reset
(``rst_n``). All ports are sampled on the rising edge of ``clk``.

Parameters
==========

The top level ``cvh_top`` takes the parameters in the following table. The
release values are the defaults.

=============  =======  ====================================================
Parameter      Default  Meaning
=============  =======  ====================================================
``SF_SETS``    8192     snoop-filter sets per slice, a power of two, 256 to 8192
``SF_WAYS``    12       ways per set (fixed)
``TRACKERS``   64       transaction trackers per slice, 8 to 64
``MEM_READS``  48       AXI reads in flight per slice
``VICTIMS``    64       victim buffer entries per slice, 16 to 64
=============  =======  ====================================================

The following constants are fixed: 32 cores (``CORES``), 8 slices
(``SLICES``), 48-bit physical addresses, 64-byte lines and 256-bit data.
The rows marked fixed are constants at the values shown. ``TRACKERS``,
``VICTIMS`` and ``MEM_READS`` below their defaults give the reduced sizes used
for layout, at which every rule of this document holds, but the throughput
and occupancy targets apply to the release values only.

Ports
=====

Per-slice ports are vectors of eight equal fields. Slice *k* uses bits
``[k*W +: W]`` of a port whose per-slice width is *W*. Two-slot fields of
``s_rsp`` use ``[(k*2+j)*W +: W]`` for slot *j*.

Clock, reset and interrupts
---------------------------

The global ports are listed in the following table.

=================  =====  =====  ============================================
Port               Dir    Width  Description
=================  =====  =====  ============================================
``clk``            in     1      clock, 384 MHz
``rst_n``          in     1      synchronous reset, active low
``irq_error``      out    1      error interrupt, level
``irq_timeout``    out    1      tracker timeout interrupt, level
=================  =====  =====  ============================================

Request channel ``s_req`` (crossbar to home)
--------------------------------------------

One request per transfer. The fields per slice are listed in the following
table.

=====================  =====  =====  ======================================
Port                   Dir    Width  Description
=====================  =====  =====  ======================================
``s_req_valid``        in     1      request valid
``s_req_ready``        out    1      high once the slice has initialized
``s_req_opcode``       in     4      request opcode (Request opcodes)
``s_req_addr``         in     48     physical address; bits [5:0] give the
                                     atomic operand's byte offset, else 0
``s_req_src``          in     5      requesting core
``s_req_txn``          in     8      requester's transaction ID, echoed
``s_req_resv``         in     1      resent request that uses a reservation
``s_req_atop``         in     3      atomic operation
``s_req_atsize``       in     1      atomic operand size, 0: 32-bit, 1: 64-bit
``s_req_operand``      in     64     atomic operand (swap value, addend,
                                     bound, or CAS new value)
``s_req_compare``      in     64     CAS compare value
``s_req_crd``          out    3      credit return per class, one pulse a credit
=====================  =====  =====  ======================================

Response channel ``s_rsp`` (crossbar to home)
---------------------------------------------

A transfer carries up to two messages. Slot 0 and slot 1 are independent
and may name the same tracker. The fields per slice are listed in the
following table.

======================  =====  =======  ==================================
Port                    Dir    Width    Description
======================  =====  =======  ==================================
``s_rsp_valid``         in     1        transfer valid
``s_rsp_ready``         out    1        high once the slice has initialized
``s_rsp_slot_valid``    in     2        message present in slot *j*
``s_rsp_opcode``        in     2 x 2    message opcode per slot
``s_rsp_htid``          in     2 x 8    home transaction ID being answered
``s_rsp_src``           in     2 x 5    sending core
``s_rsp_crd``           out    1        credit return, one pulse a transfer
======================  =====  =======  ==================================

Data channel ``s_dat`` (crossbar to home)
-----------------------------------------

A message is two 256-bit beats. Header fields are sampled on the first beat
and held on the second. The second beat may follow the first after idle
cycles, and the beats of two messages are not interleaved. The fields per
slice are listed in the following table.

===================  =====  =====  =========================================
Port                 Dir    Width  Description
===================  =====  =====  =========================================
``s_dat_valid``      in     1      beat valid
``s_dat_ready``      out    1      high once the slice has initialized
``s_dat_opcode``     in     1      0: WriteData, 1: SnpRespData
``s_dat_htid``       in     8      home transaction ID being answered
``s_dat_src``        in     5      sending core
``s_dat_addr``       in     48     line address, bits [5:0] zero: the line
                                   written (WriteData) or answered
                                   (SnpRespData)
``s_dat_dirty``      in     1      SnpRespData only: the sender's copy was dirty
``s_dat_beat``       in     1      beat index, 0 then 1
``s_dat_data``       in     256    bytes 0 to 31 of the line on beat 0,
                                   32 to 63 on beat 1
``s_dat_poison``     in     1      beat is poisoned
``s_dat_crd``        out    1      credit return, one pulse a message
===================  =====  =====  =========================================

Snoop channel ``m_snp`` (home to crossbar)
------------------------------------------

One snoop names a vector of target cores. The crossbar delivers a copy to
every core whose bit is set. The fields per slice are listed in the
following table.

=====================  =====  =====  ======================================
Port                   Dir    Width  Description
=====================  =====  =====  ======================================
``m_snp_valid``        out    1      snoop valid
``m_snp_ready``        in     1      crossbar accepts
``m_snp_opcode``       out    3      snoop opcode
``m_snp_addr``         out    48     line address, bits [5:0] zero
``m_snp_targets``      out    32     cores to snoop
``m_snp_htid``         out    8      home transaction ID for the responses
``m_snp_fwd_core``     out    5      Fwd snoops: the core that is to receive
                                     the data (the requester)
``m_snp_fwd_txn``      out    8      Fwd snoops: the requester's transaction ID
=====================  =====  =====  ======================================

Response channel ``m_rsp`` (home to crossbar)
---------------------------------------------

The fields per slice are listed in the following table.

=====================  =====  =====  ======================================
Port                   Dir    Width  Description
=====================  =====  =====  ======================================
``m_rsp_valid``        out    1      message valid
``m_rsp_ready``        in     1      crossbar accepts
``m_rsp_opcode``       out    3      message opcode
``m_rsp_tgt``          out    5      destination core
``m_rsp_txn``          out    8      requester's transaction ID
``m_rsp_htid``         out    8      home ID to quote in CompAck or WriteData
``m_rsp_dirty``        out    1      CompUpgrade: requester takes the line dirty
``m_rsp_class``        out    2      RetryAck and PCrdGrant: request class
=====================  =====  =====  ======================================

Data channel ``m_dat`` (home to crossbar)
-----------------------------------------

CompData is two beats. An atomic result is one beat. CompData and AtomicData
share the channel, and the wait of AtomicData for it is bounded as given in
section `Data channel waits of home operations`_. The fields per slice are
listed in the following table.

=====================  =====  =====  ======================================
Port                   Dir    Width  Description
=====================  =====  =====  ======================================
``m_dat_valid``        out    1      beat valid
``m_dat_ready``        in     1      crossbar accepts
``m_dat_opcode``       out    1      0: CompData, 1: AtomicData
``m_dat_tgt``          out    5      destination core
``m_dat_txn``          out    8      requester's transaction ID
``m_dat_htid``         out    8      home ID to quote in CompAck
``m_dat_state``        out    2      granted state: 1 S, 2 E, 3 M
``m_dat_beat``         out    1      beat index
``m_dat_data``         out    256    line data
``m_dat_poison``       out    1      beat is poisoned
=====================  =====  =====  ======================================

Memory port ``m_axi`` (AXI4 master, one per slice)
--------------------------------------------------

Every access is one line: ``len`` 1, ``size`` 5 (32 bytes), ``burst`` INCR,
address aligned to 64 bytes, all write strobes set. IDs are 7 bits. The
fields per slice are listed in the following table.

=======================  =====  =====  ====================================
Port                     Dir    Width  Description
=======================  =====  =====  ====================================
``m_axi_awvalid``        out    1
``m_axi_awready``        in     1
``m_axi_awid``           out    7      victim entry index, bit 6 set
``m_axi_awaddr``         out    48
``m_axi_awlen``          out    8      always 1
``m_axi_awsize``         out    3      always 5
``m_axi_awburst``        out    2      always INCR
``m_axi_wvalid``         out    1
``m_axi_wready``         in     1
``m_axi_wdata``          out    256
``m_axi_wstrb``          out    32     all ones
``m_axi_wlast``          out    1
``m_axi_wuser``          out    1      beat is poisoned
``m_axi_bvalid``         in     1
``m_axi_bready``         out    1
``m_axi_bid``            in     7
``m_axi_bresp``          in     2
``m_axi_arvalid``        out    1
``m_axi_arready``        in     1
``m_axi_arid``           out    7      line buffer index, bit 6 clear
``m_axi_araddr``         out    48
``m_axi_arlen``          out    8      always 1
``m_axi_arsize``         out    3      always 5
``m_axi_arburst``        out    2      always INCR
``m_axi_rvalid``         in     1
``m_axi_rready``         out    1
``m_axi_rid``            in     7
``m_axi_rdata``          in     256
``m_axi_rresp``          in     2      SLVERR or DECERR on the last attempt
                                       marks the beat poisoned
``m_axi_rlast``          in     1
=======================  =====  =====  ====================================

I/O port ``s_axi`` (AXI4 slave) and register port ``s_apb`` (APB4)
-------------------------------------------------------------------

``s_axi`` is a full AXI4 slave with 8-bit IDs, 48-bit addresses and 256-bit
data (signals ``aw*``: id, addr, len, size, burst, lock, cache, prot;
``w*``: data, strb, last; ``b*``: id, resp; ``ar*`` as ``aw*``; ``r*``: id,
data, resp, last). ``s_apb`` is APB4 with a 16-bit address and 32-bit data
(``psel``, ``penable``, ``pwrite``, ``paddr``, ``pwdata``, ``pstrb``,
``pprot``, ``pready``, ``prdata``, ``pslverr``).

Addresses
=========

The line address ``LA`` is ``PA[47:6]``. The slice that owns a line is
``LA[2:0]`` XOR the fold of ``LA[41:3]``, where the fold is the XOR of the
thirteen 3-bit groups ``LA[3i+5:3i+3]`` for i = 0 to 12.

Within a slice, with ``SB`` = log2(``SF_SETS``), the set is
``LA[3+SB-1:3]`` and the tag is ``LA[41:3+SB]``. The bank is the low two
bits of the set. Because the fold covers only ``LA[41:3]``, a slice
rebuilds ``LA[2:0]`` as its own slice number XOR the fold of the set and
tag, so the full address is known from the slice, set and tag alone.

The widths at each size are given in the following table.

=========  ===  ===  =======  ================
SF_SETS    SB   Tag  Entry    Code per entry
=========  ===  ===  =======  ================
8192       13   26   65 bits  (73,65)
1024       10   29   68 bits  (76,68)
256        8    31   70 bits  (78,70)
=========  ===  ===  =======  ================

Credits, initialization and reset
=================================

Each inbound lane has credits. ``s_req`` has one credit counter per class
(read: ReadShared, ReadUnique, MakeUnique; write-evict: WriteBack, Evict;
atomic), ``s_rsp`` one per transfer and ``s_dat`` one per two-beat message.
The sender must hold a credit of the right kind before it raises ``valid``,
and spends it on the transfer. The home returns a credit with a one-cycle
pulse on the matching ``crd`` bit when it frees the buffer entry.

Initial credits are given in the following table.

=================  =========
Lane               Credits
=================  =========
read class         8
write-evict class  4
atomic class       2
``s_rsp``          4
``s_dat``          4
=================  =========

``rst_n`` resets the whole domain, including the crossbar and the memory
controllers. While ``rst_n`` is low and until the snoop filter has written
every row as invalid, every ``ready`` output is low, every ``valid`` output
is low and no credit is returned. When initialization ends, each slice
pulses every credit line once per cycle until all initial credits have been
returned. A sender may use a credit in the cycle after its pulse. The
initialization time is ``SF_SETS`` / 4 cycles plus a few cycles.
``s_req_ready``, ``s_rsp_ready`` and ``s_dat_ready`` stay high from then on,
so a credited transfer is never stalled. The return of ``s_dat`` credits may
be held back for a few cycles while the slice writes the line of a far atomic
or an I/O write into a victim entry (section `Data channel waits of home
operations`_). Outside such a hold, the credit of an ``s_dat`` message is
returned within five cycles of its second beat.

Protocol
========

Snoop-filter states
-------------------

Each snoop-filter entry holds a tag, a state, a 32-bit presence vector P and
a 5-bit forwarder F. The states are given in the following table.

=====  ==============================================================
State  Meaning
=====  ==============================================================
I      no core holds the line
S      cores in P may hold clean copies, memory is current
O      cores in P may hold copies; F is the only one that may be dirty
U      the one core in P holds it as E or M
=====  ==============================================================

P is a superset of the true holders because cores may drop clean lines
silently. In state O, F is the former U holder. It forwards on a shared read
whether its copy is clean or dirty.

Transactions
------------

R is the requester and F the forwarder. "P - R" is P without R. The
outcome of each request is given by the state found at lookup, as set out
in the following table. "Memory" means the home reads the line and sends
CompData itself. "Forwarded or memory" means the snooped core sends
CompData straight to R through the crossbar, and the home reads memory only
if every snoop response says that nothing was forwarded.

=============  ==========================  ===============================  ====================================  ==================
Request        State at lookup             Snoops                           Reply to R                            State written
=============  ==========================  ===============================  ====================================  ==================
ReadShared     I, or P - R empty           none                             CompData E from memory                U {R}
ReadShared     S, P - R not empty          SnpSharedFwd to lowest of P - R  CompData S, forwarded or memory       S, P + R
ReadShared     U {A}, A not R              SnpSharedFwd to A                CompData S, forwarded or memory       O {A, R}, F = A
ReadShared     O, F not R                  SnpSharedFwd to F                CompData S, forwarded or memory       O, P + R
ReadShared     O, F = R                    none                             CompData S from memory                O, P + R
ReadUnique     I, or P - R empty           none                             Grant, then CompData E from memory    U {R}
ReadUnique     one core in P - R           SnpUniqueFwd to that core        CompData, forwarded or memory         U {R}
ReadUnique     two or more in P - R        SnpInvalidate to P - R - X,      CompData, forwarded or memory         U {R}
                                           then SnpUniqueFwd to X
MakeUnique     R in P                      SnpInvalidate to P - R, if any   CompUpgrade after all responses,      U {R}
                                                                            dirty if the state was O
MakeUnique     R not in P                  as ReadUnique                    as ReadUnique                         U {R}
WriteBack      U or O, R in P              none                             WriteDataGo, then Comp once the       U: I. O: S, P - R,
                                                                            data has arrived                      I if empty
WriteBack      otherwise (stale)           none                             Comp, no data taken                   unchanged
Evict          R in P                      none                             Comp                                  P - R, I if empty,
                                                                                                                  O becomes S if R = F
Evict          R not in P                  none                             Comp                                  unchanged
Atomic         any                         see Far atomics                  AtomicData                            see Far atomics
=============  ==========================  ===============================  ====================================  ==================

Where two rows match, the first applies. This happens only for a ReadShared
that finds O with P = {R}, which is served by the first row.

X, the forwarder of a ReadUnique, is F in state O, the one holder in state
U, and the lowest-numbered core of P - R in state S, or in state O when
F = R. In the row with two or more other holders, every SnpInvalidate
response must reach the home before the SnpUniqueFwd is sent, so R never
holds the line while another core still does.

CompData from memory carries state E for ReadShared on I or with P - R
empty and for every unique request, and S otherwise. A forwarding core sends
CompData S on SnpSharedFwd. On SnpUniqueFwd it sends M if its copy was dirty
and E otherwise, and then invalidates its copy.

Only the rows marked "Grant" produce a permission-only grant. A Grant is
always followed by exactly one CompData for the same transaction. The home
sends that CompData only after the Grant has been accepted on ``m_rsp``, and
requester obligation 11 keeps the two in order up to the core.

Completions and acknowledgements
--------------------------------

Every accepted request receives exactly one completion: Comp, CompUpgrade,
CompData, AtomicData, or Grant followed by CompData. WriteDataGo is not a
completion. The requester sends CompAck, quoting the ``htid`` of the
completion, after CompData (including CompData that follows a Grant and
CompData forwarded by another core) and after CompUpgrade. Comp and
AtomicData need no CompAck. A transaction ends once its completion has
gone out, every snoop response has arrived and the CompAck, if one is
needed, has arrived. A later request to the same line is looked up only
after that, and no message of another transaction names the ``htid``
that its CompAck quotes before then. The htid of a Grant names a tracker,
while the CompData that follows it names the line buffer holding the data,
so the tracker of a Grant may serve another transaction once the Grant has
been accepted.

Snoops
------

The snoop opcodes are given in the following table. A snooped core answers
each snoop with exactly one message, on ``s_rsp`` (SnpResp or SnpRespFwded)
or on ``s_dat`` (SnpRespData), quoting the snoop's ``htid``.

===================  ====  =================================================
Snoop                Code  Action at the snooped core
===================  ====  =================================================
SnpSharedFwd         0     if it holds the line, send CompData S to the fwd
                           core and answer SnpRespFwded; keep the line (M
                           becomes O, E becomes S); otherwise answer SnpResp
SnpUniqueFwd         1     if it holds the line, send CompData (M if dirty,
                           else E) to the fwd core, invalidate, answer
                           SnpRespFwded; otherwise answer SnpResp
SnpInvalidate        2     invalidate, answer SnpResp
SnpUnique            3     invalidate; answer SnpRespData with the line if it
                           held one (clean or dirty), else SnpResp
SnpCopy              4     keep its state; answer SnpRespData with the line if
                           it holds one, else SnpResp
SnpRecall            5     invalidate; answer SnpRespData if the copy was
                           dirty, else SnpResp
SnpInvalidateSet     6     invalidate every line of the named slice and set;
                           answer one SnpRespData per dirty line, then SnpResp
===================  ====  =================================================

A core that has a WriteBack of the line waiting for Comp answers from its
writeback buffer as if it still held the line dirty, without cancelling the
WriteBack. After it has answered a snoop that invalidates, it no longer
holds the line and answers later snoops of it with SnpResp, although its
WriteBack still waits for Comp.

Requester obligations
---------------------

The home relies on the following rules, which the cores and crossbar obey.

1. The crossbar and cores accept every snoop, completion and data beat.
2. A core answers every snoop. It may hold a snoop response to a line only
   while it has stores, to any line, that hold permission and have not yet
   been written. It may hold it until all such stores have been written.
3. A core sends no new request for a line while its WriteBack or Evict of
   that line waits for Comp.
4. A core sends MakeUnique only while it holds a valid copy, and keeps that
   copy until the completion unless a snoop invalidates it. A core without a
   copy sends ReadUnique.
5. A core sends WriteBack only for a dirty copy (M or O) and Evict only for a
   clean one. It may drop a clean copy without a message.
6. A core that sent MakeUnique accepts either CompUpgrade or CompData as its
   completion, and a core whose exclusive request got Grant keeps its stores
   to the line until the CompData arrives.
7. A core sends again each request that received RetryAck. For each
   PCrdGrant it sends one request of the named class with ``s_req_resv``
   set, ahead of its other requests of that class that have not been sent.
   A reserved tracker stays idle until that request arrives, so a core that
   keeps sending new requests first holds trackers that no one can use.
8. A core keeps the poison mark of each beat it received poisoned, also
   after storing into the beat, and sends it with the beat in WriteData,
   SnpRespData and forwarded CompData.
9. A core sends its SnpResp to SnpInvalidateSet after its SnpRespData
   messages, and the crossbar delivers them to the home in that order.
10. A core answers SnpInvalidateSet from its writeback buffer only for a
    WriteBack that has not yet received WriteDataGo. Once WriteDataGo has
    arrived, the home has taken the data.
11. The crossbar delivers a Grant to its core before the CompData of the same
    transaction.
12. A core gives each request a ``txn`` value that none of its requests still
    waiting for a completion uses. It sends each CompAck without waiting for a
    later request, and may send its next request for the line before that
    CompAck.

Ordering and races
------------------

Two requests to one line are served in the order the slice accepted them,
and a request is accepted when it takes a tracker. Requests of different
classes that wait in their input buffers at the same time may therefore be
accepted in either order. The later one is looked up only after the earlier
one has ended
(section `Completions and acknowledgements`_). Each input buffer is served
in arrival order, so two requests of one class to one line that are not
retried are accepted in the order they arrived on ``s_req``. Requests to
different lines are unordered. The outcome of each race
follows from the transaction table, as follows.

* WriteBack crossing a snoop. The core answers from its writeback buffer. If
  the snoop left the core in P (SnpSharedFwd), the WriteBack then finds
  R in P and its data is written. If the snoop removed it, the WriteBack is
  stale and gets Comp with no data taken.
* Evict crossing a snoop. The core answers SnpResp, the home reads memory,
  and the Evict then removes the core from P if it is still there.
* MakeUnique after an invalidation. The requester is no longer in P, so the
  request is served as ReadUnique and completes with CompData.
* A request to a line under a permission-only grant waits until the
  requester's CompAck.

The races with recall, with far atomics and I/O accesses, and with set
recovery are given in sections `Recall races`_, `Races of atomics and I/O
accesses`_ and `Recovery races`_.

Reset
-----

Every control register in the block is set to its reset value by ``rst_n``.
A transfer in flight on any port when ``rst_n`` falls is lost, which is safe
only because the crossbar and the memory controllers are reset with the
home. The first access after reset is the first credited transfer after the
initial credits.

There is one clock domain, so a reset always covers the whole block together
with the crossbar, the cores and the memory controllers. ``rst_n`` must be
low for at least one rising edge of ``clk``. A reset has the following
effects.

* Trackers, victim entries, queues, reservations, retry counts, credit
  counters, failed-line table entries, poison flags, error records, counters
  and interrupts return to their reset values.
* RAM contents are not reset. The snoop filter is rewritten by
  initialization, and no data buffer row is read before it has been written.
* Transfers in flight are lost, memory writes included. Memory keeps what it
  held.
* The cores hold no line after reset, which matches the all-invalid snoop
  filter.

No port accepts a transfer while the logic behind it is in reset or
initializing. When each port first accepts a transfer is given in the
following table.

================  ================================================================
Port              First access after reset
================  ================================================================
``s_req``         the cycle after the first credit pulse of the class, which
                  follows the end of initialization
``s_rsp``         the cycle after the first credit pulse of the lane
``s_dat``         the cycle after the first credit pulse of the lane
``s_axi``         the first cycle with ``awready`` or ``arready`` high, which is
                  after all slices have initialized
``s_apb``         the first cycle with ``rst_n`` high for a global register, and
                  the end of initialization of the slice for a slice window
================  ================================================================

The outputs ``m_snp``, ``m_rsp``, ``m_dat`` and ``m_axi`` stay idle until
initialization ends, and then carry only answers to transfers that have
been accepted.

Message encodings
=================

Request opcodes
---------------

The request opcodes are given in the following table. The class of a request
selects its credit counter, its bit of ``s_req_crd`` (bit *c* for class *c*)
and the value of ``m_rsp_class`` in RetryAck and PCrdGrant.

============  =====  ==================  ========================================
Request       Code   Class               Carried on
============  =====  ==================  ========================================
ReadShared    0      read (0)            ``s_req``
ReadUnique    1      read (0)            ``s_req``
MakeUnique    2      read (0)            ``s_req``
WriteBack     3      write-evict (1)     ``s_req``
Evict         4      write-evict (1)     ``s_req``
Atomic        5      atomic (2)          ``s_req``
I/O read      8      I/O (3)             bridge to slice only
I/O write     9      I/O (3)             bridge to slice only
============  =====  ==================  ========================================

Codes 8 and 9 are used only between the bridge and the slices. On ``s_req``
they and the codes not listed are unknown opcodes, and the sender spends a
read-class credit on them. The home ignores ``s_req_addr[5:0]`` for all
requests but Atomic.

Atomic operations
-----------------

The values of ``s_req_atop`` are given in the following table. Code 7 is
unknown.

======  ======  ==================================================
Code    Name    New value written to the operand
======  ======  ==================================================
0       SWAP    operand
1       ADD     old value plus operand, wrapping at the operand
                size
2       SMIN    the smaller of old value and operand, signed
3       SMAX    the larger of old value and operand, signed
4       UMIN    the smaller of old value and operand, unsigned
5       UMAX    the larger of old value and operand, unsigned
6       CAS     operand if the old value equals ``s_req_compare``,
                else the old value
======  ======  ==================================================

The operand is 4 bytes (``s_req_atsize`` 0) or 8 bytes (1) at byte offset
``s_req_addr[5:0]`` of the line, little-endian. The offset must be a multiple
of the size. A 32-bit operation uses bits 31:0 of ``s_req_operand`` and
``s_req_compare``.

Inbound message opcodes
-----------------------

The opcodes of ``s_rsp`` and ``s_dat`` are given in the following table.

==========  =====  ==============  ==============================================
Channel     Code   Message         Meaning
==========  =====  ==============  ==============================================
``s_rsp``   0      CompAck         requester acknowledges CompData or CompUpgrade
``s_rsp``   1      SnpResp         snoop answered, nothing forwarded, no data
``s_rsp``   2      SnpRespFwded    snoop answered, CompData forwarded to the fwd
                                   core
``s_rsp``   3      none            protocol error
``s_dat``   0      WriteData       WriteBack data, quoting the htid of
                                   WriteDataGo
``s_dat``   1      SnpRespData     snoop answered with the line
==========  =====  ==============  ==============================================

Each message is applied to the tracker or victim entry named by its htid. A
WriteData or a SnpRespData for a victim entry whose ``s_dat_addr`` is not the
entry's line is a protocol error and is dropped. SnpRespData to
SnpInvalidateSet names the dirty line it carries in ``s_dat_addr``.

Outbound message fields
-----------------------

The ``m_rsp`` messages and the fields that carry meaning in each are given in
the following table. Fields not listed for a message carry no meaning.

============  =====  ==========================  ======================================
Message       Code   Fields                      Notes
============  =====  ==========================  ======================================
Grant         0      tgt, txn, htid              htid names the tracker
CompUpgrade   1      tgt, txn, htid, dirty       CompAck quotes htid
Comp          2      tgt, txn                    no CompAck
WriteDataGo   3      tgt, txn, htid              htid names the victim entry for
                                                 WriteData
RetryAck      4      tgt, txn, class             txn of the request that was not
                                                 accepted
PCrdGrant     5      tgt, class                  one reserved tracker of that class
============  =====  ==========================  ======================================

CompData is two beats with ``m_dat_state`` 1 (S), 2 (E) or 3 (M), and CompAck
quotes its htid. AtomicData is one beat with ``m_dat_beat`` 0 and
``m_dat_state`` 0. Bits 63:0 of its data hold the old value, zero-extended for
a 32-bit operation, and the other bits are zero.

An htid names a tracker when bits 7:6 are 0, a victim entry when they are 1
and a line buffer when they are 2. Bits 5:0 are the index, and the value 3
in bits 7:6 is never sent. CompData of a line read from memory names the line
buffer that holds it, and CompData of any other source names the tracker. Snoops sent for a request carry its tracker.
SnpRecall and SnpInvalidateSet carry a victim entry. The victim entry named by
a WriteDataGo serves only the WriteData. Once the entry has written its line
to memory it may be named by the WriteDataGo of another WriteBack, which can
happen before the first WriteBack's Comp has reached its core.

Filter tightness and the early grant
====================================

A WriteBack or Evict removes its sender from P, and one that leaves P empty
writes the entry as I, which frees the way. The early grant depends on this. A
Grant goes out in the lookup pass only when P holds no core other than the
requester. A core left in P after it has given up the line would turn the next
exclusive request into a snoop round trip followed by a memory read, with no
Grant. An entry left valid with an empty P would keep its way, so a later miss
in the set could have to choose a victim, or wait for a victim entry, before
it is granted. Far atomics and I/O writes rely on the same rule, because they
treat any entry other than I as held and snoop P, and a full-line I/O write
skips the memory read only for a line in I.

Victim entries and memory order
===============================

All memory writes of a slice leave through its 64 victim entries. An entry is
taken by one of the following.

* A WriteBack, when WriteDataGo is sent. The WriteData beats go straight into
  the entry named by the htid, and Comp is sent once both have arrived.
* A recall (section `Replacement and recall`_).
* An atomic result or an I/O write, copied from the line buffer.
* Set recovery (section `Set recovery`_).

An entry sends AW and W only after all older entries of the same line have
freed, with AWID equal to the entry index and bit 6 set. It frees on an OKAY
BRESP (section `Memory errors`_ covers the others). A memory read of a line is
not issued while a victim entry holds a write of that line, from the time the
entry is taken until it frees, whether or not the AW has gone out. AXI orders
neither a read after a write nor two writes with different IDs, and a write
still queued in an entry has not reached memory.

Four entries are kept for recall and set recovery. WriteDataGo, an atomic
result and an I/O write take an entry only while more than four are free, so
posted writes cannot stop replacement. A WriteBack whose lookup is done waits
for an entry before WriteDataGo is sent.

Retry and reservation
=====================

Tracker classes
---------------

The 64 trackers of a slice form one pool. Each class except read keeps a
minimum number of trackers, as given in the following table.

==============  ========  ==================================
Class           Minimum   Requests come from
==============  ========  ==================================
read            0         ``s_req``
write-evict     4         ``s_req``
atomic          1         ``s_req``
I/O             2         the I/O bridge
==============  ========  ==================================

A line read from memory is held by one of the slice's line buffers, as many
as ``TRACKERS`` (64), and at most ``MEM_READS`` (48) reads are outstanding on
``m_axi`` at any time. The tracker of a
request that reads memory frees once the read has been issued, its Grant, if
any, has been accepted and every snoop response has arrived. The line buffer
then sends the CompData. The transaction still ends only as section
`Completions and acknowledgements`_ states, so a later request to the line
waits for the CompAck as before, while the freed tracker can take a new
request at once.

A request of class *c* may take a free tracker only if the free trackers left
afterwards still cover, for each other class, its minimum less the trackers it
already holds, where that is above zero. A reserved tracker counts as held by
the class of its reservation.

Retry
-----

A request from ``s_req`` that cannot take a tracker waits at the head of its
class buffer for up to 16 cycles. If no tracker it may take has freed by
then, it is answered with RetryAck, carrying its txn and class, and its input
buffer entry is freed and credited as usual. A request answered with RetryAck
is not accepted. It receives no completion and must be sent again (requester
obligation 7). The wait is short because trackers of hits free every few
cycles, while a retry costs two ``m_rsp`` messages and a resend. It delays
the requests behind it in the same class by at most 16 cycles, and never the
requests of another class.

While retried requesters of class *c* wait, a request of class *c* that does
not use a reservation may take a tracker only while the free trackers that
no reservation holds outnumber all retried requests still waiting for a
PCrdGrant. A new request therefore never takes a tracker that a waiting
requester needs, so it cannot overtake an older requester.

Age order and reservation
-------------------------

Each class keeps a queue of the cores that wait for a tracker, in which a core
appears at most once, and a count per core of its retried requests (up to 256,
one per transaction ID). A RetryAck adds the core at the tail if it is not
already queued and increments its count.

Whenever a free tracker that is not reserved may serve a class whose queue is
not empty, the tracker is reserved for the core at the head of that queue, the
core's count is decremented and PCrdGrant is sent to it with the class. A core
whose count is still above zero goes back to the tail. When the tracker could
serve more than one waiting class, the classes take turns in round-robin
order.

The core then sends one request of that class with ``s_req_resv`` set. It
takes the reserved tracker, passes the hazard check like any request, and is
not retried again for any reason. A request with ``s_req_resv`` set from a
core that holds no reservation of its class is handled as a normal request. A
reservation is kept until it is used.

The I/O class has no retry path. An I/O line operation waits at the head of
the bridge's input buffer for its slice until it can take a tracker, and it
takes its turn in the round-robin between classes as if it were a queue of one
core.

Full sets
---------

An allocating miss (ReadShared, ReadUnique or MakeUnique on a line that is not
in the filter) needs a way. It takes an invalid way that no live tracker
holds, or else a victim (section `Replacement and recall`_). When live
trackers hold all 12 ways of the set, the pass writes nothing, and the outcome
depends on the request.

* A request without a reservation is retried. Its tracker is freed, RetryAck
  is sent, and the core joins the age order as above.
* A request with a reservation keeps its tracker and is looked up again when a
  tracker that holds a way of the set frees.

While a reservation holder waits for a way of a set, other allocating misses
to that set without a reservation are retried, even if they find one, so that
the next freed way goes to the holder. Several holders waiting on one set are
looked up again in the round-robin order of replays, and each freed way goes
to the first of them to reach the lookup.

Progress
--------

No requester waits without bound, for the following reasons.

1. Each live tracker frees in bounded time. A tracker that has been looked up
   waits only for snoop responses and CompAck, which requester obligations 1
   and 2 bound, for memory, and for victim entries, which free on BRESP. A
   tracker that has not been looked up waits for the trackers ahead of it on
   its line, for a recalling victim entry, for a set in recovery or for a way
   of a full set, and each of these waits ends once trackers that have been
   looked up free. The waits therefore form no cycle. A tracker whose wait
   begins in or after the cycle of the event it waits for must go on at once,
   and a request allocated in the cycle its predecessor on the line frees must
   not be chained behind it, so no wakeup is lost.
2. A waiting core has at most 31 cores ahead of it in its class queue, and
   each of them is served once before the core reaches the head. Classes with
   waiting requesters share freed trackers in round-robin order, and a class
   below its minimum has trackers kept for it.
3. A request that uses a reservation is not retried. On a full set it waits,
   and because other misses to the set are retried, the ways that free in the
   set go to the waiting holders in turn.
4. The I/O class gets no RetryAck. Whenever it holds fewer than two trackers
   its minimum keeps a free one for it, and the two it may hold free in
   bounded time by reason 1.

Replacement and recall
======================

Victim choice
-------------

An allocating miss in a set with no invalid way that is free chooses a victim
among the valid ways that no live tracker holds. An S entry is chosen before
an O or U entry, and the choice within the preferred group is pseudo-random,
so a test must accept any way of that group. The new line takes the victim's
way in the same pass and is then served as if the way had been invalid, Grant
included. A way whose tracker still waits for data after a Grant is held by
that tracker and cannot be chosen.

Recall
------

The victim's line address, state and presence move to a free victim entry,
which sends SnpRecall to the cores in P with the entry's htid. Each target
answers once. A SnpRespData marked dirty is written into the entry and then to
memory, and a SnpRespData not marked dirty is discarded. The entry is in the
hazard check until all responses have arrived, and in the write hold of
section `Victim entries and memory order`_ until its BRESP if it writes. If no
victim entry is free, the pass writes nothing and the tracker is looked up
again when an entry frees.

A lookup whose line matches a victim entry that is still recalling writes
nothing. Its tracker waits for that entry and is then looked up again.

Recall races
------------

The outcome of each race with a recall is given in the following table.

============================  ====================================================
Race                          Outcome
============================  ====================================================
Request to a line in recall   It waits in the hazard chain behind the victim entry
                              until all recall responses have arrived. Its lookup
                              then misses, and a memory read it needs is held
                              until the recall write, if any, has its BRESP, so it
                              returns the recalled data.
Replay of a recalled line     The lookup matches the recalling entry, writes
                              nothing and waits for it. It then misses as above,
                              so no Grant goes out while the old holder still has
                              the line.
WriteBack crossing SnpRecall  The core answers from its writeback buffer with
                              SnpRespData marked dirty, and the recall writes that
                              data to memory. The WriteBack then finds the line
                              absent, is stale and gets Comp with no data taken.
Evict crossing SnpRecall      The core answers SnpResp. The Evict finds the line
                              absent and gets Comp.
Victim with a pending Grant   Cannot occur, because the granted tracker holds the
                              way until its data has been delivered and
                              acknowledged.
============================  ====================================================

Far atomics
===========

A far atomic is executed at the home on the line buffer that its tracker reads
into, and the line buffer stays with the tracker until the tracker frees. It
does not allocate a way and always leaves the entry in I. The operations are
given in section `Atomic operations`_, and each returns the old value in
AtomicData without CompAck.

The source of the old line depends on the entry found at lookup.

* Entry I or absent. Memory is read.
* Entry S, O or U. SnpUnique goes to all cores in P, the requester included if
  it is in P. Each holder invalidates its copy and returns it, clean or dirty.
  The first SnpRespData supplies the line and later copies are discarded. If
  no response carries data, memory is read. A held entry does not prove that a
  holder still has the line, because a clean copy may have been dropped
  without a message. The pass writes the entry as I.

The operation is then applied, AtomicData is sent and the new line is copied
into a victim entry and written to memory. The line is written even when its
value is unchanged (a CAS that fails), because the snooped copy may have been
the only current one. The tracker frees once AtomicData has been sent, all
snoop responses have arrived and the line is in the victim entry.

If the beat that holds the operand is poisoned, the operation is not applied,
AtomicData is poisoned, and the line is written back with its poison marks, so
it stays poisoned. A poisoned beat that does not hold the operand is written
back poisoned and does not poison the result.

The waits of the new line for its victim entry and of AtomicData for
``m_dat`` are bounded as given in section `Data channel waits of home
operations`_. The order of an atomic and a partial I/O write that meet on a
held line, and the results of each order, are given in section `Races of
atomics and I/O accesses`_.

I/O-coherent bridge
===================

The bridge splits each burst on ``s_axi`` into line operations with byte
strobes and sends each to the slice that owns the line, on the I/O class,
which has its own input buffer in each slice. A line operation is a tracker
transaction like any other, looked up in the order the slice accepted it. It
does not allocate a way.

Bursts
------

INCR and WRAP bursts of any length and size that AXI4 allows are accepted. A
FIXED burst accesses nothing and is answered with SLVERR (on each read beat,
or in BRESP). AxCACHE and AxPROT are ignored. An exclusive access (AxLOCK set)
is served as a normal access and answered OKAY, never EXOKAY. A line whose
write strobes are all clear is not sent to its slice.

A burst that AXI4 does not allow on this port (the reserved burst type,
AxSIZE above 5, or a WRAP length other than 2, 4, 8 or 16) is answered like a
FIXED burst. Write strobes outside the byte lanes of a beat are ignored, and W
beats are accepted only after the AW of their burst.

Reads
-----

An I/O read of a line in U sends SnpCopy to its holder, and of a line in O
sends SnpCopy to F. The holder keeps its state and returns the line, clean or
dirty. If it returns no data, or the line is in S or I, memory is read. The
entry is not changed.

RRESP is SLVERR on each beat whose 32-byte half line is poisoned and OKAY
otherwise. Read data of one ARID is returned in order, and beats of different
bursts are not interleaved.

Writes
------

An I/O write is served as given in the following table. A write is full when
all 64 strobes of the line are set and partial otherwise.

==========  ============  ==========================  ==================================
Write       Entry         Snoop                       Data merged into
==========  ============  ==========================  ==================================
full        I or absent   none                        nothing, no memory read
full        S, O or U     SnpInvalidate to P          nothing, no data returned
partial     I or absent   none                        the line read from memory
partial     S, O or U     SnpUnique to P              the first SnpRespData, or the line
                                                      read from memory if no response
                                                      has data
==========  ============  ==========================  ==================================

The pass writes the entry, if there is one, as I. Bytes with a strobe set take
the write data. A poisoned beat stays poisoned unless the write sets all 32
strobes of that beat. The result is copied into a victim entry and written to
memory, and the line operation completes when its tracker frees, once the line
is in the victim entry and all snoop responses have arrived.

Ordering
--------

Writes with the same AWID are made visible in order. A line operation of a
later write is sent to its slice only after all line operations of the earlier
write with that AWID have completed. BRESP is OKAY and is returned once all
line operations of the burst have completed. A completed write is seen by all
later accesses, because of the read hold of section `Victim entries and memory
order`_. Writes with different AWIDs, and reads and writes, are not ordered
with each other. Line operations of one ARID may be served in any order, and
their data is returned in order.

In this release the line operations of a write are sent only after the BRESP
of the earlier write with its AWID has been accepted, and read bursts are
returned in the order their AR was accepted, whatever their ARID. Every R beat
carries the whole 32-byte half line that holds its address, on all byte lanes.

Races of atomics and I/O accesses
=================================

The outcome of each race is given in the following table. All follow from
serving the requests to one line in order of acceptance.

==============================  ====================================================
Race                            Outcome
==============================  ====================================================
Late snoop response             An atomic or DMA write arrives while a snoop
                                response for an earlier transaction on the same line
                                is still outstanding, for example a SnpRespFwded
                                that a core holds under requester obligation 2 after
                                the data has been forwarded. The new request waits
                                in the hazard chain until the earlier tracker frees,
                                which needs that response, and is then looked up
                                against the state the earlier transaction wrote.
Queued victim write             An I/O read, a partial I/O write or an atomic needs
                                memory for a line whose write is still in a victim
                                entry. Its memory read is held until that write has
                                its BRESP, so it returns the written data. A
                                full-line I/O write is queued behind the older write
                                of the line in the same way.
Atomic and partial I/O write    A far atomic and a partial I/O write to a line that
on one held line                a core holds are served one after the other, in the
                                order the slice accepts them. The first sends
                                SnpUnique to P, writes the entry as I and holds the
                                line until every snoop response has arrived, however
                                long the core delays its SnpRespData. The second
                                then finds the line in I, sends no snoop and reads
                                memory once the first one's write has its BRESP, so
                                exactly one SnpUnique goes out for the pair. The
                                order is fixed when one of them reaches the slice
                                after the other's SnpUnique has been sent: the one
                                whose accepted ``s_req`` handshake (the atomic) or
                                whose AW handshake on ``s_axi`` (the I/O write)
                                comes later is served second. When both have
                                arrived before the SnpUnique, either order may
                                occur, and the results of both are allowed.
==============================  ====================================================

The results of the two orders are given in the following table, for a
holder's line *H* (taken from the first SnpRespData, or from memory if no
response carries data), the atomic's operation *op* on its word and the
write's bytes *W* under its strobes.

==================  ========================================  ========================================
Order               Old value returned in AtomicData          Line written to memory last
==================  ========================================  ========================================
atomic first        the operand's word of *H*                 *op* applied to *H*, then *W* merged
                                                              over it
I/O write first     the operand's word of *H* with *W*        *W* merged over *H*, then *op* applied
                    merged over it                            to it
==================  ========================================  ========================================

The two orders give the same old value when *W* sets no strobe in the
operand's word, and the same memory image when in addition *W* sets no strobe
in the word that *op* writes. Poison marks follow the same rules in either
order: the write clears the mark of a beat whose 32 strobes it sets, and a
poisoned operand beat leaves the word unchanged and poisons AtomicData.

Data channel waits of home operations
=====================================

A slice executes its far atomics and I/O line operations one at a time. Each
one that writes memory (an atomic, a partial or a full I/O write) first copies
its two new beats into its victim entry, through the write port that also
takes WriteData and recall data from ``s_dat``. An atomic then sends its
AtomicData on ``m_dat``, which it shares with CompData. Both waits are bounded
as follows.

* Victim entry write. Beats taken from ``s_dat`` have the port first. Once
  the write of an operation has waited 4 cycles, the slice returns no
  ``s_dat`` credit until the write is done. The crossbar then holds at most
  four credited messages, so the write waits at most 15 cycles in all, and
  the hold lasts at most 13 cycles. The credits held back are returned after
  it, one a cycle, and at least ten cycles of normal credit return pass
  before the next hold. ``s_dat_ready`` stays high throughout, so no credited
  beat is stalled.
* AtomicData. No CompData is started once AtomicData is ready, and AtomicData
  is sent after the CompData beats already started, which are at most five.
  It therefore waits at most 8 cycles in which ``m_dat_ready`` is high. It
  also waits while the previous transaction of its tracker still expects a
  CompAck, because both quote the same htid (section `Completions and
  acknowledgements`_).

A credit hold waits only for the ``s_dat`` messages that the crossbar already
holds credits for. It never waits on the request channel, on tracker
allocation, on a snoop response or on memory, so no cycle of waits can
include it. A SnpRespData, including one to a recall or to set recovery, can
be delayed by it only while the sender lacks an ``s_dat`` credit, for at most
the 13 cycles of the hold and the return of the credits held back.

At the ports these give the bounds in the following table. Each holds for an
operation on a line that no core holds (snoop-filter entry I or absent), so
that it reads memory and sends no snoop, while no other far atomic or I/O line
operation is in progress in its slice and at least five of the slice's
victim entries are free (section `Victim entries and memory order`_). Each
holds whatever CompData traffic ``m_dat`` carries and whatever WriteData,
SnpRespData and recall traffic ``s_dat`` carries.

=====================  ========  ==============================  ======================================
Operation              Bound     From                            To
=====================  ========  ==============================  ======================================
Far atomic             48        handshake of the last R beat    AtomicData handshake on ``m_dat``, with
                       cycles    of its memory read              ``m_dat_ready`` held high and no
                                                                 completion whose htid names a tracker
                                                                 waiting for its CompAck
Partial I/O write of   48        handshake of the last R beat    BRESP handshake on ``s_axi``, with
one line               cycles    of the line's memory read       ``bready`` held high and no other
                                                                 ``s_axi`` access in flight
=====================  ========  ==============================  ======================================

Errors and poison
=================

Each error is handled where it is found, counted and recorded in its class in
the slice that found it (section `Registers`_), and turned into poison
wherever data is lost. The error classes are given in the following table.

======  ===============  ============================================================
Class   Name             Errors counted
======  ===============  ============================================================
0       SF_CORR          snoop-filter entry corrected, one count per entry
1       SF_UNCORR        snoop-filter entry uncorrectable, one count per entry
2       DB_CORR          line buffer or victim data row corrected, one count per row
                         read
3       DB_UNCORR        line buffer or victim data row with an uncorrectable word
4       MEM_RECOVERED    memory read or write error cleared by a retry
5       MEM_RD_FAIL      memory read delivered poisoned after its retries, or DECERR
6       MEM_WR_FAIL      memory write failed after its retries, line entered in the
                         failed-line table
7       FLT_FULL         memory write failed with the failed-line table full
8       PROTO            protocol error
9       TIMEOUT          tracker or line buffer timeout
======  ===============  ============================================================

An uncorrectable snoop-filter entry is counted once, by the pass or scrub read
that finds it first. A pass or scrub read that finds it again before its set
is released does not count it, whether the pass was already under way when
the set was marked or belongs to a request that the recovery parks. A slice
marks at most two sets at a time (section `Set recovery`_). A read that finds
a third set counts nothing, because the set is not marked and will be found
again, and the entry is counted by the later read that marks the set. A
corrected entry in a row that also holds an uncorrectable entry is counted
once in the same way, by the read that counts the uncorrectable entry,
because the row is not written back before its recovery.

Error responses
---------------

The response to each error is given in the following table.

==========================  ==============================================  ===============
Error                       Response                                        Class
==========================  ==============================================  ===============
Snoop filter, single bit    Corrected in the pass, which writes the         SF_CORR
                            corrected row. A scrubber read writes the row
                            back.
Snoop filter, double bit    The pass writes nothing and set recovery        SF_UNCORR
                            starts.
Data buffer, single bit     Corrected on read.                              DB_CORR
Data buffer, double bit     The beat is poisoned.                           DB_UNCORR
Read RRESP SLVERR           Retried up to ``MEM_RETRY`` times, then the     MEM_RECOVERED
                            beat is poisoned.                               or MEM_RD_FAIL
Read RRESP DECERR           Poisoned without retry.                         MEM_RD_FAIL
Write BRESP error           Retried up to ``MEM_RETRY`` times, then the     MEM_RECOVERED
                            line enters the failed-line table and the       or MEM_WR_FAIL
                            victim entry frees.
Failed-line table full      The slice poison flag is set and the victim     FLT_FULL
                            entry frees.
Poison from a core          Carried with the beat.                          none
Tracker timeout             Recorded, no abort.                             TIMEOUT
Protocol error              Dropped, or answered with one Comp.             PROTO
==========================  ==============================================  ===============

Each of the four check fields of a data buffer row covers its 64-bit word and
the row's poison bit, so an upset of the stored poison bit is corrected like
any other single-bit error.

Memory errors
-------------

A line read is retried when either beat returns SLVERR and neither returns
DECERR, until ``MEM_RETRY`` retries have been made. A retry is a new AR with
the same ARID, sent after the last beat of the failed attempt. Each beat of
the last attempt that returned SLVERR or DECERR is delivered poisoned, so the
``m_axi_rresp`` entry of section `Ports`_ applies to the last attempt. A Grant
that has already gone out stands, and its CompData carries the poison.

A write whose BRESP is SLVERR or DECERR is sent again from its victim entry,
with the same data, up to ``MEM_RETRY`` times. The entry keeps its line in the
write hold while it retries. If the write still fails, its line enters the
failed-line table of the slice, which holds 8 lines, and the entry frees. A
read of a line in the table delivers both beats poisoned, and a later write of
the line that gets OKAY removes it from the table.

If the table is full, the slice sets its sticky poison flag instead and the
entry frees. Each memory read of that slice whose data arrives after the flag
is set is then delivered with both beats poisoned, and only reset clears the
flag. A failed write therefore does not keep its victim entry, and no request
waits on a memory that keeps failing.

The record of a memory error gives in SYNDROME bits 7:4 the attempts made,
saturating at 15, and in bits 1:0 the response of the last attempt: for a
read the worse of its two beats (DECERR over SLVERR over OKAY), for a write
its BRESP. A read or write that succeeds after a retry is recorded as
MEM_RECOVERED with response OKAY. A new MEM_RETRY value may or may not apply
to a read or write whose attempts are under way.

Poison
------

Poison marks one 32-byte beat. It is set by a memory read error, by an
uncorrectable data buffer word, by the failed-line table or the slice poison
flag, or by a core that sends a poisoned beat, and is stored with the beat in
the line buffer or victim data. It reaches each consumer as given in the
following table.

========================  ========================================================
Consumer                  Mark
========================  ========================================================
Core                      ``m_dat_poison`` on CompData or AtomicData
Memory                    ``m_axi_wuser`` on the written beat
I/O master                RRESP SLVERR on each AXI beat of the half line
Atomic unit               operation not applied, result poisoned (section `Far
                          atomics`_)
========================  ========================================================

Tracker timeout
---------------

Each tracker counts its age from allocation in ticks of 256 cycles. When the
age reaches ``TIMEOUT.LIMIT`` while ``TIMEOUT_EN`` is set, a TIMEOUT error is
recorded and ``irq_timeout`` is raised, once per allocation. The transaction
is not aborted, because a response arriving after an abort would land on the
next transaction of that tracker.

The age is kept in whole ticks of a free-running counter, so a timeout is
recorded between (LIMIT - 1) x 256 + 1 and LIMIT x 256 + 67 cycles after
allocation. The record gives the tracker in HTID and a line address of zero.
SYNDROME gives the flags of the waits in progress (unit table), and a flag of
a wait still to come may also be set.

A line buffer that finishes the transaction of a freed tracker (section
`Tracker classes`_) is timed in the same way from the cycle its tracker
freed, with the same threshold, and is recorded once per transaction. Its
record gives the line buffer in HTID. A line buffer record is made one scan
of 64 cycles later when a tracker record is made in the same cycle.

Protocol errors
---------------

The protocol errors and their handling are given in the following table. A
request answered with Comp changes nothing. The code is the syndrome of the
error record.

======  ==================================================  ==========================
Code    Error                                               Handling
======  ==================================================  ==========================
0       Request whose address hashes to another slice       one Comp
1       Unknown request opcode                              one Comp
2       Atomic with atop 7 or a misaligned offset           one Comp
3       ``s_rsp`` opcode 3                                  dropped
4       Response naming a free tracker, victim entry or     dropped
        line buffer, or an htid with bits 7:6 equal to 3
5       Response or CompAck not expected by its target      dropped
6       Data naming an entry that expects no data           dropped, credit returned
7       Second dirty SnpRespData for one recall             dropped
8       R beat with no read in flight                       dropped
======  ==================================================  ==========================

For data on ``s_dat``, code 4 applies only to a SnpRespData that names a free
tracker. WriteData that names a tracker, and data that names a tracker at or
past ``TRACKERS``, a victim entry expecting none, a line buffer or an htid with
bits 7:6 equal to 3, is code 6. In a code 4 record, HTID and HTID_VALID carry
no meaning.

A memory read is in flight from the handshake of its AR to its beat with
RLAST. An R beat whose RID names no read in flight, either a line buffer with
no outstanding AR or an RID at or past the number of line buffers, is found by
unit 4 (memory read). It is accepted with ``m_axi_rready`` as for any beat, so
memory is not stalled, and then dropped. It writes no line buffer, changes no
retry, poison or attempt state and issues no AR. Its record gives in HTID the
line buffer named by the RID with HTID_VALID set, or HTID_VALID clear when the
RID names no line buffer. Each such beat counts once in the PROTO counter. A
line buffer taken for a new read starts with no retry pending, so a retry
never carries the line of an earlier read.

Error injection
---------------

Injection flips bits of a stored codeword after it has been encoded, so the
read path decodes the upset as it would a real one. The target is the snoop
filter, the line buffer or the victim data of the slices selected in
``INJ_CTRL``. One bit, or two adjacent bits of one codeword, are flipped on
the next write of the target or on each N-th write, at a programmed or a
pseudo-random position. Codeword bit 0 is bit 0 of the entry or word. The data
bits come first, followed in a data buffer word by the poison bit (bit 64) and
then by the check bits. A write of the snoop filter is the write of one row
(one set), and a write of the line buffer or the victim data is the write of
one data row (one 32-byte beat), so a line read from memory makes two writes
of its line buffer. Writes are counted from the write of ``INJ_CTRL`` that
arms the injection, so with REPEAT set the first injection is made on the
N-th write after it. A test that injects into the snoop filter ends with
one full scrub pass, so that all injected entries have been read and counted.

A data buffer word carries an extended Hamming code with 8 check bits. Its 64
data bits and the poison bit (codeword bits 0 to 64) take, in order, the code
positions from 3 upward that are not a power of two. Check bit *c* (codeword bit 65 +
*c*) for *c* = 0 to 6 covers position 2\ :sup:`c`, and check bit 7 (codeword
bit 72) makes the parity of the whole codeword even. A snoop-filter entry
carries the same code, with its entry bits as the data bits, followed by its 8
check bits. The decoder syndrome recorded in SYNDROME holds the parity error in
bit 7 and the Hamming syndrome in bits 6 to 0. A single flipped bit at position *p* therefore gives
``0x80 | p``, with *p* = 0 for the parity bit. For example, a flip of codeword
bit 0 gives 0x83, of bit 2 gives 0x86, of bit 64 gives 0xC8 and of bit 65
gives 0x81.

Set recovery
============

Set recovery starts when a lookup or the scrubber finds an uncorrectable
snoop-filter entry. A slice recovers one set at a time, and a set found
meanwhile is marked and recovered next. A set found while another already
waits is not marked. Its lookup is parked until the next release and then
looked up again, and the scrubber reads the set again at its next read. The
sequence is as follows.

1. The set is marked as recovering. The pass that found the error and each
   later lookup of the set write nothing, and their trackers are parked
   without being freed.
2. The sequencer waits until no transaction that has been looked up has a
   line in the set, whether it is held by its tracker, by the CompAck table or
   by a line buffer, and whether or not it holds a way (a WriteBack waiting for
   its data, an atomic and an I/O write included), and until no victim entry
   of the set is recalling.
3. It takes 12 victim entries. Other users get no victim entry until it has
   them.
4. It sends SnpInvalidateSet to all 32 cores, with the htid of the first of
   these entries and an ``m_snp_addr`` whose set bits are the set, whose tag
   bits are zero and whose bits ``LA[2:0]`` make it hash to the slice.
5. Each core invalidates all lines of that slice and set that it holds,
   answers one SnpRespData for each dirty line and then one SnpResp. The
   sequencer writes each dirty line to memory through one of its entries and
   waits for 32 SnpResp, which arrive after the data (requester obligation 9).
6. It writes the row as all invalid and clears the mark, and the parked
   trackers are looked up again in arrival order. Entries it did not use are
   freed at once, and the others when their writes are done.

Release is timed from detection against the target of section `Performance
targets`_. Neither event is visible at the ports, so the time is taken from
handshakes that bound them. It starts at the ``s_req`` handshake of the first
request to the set after the entry became uncorrectable, or at that moment
itself if a request to the set was then in flight, or at the rise of
``irq_error`` if that comes first. A detection by the scrubber shows only in
``irq_error``, because SF_UNCORR is enabled in ``IRQ_ENABLE`` at reset. The
time ends at the earlier of two events after the last SnpResp answering
SnpInvalidateSet. One is the first handshake that serves a request to the set
accepted before that SnpResp (its AR on ``m_axi``, a snoop of its line, or a
message on ``m_rsp`` or ``m_dat`` to its requester). The other is the end of
a read of SLICE_STATUS, begun after that SnpResp, that returns RECOVERING
clear. The interval so measured contains the recovery, except for the delay
from a scrubber detection to ``irq_error``.

Twelve entries are enough, because the row covers all lines of the
set that a core holds, at most one core holds a line dirty, and a WriteBack
already looked up has delivered its data by step 2, after which requester
obligation 10 keeps its copy out of the answer.

Recovery races
--------------

The outcome of each race with set recovery is given in the following table.

==============================  ====================================================
Race                            Outcome
==============================  ====================================================
Request to a recovering set     Its tracker is parked and looked up after release,
                                when the line is absent.
Early grant in the set          Step 2 waits until its data has been delivered and
                                acknowledged. The requester then holds the line and
                                answers SnpInvalidateSet with it if dirty.
WriteBack in flight             The core answers SnpInvalidateSet from its writeback
                                buffer. The parked WriteBack then finds the line
                                absent, is stale and gets Comp with no data taken.
Stale WriteBack after release   As above, Comp with no data taken.
Evict in flight                 The parked Evict finds the line absent and gets
                                Comp.
==============================  ====================================================

Registers
=========

Software reaches the block through ``s_apb``, with a 16-bit byte address and
32-bit registers on 4-byte boundaries. The global registers control the
scrubber, memory retries, timeouts, injection and interrupts, and identify the
block and its build. Each slice has a window holding its error records and
counters.

Register map
------------

The register map is given in the following table.

======================  ==============  ========  ========================================
Address                 Register        Access    Contents
======================  ==============  ========  ========================================
0x0000                  CTRL            RW        enables
0x0004                  SCRUB_RATE      RW        scrub interval
0x0008                  MEM_RETRY       RW        memory retries
0x000C                  TIMEOUT         RW        tracker timeout threshold
0x0010                  INJ_CTRL        RW        injection control
0x0014                  INJ_INTERVAL    RW        injection interval
0x0018                  INJ_POS         RW        injection position
0x0020                  IRQ_STATUS      W1C       interrupt status
0x0024                  IRQ_ENABLE      RW        interrupt enables
0x0028                  IRQ_RAW         RO        raw interrupt status
0x002C                  INIT_STATUS     RO        initialization status
0x0040                  ID              RO        block identifier and version
0x0044                  ID_SIZES        RO        sizes of the build
0x1000 + *k* x 0x100    slice *k*                 window of slice *k*, *k* = 0 to 7
======================  ==============  ========  ========================================

The registers of a slice window, at offsets from the window base, are given in
the following table. Class *c* is a class of section `Errors and poison`_.

======================  ==============  ========  ========================================
Offset                  Register        Access    Contents
======================  ==============  ========  ========================================
*c* x 0x10 + 0x0        REC_INFO        mixed     record of class *c*, *c* = 0 to 9
*c* x 0x10 + 0x4        REC_ADDR_LO     RO        line address of the record, bits 31:0
*c* x 0x10 + 0x8        REC_ADDR_HI     RO        line address of the record, bits 41:32
*c* x 0x10 + 0xC        COUNT           WC        errors of class *c*
0xA0                    SLICE_STATUS    RO        slice status
======================  ==============  ========  ========================================

The access types are RO (read only), RW (read and write), W1C (a one written
to a bit clears it) and WC (a write with any PSTRB bit set clears the
register). Reserved bits read as zero and ignore writes, and writes to RO
fields are ignored.

Global registers
----------------

The fields of the global registers are given in the following table.

==============  ==============  =======  ======  ========  ========================================
Register        Field           Bits     Access  Reset     Meaning
==============  ==============  =======  ======  ========  ========================================
CTRL            SCRUB_EN        0        RW      1         scrubber enabled
CTRL            TIMEOUT_EN      1        RW      1         tracker timeouts enabled
SCRUB_RATE      RATE            15:0     RW      0x0400    cycles between scrub reads of a slice, 0
                                                           stops the scrubber
MEM_RETRY       COUNT           3:0      RW      1         retries of a failed memory read or write
TIMEOUT         LIMIT           15:0     RW      0x0100    age in ticks of 256 cycles at which a
                                                           tracker times out, 0 for never
INJ_CTRL        ARM             0        RW      0         injection armed, cleared by the block
                                                           after a single injection in each
                                                           selected slice
INJ_CTRL        TARGET          2:1      RW      0         0 snoop filter, 1 line buffer, 2 victim
                                                           data, 3 none
INJ_CTRL        DOUBLE          3        RW      0         0 one bit, 1 bits BIT and BIT + 1 of one
                                                           codeword
INJ_CTRL        REPEAT          4        RW      0         0 once, 1 every INJ_INTERVAL writes
INJ_CTRL        RANDOM          5        RW      0         0 position from INJ_POS, 1 pseudo-random
INJ_CTRL        SLICES          15:8     RW      0         one bit per slice that injects
INJ_INTERVAL    N               15:0     RW      0x03E8    writes of the target between injections,
                                                           0 acts as 1
INJ_POS         BIT             6:0      RW      0         codeword bit, a bit past the codeword
                                                           flips nothing
INJ_POS         WORD            11:8     RW      0         way (0 to 11) of the snoop filter, or
                                                           word (0 to 3) of a data row
IRQ_STATUS      STATUS          9:0      W1C     0         IRQ_RAW and IRQ_ENABLE, a one written
                                                           clears the IRQ_RAW bit
IRQ_ENABLE      ENABLE          9:0      RW      0x3EA     one bit per class, correctable and
                                                           recovered classes off
IRQ_RAW         RAW             9:0      RO      0         bit *c* set when any slice counts an
                                                           error of class *c*
INIT_STATUS     SLICE_DONE      7:0      RO      0         slice *k* has initialized
INIT_STATUS     DONE            8        RO      0         all slices have initialized
ID              MINOR           7:0      RO      0         minor version
ID              MAJOR           15:8     RO      1         major version
ID              BLOCK           31:16    RO      0x4356    block identifier (ASCII "CV")
ID_SIZES        SLICES          3:0      RO      8         slices
ID_SIZES        SETS_LOG2       7:4      RO      build     log2 of ``SF_SETS``
ID_SIZES        TRACKERS        15:8     RO      build     ``TRACKERS``
ID_SIZES        VICTIMS         23:16    RO      build     ``VICTIMS``
ID_SIZES        MEM_READS       31:24    RO      build     ``MEM_READS``
==============  ==============  =======  ======  ========  ========================================

``irq_error`` is high while any of bits 8:0 of IRQ_STATUS is set, and
``irq_timeout`` while bit 9 is set.

ID reads 0x43560100 in this release (version 1.0). The fields of ID_SIZES
marked build hold the parameters of ``cvh_top`` (section `Parameters`_) from
reset on, so ID_SIZES reads as in the following table at the built sizes.
Writes to ID and ID_SIZES complete without PSLVERR and change no register.

=======  ========  =======  =========  ===========
SF_SETS  TRACKERS  VICTIMS  MEM_READS  ID_SIZES
=======  ========  =======  =========  ===========
8192     64        64       48         0x304040D8
256      64        64       48         0x30404088
256      16        16       12         0x0C101088
256      8         16       8          0x08100888
=======  ========  =======  =========  ===========

The scrubber of each slice reads one snoop-filter set every RATE cycles while
SCRUB_EN is set and RATE is not zero, in ascending order of set. After reset it
starts at set 0. Its first read is due RATE cycles after it starts, which is
when initialization ends if SCRUB_EN is set and RATE is not zero, or else when
software first sets SCRUB_EN or writes a RATE other than zero.

Slice registers
---------------

The fields of the slice registers are given in the following table.

==============  ==============  =======  ======  ========  ========================================
Register        Field           Bits     Access  Reset     Meaning
==============  ==============  =======  ======  ========  ========================================
REC_INFO        VALID           0        W1C     0         record holds the first error of the
                                                           class since it was cleared, a one
                                                           written clears the record
REC_INFO        OVERFLOW        1        RO      0         another error of the class arrived while
                                                           VALID was set
REC_INFO        UNIT            5:2      RO      0         unit that found the error (table below)
REC_INFO        SYNDROME        13:6     RO      0         detail of the error (table below)
REC_INFO        HTID            21:14    RO      0         tracker, victim entry or line buffer
                                                           involved, as an htid
REC_INFO        WAY             25:22    RO      0         snoop-filter way, or word of a data row
REC_INFO        BEAT            26       RO      0         beat of a data row
REC_INFO        HTID_VALID      27       RO      0         HTID names an entry
REC_ADDR_LO     LA              31:0     RO      0         bits 31:0 of the line address
REC_ADDR_HI     LA              9:0      RO      0         bits 41:32 of the line address
COUNT           COUNT           31:0     WC      0         errors of the class, saturating
SLICE_STATUS    INIT_DONE       0        RO      0         slice has initialized
SLICE_STATUS    RECOVERING      1        RO      0         a set of the slice is in recovery
SLICE_STATUS    POISON_ALL      2        RO      0         sticky poison flag of section `Memory
                                                           errors`_
SLICE_STATUS    FLT_USED        7:4      RO      0         lines in the failed-line table
==============  ==============  =======  ======  ========  ========================================

For a snoop-filter error the address is that of the entry, and for an
uncorrectable entry only its set bits are certain. The units and syndromes are
given in the following table.

======  ====================  ======================================================
Unit    Name                  SYNDROME
======  ====================  ======================================================
0       snoop-filter pass     decoder syndrome of the entry
1       scrubber              decoder syndrome of the entry
2       line buffer           decoder syndrome of the word
3       victim data           decoder syndrome of the word
4       memory read           bits 1:0 the last RRESP, bits 7:4 the attempts made,
                              or in a PROTO record the protocol error code
5       memory write          bits 1:0 the last BRESP, bits 7:4 the attempts made
6       tracker               wait flags: bit 0 lookup, 1 snoop responses, 2 memory
                              read, 3 data to send, 4 write data, 5 CompAck
7       ingress               protocol error code
8       response intake       protocol error code
9       data intake           protocol error code
======  ====================  ======================================================

When several words of a data row have errors, the record gives the lowest word
with an uncorrectable error, or else the lowest with a corrected one, so an
upset of the row's poison bit is recorded as word 0.

Access rules
------------

A transfer to an address that maps to no register, or with ``paddr[1:0]`` not
zero, completes with PSLVERR and changes nothing. PSTRB selects the bytes
written and PPROT is ignored. A global register answers with no wait state and
a slice register with at most 4. While ``rst_n`` is low ``pready`` is low and
no register changes. An access to the window of a slice that is initializing
is held with ``pready`` low until its initialization ends.

A line buffer record gives the line buffer in HTID and a line address of zero.
A victim data record gives the victim entry and its line. A memory read record
gives the line buffer of the read and its line, and a memory write record the
victim entry and its line. A protocol error record gives its code in SYNDROME
and a line address of zero, and a record of the ingress carries no HTID.

Performance targets
===================

The targets and how each is measured are given in the following table.

======================  ======================  ============================================
Target                  Value                   Measured
======================  ======================  ============================================
Permission latency      8 cycles                ``s_req`` handshake of an exclusive request
                                                to a line held by no core, in an idle slice,
                                                to the Grant handshake on ``m_rsp``, with
                                                ``m_rsp_ready`` high
Data latency            6 cycles                last R beat handshake to the first CompData
                                                beat handshake of an early-granted request,
                                                with ``m_dat_ready`` high
Throughput              0.9 per cycle           requests accepted per cycle per slice, under
                                                the conditions below
Single-bit errors       no corruption           one single-bit injection per 1,000 writes
                                                into the snoop filter and the line buffer,
                                                all errors counted
Set recovery            2,000 cycles            detection of an uncorrectable entry to
                                                release of the set, no core reading stale
                                                data, with ``MEM_RETRY`` at most 4 and no
                                                other set in recovery, timed at the ports
                                                as given in section `Set recovery`_
======================  ======================  ============================================

Throughput test
---------------

The throughput test runs under the conditions given in the following table,
which are taken from the requirement of a random mix from 32 cores with 70 %
snoop-filter hits and no address conflicts.

======================  ============================================================
Condition               Value
======================  ============================================================
Requesters              32 core models, each sending to all slices
Request mix             ReadShared 40 %, ReadUnique 15 %, MakeUnique 10 %, WriteBack
                        20 %, Evict 15 %
Snoop-filter hits       70 % of requests. WriteBack, Evict and MakeUnique always
                        hit, and 30 % of all requests are ReadShared or ReadUnique
                        to a line held by no core.
Read hits               to a line held by another core, so that a core forwards the
                        data
Address conflicts       none. No two requests to one line are in flight together,
                        and no set fills.
Clean evictions         by Evict, no silent drops
Crossbar hop            4 cycles each way, core to home, home to core and core to
                        core
Snoop-response delay    uniform over 0 to 7 cycles from the snoop reaching the core,
                        and no response held longer
Memory                  160 cycles from AR to the first R beat and from the last W
                        beat to B, no errors
Reads in flight         48 per slice
Back-pressure           none on ``m_snp``, ``m_rsp``, ``m_dat`` and ``m_axi``
Offered load            a request whenever the sender holds a credit of its class
Window                  8,000 cycles, after 3,000 cycles of warm-up
======================  ============================================================

The figure is the number of requests each slice accepts without RetryAck,
divided by the cycles of the window. It is reported for the slowest slice and
as the mean of the eight, against 0.9, whatever it is.
