============================
Corcovado-HN Implementation
============================

.. sectnum::

Synthesis
=========

Runs
----

``make synth`` maps the design with Yosys to ASAP7 RVT cells of the slow
corner and times it with OpenSTA at 2604 ps before placement. The
snoop-filter arrays, data buffers and register files are placed on the ASAP7
fake macros through the RAM wrappers under ``-D CVH_ASAP7``. Every path must
keep 260 ps of slack (10 % of the period) for placement. The steps run in
the following order:

1. One slice at 8,192 sets and at 256 sets.
2. The top level at the release sizes with its slices as one black box
   ``cvh_slice``, timed alone.
3. The interface logic of the 8,192-set slice (``syn/interface.tcl``). It
   holds the cells from the data inputs to the first flop or macro and from
   the last flop or macro to the outputs, those flops and macros, and every
   other cell on a net of the output side as a load.
4. The whole top level, with the interface logic linked under each of the
   eight slice instances, so that the paths between the slices and the I/O
   bridge, the register block and the error units are timed together.
5. One slice at 256 sets by unit, each unit kept as a module.

``make synth`` and ``make synth-layout`` fail when a slice, the top level
without slices or the whole top level keeps less than 260 ps, or when its
worst slack cannot be read, and the other steps still run and report. The top
level without slices is judged only on the paths between its own flops,
macros and ports, because the paths into and out of the black-box slices are
untimed there and are judged in the whole top level. The run by unit fails
the target when its synthesis or its port budgets fail, and a difference from
the committed table is only reported.

Every slice is the same module, so it is mapped once. A path that crosses a
slice boundary runs only through the interface logic, so step 4 times it as
the complete netlist would. Without the output-side loads the same interface
logic gave 11.5 ps more slack on the worst path out of a slice. With
``FULL_SLICES=1`` the complete slice netlist is linked under every instance
instead. That run passed 6 GB before linking, beside a layout, and was
stopped, so the interface logic has not been compared with the complete
netlist.

``make synth-layout`` maps the two reduced slices (16 trackers, 16 victim
entries and 12 reads, and 8 trackers, 16 victim entries and 8 reads, both at
256 sets) and runs the report by unit at the first of them. Each timing step
writes ``worst_paths.txt``, ``worst_endpoints.txt`` and
``paths_by_unit.txt``, which groups the worst 20,000 endpoints by the units of
their start and end points. The whole top level also writes
``slice_boundary.txt``, the ten worst paths through the inputs and outputs of
each slice instance. ``run_times.txt`` holds the time and peak memory of each
step.

Results
-------

The results are given in the following table, in which the ``l16`` sizes
are 16 trackers, 16 victim entries and 12 reads and the ``l8`` sizes 8, 16
and 8, both at 256 sets. ``make synth`` and ``make synth-layout`` were run on
the RTL of the tree before the bank-room change of ``cvh_sf`` and the
registered init flags of ``cvh_regs``, and were not run again on this tree.
The testbench, checkers and layout scripts changed after these runs, and none
of them affects the figures of this section. Every run
keeps the 260 ps placement margin.

=====================  =========  ======  ==========  ======================
Run                    Cells      Macros  Worst       Make target
                                          slack
=====================  =========  ======  ==========  ======================
Slice, 8,192 sets      400,599    120     +354.7 ps   ``make synth``, slice
                                                      step
Slice, 256 sets        388,945    44      +337.3 ps   ``make synth``, slice
                                                      step
Top level, no slices   143,432    19      +330.7 ps   ``make synth``, top
                                                      level step
Whole top level        3,348,224  979     +330.7 ps   ``make synth``, whole
                                                      top level step
Slice, ``l16`` sizes   183,471    54      +627.9 ps   ``make synth-layout``
Slice, ``l8`` sizes    163,312    54      +605.7 ps   ``make synth-layout``
=====================  =========  ======  ==========  ======================

The standard-cell area of the 8,192-set slice is 51,983 um2, and its macros
take 315,664 um2. Its worst path runs from the pending index of the victim
unit's reservation pick to its free count. In the ``l16`` slice the worst
path runs from the ``inj_interval`` input to the write data of a victim data
RAM macro of ``cvh_databuf``, and in the ``l8`` slice to a write-queue data
flop of ``cvh_sf_store``. The ``l16`` slice has 25,250 um2 of standard cells
and 27,410 um2 of macros. The whole top level counts eight slices and the top
level, and its timing linked 1,167,547 instances, of which each copy of the
interface logic holds 128,011 of the slice's cells. The worst path of the top
level runs from the order FIFO of the I/O bridge's write side to
``s_axi_wready``.

The 8,192-set slice first missed the placement margin by 25 ps (+235.0 ps),
on a path of 44 cells inside the ingress from the allocation register through
the decode of the tracker in flight, the free tracker pick and the class
arbiter to a retry queue. The tracker in flight is now also held one-hot
(``inflight_reg``), which takes the decode off the path without changing
latency.

Worst paths
-----------

The worst paths of the 8,192-set slice in ``make synth``, grouped by the
units of their start and end points, are given in the following table. A port
is a slice port.

