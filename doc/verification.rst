==========================
Corcovado-HN Verification
==========================

.. sectnum::

Testbenches
===========

Unit testbenches
----------------

Each unit bench is a SystemVerilog testbench built with Verilator from
``dv/unit``. Its tests are listed in ``dv/unit/tests.txt`` by bench, test,
seed and plusargs. The I/O bridge bench keeps a list of its own, and the
register bench is run by ``dv/unit/regs/run.sh``. The benches are given in the
following table.

======================  ====================================  ========
Bench                   Design under test                     Entries
======================  ====================================  ========
``sf``                  ``cvh_sf`` with ``cvh_sf_store`` at   17
                        256 sets, with a twin of the write
                        queue that loads its data on a push
                        only
``sf_full``             the same at 8,192 sets                3
``tracker``             ``cvh_tracker`` with its flow,        9
                        entry, CompAck table and timers
``homeop``              one slice with a memory model, a      13
                        holding core and the bridge port,
                        for far atomics and I/O line
                        operations
``mem``, ``mem_pool2``  ``cvh_mem``, the second with a pool   4
                        of two reads
``regs``                ``cvh_regs`` with the error units at  script
                        256 sets, 8,192 sets and the ``l8``
                        sizes, and the check of the
                        generated headers
``iobridge``            ``cvh_iobridge``                      19
======================  ====================================  ========

Top-level testbench
-------------------

The top-level testbench, its reference model and its cover points are
described in the Corcovado-HN Test Plan, section Suite. Its entries are
listed in ``dv/tests/cases/top_tests.txt`` by name, scenario, seed, build and
options, and ``dv/top/run_tests.py`` runs them. An entry marked ``long`` runs
only with ``LONG=1``. The builds are given in the following table.

=========  ====================================  ========  ================
Build      Sizes                                 Entries   With ``LONG=1``
=========  ====================================  ========  ================
``sf256``  256 sets, 64 trackers, 64 victim      191       193
           entries, 48 reads, with line, branch
           and cover-property points
``full``   8,192 sets, release sizes, built at   3         3
           ``-Og``
``l16``    256 sets, 16 trackers, 16 victim      103       129
           entries, 12 reads (layout
           configuration)
``l8``     256 sets, 8 trackers, 16 victim       not       46
           entries, 8 reads                      built
=========  ====================================  ========  ================

At both reduced sizes the list holds smoke, every transaction-table row, the
races, the litmus tests, random traffic with and without recall,
``exhaustion``, ``exhaustion_axi``, ``retry_saturated``, ``hot_set``,
``full_set``, ``victim_full``, ``recover_random``, ``reset_mid``,
``err_inject``, ``atomic_ops``, ``atomic_after_late_compack``, ``dma_bursts``
and ``latency``. A reduced entry is named after its release entry with
``_l16`` or ``_l8`` added, and it keeps that entry's seed and options unless
the list says otherwise.

The ``l16`` build also runs every error, poison, recovery, reset and order
test of the release size, 59 entries in all. These are the ``err_*`` tests,
the three memory read retry tests, ``mem_stray_rbeat``, the poison and
data-buffer upset tests (``poison_read``, ``beat_poison``,
``beat_poison_hop``, ``dberr_poison_bit_rows``, ``inject_poison_bit``,
``dberr_buffer``, ``dberr_victim``, ``atomic_poison`` and ``dma_poison``),
every ``recover_*`` test and ``snoop_delay_invset``, every ``reset_*`` test,
and ``set_misses``, ``race_evict_recall``, ``race_queued_write``,
``order_class_pass``, ``order_class_same``, ``order_io_grant``,
``atomic_mdat_held_order`` and ``atomic_tracker_ack_due``. Five of them take
more than 10 CPU-seconds and are long (``recover_random_bp_l16``,
``recover_random_delay_l16``, ``recover_ack_table_drain_l16``,
``err_timeout_default_l16`` and ``err_inject_repeat_l16``). The other 54 run
in CI. Besides these, ``l16`` holds ``regs_id_l16``, ``dma_late_owner_l16``,
six ``refuse_*`` and ``proto_*`` answer tests, ``recall_low_entries_l16``,
``retry_queue_full_l16``, the six ``env_*_l16`` tests, ``reset_one_edge_l16``
and ``reset_one_edge_poison_l16``, the data-buffer upset tests of recall,
recovery, merge, copy and retry readers (``dberr_recall_l16`` to
``dberr_home_rows_l16``), ``requester_ack_late_l16`` and
``late_atomic_dma_l16``. Five long ``l16`` entries
(``exhaustion_full_set_l16``, ``flt_used_after_write_retry_l16``,
``mem_writeback_chain_l16``, ``dberr_syndrome_bits_l16`` and
``recover_live_victims_l16``) are in the list for the mutant rows that name
them.

The ``l8`` build also runs the seven of those tests whose case depends on the
tracker count, which sets the line buffers, the CompAck table and the
trackers the read class may take. They are ``order_class_pass``,
``order_class_same``, ``atomic_tracker_ack_due``,
``recover_ack_table_drain``, ``mem_read_retry_limit_full``,
``mem_stray_rbeat`` and ``dberr_buffer``.

The other corner, far atomic, I/O, completion and answer tests run at the
release sizes only, and so does ``throughput``. The specification applies the
throughput target to the release sizes only, and its test conditions ask for
48 reads in flight per slice, more than either reduced slice allows, so
``throughput`` has no reduced entry. On an earlier tree a trial run at
``l16`` (seed 65, not in the list) measured 0.198 requests per cycle in the
slowest slice and 0.213 as the mean of eight, and failed its own check of the
conditions, with 64.3 % snoop-filter hits against 70 % and at most 12 reads in
flight. The trial was not repeated on this tree.
``order_class_pass`` keeps as many read fillers as the read class may take,
which is every tracker less the minimums of the other three classes, and three
more. That is 60 fillers at the release size, 12 at ``l16`` and 4 at ``l8``.

Each test has a cycle watchdog, and the runner gives it a wall-clock limit,
five times longer on a build with coverage points. Tests that fail today are
listed in ``dv/tests/cases/known_failing.txt``, each with its reason and the
text of its first ERROR line in quotes, without the cycle. A listed test is
reported as XFAIL and is not counted only if its run ends in its RESULT line
with no time-out, assertion or crash, and its first ERROR line holds that
text. Any other failure of a listed test counts as a FAIL with its first
error, and a listed test that passes counts as a failure (XPASS). The runner
prints the number of XFAIL results above its summary line. On this tree the
list holds ``dberr_home_rows`` and ``dberr_home_rows_l16`` (section Test
limits) and the three reduced entries given in the following table.

================================  ======================================  ==============================
Entry                             Case the test must reach                Seen
================================  ======================================  ==============================
``order_io_grant_l16``            6 Grant trackers taken again while      0 at seeds 124, 1, 2 and 3,
                                  their read is kept by an I/O burst      against 13 at ``sf256`` seed
                                                                          124
``atomic_tracker_ack_due_l8``     an atomic served on a tracker whose     0 of 210 atomics at seeds
                                  CompAck was due                         132, 1 and 2, against 4 at
                                                                          ``l16``
``mem_read_retry_limit_full_l8``  a read that fails while the read        0 at seeds 121, 1 and 2, with
                                  limit is full and a miss waits          1 failed attempt in the
                                                                          600-cycle window, against 7
                                                                          at ``l16``
================================  ======================================  ==============================

In each of them the case that the test must reach did not arise, and no check
of a message failed. In ``order_io_grant_l16`` the 32 I/O line reads of slice
5 take the trackers that the read class could use, which the class rules allow
because the read class has no minimum. The stores to the burst lines are
therefore retried (271 RetryAcks in slice 5 against 1 at ``sf256``). At seed
124 their resent requests reach the slice from cycle 3,057 on, after the held
snoop answer that keeps the bursts open has been released at cycle 2,827, so
no store's read goes out during a burst. A copy of the test that prints the
port messages of slice 5, in a build folder, showed this. At ``l8`` the class
minimums leave the read class a single tracker. A copy of
``mem_read_retry_limit_full`` that prints the AR requests of slice 3 showed
the eight reads that fill the limit at cycles 92 to 190, one more read at
cycle 243 (the one failed attempt) and no other read until cycle 5,798, while
the test's 372 misses, sent at once, waited for that tracker. The figures in
the table and in this paragraph were taken on an earlier tree and were not
taken again. On this tree all five listed tests failed with their listed
first error in one run of ``run_tests.py --only`` with ``LONG=1``. The test
limits of the three reduced entries stay as they are, because none of them
follows from a bound of the specification.

On an earlier tree, before the CompAck check of the line buffers, thirteen
directed protocol tests were run at seeds other than their own on the
``sf256`` model, ``proto_second_dirty`` at seeds 1 to 30 and
``proto_recall_stranger`` with the eleven forged tracker answer and CompAck
tests at seeds 1 to 10 each, and all 150 runs passed. These runs were not
repeated on this tree.

Long entries
------------

The 74 long entries were run once on this tree with ``LONG=1`` and
``run_tests.py --only``, two at a time beside a layout run and other builds.
The plan and RTL coverage checks are not part of such a run.
The two ``sf256`` entries ran on a build without coverage points. The
runner's wall-clock limit was raised to 1,800 s, and the longest entry
(``random_recall_long``) took 341 s, inside the default of 600 s. 72 entries
passed and the two ``l8`` entries of the known-failing list failed, in 944
CPU-seconds together. The results are given in the following table.

