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
``TRACKERS``   64       transaction trackers per slice (fixed)
``MEM_READS``  48       AXI reads in flight per slice
``VICTIMS``    64       victim buffer entries per slice (fixed)
=============  =======  ====================================================

The following constants are fixed: 32 cores (``CORES``), 8 slices
(``SLICES``), 48-bit physical addresses, 64-byte lines and 256-bit data.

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
``s_rsp_htid``          in     2 x 7    home transaction ID being answered
``s_rsp_src``           in     2 x 5    sending core
``s_rsp_crd``           out    1        credit return, one pulse a transfer
======================  =====  =======  ==================================

Data channel ``s_dat`` (crossbar to home)
-----------------------------------------

A message is two 256-bit beats. Header fields are sampled on the first beat
and held on the second. The fields per slice are listed in the following
table.

===================  =====  =====  =========================================
Port                 Dir    Width  Description
===================  =====  =====  =========================================
``s_dat_valid``      in     1      beat valid
``s_dat_ready``      out    1      high once the slice has initialized
``s_dat_opcode``     in     1      0: WriteData, 1: SnpRespData
``s_dat_htid``       in     7      home transaction ID being answered
``s_dat_src``        in     5      sending core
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
``m_snp_htid``         out    7      home transaction ID for the responses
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
``m_rsp_htid``         out    7      home ID to quote in CompAck or WriteData
``m_rsp_dirty``        out    1      CompUpgrade: requester takes the line dirty
``m_rsp_class``        out    2      RetryAck and PCrdGrant: request class
=====================  =====  =====  ======================================

Data channel ``m_dat`` (home to crossbar)
-----------------------------------------

CompData is two beats. An atomic result is one beat. The fields per slice
are listed in the following table.

=====================  =====  =====  ======================================
Port                   Dir    Width  Description
=====================  =====  =====  ======================================
``m_dat_valid``        out    1      beat valid
``m_dat_ready``        in     1      crossbar accepts
``m_dat_opcode``       out    1      0: CompData, 1: AtomicData
``m_dat_tgt``          out    5      destination core
``m_dat_txn``          out    8      requester's transaction ID
``m_dat_htid``         out    7      home ID to quote in CompAck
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
``m_axi_arid``           out    7      tracker index, bit 6 clear
``m_axi_araddr``         out    48
``m_axi_arlen``          out    8      always 1
``m_axi_arsize``         out    3      always 5
``m_axi_arburst``        out    2      always INCR
``m_axi_rvalid``         in     1
``m_axi_rready``         out    1
``m_axi_rid``            in     7
``m_axi_rdata``          in     256
``m_axi_rresp``          in     2      SLVERR marks the beat poisoned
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
so a credited transfer is never stalled.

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

X, the forwarder of a ReadUnique, is F in state O, the one holder in state
U, and the lowest-numbered core of P - R in state S. In the row with two or
more other holders, every SnpInvalidate response must reach the home before
the SnpUniqueFwd is sent, so R never holds the line while another core
still does.

CompData from memory carries state E for ReadShared on I and for every
unique request, and S otherwise. A forwarding core sends CompData S on
SnpSharedFwd. On SnpUniqueFwd it sends M if its copy was dirty and E
otherwise, and then invalidates its copy.

Only the rows marked "Grant" produce a permission-only grant. A Grant is
always followed by exactly one CompData for the same transaction.

Completions and acknowledgements
--------------------------------

Every accepted request receives exactly one completion: Comp, CompUpgrade,
CompData, AtomicData, or Grant followed by CompData. WriteDataGo is not a
completion. The requester sends CompAck, quoting the ``htid`` of the
completion, after CompData (including CompData that follows a Grant and
CompData forwarded by another core) and after CompUpgrade. Comp and
AtomicData need no CompAck. The home frees the tracker once the completion
has gone out, every snoop response has arrived and the CompAck, if one is
needed, has arrived. A later request to the same line is looked up only
after that.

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
WriteBack.

Requester obligations
---------------------

The home relies on the following rules, which the cores and crossbar obey.
The testbench checks each of them.

1. The crossbar and cores accept every snoop, completion and data beat.
2. A core answers every snoop. It may hold a snoop response to a line only
   while it has stores that hold permission and have not yet been written.
   It may hold it until all such stores have been written.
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

Ordering and races
------------------

Two requests to one line are served in the order the slice accepted them.
The later one is looked up only after the earlier one has freed its
tracker. Requests to different lines are unordered. The outcome of each race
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

Reset
-----

Every control register in the block is cleared by ``rst_n``. A transfer in
flight on any port when ``rst_n`` falls is lost, which is safe only because
the crossbar and the memory controllers are reset with the home. The first
access after reset is the first credited transfer after the initial credits.