=============  ==============  ==================  ====================
Start          End             Worst slack         Endpoints of the
                                                   worst 20,000
=============  ==============  ==================  ====================
``u_victim``   ``u_victim``    +354.7 ps           248
``u_recover``  ``u_victim``    +381.5 ps           3,758
``u_tracker``  ``u_tracker``   +414.6 ps           1,583
``u_tracker``  ``u_mem``       +435.1 ps           2,304
``u_sf``       port            +556.6 ps           266
``u_victim``   ``u_egress``    +557.5 ps           12
``u_ingress``  ``u_ingress``   +581.5 ps           2,072
``u_recover``  ``u_egress``    +597.0 ps           59
port           ``u_databuf``   +677.9 ps           614
``u_victim``   ``u_snoop``     +708.7 ps           70
=============  ==============  ==================  ====================

The worst paths of the whole top level in ``make synth`` are given in the
following table. A unit is marked as a slice or top-level unit, and a port is
a top-level port. Each endpoint counts only its own worst path.

=====================  ======================  ==================  ====================
Start                  End                     Worst slack         Endpoints of the
                                                                   worst 20,000
=====================  ======================  ==================  ====================
top ``u_iobridge``     top port                +330.7 ps           1
top ``u_iobridge``     top ``u_iobridge``      +336.6 ps           5,232
top port               top port                +499.7 ps           34
top ``u_err``          top ``u_err``           +619.9 ps           576
top port               slice ``u_snoop``       +922.4 ps           136
top ``u_regs``         top ``u_err``           +944.4 ps           1,983
top port               slice ``u_egress``      +992.2 ps           320
top port               top ``u_regs``          +1,005.1 ps         101
top port               top ``u_iobridge``      +1,203.4 ps         60
top port               slice ``u_mem``         +1,219.9 ps         1,512
slice ``u_databuf``    slice ``u_databuf``     +1,256.8 ps         64
=====================  ======================  ==================  ====================

In ``make synth`` the worst path out of every slice runs from the count
register of the I/O intake (``u_io_in.count_reg``) into the issue register of
the I/O bridge, with 501.9 to 515.0 ps over the eight slices. The worst path
into every slice runs from ``s_rsp_htid`` to the protocol error register of
the snoop unit, with 922.4 ps.

Run times
---------

The run time and peak memory of each step of the last ``make synth`` and
``make synth-layout`` runs are given in the following table. They were
measured with ``/usr/bin/time -v`` on a machine of 8 cores shared with a
layout run and tests, at a load of about 7 to 14.

====================================  ==============  ============
Step                                  Wall-clock      Peak memory
====================================  ==============  ============
``l16`` slice, synthesis and timing   4 min 21 s      910 MB
``l8`` slice, synthesis and timing    2 min 56 s      830 MB
Run by unit at the ``l16`` sizes      2 min 12 s      629 MB
Port budgets from the run by unit     21 min 6 s      7,997 MB
Slice at 8,192 sets, synthesis        13 min 0 s      1,635 MB
Slice at 8,192 sets, timing           33 s            1,762 MB
Slice at 256 sets, synthesis          21 min 23 s     1,630 MB
Slice at 256 sets, timing             38 s            1,720 MB
Top level, synthesis                  2 min 42 s      1,379 MB
Top level without its slices, timing  21 s            728 MB
Interface logic of the slice          1 min 17 s      4,549 MB
Whole top level, timing               3 min 5 s       4,554 MB
====================================  ==============  ============

Timing constraints
==================

Slice and top level
-------------------

``syn/cvh.sdc`` sets one clock of 2604 ps on ``clk`` and input and output
delays of 30 % of the period on every other port. ``syn/sta.tcl`` leaves the
paths from ``rst_n`` untimed, because the reset tree is built at placement.

Layout units
------------

Every layout unit takes the constraints of ``syn/pnr/cvh_unit.sdc``. Each port
meets a net of the slice, and the maximum delay of the port is the part of the
period that the rest of the slice uses on that net. The delays come from
``syn/pnr/budgets.sdc`` (section `Port budgets`_), so the two sides of every
crossing between units add up to the period. A port without a timed path in
the slice takes half of the period on each side, and ``rst_n`` keeps the 30 %
that ``syn/cvh.sdc`` leaves outside the slice. The minimum delays are 0 ps,
because a neighbour's flop may drive or capture a port through a wire alone.

The delays are taken from the clock at one of the unit's own flops
(``-reference_pin``), because the neighbours hang on the same clock tree of
the slice. Without it the hold check at every input would have to cover the
unit's whole insertion delay, and the first tracker run inserted hold buffers
at 3,087 endpoints in its clock-tree step. The reference is never a RAM macro,
which sits on its own branch of the clock tree. With a macro clock pin as
reference, the setup repair of the first ``cvh_sf_store`` run began at -318.8
ps on 2,840 endpoints, against -132.9 ps on 2,365 endpoints with a flop.

Port budgets
============

Derivation
----------