==================================  =========  ====  ======  ===========
Entry                               Build      Seed  Result  CPU-seconds
==================================  =========  ====  ======  ===========
``random_shared_long``              ``sf256``  55    passed  114.8
``random_recall_long``              ``sf256``  90    passed  253.1
``race_writeback_l16``              ``l16``    31    passed  1.5
``race_evict_l16``                  ``l16``    32    passed  2.4
``race_make_unique_l16``            ``l16``    33    passed  0.8
``rsp_pair_l16``                    ``l16``    35    passed  0.7
``litmus_mp_l16``                   ``l16``    41    passed  5.2
``litmus_sb_l16``                   ``l16``    42    passed  4.4
``litmus_zfence_l16``               ``l16``    43    passed  5.1
``litmus_zfence_hold_l16``          ``l16``    44    passed  5.1
``random_private_l16``              ``l16``    51    passed  4.6
``random_shared_l16``               ``l16``    52    passed  5.3
``random_backpressure_l16``         ``l16``    53    passed  5.9
``random_recall_l16``               ``l16``    56    passed  11.2
``hot_set_l16``                     ``l16``    84    passed  13.8
``recover_random_l16``              ``l16``    84    passed  33.1
``exhaustion_axi_l16``              ``l16``    62    passed  11.6
``err_inject_l16``                  ``l16``    90    passed  8.4
``exhaustion_full_set_l16``         ``l16``    111   passed  20.8
``flt_used_after_write_retry_l16``  ``l16``    119   passed  1.0
``mem_writeback_chain_l16``         ``l16``    120   passed  0.8
``dberr_syndrome_bits_l16``         ``l16``    121   passed  2.1
``recover_live_victims_l16``        ``l16``    122   passed  2.1
``recover_random_bp_l16``           ``l16``    85    passed  39.7
``recover_random_delay_l16``        ``l16``    134   passed  30.9
``recover_ack_table_drain_l16``     ``l16``    131   passed  11.7
``err_timeout_default_l16``         ``l16``    98    passed  49.6
``err_inject_repeat_l16``           ``l16``    97    passed  14.1
``smoke_l8``                        ``l8``     1     passed  0.1
``row_rs_i_l8``                     ``l8``     11    passed  0.1
``row_rs_u_l8``                     ``l8``     12    passed  0.2
``row_rs_o_l8``                     ``l8``     13    passed  0.1
``row_rs_s_l8``                     ``l8``     14    passed  0.1
``row_rs_o_fr_l8``                  ``l8``     15    passed  0.2
``row_ru_i_l8``                     ``l8``     16    passed  0.2
``row_ru_one_l8``                   ``l8``     17    passed  0.2
``row_ru_many_l8``                  ``l8``     18    passed  0.2
``row_mu_l8``                       ``l8``     19    passed  0.2
``row_wb_l8``                       ``l8``     20    passed  0.2
``row_evict_l8``                    ``l8``     21    passed  0.2
``race_writeback_l8``               ``l8``     31    passed  1.3
``race_evict_l8``                   ``l8``     32    passed  2.1
``race_make_unique_l8``             ``l8``     33    passed  0.8
``race_grant_l8``                   ``l8``     34    passed  0.8
``rsp_pair_l8``                     ``l8``     35    passed  0.6
``litmus_mp_l8``                    ``l8``     41    passed  4.0
``litmus_sb_l8``                    ``l8``     42    passed  3.3
``litmus_zfence_l8``                ``l8``     43    passed  4.4
``litmus_zfence_hold_l8``           ``l8``     44    passed  4.2
``random_private_l8``               ``l8``     51    passed  4.5
``random_shared_l8``                ``l8``     52    passed  13.4
``random_backpressure_l8``          ``l8``     53    passed  14.6
``random_recall_l8``                ``l8``     56    passed  19.1
``random_recall_bp_l8``             ``l8``     59    passed  17.4
``full_set_l8``                     ``l8``     82    passed  0.6
``victim_full_l8``                  ``l8``     83    passed  2.0
``hot_set_l8``                      ``l8``     84    passed  31.6
``retry_saturated_l8``              ``l8``     85    passed  23.6
``recover_random_l8``               ``l8``     84    passed  39.8
``exhaustion_l8``                   ``l8``     61    passed  13.5
``exhaustion_axi_l8``               ``l8``     62    passed  17.4
``reset_mid_l8``                    ``l8``     63    passed  6.0
``latency_l8``                      ``l8``     64    passed  2.1
``err_inject_l8``                   ``l8``     90    passed  12.4
``atomic_ops_l8``                   ``l8``     92    passed  3.1
``dma_bursts_l8``                   ``l8``     101   passed  2.1
``order_class_pass_l8``             ``l8``     123   passed  1.9
``order_class_same_l8``             ``l8``     148   passed  0.2
``atomic_tracker_ack_due_l8``       ``l8``     132   failed  13.3
``recover_ack_table_drain_l8``      ``l8``     131   passed  10.3
``mem_read_retry_limit_full_l8``    ``l8``     121   failed  9.3
``mem_stray_rbeat_l8``              ``l8``     202   passed  1.4
``dberr_buffer_l8``                 ``l8``     150   passed  0.5
``atomic_after_late_compack_l8``    ``l8``     234   passed  0.2
==================================  =========  ====  ======  ===========

Reference model
---------------

The reference model takes the order of transactions on a line from the
ports. A far atomic and a partial I/O write that both wait on a held line when
its SnpUnique goes out may be served in either order, and one that arrives
after that SnpUnique is served second. The model keeps such a SnpUnique open,
collects its answers and checks both orders until a message fits only one of
them. The deciding messages are AtomicData before any write of the line
(atomic first), the first write of the line, whose data must be the atomic's
new line or the merged I/O line, and the BRESP of the I/O write on ``s_axi``
(I/O first). A run in which that first write fits both orders fails. The
model merges one pending I/O write of a line at a time.

A snooped core answers with the copy it holds when the snoop reaches it, and
in state S or O every holder has the same line. The first SnpRespData to a
SnpUnique supplies the line, and the home may then send AtomicData and write
the atomic's new line, or write the merged line of an I/O write, while another
holder has still to answer. No later request, DMA write or WriteBack of the
line is looked up before that answer, because a transaction ends only once
every snoop response has arrived and the next one on its line is looked up
after that (Corcovado-HN Interface Specification, sections Completions and
acknowledgements and Races of atomics and I/O accesses). A late answer
therefore carries the line as it was before the operation that snooped it,
and never a line that a later operation changed.
The model applies the new line of an atomic when the atomic retires, after its
last answer, so the answers to its SnpUnique, and to a SnpUnique it shares
with an I/O write while the order is open, are checked against the current
line. An I/O write is applied when its merged line is first seen, which can be
before its last answer. The model then keeps the line as it was before the
write, and a later answer must carry that line with no poison mark that the
line did not have. The current line is refused from then on.

The ``late_*`` tests leave a line in O with its owner and one sharer, or in
S with two sharers, and hold one holder's answer under requester obligation 2
until the other's copy has been used and the result written to memory. A DMA
write, a second atomic or the owner's WriteBack is then sent behind it and
must wait for the late answer, and
``late_meet_owner`` runs five rounds of an atomic and a DMA write that share
one SnpUnique. While the answer is due, each test asks the model whether it
would take the held line, the line the home has written since, the held
line with one bit changed or with a beat marked poisoned, and a second answer
of the sharer. Only the held line may be taken. Four broken copies
were run against these tests and ``dma_late_owner`` (deliberate test bugs in
a build folder). A model whose late I/O check also took the current line
failed the three tests with a DMA write answered late (``late_dma_atomic``,
``late_shared_dma`` and ``late_meet_owner``). One that compared with the
current line only failed those three and ``dma_late_owner``, and one that
applied the new line of an atomic at its AtomicData failed the six tests with
an atomic answered late. A copy of the tests in which the late answer carried
the line written since was refused at ``s_dat`` by the model in all seven
tests of one line. These were one-off runs on an earlier tree, and the copies
are not kept as rows of a fault table.

An atomic on an unheld line reads memory before it sends any message. When an
I/O line operation also reads the line during the burst, the model gives the
atomic the latest read since it was accepted, which matters only for the
retries and poison of a failed read. The new line of an atomic may be written
to memory before its AtomicData, which can wait for ``m_dat`` or for a CompAck
due to its tracker, and the model matches such a write to the atomic it
serves. It does so ahead of the I/O writes of the line, because a failed CAS
or a poisoned operand writes the line unchanged, which an I/O write can also
do. ``late_cas_held`` runs such a CAS on a line last written by DMA. A
request's SnpInvalidate is told from that of an I/O write by its
targets. ``atomic_io_meet`` runs 13 rounds in
which the holder keeps its SnpRespData about 150 cycles, and checks each
round against the two outcomes of the specification.

Requester monitor
-----------------

Requester obligation 12 is checked at the ports of every slice in every
top-level test by a monitor of the testbench, which takes nothing from the
state of the core models. Its checks are given in the following table.

==================  ==========================================================
Check               Breach
==================  ==========================================================
``txn`` in use      A request on ``s_req`` carries the core and ``txn`` of an
                    earlier request of that core that has not had its
                    completion. A request waits from its handshake until
                    Comp, CompUpgrade, AtomicData or the second CompData beat
                    with its core and ``txn`` is accepted. After RetryAck it
                    waits for its resend, which must repeat its opcode and
                    line.