``make pnr-budgets`` synthesizes the slice at the layout configuration with
every unit of the layout, and the three memory sub-units, kept as a module
of its own, so that nothing is optimized across a unit boundary. OpenSTA
times that netlist at the slow corner with the slice constraints, and
``syn/pnr/budgets.tcl`` reads the arrival and the required time of the net on
each unit port. Wires have no delay before placement, so both hold for every
pin of the net. The net crosses the unit boundary halfway between its latest
arrival and its earliest required time, so the driving unit and the receiving
unit each get their own use plus half of the net's slack, and the two sides
add up to the period. Every pin of a net gets the same crossing time. At a
slice port the unit takes the whole slack, because ``syn/cvh.sdc`` already
leaves the outside share, and a net that nothing loads is left to the driving
unit.

A path from an input to an output of one unit with no register between them
keeps at least its own delay between its two crossings, because both crossings
sit at half of their nets' slack, but no more when it is the worst path of
both nets, and the layout adds port buffers and wires at both ends.
``syn/pnr/budgets.tcl`` therefore times the paths through each unit and,
where the two crossings of such a path are closer than its delay plus 150 ps,
moves them apart by half of the shortfall each, within the times of their
nets. The units at the two ends of the path give up that part of their share.
The paths are the 8 worst through the unit to each endpoint of the slice, and
the worst through each pair of an input and an output that the unit joins.
The pairs are found on each unit's module linked alone, as the inputs in the
fan-in of each output, and a pair is timed in the slice only where its
crossings are closer than the arrival at the output less the arrival at the
input, plus 150 ps, because no path through it can be longer. The worst paths
by endpoint alone left out pairs that are never the worst to their endpoint.

A port takes one budget where every bit has the same delay, and one budget a
bit otherwise, so the table holds about 22,700 budgets. A budget shared as the
worst of the bits would shorten the time of a path from an input bit to an
output bit of one unit. Both delays are rounded up to the picosecond, so the
times left to the two sides of a net never add up to more than the period.

The run by unit of ``make synth-layout`` derives the table again and reports
whether it differs from the committed one. ``make synth`` leaves the budgets
out, because its run by unit is at 256 sets with the release tracker, victim
and read counts. The layout runs use the committed table, whose sides add up
whatever the RTL, so a unit that meets its budgets meets them against every
neighbour that meets its own. A budget whose port the unit does not have stops
the run. The committed table was derived by the ``budgets.tcl`` of this tree
from the slice by unit with the RTL before the bank-room change of ``cvh_sf``
(section Results of Layout) and before the registered init flags of
``cvh_regs``. ``make pnr-budgets`` on the RTL of this tree, with the bank-room
change, gave a table that differs in 12,361 of its 22,701 rows, spread over
every unit. It was not adopted, because the committed table still adds up to
the period on every net, and every unit laid out on this tree was laid out
against it.

Top-level units
---------------

``cvh_err`` and ``cvh_regs`` have no row in the table. Their budgets are set
in ``cvh_unit.sdc`` by the neighbour of each port, as given in the following
table in fractions of the period. ``syn/cvh.sdc`` gives the ports of the slice
and of ``cvh_top`` 30 % outside, so a port on a top-level port keeps that
30 %, and a port on a slice port takes the 70 % that the slice may use, which
leaves the top-level unit 30 %. A net between the two units is split evenly.
``inj_arm`` and ``inj_slices`` reach the slices, and ``inj_done`` comes back to
``cvh_regs``, through a few gates of ``cvh_top``, which are given 5 %. A port
without a rule, or a rule that matches no port, stops the run.

============  ==========  ===============================================  =========
Unit          Direction   Ports                                            Delay
============  ==========  ===============================================  =========
``cvh_err``   in          ``init_done``, ``err_reports``, ``status_*``     0.70
``cvh_err``   in          ``win_*``                                        0.50
``cvh_err``   out         ``win_rdata``, ``err_event``                     0.50
``cvh_regs``  in, out     ``s_apb_*``, ``irq_*``                           0.30
``cvh_regs``  in          ``slice_init_done``                              0.70
``cvh_regs``  in          ``err_event``, ``win_rdata``                     0.50
``cvh_regs``  out         ``win_*``                                        0.50
``cvh_regs``  out         the other controls of the slices                 0.70
``cvh_regs``  out         ``inj_arm``, ``inj_slices``                      0.75
``cvh_regs``  in          ``inj_done``                                     0.75
============  ==========  ===============================================  =========

The first ``cvh_regs`` run missed setup by 235.6 ps at WC on the paths from
``slice_init_done`` to ``s_apb_prdata``, which the INIT_STATUS read took
through the unit in one cycle, with no time left between a slice port and a
top-level port. ``cvh_regs`` now registers the init flags of the slices before
the read data and the window start, so INIT_STATUS and a window access see a
slice's initialization one cycle later.

Margins
-------

The margin of a port is the time that the budget leaves to the unit beyond its
use in the slice, for its worst path from or to the port. The smallest margin
of each unit in ``syn/pnr/budgets.sdc`` is given in the following table, with
the count of budgets that have a margin and the port that has it. Untimed
ports are not counted, nor are ports whose net the unit takes whole (a slice
port or a net with no load), and a path through a unit counts at both of its
ports. ``syn/pnr/budgets.tcl`` prints the smallest margin of each unit in
``make synth-layout`` and ``make pnr-budgets``.