Forwarded request   A SnpSharedFwd or SnpUniqueFwd that names the request
                    ends its wait when the target answers SnpRespFwded. The
                    forwarded CompData can reach the core before any port
                    shows it, so a ``txn`` used again before that answer is a
                    breach only when the answer is SnpResp.
CompAck             A later request of the core for a line has waited more
                    than 4,000 cycles while the core owes the CompAck of an
                    earlier transaction on that line. A CompAck is owed from
                    the CompData, the CompUpgrade or the SnpRespFwded of a
                    forwarded CompData until a CompAck of the core that quotes
                    its htid is accepted on ``s_rsp``.
==================  ==========================================================

The home serves the later request only after the CompAck, so a CompAck that
waits for that request, or for its completion, never arrives, and the monitor
reports it after 4,000 cycles rather than leaving it to the watchdog. The
ports do not show why a CompAck is late. A CompAck that waits for a request to
another line, or for one its core has not sent, therefore cannot be told from
a CompAck that the core holds for a time, which the core models do for as
long as a test asks. Such a CompAck is found only by the watchdog, and only if
it never arrives.

In a run on an earlier tree, whose list held 217 ``sf256`` and ``l16`` entries
that are not long, no check fired. The longest wait of a later request behind
an owed CompAck was 392 cycles, in ``requester_ack_late``, and the longest
CompAck owed was 13,360 cycles, in ``proto_ack_early_table``, whose core sent
no later request for the line. These figures were not taken again on this
tree. A ``txn`` used again while a Fwd snoop names its request is reached by
no test, because the core models rest each ``txn``.

The rule is broken on purpose in two tests through a hook of the core model,
which every other test leaves off. ``requester_breach_txn`` sends a ReadShared
twice with one ``txn``, and ``requester_breach_ack`` holds each CompAck of one
core until a later request of that core has completed, then evicts the line,
which the home holds behind that CompAck. Each passes only when the first
report of the monitor is of the expected kind, comes from the breaking core
and follows no error of an earlier cycle. The second request with one ``txn``
also breaks the reference model, so ``requester_breach_txn`` runs with
``+cvh_env_only`` and prints the errors that follow the report without
counting them.

The reference model names a transaction by its core and ``txn`` until the
transaction ends, so it fails a ``txn`` used again before the CompAck of the
request that used it, which obligation 12 allows. The core models therefore
rest each ``txn`` for 256 cycles after its completion, and such a reuse is
not driven. ``requester_ack_late`` keeps a CompAck of a Grant and CompData for
400 cycles while the same core writes the line back and reads another line
of the slice. It checks that the WriteBack is served only after the CompAck,
that each request has exactly one completion and that a second core then
reads the stored word from memory.

Bound checkers
--------------

The checkers of ``rtl/chk`` are bound to every slice by ``rtl/cvh_chk.f``, so
every top-level test of every build runs with them, as do the mutant copies.
The checkers that stand in for proof assumptions are given in the following
table.

=============================  ==================================================
Checker                        Assertions
=============================  ==================================================
``cvh_owner_chk``              single ownership of a line and the Grant hazard,
                               the properties of the slice proof (section `Slice
                               proof`_)
``cvh_tracker_env_chk``        the input rules of the tracker proof
                               (``a_env_*``), on each unit that drives the
                               tracker
``cvh_mem_rd_env_chk``         the input rules of the read unit proof, on the
                               tracker, the CompData sender and the response
                               decode
``cvh_mem_rd_hit_chk``         the line compare ``lb_line_hit``, repeated with
                               the hit and the index it names
``cvh_victim_recall_hit_chk``  the line compare ``rc_alloc_hit``, repeated in the
                               same way
``cvh_mem_axi_rd_chk``         every R beat answers an accepted AR of its ID, two
                               beats an AR with RLAST on the second, counted per
                               ID because bursts of different IDs may interleave
=============================  ==================================================

In simulation ``cvh_owner_chk`` compares only the owners that changed since
the last edge against all others, and every pair again after reset and after
a clash. The proofs keep the all-pairs compare (``FORMAL``). Both forms gave
the same flags over 300,000 cycles at 16 entries for each of two seeds and
200,000 at 64. The rules on snoop answers and CompAck are obligations of the
cores, so they are no longer asserted once a slice has recorded a protocol
error. Each of the eight assertions of the hit and AXI read checkers was seen
to fire on a broken copy of the tree (a wrong ARLEN, a reused ARID, an RID or
RLAST corrupted by the memory model, a compare that skips or misnames an
entry). These copies were deliberate test bugs in a build folder. Only
``a_recall_hit_any`` is checked again by rows of ``dv/top/test_faults.tsv``
(section `Input rules on their driving units`_), and the other copies were
one-off runs, not kept as rows.

Every assertion is disabled while ``rst_n`` is low, and a reset may last a
single rising edge. A property that compares with the cycle before therefore
counts that cycle only when it was out of reset (``a_poison_sticky`` samples
``rst_n`` with the flag in ``$past``), and a register without reset is
checked only together with its valid (``a_sf_wait_vic_known`` with a lookup
result that waits for a recall). The ``reset_one_edge`` tests run with every
checker from the first cycle after release.

Test limits
-----------

The top-level tests leave the gaps below, which are listed in short in
Corcovado-HN, section Known issues.

The 48-cycle bounds of a far atomic and of a one-line partial I/O write on a
line held by no core are measured at the ports by ``atomic_mdat_busy``,
``atomic_read_storm`` and ``io_sdat_busy``, and for the slice alone by the
unit tests ``hop_mdat_busy`` and ``hop_sdat_busy``. The bounds hold only while
no other home operation is in progress in the slice, at least five victim
entries are free and no completion naming a tracker waits for its CompAck,
and the tests check these conditions at the ports. No bound covers a DMA
read, and ``io_sdat_busy`` does not check the length of the ``s_dat`` credit
hold. Once the victim write of a home operation has waited 4 cycles, the
slice returns no ``s_dat`` credit for up to 13 cycles.

A recovery found by the scrubber is seen at the ports only by ``irq_error``,
so its measured time may be short by that delay. ``err_recovery`` arms its
upset through INJ_CTRL while a request to the set is in flight, and its time
starts at that register write. ``recover_scrub_third`` and
``recover_sf_uncorr_counted_once`` take a lookup to follow its ``s_req`` handshake
within 100 cycles and a release to follow the last SnpResp within 64 cycles,
and they hold one core's snoop answers for 800 and 600 cycles, longer than
requester obligation 2 allows. No recovery test reads the recovery counter.

``err_inject_repeat`` cannot see snoop-filter writes, so it bounds them from
the lookups at the ports, taking every pass to write its row at most once.
The bound is exact in the run but covers one injection per slice.
``dberr_buffer`` and ``dberr_victim`` upset one row of every slice at a known
position, read by CompData, far atomics on unheld lines, one-line I/O reads
and WriteBack memory writes. ``dberr_recall``, ``dberr_recovery``,
``dberr_io_merge``, ``dberr_home_copy`` and ``dberr_write_retry`` upset one
row per pass in a quiet slice, a corrected row first and then an
uncorrectable one. The rows are read by the memory writes of recall data, of
set-recovery data, of a partial I/O write merged into an upset memory row, of
the victim copies of a far atomic and a full I/O write, and of a WriteBack
whose first attempt gets SLVERR. Each pass checks the memory image and its
poison marks, the count and record of its class, INJ_CTRL.ARM and the
interrupt. A line-buffer row is chosen by holding the R channel and a victim
row written from ``s_dat`` by holding ``s_dat``. The victim copy of a home
operation cannot be held, so its beat 1 is upset with REPEAT and an interval
of two. The reference model takes the merged line of an I/O write as it
comes, so these tests mark the lost beats in its shadow once they are
written. These tests, ``dberr_buffer`` and ``dberr_victim`` also run at
``l16``.

``dberr_home_rows`` arms an upset of the line buffer before a far atomic, a
partial I/O write and an I/O read of a line that a core holds dirty, each of
which takes its line from SnpRespData, and before two full I/O writes. None of
them reads memory, and the injection never lands, so the test fails and is in
the known-failing list. ``dberr_home_rows_l16`` fails in the same way at the
``l16`` sizes. RANDOM injection and recall or recovery answers that already
carry a poisoned beat are not covered.

DB_CORR counts each row read. A far atomic and a partial I/O write may read
an upset row twice, for the operation and for the copy into the victim entry,
so their tests accept one or two counts of either class, and a partial write
that sets all 32 strobes of the upset beat also accepts none. A retried write
reads its rows once per attempt, so its corrected row must count twice and
set OVERFLOW. Every other reader must count exactly once.

Trackers, recalling victim entries, the set recovery and line buffers keep
the cores that owe them an answer or a CompAck and refuse every other answer
as PROTO code 5 (tests ``proto_*`` and ``refuse_*``). The following cases stay
open. A SnpRespData from a snooped core that arrives before its SnpRecall has
gone out is accepted. A second data beat without its first is judged by the
tracker's mask. A SnpResp that arrives with the second beat of the same core's
SnpRespData is refused and the data is taken, and no top-level test sends it,
because the reference model cannot follow the forged data, so only the
checker assertions ``a_first_one_answer``, ``a_first_verdict_kept`` and
``a_drsp_without_first`` cover it. A clean SnpRespData to the set recovery is
dropped with no record. A SnpResp or CompAck naming an occupied victim entry
that is not recalling is recorded as code 4 rather than 5, because
``cvh_snoop`` cannot see which entries are occupied.