===================  =======  ========  ===========================
Unit                 Budgets  Smallest  Port
                              margin
===================  =======  ========  ===========================
``cvh_victim``       1,445    239 ps    ``rcv_release``
``cvh_recover``      1,733    255 ps    ``rsv_req``
``cvh_tracker``      2,887    260 ps    ``trk_rsp_done``
``cvh_sf``           2,530    280 ps    ``rcv_drop``
``cvh_mem_rd``       2,230    291 ps    ``det_trk``
``cvh_sf_store``     1,905    303 ps    ``queue_count``
``cvh_homeop``       1,700    320 ps    ``rsp_done``
``cvh_ingress``      129      322 ps    ``rel_valid``
``cvh_hop_snpbuf``   322      368 ps    ``got``
``cvh_egress``       338      397 ps    ``vic_free_named``
``cvh_io_in``        595      593 ps    ``init_done``
``cvh_mem_wr``       814      593 ps    ``init_done``
``cvh_snoop``        1,807    593 ps    ``init_done``
``cvh_databuf``      1,089    641 ps    ``lb_rd_row``
``cvh_dsend``        820      699 ps    ``at_ready``
``cvh_hop_payload``  1,170    719 ps    ``atomic_take``
``cvh_mem_flt``      91       767 ps    ``look_la``
===================  =======  ========  ===========================

The slice by unit had a worst slack of +583.0 ps when the table was derived,
in the port budget step of ``make synth-layout`` and ``make pnr-budgets``.

Layout
======

Flow
----

The design at the layout configuration maps to more cells than one layout
run takes, so ``make pnr`` lays it out unit by unit from one ``config.mk`` and
one ``cvh_unit.sdc``. Each unit that ``cvh_slice`` instantiates is a run of its
own of the stock OpenROAD flow at ``$FLOW_HOME`` on ASAP7, from synthesis to
the final report, in ``build/pnr/<unit>``, and so are the two top-level units
beside the slices, ``cvh_err`` (one per slice, laid out once) and
``cvh_regs``. The runs follow the order of section `Floorplans`_, and
``syn/pnr/report.py`` reads the flow's reports into one table. ``cvh_mem`` is
laid out as its three sub-units (``cvh_mem_rd``, ``cvh_mem_wr`` and
``cvh_mem_flt``), because its 4,147 ports did not fit one die. It holds only
their wires and passes when all three pass.

Without ``UNITS``, ``make pnr`` also judges every block of ``cvh_top``:
``cvh_slice`` passes when its 17 runs pass, ``cvh_err`` and ``cvh_regs`` when
their own run passes. ``cvh_iobridge`` has no layout unit and fails. The
flow's synthesis maps it to 76,404 cells and 19 fakeregfile_64x64 macros with
7,885 ports, most of them the line data of its eight slice slots, and its own
module holds most of those cells, so neither one run nor its two sub-units
(``cvh_iobridge_rd`` and ``cvh_iobridge_wr``) would cover it. The glue logic
of ``cvh_slice`` (2,133 cells) and of ``cvh_top`` is not laid out. A name in
``UNITS`` that is not a layout unit stops ``make pnr`` before any run.

After its flow, each unit is timed again at both corners by
``syn/pnr/retime.tcl``, on the routed design with the parasitics extracted by
the final report and the constraints read anew from ``cvh_unit.sdc`` and the
current budget table. The report names the table and ``cvh_unit.sdc`` by
their SHA-1, and a unit timed with other files fails. The report of an
earlier timing is deleted first, so a timing that stops leaves none. ``make
pnr-retime`` repeats that timing alone after a change of the budget table, for
units whose RTL and floorplan are unchanged, and takes about 10 s a unit.
The budget table sets maximum delays only, so hold repair is not affected.

A unit passes when every signal net is routed to all of its pins, the detailed
router leaves no DRC violation, and neither setup nor hold slack is negative
at the slow (WC) or the fast (BC) corner at 2604 ps with the current budget
table. ``unit_checks.tcl`` counts the signal nets of two or more pins that
have no wire. ``retime.tcl`` also reads the open nets from the extracted
parasitics with ``report_parasitic_annotation`` of OpenSTA, which follows the
resistors of each net from its driver. A load that is not reached is a pin
that the routing leaves off, and the net counts as partly routed. A driver
with a load and no extracted network counts as unrouted, and the pins of both
are listed in the log of the timing. That check was tried on the stock gcd
design of the flow, where it reported no open net on the routed design and
found a net whose wire was removed, and nets whose wire was cut so that a cell
pin or a port was left off. The timing also fails a unit with an endpoint
that no constraint reaches (``check_setup -unconstrained_endpoints``), or
with another clock than ``clk`` at 2604 ps, and its slacks are written with
four decimals, so that a slack just below zero counts as negative. ``make pnr``
fails when a unit misses, when its flow stops, or when a report, section or
value is missing. A unit also fails when a step log of its last run is
unfinished, shows that the step exited with an error or a signal, or is
newer than the routed design, so that results left by an earlier run are not
taken for current ones. A corner whose setup or hold slack is not a number
or reaches 1,000,000 ps also fails, because OpenSTA gives a corner without a
constrained path an infinite slack. For a unit without a final report, the
table adds the figures of the last step that wrote timing and the step that
stopped, and those figures never make a unit pass.

The flow's steps do not depend on ``config.mk``, the Tcl scripts or the RTL
include files, so ``make pnr`` starts each unit from an empty folder and
records the SHA-1 of its inputs in ``build/pnr/<unit>/inputs.sha1`` before
the flow's first step. The inputs are the RTL files of ``rtl/common``,
``rtl/slice`` (but ``cvh_slice.v``) and ``rtl/top``, the include files,
``config.mk``,
``cvh_unit.sdc``, ``hold_repair.tcl``, ``unit_checks.tcl`` and
``cvh_sf_store_macros.tcl``. The settings and scripts are hashed without
their comment and blank lines, and ``config.mk`` also without the settings of
other units (``UNIT_<NAME>_<unit>``), so that a comment edit or another
unit's setting does not call for a new layout. A unit whose inputs no longer
match those hashes, whose hashes name other files than ``make pnr`` does, or
whose hashes were written after the flow started fails until it is laid out
again. The budget table
is not among them, because ``make pnr-retime`` times a routed unit again
after a change of it.

The flow synthesizes each unit with the slang frontend, ``-noabc`` and
``CVH_ASAP7`` defined, so that every array over 4,096 bits becomes a
fakeram7 or fakeregfile macro. Placement and routing run at WC, and timing is
repaired and reported at both corners.

Floorplans
----------

The units are given in the following table, in the order in which ``make pnr``
runs them, with the parameters that ``cvh_slice`` or ``cvh_mem`` passes them
at the layout configuration and their size. The cells of the slice units are
those of the run by unit of ``make synth-layout`` on the tree before the
bank-room change of ``cvh_sf``, and those of ``cvh_err`` and ``cvh_regs`` (with
the parameters of ``cvh_top``) those of the flow's own synthesis, before its
repair steps. The largest unit, ``cvh_tracker``, keeps below the 40,000 cells
that one layout run takes.

===================  ==============================  =======  ========================
Unit                 Parameters                      Cells    Macros
===================  ==============================  =======  ========================
``cvh_tracker``      TRACKERS 16, VICTIMS 16,        36,052   2 fakeregfile_32x46
                     SF_SETS 256, ACKS 16,
                     LINE_BUFS 16
``cvh_sf_store``     SF_SETS 256                     22,502   16 fakeram7_64x256
``cvh_ingress``      TRACKERS 16                     20,962   none
``cvh_sf``           SF_SETS 256, TRACKERS 16        19,134   none
``cvh_victim``       VICTIMS 16, TRACKERS 16         22,238   2 fakeregfile_32x46
``cvh_mem_rd``       MEM_READS 12, TRACKERS 16,      14,125   none
                     LINE_BUFS 16, SF_SETS 256
``cvh_homeop``       TRACKERS 16, VICTIMS 16         11,268   none
``cvh_databuf``      LINE_BUFS 16, VICTIMS 16        9,552    14 fakeregfile_32x46
``cvh_mem_wr``       VICTIMS 16                      8,195    none
``cvh_dsend``        TRACKERS 16, LINE_BUFS 16       8,168    none
``cvh_io_in``        none                            5,683    none
``cvh_hop_snpbuf``   TRACKERS 16                     4,385    7 fakeregfile_32x46
``cvh_snoop``        TRACKERS 16, VICTIMS 16,        4,197    none
                     LINE_BUFS 16
``cvh_mem_flt``      LINES 8                         2,422    none
``cvh_hop_payload``  TRACKERS 16                     2,053    13 fakeregfile_32x46
``cvh_recover``      SF_SETS 256, TRACKERS 16,       1,532    none
                     VICTIMS 16, ACKS 32
``cvh_egress``       TRACKERS 16, VICTIMS 16         959      none
``cvh_err``          none                            8,917    none
``cvh_regs``         SF_SETS 256, MEM_READS 12,      1,567    none
                     TRACKERS 16, VICTIMS 16
===================  ==============================  =======  ========================

The floorplan of each unit is given in the following table: the core
utilization, the hold buffers that timing repair may add, in percent of the
unit's instances, and the hold slack that repair aims at.

===================  ====================================  ========  ======
Unit                 Utilization                           Hold      Hold
                                                           buffers   slack
                                                                     aim
===================  ====================================  ========  ======
``cvh_tracker``      40 %                                  20 %      20 ps
``cvh_sf_store``     45 %, banks placed by                 100 %     20 ps
                     ``cvh_sf_store_macros.tcl``