A copy of ``cvh_victim_recall`` whose recall compare skips entry 0, 1, 2 or
3 (deliberate test bugs in a build folder) passed ``random_recall`` at seed
56, and the copy that skips entry 0 also passed ``recall_request``. Recalls
take the highest free entry, so the low entries are seldom used, and every
lookup compares its line against the recalling entries again.
``cvh_victim_recall_hit_chk`` fired on copies that skip entry 14 or 15.
These were one-off runs, not kept as rows. The copies that skip entries
0 to 3 are kept as rows of ``dv/top/test_faults.tsv``, with
``recall_low_entries`` as their test.
``cvh_mem_rd`` accepts an R beat for a buffer with no outstanding read, so a
retrying beat would set the retry bit of a free buffer. Only a memory that
breaks AXI reaches it, and no test sends one.

RTL coverage
============

Method
------

The ``sf256`` model of ``make test`` is verilated with ``--coverage-line``
and ``--coverage-user``, and its testbench is compiled with ``TB_COVERAGE``.
``make coverage`` builds the same model into ``build/coverage`` with
``--coverage-expr`` as well. Expression points make a test three to four
times slower than line points alone (``row_ru_many`` 4.2 against 1.1
CPU-seconds, ``race_grant`` 9.2 against 3.0), so they stay out of CI. The
other builds, the unit benches and the mutant copies carry no coverage
points, and no toggle coverage is taken.

Each test writes one data file into ``build/top/coverage/data``. After a run
of the whole list, ``dv/top/run_tests.py`` merges the files of the tests that
passed with ``verilator_coverage``, and ``dv/top/coverage.py`` prints the
figures by file and in total and checks them. The check fails when a figure
is below its target, when a passed test wrote no data file or when the merge
fails, and it counts as one test in the summary of the top-level suite. It
does not run for part of the list (``--only``). ``make coverage-report``
prints the figures again from the last run.

A line is reached when a procedural statement on it ran in any instance of its
module. A branch is one arm of an ``if``, ``case`` or ``?:``. A continuous
assignment carries no line point, only the arms of its ``?:``. For each
logical expression of one-bit terms, Verilator 5.052 makes one expression
point for each smallest set of term values that fixes the result, up to 32 an
expression. For ``a & b | c`` the points include ``(a==1 && b==1) => 1`` and
``(c==1) => 1``. The checkers and the testbench files are left out of the
figures. The annotated sources are written to ``build/top/coverage/annotate``,
with unreached points marked ``%000000``.

The points in the following table cannot be reached at 256 sets with the
release tracker, victim and line buffer counts, and are excluded from the
figures.

====================  ==============================  ==============================
File                  Point                           Reason
====================  ==============================  ==============================
``cvh_secded_enc.v``  functions ``data_pos`` and      constant functions, called
                      ``check_mask``                  only during elaboration
``cvh_secded_dec.v``  function ``code_pos``           constant function
``cvh_secded_w.vh``   function                        constant function
                      ``cvh_secded_check_w``
``cvh_ingress.v``     function ``depth_of``           constant function
``cvh_err.v``         function ``class_slots``        constant function
``cvh_snoop.v``       the arm of a response whose     every 6-bit index names one of
                      htid is past the last tracker   the 64 trackers
====================  ==============================  ==============================

Results
-------

Lines and branches must each reach 90 %, and so must expression points in
the build of ``make coverage``. The results are given in the following
table.

=============  ============================  ======================  ==========
Figure         Run                           Result                  Tree
=============  ============================  ======================  ==========
Lines          ``make test`` in              99.6 % (3,221 of        this tree
               ``.ci/run``, 190 passed       3,235), met
               ``sf256`` tests
Branches       the same                      98.5 % (1,263 of        this tree
                                             1,282), met
Lines          ``make coverage``, 190        99.6 % (3,218 of        this tree
               passed ``sf256`` tests        3,232), met
Branches       the same                      98.5 % (1,263 of        this tree
                                             1,282), met
Expressions    the same                      98.8 % (4,116 of        this tree
                                             4,164), met
Plan points    ``make coverage``, 293        146 of 146 reached,     this tree
               passed tests of all sizes     met
=============  ============================  ======================  ==========

``make coverage`` ran with ``JOBS=3`` at low priority, beside a layout run
and other builds. It took 2,489 s and 5,062 CPU-seconds, of
which the three builds took 675 s and the tests 3,979 CPU-seconds. The
largest process held 1.6 GB, and the whole run at most 2.8 GB in samples
taken every 10 s. It ran 297 entries and left out the 74 long ones. 294
passed, the three entries of the known-failing list outside the ``l8`` build
failed as listed, and the plan and RTL checks passed. With expression points
the model carries line points on 10 more lines, so the line totals of the
two runs differ.

The counts include the first reset, in which the registers hold random
power-up values, so an arm or a term can be reached there alone. On an
earlier tree, before expression points were added, a trial with the counts
cleared after the first reset lost 10 arms and gave 95.7 % of lines and
98.0 % of branches. The trial was not repeated on this tree.

The expression run left 48 points unreached. Ten of them are given in the
following table with the case that would reach them.

==============================  ==============================  ==================================
File and line                   Points                          Reason
==============================  ==============================  ==================================
``cvh_mem_flt.v:54``            ``update_match[k]`` true for k  a later write of a line held in
                                = 2, 4 and 5 (3 points)         entry 2, 4 or 5 of the
                                                                failed-line table
``cvh_mem_rd.v:344``            ``r_buf_id < LINE_BUFS`` false  an R beat whose ID names no line
                                                                buffer, reached only by a reduced
                                                                slice or a memory that breaks AXI
``cvh_mem_wr.v:344``            ``b_vic_id < VICTIMS`` false    a B response whose ID names no
                                                                victim entry, as above
``cvh_victim.v:366``, ``:369``  ``in_entry_known`` false (3     ``s_dat`` data whose htid names no
and ``:379``                    points)                         victim entry, unreachable at 64
                                                                entries
``cvh_victim.v:367``            ``in_trk_known`` false          ``s_dat`` data whose htid names no
                                                                tracker, unreachable at 64
                                                                trackers
``cvh_hop_snpbuf.v:69``         ``s_dat_htid < TRACKERS``       as above
                                false
==============================  ==============================  ==================================

The other 38 points were not examined. Of these, 13 are in ``cvh_regs.v``
and 12 in ``cvh_snoop.v``, and the annotated sources mark every one.

Test plan gate
==============

The plan check counts the cover points of the Corcovado-HN Test Plan from
the ``COVER`` lines of every passed top-level test after a run of the whole
list. A point with fewer hits than its count fails the check, which counts as
one test of the top-level suite. In the ``make coverage`` run on this tree,
293 passed tests reached all 146 points, with none excluded. Every point
that names tests was reached by one of them, and A3, F9 and F10 name none.

Every point is taken from the testbench models, so a point can be reached
while the RTL path behind it is not. ``order_class_same`` reaches O6 only by
holding ``m_rsp_ready`` low on every slice while the earlier request's
RetryAck waits, because the specification does not require a slice to serve
the later request meanwhile. The reference model matches a clean memory write
of a line to a pending I/O write at once, so ``dma_write_compdata`` counts F19
only for lines that keep a poisoned beat.

Mutants
=======

Method
------

Each row of ``dv/mutants/table.tsv`` is a deliberate test bug. It names a
line of the RTL, its original and its faulty text, and the test that must
fail on it.
``dv/mutants/draw.sh`` draws the lines by unit group, ``dv/mutants/faults.py``
picks the fault, and later draws only add rows. A row's text is looked for at
its line, else at the nearest line with exactly that text, and a row whose
text is found nowhere is reported as gone and kept in the table. A row is
killed only when its test fails on the faulty copy, the cycle watchdog
included. A build error, a wall-clock time-out or a missing result is no
kill and fails the run, as does a survivor not listed with its reason in
``dv/mutants/survivors.txt``. A row that leaves no result line at all, as
when its runner is killed, also fails the run.

``make mutants`` runs ``dv/mutants/run.sh`` on every row. A fault in any unit
renames code throughout the generated slice model, so a top-level copy of one
row would rebuild the whole model. The top-level rows therefore share one
combined copy, built at each size that their tests' entries name (``l16`` for
most), and the unit rows one combined copy per bench.
``dv/mutants/combine.py`` writes each row's line so that the faulty text
applies only when a selector equals the row's index, and the selector is read
from ``+mutant_select`` at time zero. It rewrites assignments and conditions
as in the following examples, for row K. A row whose line has another form
gets a build of its own.

::

   x = old;          x = (mutant_select == K) ? (new) : (old);
   if (old) begin    if (((mutant_select == K) && (new)) || ((mutant_select != K) && (old))) begin

Each test named by a combined row first runs with no row selected, and a row
whose test fails there is no kill. The copies and the selector exist only in
the build folder. In ``.ci/run`` the combined ``l16`` build waits for the
``l16`` model of ``make test`` to take its testbench objects from the
compiler cache. Verilator output depends on its thread count, so builds with
different ``JOBS`` share no model objects in the cache.

Results
-------