``cvh_ingress``      40 %                                  20 %      0 ps
``cvh_sf``           40 %                                  20 %      0 ps
``cvh_victim``       40 %                                  20 %      20 ps
``cvh_mem_rd``       30 %, set by its 2,687 ports          20 %      0 ps
``cvh_homeop``       40 %                                  20 %      0 ps
``cvh_databuf``      40 %                                  100 %     10 ps
``cvh_mem_wr``       40 %                                  20 %      0 ps
``cvh_dsend``        40 %                                  20 %      0 ps
``cvh_io_in``        40 %                                  20 %      0 ps
``cvh_hop_snpbuf``   40 %                                  100 %     20 ps
``cvh_snoop``        20 %, set by its 1,869 ports          20 %      10 ps
``cvh_mem_flt``      40 %                                  20 %      0 ps
``cvh_hop_payload``  40 %                                  100 %     10 ps
``cvh_recover``      4 %, set by its 2,922 ports           20 %      0 ps
``cvh_egress``       40 %                                  20 %      0 ps
``cvh_err``          40 %                                  100 %     20 ps
``cvh_regs``         25 %, set by its 573 ports            20 %      0 ps
===================  ====================================  ========  ======

A unit sized by its ports needs a die perimeter long enough for pin placement
at the flow's spacing of two tracks, about 10.3 pins per micrometre on M4 and
M5. At 40 % ``cvh_mem_rd`` would fill 2,687 of 2,928 slots, and ``cvh_mem`` as
one unit at 33 % did not finish global routing with 4,147 of 4,308 slots
filled, so ``cvh_mem_rd`` is placed at 30 % on a die of 82.3 um square with
3,368 slots. ``cvh_mem_wr`` has 2,480 slots for 1,514 ports on 61.0 um, and
``cvh_mem_flt`` 1,352 slots for 96 ports on 34.0 um. The flow's ``place_pins``
command, run on the floorplan of each sub-unit alone, assigned every port.

The flow stops hold repair at 20 % of the instances (RSZ-0060) and has no
variable for the limit, so ``syn/pnr/hold_repair.tcl`` passes
``-max_buffer_percent`` to the repair of the clock-tree and global-route steps
of the units that ``syn/pnr/config.mk`` names. The fakeregfile and fakeram7
macros ask 50 ps of hold at every input pin, so each short path into them is
padded with buffers. The hold slack aim is the flow's ``HOLD_SLACK_MARGIN``,
set per unit in ``syn/pnr/config.mk``. Setup repair aims at 0 ps in every
unit but ``cvh_victim`` and ``cvh_tracker``, whose repair aims at 30 ps
(``SETUP_SLACK_MARGIN``), because runs that met setup after global routing
with +0.8 ps and +1.1 ps ended at -9.9 ps and -8.5 ps at WC after detailed
routing, and ``cvh_sf``, whose repair aims at 50 ps. The first ``cvh_err``
run ended at -3.0 ps of hold at WC, so its hold repair aims at 20 ps. Its
1,231 report flops take their data straight from its ports, and the second
run stopped on the 20 % buffer limit after 2,102 hold buffers, so it may add
as many as the limit of the macro units.

The flow runs with the cores of the machine or ``NUM_CORES``, but
``config.mk`` caps ``cvh_sf_store`` at four threads, because its detailed
route needed 23.4 GB with five threads and passed 24.4 GB with eight.

Results
-------

Every unit was laid out on the tree before the bank-room change of
``cvh_sf`` and the registered init flags of ``cvh_regs``, with the budget
table of this tree, and all but ``cvh_sf`` passed there. ``make pnr`` on this
tree, whose changes reach every unit's input hashes, was started and could
not be completed in the time available. The units that were laid out again
on this tree are given in the following table, with the figures of the
``syn/pnr/report.py`` of this tree, which passed each of them, and slack in
picoseconds. Every unit in it has all nets routed to all their pins, no DRC
violation left by the detailed router and no unconstrained endpoint.

===================  ======  ========  ===========  ========  ======  ========  ======  =======
Unit                 Cells   Area      Utilization  WC setup  WC      BC setup  BC      Verdict
                             (um2)                            hold              hold
===================  ======  ========  ===========  ========  ======  ========  ======  =======
``cvh_sf``           21,837  3,050.7   43.5 %       +32.7     +19.6   +197.2    +6.3    pass
``cvh_hop_snpbuf``   5,944   1,449.0   44.9 %       +347.4    +45.8   +428.0    +17.1   pass
``cvh_mem_flt``      2,691   375.0     42.2 %       +61.3     +46.6   +335.5    +22.8   pass
``cvh_recover``      2,751   253.7     5.4 %        +42.7     +78.5   +158.0    +36.1   pass
``cvh_egress``       1,622   150.5     49.5 %       +236.2    +51.7   +346.2    +25.4   pass
``cvh_err``          13,634  1,875.4   50.3 %       +40.3     +43.9   +608.6    +18.8   pass
``cvh_regs``         2,327   244.7     31.5 %       +383.2    +18.6   +581.4    +9.4    pass
===================  ======  ========  ===========  ========  ======  ========  ======  =======