The results of ``make mutants`` in the ``.ci/run`` of this tree on 8 cores
are given in the following table.

========  ======  ======================================================================
Result    Rows    Note
========  ======  ======================================================================
killed    73      including m76 to m81, drawn again for the rows gone after the memory
                  port split, and m82 for m13
survived  1       m59, the reset value of the snoop buffer's read-result valid, listed
                  with its reason
gone      8       m30, m32, m33, m34, m35, m42 and m62 after the memory port split and
                  the area changes, m13 after the CompAck check of the trackers
========  ======  ======================================================================

The combined top-level copy was checked against single-row copies on four rows
only (m26, m36, m46 and m76), which cover both rewritten forms, a module
instantiated many times and two rows in one block. Each was killed on both
with the same test log.

Formal proofs
=============

Building blocks
---------------

Three building blocks are proved with SymbiYosys by k-induction with yices
through smtbmc. Each wrapper (``dv/formal/*_prop.sv``) holds the properties as
assertions and the environment as assumptions. Its cover statements run as a
task of their own to show that the states of interest are reached, because a
proof under too strong an assumption would pass without checking anything.
The proofs run in ``make formal`` and are given in the following table.

=====================  ==================  ==============================================  ======
Unit                   Size                Properties                                      Depth
=====================  ==================  ==============================================  ======
``cvh_fifo``           4 bits wide, 4 and  two tagged entries leave exactly once, in       4
                       3 entries           order and after the entries ahead of them,
                                           ``full``, ``empty`` and ``count`` agree, and a
                                           push while full is refused
``cvh_rr_arb``         4 requesters        the grant is one-hot, only to a requester and   4
                                           named by ``grant_idx``, and a held request is
                                           granted within 4 grants
``cvh_ingress_retry``  4 cores             waiting flags, head core, retry counts,         4
                                           reservation counts and ``resv_held`` equal
                                           those of a reference queue in age order
=====================  ==================  ==============================================  ======

Each passes in about a second. The tagged-entry proof is
independent of the data width. The retry queue proof assumes what
``cvh_ingress`` guarantees. A core uses only a reservation it holds, has at
most 256 retries of a class, and the slice reserves at most 64 trackers.
When a grant and the first retry of another core fall in one cycle, the
reference puts the granted core back first, which the specification leaves
open. No property of ``cvh_ingress`` itself, such as the credit limits, is
proved.

Every assertion was seen to fail on a copy of its unit broken on purpose in
the build folder (a FIFO that skips the write to one slot or pops in LIFO
order, an arbiter whose mask keeps the last winner, a retry queue that puts a
new core ahead of the granted one). The lemmas ``a_tag_order``,
``a_queued_once`` and ``a_slot_range`` concern the wrappers' own bookkeeping
and were shown to fail on a copy of the wrapper with one assumption removed.
These copies were one-off runs, not kept as rows of
``dv/formal/unit_faults.tsv``.

Unit proofs of hazard and ownership
-----------------------------------

The hazard and ownership properties are proved on the three units that
decide them, the tracker (``cvh_tracker``), the snoop-filter pipeline with
its banks (``cvh_sf`` with ``cvh_sf_store``) and the read unit that holds the
detached line buffers (``cvh_mem_rd``). Each is proved alone, at a small
size, with its inputs free under assumptions. Data values reach none of these
properties, so timers, payload registers, line data, attempt counts and the
row decoder's check bits are cut. The proofs and their covers run in ``make
formal``. The results are given in the following table, with the time of
each unit in ``make formal`` at ``JOBS=1``.

===============  ====================  ====================  =====  ==============================
Unit             Size                  Kind                  Time   Result
===============  ====================  ====================  =====  ==============================
``cvh_mem_rd``   4 trackers, 4 line    full proof,           54 s   pass, with covers reaching a
                 buffers, 2 reads, 8   k-induction at depth         hand-off, its CompData and
                 sets, 4 lines         2 with five                  CompAck, the free and a new
                                       invariants, smtbmc           read of the line in step 15
                                       with yices
``cvh_tracker``  2 trackers, 1         full proof,           30 s   pass, with covers reaching a
                 CompAck entry, 1      k-induction at depth         Grant in step 4, its hand-off
                 line buffer, 1        3 with 24                    in 7, a CompUpgrade after an
                 victim entry, 2       invariants, smtbmc           invalidation in 8, the free
                 sets, cores 0 and 1,  with yices, and              after CompAck in 9 and the
                 4 lines in 2 sets     again by abc pdr             other core's lookup of the
                                                                    line in 10
``cvh_tracker``  4 trackers, 2         full proof,           45 s   pass, with covers reaching the
                 CompAck entries, 2    k-induction at depth         same five states in the same
                 line buffers, the     3 with the same 24           steps
                 rest as above         invariants, smtbmc
                                       with bitwuzla, and
                                       again by abc pdr
                                       outside CI
``cvh_sf``       with                  full proof,           285 s  pass, with covers reaching a
                 ``cvh_sf_store``, 4   k-induction at depth         shared and a unique write by
                 sets (one row per     1 in six ranked              step 14, the first step
                 bank), 2 trackers,    tasks with 20                checked, and a unique write
                 cores 0 and 1, 16     invariants, smtbmc           after a shared one on the
                 lines in each of      with yices                   same line in step 17
                 sets 0 and 1
===============  ====================  ====================  =====  ==============================

For the read unit, ``abc pdr`` did not decide the proof in 20 minutes
without the invariants or in 300 s with them. The snoop-filter time is that
of the 8-core ``.ci/run`` of this tree (section `Continuous integration`_).
The read unit time was taken in a two-core ``.ci/run`` on an earlier tree and
was not taken again. The tracker times are CPU time on this tree, beside
other work on the machine (65 s and 105 s of wall-clock time). The 4-tracker
proof is ``dv/formal/cvh_tracker_wide.sby``, which ``make formal`` runs with
its ``prove`` and ``cover`` tasks. Its ``pdr`` task is run by hand outside CI
(``sby -f cvh_tracker_wide.sby pdr``) and passed alone in 313 s, with 202 s
of CPU time.

The smaller tracker size is the smallest at which requests of two cores
meet on one line. Its class minimums are kept by the ingress, so two
trackers are enough. The index fields of a single CompAck entry, line buffer
or victim entry are one bit wide, because a width of ``$clog2(1)`` does not
elaborate. A Yosys equivalence check of the flattened ``cvh_tracker``
(``equiv_make``, ``equiv_simple``, ``equiv_induct``) against the RTL before
that change proved all 43,759 points at the release sizes and all 14,300 at
the layout sizes. Two assumptions came with the new size. A snoop of a
result names at least one core (``m_res_snoop_some``, asserted on the snoop
filter as ``a_env_res_snoop_some``), and a buffer or victim number names an
existing entry (``m_index_range``). With one line buffer a hand-off waits
until the buffer of the previous one frees, so the random simulation of the
wrapper issues a read only while that buffer is free. With two, a read takes
the lowest buffer that is neither detached nor held by the read of another
tracker. The simulated results set ``res_rd_nofwd`` with every forward. ``make
formal-sim`` runs the simulation at both sizes for 200,000 cycles each. At 2
trackers it saw 1,334 Grants, 1,334 hand-offs and 144 CompUpgrades after an
invalidation. At 4 trackers it saw 923 Grants, 923 hand-offs and 67
CompUpgrades after an invalidation, with two CompAck entries valid in 21,974
cycles and two buffers detached in 1,727.

The 24 invariants (``a_inv_*``) were taken one by one from failing induction
steps. They tie the entry, flow and CompAck table registers to each other
and to the wrapper's records of owed answers, CompAcks and Grant windows,
and each is asserted, not assumed. Both sizes prove the same wrapper with the
same assertions and assumptions.

At 4 trackers, 2 CompAck entries and 2 line buffers the induction step
first failed on ``a_inv_holder``, and ``abc pdr`` found ``a_inv_ack_entry``
false in step 54, because the wrapper let a result ask for CompAck without a
completion that leads to one. Such a tracker settles with only its CompAck
left and moves into the CompAck table, where no CompAck reaches it. It can
then be allocated again, and with two table entries it moves in a second
time. With one entry the second write waits for room, so the smaller size
did not show it. The snoop filter asks for CompAck only for a ReadShared,
ReadUnique or MakeUnique, and only with CompUpgrade (``res_reply`` 1) or with
CompData (``res_reply`` 0) that is read at once (``res_rd_now``) or
forwarded by a core (``res_fwd_valid``, or a SnpSharedFwd or SnpUniqueFwd
snoop). The read of ``res_rd_nofwd`` is only the fallback of a forward and
does not count. The tracker wrapper assumes the rule on the result fields
(``m_res_ack_comp``), because its opcode register is cut and far atomics
and I/O line operations are not modelled. The snoop-filter proof proves the
whole rule in its ``control`` task (``a_res_ack_comp``), and ``cvh_sf_chk``
asserts it in every simulation that contains the snoop filter
(``a_env_res_ack_comp``), the snoop-filter unit bench included.

A forward also comes with its fallback read. A result that ends its lookup
and forwards (``res_fwd_valid``, or ``res_snp_valid`` with a SnpSharedFwd or
SnpUniqueFwd snoop) has ``res_rd_nofwd`` set, so that the tracker reads the
line from memory when no answer is SnpRespFwded. Without it, a tracker whose
forwarding core answers SnpResp sends no CompData and still moves into the
CompAck table. The rule is
assumed by the tracker wrapper (``m_res_fwd_fallback``), proved in the
``control`` task of the snoop-filter proof (``a_res_fwd_fallback``) and
asserted by ``cvh_sf_chk`` (``a_env_res_fwd_fallback``). The converse does
not hold, because far atomics, I/O writes and I/O reads that snoop a holder
set ``res_rd_nofwd`` without forwarding.

The four invariants added at the larger size are given in the following
table. The other 20 are unchanged.

=====================  ===========================================================
Invariant              Relation
=====================  ===========================================================
``a_inv_lb_lines``     detached line buffers hold distinct lines
``a_inv_ack_quiet``    a tracker with a CompAck entry has marked no completion as
                       sent and seen no forwarded answer, once its release has
                       cleared its flow
``a_inv_ack_path``     a looked-up tracker that waits for CompAck has its
                       CompUpgrade or forwarding snoop out or pending, or reads
                       the line into its line buffer
``a_inv_fwd_out``      a forwarding snoop that is out and still owed its answer
                       has marked its completion as sent
=====================  ===========================================================

With yices, k-induction at depth 3 at the larger size took 1,234 s of CPU time
in a run of its own, and with bitwuzla 28 s. At depth 2 its induction step
fails on ``a_inv_state_free``. The wrapper still allows a CompAck table entry
that no core owes a CompAck, because it lets a core mark an answer to a snoop
that forwards nothing as forwarded (Corcovado-HN, section Known issues, item
Forged SnpRespFwded). A cover added to a copy of the wrapper at 2 trackers
reached such an entry in step 8 without ``m_res_fwd_fallback`` and in step 12
with it. With a further assumption that allows the Fwded flag only on answers
to SnpSharedFwd and SnpUniqueFwd, the cover was not reached within 20 steps.

The snoop-filter wrapper is instantiated with 2 trackers, the fewest that
elaborate because a tracker number has at least one bit, so no RTL change
was needed. Its requests come from cores 0 and 1 and name lines of sets 0
and 1 with tags below 16 (``USED_CORES``, ``USED_SETS`` and ``USED_TAG_W`` of
``cvh_sf_prop``). Sixteen lines can fill the 12 ways of a set and still miss
in it, so the victim and recall paths stay reachable, and the scrubber still
walks all four sets. The assertions are immediate checks of the current
cycle, so that k-induction at depth 1 assumes them in the cycle before the
one it checks.

The first induction step failed on a queue slot that was valid before the end
of initialization (``a_queue_after_init``). After that, k-induction on all
assertions at once did not finish within 20 minutes. The assertions are
therefore proved in six groups, one sby task each, by k-induction at depth 1.
A task assumes the groups of lower rank in the same cycle and every other
group in the cycle before (``chformal -delay 1``). The first cycle in which
any assertion failed would then contradict the task of the lowest rank that
fails in that cycle. Each task checks in Yosys that all its own assertions
are still present, so that no task can pass with none. The tasks are given in
the following table, with their CPU time when each was run alone.

=============  ====  ====================================================  ========
Task           Rank  Assertions                                            CPU time
=============  ====  ====================================================  ========
``control``    0     ``a_one_pass_per_set``, ``a_slot_age``,               24 s
                     ``a_bank_queued``, ``a_bank_budget``, ``a_p2_slot``,
                     ``a_pass_after_init``, ``a_queue_after_init``,
                     ``a_stage_used``, ``a_res_ack_comp``,
                     ``a_res_fwd_fallback``
``store``      0     ``a_slot_row``, ``a_bank_row``, ``a_read_row``        69 s
``stage``      1     ``a_p2_row``, ``a_p3_row``, ``a_p4_row``,             61 s
                     ``a_head_one``
``drain``      2     ``a_drain_row``                                       60 s
``lookup``     2     ``a_p3_hit``, ``a_p3_miss``, ``a_p4_hit``,            22 s
                     ``a_p4_miss``
``write``      3     ``a_unique_owner``, ``a_write_u_single``,             26 s
                     ``a_write_line_once``, ``a_write_used``,
                     ``a_queue_room``
=============  ====  ====================================================  ========

The invariants are given in the following table. A row is good when it holds
no U entry with other than one core, no line in two valid ways and no valid
entry of an unused line or core.

===============================================  ===============================================
Invariant                                        Relation
===============================================  ===============================================
``a_p2_row``, ``a_p3_row``, ``a_p4_row``         the row of a pass in P2, P3 and P4 is good
``a_slot_row``, ``a_bank_row``, ``a_read_row``   every valid queue slot, row 0 of every bank after
                                                 initialization and the RAM output that P2 takes
                                                 are good
``a_head_one``, ``a_drain_row``                  a bank drains at most one slot, and the drained
                                                 row is good
``a_slot_age``                                   valid queue slots are in a strict order of age
``a_bank_queued``, ``a_bank_budget``             at most two rows of a bank are queued, and queued
                                                 rows and passes in P1 to P4 of a bank are at
                                                 most four
``a_p2_slot``                                    a P2 bypass names a valid slot
``a_p3_hit``, ``a_p3_miss``, ``a_p4_hit``,       P3 and P4 hold the lookup of their own row, the
``a_p4_miss``                                    hit way with its state and presence or no valid
                                                 entry of the tag
``a_stage_used``, ``a_write_used``               every pass and every written row stays within
                                                 the used lines and cores
``a_pass_after_init``, ``a_queue_after_init``    no pass and no queued row before initialization
                                                 ends
===============================================  ===============================================

Four earlier k-induction attempts at 8 trackers (depths 2 and 3) and one
``abc pdr`` run stayed undecided. At the new size ``abc pdr`` on the five
snoop-filter properties alone (task ``pdr``, outside CI, one thread) proved
``a_unique_owner``, ``a_one_pass_per_set`` and ``a_queue_room`` in its first
minute, and ``a_write_line_once`` and ``a_write_u_single`` were still open
when it was stopped after 60 minutes.

The properties are given in the following table.

===============  ==============================  ==============================================
Unit             Assertion                       Property
===============  ==============================  ==============================================
``cvh_tracker``  ``a_one_head``                  at most one head per line among the trackers
                                                 and the CompAck table entries
``cvh_tracker``  ``a_head_lb``                   no head and no CompAck entry on a line held by
                                                 a detached line buffer
``cvh_tracker``  ``a_head_recall``,              no looked-up head and no CompAck entry on a
                 ``a_head_recover``              recalling line or in a set past the drain of
                                                 its recovery
``cvh_tracker``  ``a_ack_line_held``             no head on a line whose completion still waits
                                                 for its CompAck
``cvh_tracker``  ``a_grant_one_head``,           from the acceptance of a Grant until its line
                 ``a_grant_no_snoop``,           buffer frees, the line has no other head, no
                 ``a_grant_no_msg``              snoop and no message of another transaction
``cvh_tracker``  ``a_grant_handoff``,            a tracker with a Grant out leaves only by its
                 ``a_handoff_after_grant``       hand-off, and only after the Grant is accepted
``cvh_tracker``  ``a_excl_after_inval``          no Grant, CompUpgrade, fast Grant or hand-off
                                                 in E or M while an invalidating snoop of the
                                                 line is unanswered
``cvh_sf``       ``a_unique_owner``              a ReadShared, ReadUnique or MakeUnique lookup
                                                 that writes U records the requester alone
``cvh_sf``       ``a_write_u_single``            a row written to the queue holds no U entry
                                                 with other than one core present
``cvh_sf``       ``a_write_line_once``           a row written to the queue holds no line in
                                                 two valid ways
``cvh_sf``       ``a_one_pass_per_set``,         no two passes of one set are in P1 to P4, and
                 ``a_queue_room``                a written row always finds a free queue slot
``cvh_sf``       ``a_res_ack_comp``              a result that ends its lookup and asks for
                                                 CompAck is of a ReadShared, ReadUnique or
                                                 MakeUnique, with CompUpgrade or with CompData
                                                 read at once or forwarded by a core
``cvh_sf``       ``a_res_fwd_fallback``          a result that ends its lookup and forwards
                                                 sets ``res_rd_nofwd``
``cvh_mem_rd``   ``a_det_owner``,                a hand-off detaches the buffer of the
                 ``a_hold_start``                tracker's own issued read, which holds its
                                                 line, and no held buffer has the line already
``cvh_mem_rd``   ``a_hold_line``,                a held buffer keeps its line and frees only
                 ``a_hold_until_ack``            after its CompData and, when asked for, its
                                                 CompAck
``cvh_mem_rd``   ``a_data_held``,                only a held buffer that has not sent asks for
                 ``a_line_alone``,               CompData, no other buffer holds a held line,
                 ``a_ar_holder``,                and an AR of a held line names its holder
                 ``a_issue_line``,
                 ``a_det_once``
===============  ==============================  ==============================================

The tracker's records of detached line buffers, recalling victim entries and
sets past their drain are free inputs. Against a recall or a recovery only
looked-up heads count, as in ``cvh_owner_chk``, because a head not yet looked
up meets the recall or the parked set at its lookup and waits. The end of a
Grant's window is taken from the free of the line buffer of its hand-off. Far
atomics and I/O line operations are not modelled in the tracker proof.

The input rules of the read unit proof are written once, in the checker
modules of ``rtl/chk/cvh_mem_rd_env_chk.sv``, which the wrapper instantiates
with ``ASSUME`` set. The tracker wrapper states its input rules again as
assumptions of its own (``m_*``), and ``rtl/chk/cvh_tracker_env_chk.sv``
asserts a matching rule (``a_env_*``) on each unit that drives the tracker.
The two lists are kept in step by hand, and two pairs carry different names
(``m_recall_waits`` and ``a_env_res_recall``, ``m_recover_parks`` and
``a_env_res_recover``). The rules of ``m_res_ack_comp`` and
``m_res_fwd_fallback`` are asserted in ``cvh_sf_chk`` instead
(``a_env_res_ack_comp`` and ``a_env_res_fwd_fallback``), so that the
snoop-filter bench checks them as well.
The snoop-filter proof needs no assumption on its tracker, victim, recovery
or register inputs beyond the cores, sets and lines in use, but it holds
injection off and replaces the row decoder by a pass-through with free error
flags, and no unit guarantees either.

Every property was seen to fail on a broken copy of its unit, listed in
``dv/formal/unit_faults.tsv`` as deliberate test bugs and run by ``make
formal-faults`` with only the listed assertions kept. A copy is caught only
when one of its listed assertions fails under exactly that name. The tracker
rows were caught by the ``pdr`` task at 2 trackers in 5 to 58 s each, the
read unit rows by a bounded run of depth 20 in 110 s together, and the first two
snoop-filter rows by ``bmc_deep`` in steps 6 and 11, in 25 s and 36 s of CPU
time. The tracker row ``ack_write_entry0`` is the exception. That copy
writes every release into CompAck entry 0, which changes nothing with one
entry. At 4 trackers ``abc pdr`` had not caught it after 10 minutes, and the
bounded task ``bmc`` of ``cvh_tracker_wide.sby`` (depth 16, bitwuzla, not in
``make formal``) caught it on ``a_ack_line_held`` in step 10, in 73 s. The
two snoop-filter rows for ``a_res_ack_comp``, a stale WriteBack or Evict and
an I/O read that ask for CompAck, were caught by ``bmc_deep`` in 30 s and
28 s. The same two breaks on a copy of the tree fail ``a_env_res_ack_comp`` in
simulation. The first fails it in the three ``sf_random`` tests of the
snoop-filter bench, whose own check fails there too. The second fails it in
seven of the thirteen tests of the ``homeop`` bench, and the snoop-filter
bench, which sends no I/O reads, passes with it. The row for
``a_res_fwd_fallback`` (``shared_fwd_no_read``), a ReadShared that snoops a
holder for its data without the fallback read, was caught by ``bmc_deep`` in
step 12, in 35 s of CPU time. The same break fails
``a_env_res_fwd_fallback`` in 13 of the 17 tests of the snoop-filter bench,
whose own check fails there too. The first two snoop-filter copies also fail
the proof of ``make formal``, ``hit_takes_free_way`` in its ``lookup`` task
(``a_p3_hit``) and ``unique_two_bits`` in its ``write`` task
(``a_unique_owner``, ``a_write_u_single`` and ``a_write_used``). No broken
copy was seen to fail first on ``a_grant_handoff``, ``a_lookup_once``,
``a_ack_one_open``, the tracker's ``a_inv_*``, the read unit's ``i_held``
and ``i_lines`` or the other snoop-filter invariants.

Input rules on their driving units
----------------------------------

Each input rule of the tracker and read unit proofs is also asserted on the
unit that drives it (``a_env_*`` in ``rtl/chk/cvh_tracker_env_chk.sv`` and
``rtl/chk/cvh_mem_rd_env_chk.sv``). ``dv/top/test_faults.tsv`` holds a broken
copy of the driving unit for each rule, as deliberate test bugs, and ``make
test-faults`` (``dv/top/run_test_faults.py``) applies each row to a copy of
the tree in a build folder, builds the named model at ``-O0`` and runs the
named test, which must fail with the named assertion. The rows run the six
``env_*_l16`` tests, which give ``+cvh_env_only``. In that mode a failed
assertion or testbench check is printed and counted but does not end the
run, and the test fails at its end, so the rule can fire after another
checker has. Verilator 5.052 applies ``$assertoff`` to every assertion
whatever scope it names, so the other checkers cannot be switched off one by
one. On the tree the six tests pass and check that the traffic they need
reached the ports.

Every row was run once in its present form, the rows of the two ``cvh_sf_chk``
rules on this tree and the others on earlier trees. Of the 33 rows for the
rules, 32 failed their test with the expected rule, and in 14 of them another
assertion fired first on the same fault. ``a_env_recover_start`` did not fire
with either of two breaks of ``cvh_recover``, so ``make test-faults`` fails on
its row. A recovery that skips its drain trips ``a_reserve_after_drain`` of
the recovery checker, but in ``env_recover_l16`` no looked-up tracker, CompAck
entry or detached buffer held a line of the set when it was taken.
``a_env_rsp_owed`` and ``a_env_ack_owed`` have no row. The tracker refuses a
snoop answer or a CompAck that no core owes under the same condition and
records a protocol error in the same cycle, and both rules are turned off once
a slice has recorded one, so no broken driver can make them fire.
``a_env_res_snoop_some`` has no row either. The rows of the two ``cvh_sf_chk``
rules break the result register of ``cvh_sf``. In ``env_res_ack_comp`` a
WriteBack that goes ahead asks for CompAck, and in ``env_res_fwd_fallback`` a
ReadUnique or MakeUnique that forwards loses its fallback read. Each failed
``env_random_l16`` with its rule as the only failed assertion, in 334 s and
231 s with the build of the copy. The four rows ``recall_skip_entry0`` to
``recall_skip_entry3`` skip one victim entry in the recall compare of
``cvh_victim_recall``. Each failed ``recall_low_entries`` at three seeds
through ``a_recall_hit_any``, in runs outside ``make test-faults``, which has
not run these rows. With the assertion stop lifted the four copies pass,
because the lookup compares the line against the recalling entries again and
makes the request wait.

Slice proof
-----------

``make formal-slice`` runs a bounded proof of ``cvh_slice``
(``dv/formal/cvh_slice_prop.sv``) outside CI, at 8 snoop-filter sets with 8
trackers, 8 line buffers, 16 victim entries, 8 reads and the 16-entry CompAck
table. The wrapper reads the RTL with ``read_slang``, and ``memory_map``
turns the RAMs and register arrays into flops, because a run with SMT arrays
spent more than five minutes in its fifth step. The slice has not been tried
at 4 sets, and the top-level suite does not run at 8 sets.

The wrapper plays cores 0 and 1 and the memory controller as a model whose
choices are free inputs, and it drives the slice only as the specification
allows a core or the memory to. Both lines used sit in set 0 (tags 0 and 1).
The limits of the model in the following table narrow the proof and are not
stated by the specification.

===============  ====================================  ==========================================
Item             Limit                                 Effect
===============  ====================================  ==========================================
Transactions     one per core and line, from the       a second request for a line before the
                 request to its CompAck                CompAck of the first, which requester
                                                       obligation 12 allows, is not covered
``txn``          the line number                       a ``txn`` used again before the CompAck
                                                       of its request, which requester
                                                       obligation 12 allows, is not covered
Operations       no atomics or I/O line operations,    far atomics and the I/O bridge are not
                 data and poison zero                  covered
Errors           scrubber, injection and timeouts      no set recovery is reached
                 off, one memory retry
Write responses  in AW order                           AXI allows responses to different IDs out
                                                       of order
Snoops           held back while the target still has  one waiting snoop per core and line
                 one waiting for the same line
Lines            two, in set 0                         no recall is reached, which needs 13 lines
                                                       in a set
===============  ====================================  ==========================================

At 8 trackers the class minimums of the other classes leave one tracker to the
read class, so a second read of a line is accepted only once the first has
handed its transaction to its line buffer or moved to the CompAck table,
which is the case the Grant hazard concerns.

The properties are the assertions of ``rtl/chk/cvh_owner_chk.sv``, which the
wrapper instantiates with the connections of its ``bind``, and four port
assertions of the wrapper. They are given in the following table.

=======  ===========================  ====================================================
Where    Assertions                   Property
=======  ===========================  ====================================================
checker  ``a_line_one_owner``         no two of a tracker with no hazard wait left, a
                                      CompAck table entry and a detached line buffer hold
                                      one line, and against a recalling victim entry or a
                                      set past its drain, no looked-up tracker does
checker  ``a_grant_line_unsnooped``,  from the acceptance of a Grant to the CompAck of its
         ``a_grant_line_no_msg``,     CompData, no snoop names the line or its set and no
         ``a_grant_line_no_data``     ``m_rsp`` or ``m_dat`` message of another
                                      transaction of the line is accepted
checker  ``a_grant_table_room``       the checker's table of Grants waiting for CompAck
                                      never overflows
checker  ``a_excl_after_inval``       no Grant, CompUpgrade or CompData in E or M is
                                      accepted while another core has not answered an
                                      invalidating snoop of the line
checker  ``a_sf_unique_owner``        a ReadShared, ReadUnique or MakeUnique lookup that
                                      writes U writes the requester's presence bit alone
wrapper  ``a_excl_port``              no exclusive grant reaches a core while the other
                                      core holds the line or owes an invalidating snoop
                                      answer
wrapper  ``a_grant_port_unsnooped``,  the Grant hazard at the ports, with the line and the
         ``a_grant_port_no_rsp``,     CompAck taken from the model
         ``a_grant_port_no_data``
=======  ===========================  ====================================================

The wrapper also asserts that every ``m_rsp``, ``m_dat`` and ``m_snp``
message is one the model expects and that no ID has more than three reads
open. Its covers are a Grant (``c_grant``), a ReadUnique Grant whose CompData
came from a line buffer and whose CompAck was sent (``c_grant_data_ack``), and
after that a message of the other core's transaction on the line
(``c_other_after_ack``). ``make formal-slice`` runs the ``bmc`` and
``cover`` tasks, and ``make formal-slice-induction`` the ``prove`` and
``prove_inv`` tasks. The results are given in the following table. They were
taken on an earlier tree, which lacked the answer masks and the answer
checks, and were not run again.

=============  ==============================  ========================================  ==========
Task           Kind                            Result                                    Time
=============  ==============================  ========================================  ==========
``bmc``        bounded, 40 steps set           no assertion fails in steps 0 to 22,      64 min
                                               stopped in step 23
``cover``      reachability, 40 steps set      ``c_grant`` in step 15 and                68 min
                                               ``c_grant_data_ack`` in step 29,
                                               ``c_other_after_ack`` not reached by
                                               step 29, stopped in step 30
``prove``      k-induction, depth 3            base case passed, the step fails          9 min 15 s
                                               ``a_line_one_owner`` from an unreachable
                                               state with three trackers of one line as
                                               heads, undecided
``prove_inv``  k-induction, depth 3, with the  base case passed, the step fails          11 min 21
               invariants of                   ``a_line_one_owner`` from an unreachable  s
               ``dv/formal/cvh_slice_inv.sv``  state with two CompAck table entries of
                                               one line, undecided
=============  ==============================  ========================================  ==========

The bounded proof says nothing about later cycles, the other 7 sets, more
than two lines or two cores, or the limits above. It does not reach the
depth of a ReadUnique miss from its Grant through its data and CompAck to the
other core's request, which its third cover would show. Closing the
induction would need invariants for the CompAck table, the line buffers, the
snoop-filter rows and the core model, which were not written. The largest
solver process, that of the cover run, peaked at 2.7 GB.

The broken copies of ``dv/formal/slice_faults.tsv`` are deliberate test bugs,
applied to a copy of the tree in the build folder. ``make
formal-slice-faults`` runs them with only the listed assertions kept. A copy
whose run takes more than 3,600 s (``--timeout``) is missed, and a
``cvh_slice.sby`` without the depth or the ``memory_map`` line that the
runner rewrites fails the copy. The results of the copies are given in the
following table.

======================  ============================  =======================  ==================
Copy                    Fault                         Expected to fail         Result
======================  ============================  =======================  ==================
``unique_two_bits``     a ReadUnique writes U with    ``a_sf_unique_owner``    caught in step 14
                        the next core's presence bit                           (10 min 26 s)
                        set as well
``lb_wait_dropped``     a request to a line held by   ``a_line_one_owner``     not caught in
                        a detached line buffer                                 steps 0 to 23,
                        neither waits nor looks up                             stopped after 55
                                                                               min
``lb_hazard_skipped``   a request to a line held by   the six Grant hazard     not caught in
                        a detached line buffer is     assertions               steps 0 to 23,
                        looked up at once                                      stopped after 40
                                                                               min
``lb_free_before_ack``  a detached line buffer frees  the six Grant hazard     not run
                        after its CompData without    assertions
                        its CompAck
``rsp_count_ignored``   a tracker counts its snoop    ``a_excl_after_inval``,  not run
                        responses as in once the      ``a_excl_port``
                        snoop is sent
``grant_table_full``    the checker's Grant table     ``a_grant_table_room``   not run
                        never finds a free slot
======================  ============================  =======================  ==================

``make formal-slice-faults`` has therefore not passed, and apart from
``a_sf_unique_owner`` no slice assertion has been seen to fail on a broken
copy.

Wrapper simulations
-------------------

``make formal-sim`` runs the wrappers of the building blocks and of the
three unit proofs in Verilator with random inputs that keep their
assumptions, which Verilator checks as assertions. The building blocks run
4,000 cycles from a fixed seed with a reset every 200 cycles. A run fails on
any assertion and when the events of its covers are never seen. It passes
only when the simulator prints ``PASS`` and exits with status 0 within 1,800
s (``SIM_LIMIT``). The wrappers
are verilated with ``--unroll-count 4``. The assumptions that hold tags and
the watched requester stable are disabled in reset, because the first
``$past`` sample of a simulation is zero.

``make formal-slice-sim`` runs the slice wrapper with the checkers of every
slice unit for 20,000 cycles at seed 7. It passes with 59 Grants, 144 snoops
and 288 data beats, and both lines complete a Grant, its data and its
CompAck. Its first run failed ``a_excl_port`` in cycle 19,512 on a fault of
the core model, which had answered a snoop and sent a WriteBack of the same
line in one cycle. The core model keeps them a cycle apart. This only forbids
input sequences, so the bounded result above, taken without that rule, holds
for this model as well.

Protocol models
===============

The two rumur models, their sizes, decisions and counterexamples are described
in the Corcovado-HN Protocol Models. ``make model`` runs both, outside CI, at
five sizes. On this tree every size passed in 196 s (msg_race 1,159,448 states
in 19 s, msg_recall 2,468,646 in 83 s, pipe_ack 65,374 in 5 s, pipe_recover
316,572 in 21 s and pipe_queue 62,719 in 16 s). The message model's recall
size runs without the silent drop of a clean copy, the pipeline model's
recovery size leaves out WriteBack, and the write-queue bound is checked with
6 sets in 2 banks. The message model names no tracker or line buffer, so the
htid rules are checked only in the pipeline model. Neither model covers
atomics, I/O or credits.

Continuous integration
======================

``.ci/run`` installs what it needs and runs ``make test``, and beside it
``make lint``, ``make elab`` and ``make formal`` one after the other at low
priority, and ``make mutants``. Lint, elab, the proofs and the mutant run each
count as one test in its last line, and every step prints its wall-clock and
CPU time. ``JOBS`` defaults to 2 in the Makefile, and ``.ci/run`` passes the
number of cores. The CI budget is no more than about 7,000 CPU-seconds, well
inside two hours on two cores and about half an hour on 8 cores.

``make lint`` runs Verilator ``-Wall`` and slang with ``-Werror`` on the
design and its checkers at the release sizes and at both reduced sizes, with
the waivers of ``dv/lint/waivers.vlt``, each of which gives its reason.
Verilator runs with its DFG passes off (``-fno-dfg``). They only simplify
logic and took about 40 % of the release-size run, and without them a loop
that is circular as a word but not bit by bit is also reported as UNOPTFLAT.
``make elab`` reads the whole design and one slice at 256 sets into Yosys
with ``read_slang --no-proc``, lowers the processes once with ``proc``, and
fails on latches, loops, and undriven or multiply driven nets.

The results of ``.ci/run`` on a clean clone with an empty HOME and compiler
cache are given in the following table.

========  ===============================  ====================================
Cores     Machine                          Result
========  ===============================  ====================================
8         alone but for its first ten      "406 passed, 0 failed", 1,889 s and
          minutes, beside a layout run     7,469 CPU-seconds, peak 5.0 GB
          with two threads
========  ===============================  ====================================

The run was not repeated on two cores for this tree. It is over the budget of
about 7,000 CPU-seconds. The last run of the tree before took 5,528
CPU-seconds alone on another machine, with 3,592 in ``make test``, and the
growth has not been examined. An earlier run on this tree, beside two layout
runs, took 2,404 s and 7,577 CPU-seconds.

The steps of the 8-core run are given in the following table.

================  ==========  ==========  ============================================
Step              Wall-clock  CPU         Note
================  ==========  ==========  ============================================
``make test``     997 s       5,128 s     unit suites 307 s, register suite 221 s,
                                          top-level suite 495 s
``make mutants``  498 s       1,074 s     82 rows
``make lint``     948 s       218 s       at low priority
``make elab``     159 s       166 s       at low priority
``make formal``   779 s       875 s       seven proofs with their covers and five
                                          wrapper simulations, ``JOBS=1``
                                          (``cvh_sf`` 487 s)
================  ==========  ==========  ============================================

Not run
=======

The following checks were not run on this tree:

- ``make formal-slice``, ``make formal-slice-induction`` and ``make
  formal-slice-faults`` (last run before the answer masks, and three slice
  fault copies never run).
- ``make formal-faults``. Its read unit rows and its first two snoop-filter
  rows were last run before the first-beat and CompAck checks of the
  trackers. Its ten tracker rows at 2 trackers and ``ack_write_entry0`` were
  last run before the tracker wrapper assumed ``m_res_fwd_fallback``, and
  each was caught.
- ``make test-faults``, whose rows other than the two of the ``cvh_sf_chk``
  rules were last run on earlier trees. It has never run the four
  ``recall_skip_entry*`` rows, and it fails on the row of
  ``a_env_recover_start``.
- ``make -C model counterexamples``, which rebuilds the eleven
  counterexamples named by the Corcovado-HN Design Review.
- ``.ci/run`` on two cores, against which the CI budget of two hours is set.
- The top-level suite at 8 snoop-filter sets, at which only the slice proof
  and its wrapper simulation run.
- The long entries in ``make test`` with ``LONG=1``. They were run with
  ``run_tests.py --only`` (section `Long entries`_).