``cvh_sf`` missed setup at WC in two runs of the tree before, by 17.5 ps and
20.7 ps, on the path from ``queue_count`` to ``rcv_row_done`` through the
unit, which the budgets leave 321 ps (171 ps in the slice by unit plus the
150 ps pad) and the routed unit took 338 ps and 359 ps. The path ran through
the sum of the queued rows and the passes in P1 to P4 of each bank. A third
run with its setup repair aiming at 50 ps ended global routing at -19.3 ps on
the same path, on which the repair made no move, and was stopped. The room of
each bank is now found from the stage registers for every queue count, and
the count only selects it (section Write queue of the Corcovado-HN
Microarchitecture). A Yosys equivalence check of the module before and after
the change (``equiv_make``, ``equiv_simple``, ``equiv_induct``), run at 4,
256 and 8,192 sets and not kept in the repository, proved every output and
every register's next state equal. Mapped alone on the slow corner, the path
fell from 347.9 ps to 233.4 ps. The run of this tree ended global routing at
+39.3 ps and detailed routing at +32.7 ps, and its worst path now runs from
``inj_arm`` to ``row_wr_data``.

The other slice units were not laid out again on this tree, so their input
hashes do not match it and ``make pnr`` fails them until they are. They are
``cvh_tracker``, ``cvh_sf_store``, ``cvh_ingress``, ``cvh_victim``,
``cvh_mem_rd``, ``cvh_homeop``, ``cvh_databuf``, ``cvh_mem_wr``,
``cvh_dsend``, ``cvh_io_in``, ``cvh_snoop`` and ``cvh_hop_payload``. Their RTL,
settings and budgets are those with which each passed on the tree before, as
given in the following table (``cvh_tracker`` and ``cvh_sf_store`` judged by
that tree's ``report.py`` without the checks added here, the others laid out
on an earlier table and timed again with this one by ``make pnr-retime``).
``cvh_sf_store`` was started on this tree and stopped by hand in the third
pass of its detailed route, after 1 h 45 min with four threads and 22 GB,
with 3,477 violations left, to leave the machine to ``cvh_sf``.

===================  ======  ========  ===========  ========  ======  ========  ======
Unit                 Cells   Area      Utilization  WC setup  WC      BC setup  BC
                             (um2)                            hold              hold
===================  ======  ========  ===========  ========  ======  ========  ======
``cvh_tracker``      35,832  4,946.0   42.9 %       +3.8      +48.5   +284.0    +4.9
``cvh_sf_store``     47,461  29,486.9  46.8 %       +35.7     +34.3   +336.5    +6.1
``cvh_ingress``      24,626  3,273.7   40.4 %       +73.7     +22.8   +631.9    +8.1
``cvh_victim``       25,301  3,434.5   42.4 %       +8.3      +40.8   +138.2    +1.5
``cvh_mem_rd``       16,735  2,090.0   34.2 %       +8.7      +31.1   +261.3    +11.2
``cvh_homeop``       14,272  1,584.3   43.9 %       +101.9    +48.1   +205.9    +21.6
``cvh_databuf``      13,162  2,937.6   44.1 %       +396.9    +48.8   +722.2    +7.7
``cvh_mem_wr``       10,820  1,432.8   44.4 %       +555.1    +24.2   +688.9    +9.8
``cvh_dsend``        10,109  1,286.6   44.4 %       +60.8     +49.0   +199.1    +15.1
``cvh_io_in``        6,962   955.8     45.7 %       +590.5    +19.4   +690.8    +7.6
``cvh_snoop``        7,123   630.1     26.0 %       +68.8     +48.6   +351.8    +15.3
``cvh_hop_payload``  6,187   1,857.3   47.1 %       +523.1    +39.7   +766.3    +12.2
===================  ======  ========  ===========  ========  ======  ========  ======

The runs of this tree were made with ``make pnr UNITS=...`` from a clone of
it, several units at a time when memory allowed, on a machine of 8 cores and
24 GB that also ran builds, tests and ``.ci/run``. They are given in the
following table with their wall-clock time.

===========================  ==========  ======================================
Run                          Time        Result
===========================  ==========  ======================================
``cvh_regs``, first          402 s       -235.6 ps at WC on the paths from
                                         ``slice_init_done`` to ``s_apb_prdata``
``cvh_err``, first           1,595 s     -3.0 ps of hold at WC and -2.6 ps at BC
``cvh_sf``, before the       about 24    -19.3 ps at WC after global routing,
bank-room change             min         stopped in detailed routing
``cvh_regs``, second         527 s       pass, with the init flags registered
``cvh_mem_flt``              905 s       pass
``cvh_egress``               483 s       pass
``cvh_recover``              1,073 s     pass
``cvh_hop_snpbuf``           1,829 s     pass
``cvh_sf_store``             about 2 h   stopped in the third pass of detailed
                             25 min      routing, 3,477 violations left
``cvh_err``, second          264 s       stopped in the clock-tree step on the
                                         hold buffer limit (RSZ-0060)
``cvh_sf``                   3,201 s     pass
``cvh_err``, third           3,039 s     pass, with up to 100 % hold buffers
===========================  ==========  ======================================

``cvh_sf_store`` must run alone on a machine of 24 GB. With four threads its
detailed route held 22 GB.

Gate level
==========

Checks
------

``make gl`` takes the slice netlist of the layout configuration as mapped by
``make synth-layout``, and maps it again first when the RTL or the mapping
scripts are newer. The mapping fails on a miss of the 260 ps margin, and the
checks fail before they start when the timing result written beside the
netlist is a miss, is missing or is older than the netlist.
``dv/gl/gate_netlist.tcl`` reads the standard-cell Liberty files of the
mapping into Yosys without ``-lib``, so that every cell becomes a module of
gates and flops built from its ``function`` and ``ff`` groups, and flattens
the netlist onto them while the fake macros stay instances. Nothing
is optimized across cells. Clock-gate cells have no function in the Liberty
files, so a netlist that used one would fail the step, as would a cell
instance left over, an undriven or doubly driven net, or a flop count that
differs from the mapped netlist.

The target passes only when the four checks below pass:

1. Cell functions. ``dv/gl/cell_check.py`` compares every cell type of the
   netlist, as the platform's Verilog model and as its Liberty module, on
   every input combination in Icarus. A flop is clocked with 64 cycles of
   random data.
2. ``smoke`` in the top-level testbench at the ``l16`` sizes, with the gate
   netlist in slice 0 and the seven other slices in RTL.
3. ``random_shared`` (300 operations on 48 lines, seed 52) on the same model.
4. Reset from X. ``dv/gl/tb_reset_x.v`` runs the mapped netlist in Icarus with
   the ASAP7 RVT models from X, holds ``rst_n`` low for 32 cycles with every
   input valid low, every sink ready and every payload input X, and runs 1,000
   cycles after it. Every handshake, credit and status output and the valid
   bit of each of the 15 error reports must be 0 or 1 from the end of reset
   on, and at least one request credit must be released.

The fake macros are modelled by ``dv/gl/cvh_gl_fakeram.v`` and
``dv/gl/cvh_gl_fakeregfile.v``, whose read output is unknown after a cycle
without a read. ``dv/gl/prep_netlist.py`` renames the netlist module, declares
the slice parameters with the values it was mapped at and writes a copy of
``cvh_top`` whose slices named in ``GL_SLICES`` take the netlist. A top-level
test passes only when the netlist slices accepted requests. Every step has a
time limit (``GL_NETLIST_LIMIT``, ``GL_ICARUS_LIMIT``, ``GL_BUILD_LIMIT`` and
``GL_RUN_LIMIT``), and a step stopped at its limit fails.

Results
-------

The results of ``make gl JOBS=2`` on the tree before the bank-room change of
``cvh_sf`` and the registered init flags of ``cvh_regs`` are given in the
following table. It was not run again on this tree. The netlist is that of
``make synth-layout`` on that RTL, with
183,471 cells and 54 macros and a worst slack of +627.9 ps at the slow corner
before placement, whose judged result the first step read. The run ended
"4 passed, 0 failed" in 8 min 23 s with a peak of 3,011 MB, beside a layout
run and tests.

=================  ==========  ============================================================
Check or step      Result      Figures
=================  ==========  ============================================================
Gate netlist       written     425,535 cells (205,628 AND, 130,967 OR, 63,985 NOT, 24,901
                               flops and 54 macros), with 24,901 flop cells in the mapped
                               netlist
Cell functions     passed      44 cell types, 856 comparisons, no mismatch
``smoke``          passed      4 requests, 1 response and 2 data beats at the netlist
                               slice
``random_shared``  passed      14,087 cycles and 7,263 completions, with 907 requests, 125
                               responses and 44 data beats at the netlist slice
Reset from X       passed      41,041 control bit checks with none X or Z, and 8 cycles
                               with request credits released, and 679 payload output bits
                               are X after reset and still after 1,000 cycles
=================  ==========  ============================================================

The output of ``smoke`` and ``random_shared`` with the netlist in slice 0 was
compared with that of the ``l16`` RTL model at the same seeds and options,
apart from the lines that count netlist traffic and CPU time, and was the
same line for line. Verilator is two-state, so only the reset run in Icarus
checks X behaviour.

One netlist slice is the default, because Verilator elaborates each instance
of the netlist on its own. With the netlist in all eight slices Verilator
passed 11.7 GB after 7 minutes and was stopped, and a hierarchical build was
stopped for lack of memory before it wrote any output. Slice 0 takes the
netlist because ``smoke`` sends every request to slice 0.

Not run
=======

The following were not run on this tree:

- The complete slice netlist under all eight slices (``FULL_SLICES=1``), and
  the gate netlist in more than one slice.
- The layout of the slice's own logic outside its units (2,133 cells), of
  the slice assembled from its units, of ``cvh_iobridge`` and of the glue
  logic of ``cvh_top``.
- ``make synth``, ``make synth-layout``, ``make gl``, and ``make pnr`` of the
  12 slice units listed in section Results of Layout, each of which ran on
  the tree before the bank-room change of ``cvh_sf``.
