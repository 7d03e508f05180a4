# Corcovado-HN

Corcovado-HN is the directory home node of a 32-core cluster. Eight slices
each own one eighth of the physical address space, selected by an address
hash. A slice keeps an inclusive snoop filter (8,192 sets by 12 ways), 64
transaction trackers, 64 line buffers, 64 victim entries and an AXI4 master
with up to 48 reads in flight. An exclusive request to a line that no core
holds gets a permission-only grant (Grant) as soon as its snoop-filter lookup
resolves, so the requester can complete fences while its store waits for
memory data. Every later request to that line waits until the requester has
acknowledged the data.

The RTL is Verilog-2005, with SystemVerilog only in the bound checkers
(`rtl/chk/`). The mechanism is the one described in "zFENCE: Data-less
Coherence for Efficient Fences", sections 3.2 and 4.

## 1. Block diagram

```
            cluster crossbar (per slice: s_req, s_rsp, s_dat in; m_snp, m_rsp, m_dat out)
                 |            |            |                          |
   +-------------v------------v------------v--------------------------^------+
   | cvh_slice x 8                                                            |
   |  cvh_ingress --> cvh_tracker (64) --> cvh_sf  P0 P1 P2 P3 P4 ------+     |
   |   credits,        hazard CAM,          cvh_sf_store (banks, queue) |     |
   |   retry and       chains, flags,       SECDED, scrubber            |     |
   |   reservations    CompAck table        cvh_recover (set recovery)  |     |
   |                       |  ^                                  fast Grant   |
   |                       v  |                                         v     |
   |  cvh_snoop (m_snp, s_rsp)   cvh_egress (m_rsp)   cvh_dsend (m_dat)       |
   |  cvh_victim (s_dat, 64 entries, recall)   cvh_databuf (1R1W, SECDED)     |
   |  cvh_homeop (far atomics, I/O line operations)                           |
   |  cvh_mem (AXI4 master, 64 line buffers, 48 reads, retries, failed lines) |
   +------------------^----------------------|------------------------------+
                      | io_req / io_cpl       v  m_axi (one per slice)
   cvh_iobridge (s_axi, AXI4 slave)     cvh_err x 8 + cvh_regs (APB4 s_apb,
                                         irq_error, irq_timeout)
```

## 2. Documents

The documents are kept in `doc/` and are listed in the following table.

| Document | Contents |
|---|---|
| Corcovado-HN Interface Specification | the specification: ports, messages, protocol, races, errors, registers and performance targets |
| Corcovado-HN Microarchitecture | units, pipelines, internal interfaces and budgets as built |
| Corcovado-HN Verification | testbenches, reference model, checkers, coverage, test plan gate, mutants, formal proofs and CI, with their results |
| Corcovado-HN Implementation | synthesis, timing constraints, port budgets of the layout units, layout and gate level, with their results |
| Corcovado-HN Test Plan | the cover points of the test plan and the tests that reach them |
| Corcovado-HN Design Review | review findings, their fixes and the covering tests |
| Corcovado-HN Protocol Models | the two rumur models, their sizes, decisions and counterexamples |
| Register table (`doc/registers.txt`) | the register table from which `sw/gen_regs.py` generates `sw/cvh_regs.h` and `rtl/include/cvh_regs.vh` |

## 3. Features

- Eight slices with credits on every inbound lane, released only after
  snoop-filter initialization.
- Ingress with per-class buffers (read, write-evict, atomic and I/O), the
  address-hash check, per-class tracker minimums, and RetryAck and PCrdGrant
  with reservations in age order.
- Trackers with the address-hazard CAM, per-line chains replayed in arrival
  order, the busy-way query, and a CompAck table that frees a tracker whose
  only wait left is the CompAck while keeping the line hazard.
- A pool of 64 line buffers. A tracker whose memory read is out hands its
  transaction to the line buffer once its Grant is accepted and its snoop
  responses are in, and the buffer sends the CompData and takes the CompAck.
- The permission-only Grant loaded from P4 straight into the `m_rsp` output
  register, with CompData held until its Grant has been accepted.
- The snoop-filter pipeline with four one-port banks, SECDED per entry, the
  same-set interlock, a three-slot write queue with read bypass, a scrubber,
  error injection and per-entry error reports.
- Replacement and recall with a victim chosen among the ways no tracker
  holds, and the full-set retry with the reserved replay of a reservation
  holder.
- Set recovery of an uncorrectable snoop-filter entry: the set is parked,
  drained and invalidated with SnpInvalidateSet, its dirty lines are written
  to memory and the row is rewritten.
- Multicast snoops, two snoop responses or acknowledgements per `s_rsp`
  transfer, and direct core-to-core forwarding with memory fallback.
- Answers checked against the cores that owe them. A SnpRespData is judged at
  its first beat, a CompAck is taken only from the requester after its
  completion, and every other answer is dropped and recorded as PROTO code 5.
- The AXI4 memory port with an ARID per line buffer, 48 reads in flight,
  interleaved read beats, read and write retries, the failed-line table, the
  sticky poison flag, write ordering per line and WUSER poison. An R beat
  whose ID names no read in flight is dropped and recorded as PROTO code 8.
- Data buffers with SECDED per 64 bits, covering the poison bit, with
  injection and error detail.
- Far atomics (swap, add, signed and unsigned min and max, compare-and-swap,
  32 and 64 bits) executed at the home.
- The I/O-coherent bridge with INCR and WRAP bursts of every size, narrow
  transfers, writes ordered per AWID, reads in order per ARID, and full-line
  writes to unheld lines without a memory read.
- The APB4 register block with per-slice error records and counters, the
  controls of the scrubber, retries, timeouts and injection, two interrupts,
  and the identification registers ID and ID_SIZES.
- Reduced slices for layout from the parameters `TRACKERS`, `VICTIMS` and
  `MEM_READS` of `cvh_top`, linted at 16, 16 and 12 and at 8, 16 and 8, and
  tested at the first in `make test` and at the second with `LONG=1`.

## 4. Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys
with yices and bitwuzla, Python 3 and ccache. `make model` needs rumur,
`make synth`, `make synth-layout` and `make pnr-budgets` need OpenSTA and the
ASAP7 platform of OpenROAD-flow-scripts at `$FLOW_HOME`, `make pnr` needs the
flow itself, and `make gl` needs Icarus Verilog. The test command is:

```
make test
```

`JOBS` sets the parallel jobs of `make test` and `make mutants` (default 2).
`make ci` runs `.ci/run`, which installs the packages it needs, runs `make
test`, `make lint`, `make elab`, `make formal` and `make mutants`, and ends
with "N passed, N failed", in which lint, elaboration, the formal proofs and
the mutant table count as one test each. A test listed as known failing is
reported as XFAIL and is not counted only if it fails with the first error
that its entry quotes, and a listed test that passes or fails otherwise
counts as a failure. The long entries are reported as SKIP and run only with
`LONG=1`. The make targets are listed in the following table.

| Target | What it runs |
|---|---|
| `make ci` | `.ci/run`, the CI run described above |
| `make lint` | Verilator `-Wall` and slang on the design with its checkers, at the release sizes and at both reduced sizes |
| `make test` | the unit benches and the top-level suite at 256 sets, 8,192 sets and the layout configuration, then the test plan and RTL coverage checks, and with `LONG=1` also the long entries and the 8-tracker build |
| `make elab` | Yosys on the whole design and on one slice at 256 sets, failing on latches, loops, undriven or multiply driven nets |
| `make coverage` | the top-level part of `make test` in `build/coverage`, with expression points added (outside CI) |
| `make coverage-report` | the test plan and RTL figures again, from the last top-level run of `make test` (`TOP_BUILD=build/coverage` for that of `make coverage`) |
| `make mutants` | every row of `dv/mutants/table.tsv` (deliberate test bugs), each applied to a copy and run against its test |
| `make test-faults` | top-level tests against the broken unit copies of `dv/top/test_faults.tsv`, each of which must fail with its named assertion (outside CI) |
| `make model` | both rumur protocol models (outside CI) |
| `make formal` | the SymbiYosys proofs and covers of the building blocks and of the tracker, snoop filter and read unit, and their wrapper simulations (`formal-sim`) |
| `make formal-faults` | the unit proofs against the broken copies of `dv/formal/unit_faults.tsv` (outside CI) |
| `make formal-slice` | the bounded proof and covers of one slice (outside CI) |
| `make formal-slice-induction` | the two k-induction attempts of the slice proof (outside CI) |
| `make formal-slice-sim` | the slice proof wrapper in a random Verilator run of 20,000 cycles (outside CI) |
| `make formal-slice-faults` | the slice proof against the broken copies of `dv/formal/slice_faults.tsv` (outside CI) |
| `make synth` | Yosys synthesis to ASAP7 and OpenSTA timing of the slice at 8,192 and 256 sets and of the top level at the release sizes, with the report by unit at 256 sets (outside CI, hours) |
| `make synth-layout` | the same for the two reduced slices, with the report by unit at the layout configuration (outside CI) |
| `make gl` | the layout-configuration netlist in slice 0 of the top-level testbench, the cell functions and the reset from X (outside CI) |
| `make pnr-budgets` | the slice at the layout configuration synthesized by unit, and the port budgets of the layout units from it into `syn/pnr/budgets.sdc` (outside CI) |
| `make pnr` | the OpenROAD flow on ASAP7 for each unit of one slice at the layout configuration and for the top-level units `cvh_err` and `cvh_regs`, one at a time, then a judgement of every block of `cvh_top`, or only the units named in `UNITS` (outside CI, about five hours on 8 cores) |
| `make pnr-retime` | the routed units timed again at both corners with the current budget table, after a change of the table alone (outside CI) |

## 5. Measured results

The results of this tree are given in the following table. The targets of
the port figures are those of the Corcovado-HN Interface Specification,
section Performance targets. Details are in the Corcovado-HN Verification
and the Corcovado-HN Implementation.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Permission latency in an idle slice | 8 cycles | 8 cycles | `make test` (test `latency`) |
| Data latency after the last R beat in an idle slice | 6 cycles | 6 cycles | `make test` (test `latency`) |
| Requests accepted per cycle per slice under the throughput test conditions, slowest slice and mean of eight | 0.9 | 0.944 and 0.960 | `make test` (test `throughput`) |
| Set recovery, timed at the ports | 2,000 cycles | 325 cycles at most over 12 recoveries under random traffic, 61 to 284 cycles in the directed tests, 349 cycles in `err_recovery` | `make test` (tests `recover_random`, `recover_set`, `recover_two_sets`, `recover_scrub`, `recover_live_transactions`, `err_recovery`) |
| Single-bit errors, one injection per 1,000 writes into the snoop filter and the line buffer | all errors counted, no corruption | 8 of 8 counted in each, no corruption | `make test` (test `err_inject_repeat`) |
| Single-bit errors, 64 injections into each | all errors counted, no corruption | 64 of 64 in each, no corruption | `make test` (test `err_inject`) |
| Double-bit upsets of one line-buffer row and one victim row in every slice | every upset beat delivered poisoned and counted | 16 of 16 rows | `make test` (tests `dberr_buffer`, `dberr_victim`) |
| Far atomic on an unheld line, last R beat to AtomicData, with `m_dat` busy in 0.954 of the cycles, and in 0.984 with 224 reads in flight | 48 cycles, no tracker timeout | 18 cycles at most over 8 atomics in each, no timeout | `make test` (tests `atomic_mdat_busy`, `atomic_read_storm`) |
| Far atomic and one-line partial DMA write on an unheld line, last R beat to AtomicData or BRESP, with `s_dat` busy in 0.926 of the cycles | 48 cycles | 31 cycles at most over 16 operations | `make test` (test `io_sdat_busy`) |
| The same at one slice, with CompData streaming on `m_dat`, and against a burst of 96 WriteData beats on `s_dat` | 48 cycles | 16 to 18 cycles over 10 atomics with `m_dat` streaming, 29 cycles for an atomic and 27 for a partial I/O write against the burst | `make test` (unit tests `hop_mdat_busy`, `hop_sdat_busy`) |
| Line, branch and expression coverage of the RTL at 256 sets | 90 % each | 99.6 % of lines (3,221 of 3,235) and 98.5 % of branches (1,263 of 1,282) in `make test`; 98.8 % of expressions (4,116 of 4,164) in `make coverage` | `make test`, `make coverage` |
| Test plan points reached | every point | 146 of 146 | `make test` |
| Mutant rows | every row killed, or listed with its reason | 73 killed, 1 listed survivor (m59), 8 gone | `make mutants` |
| Hazard exclusion and single ownership | proved with 2 cores and 4 sets | full proofs of the tracker (2 cores, lines in 2 sets, at 2 trackers and at 4 trackers with 2 CompAck entries and 2 line buffers), the snoop filter (2 cores, 4 sets, 2 trackers) and the read unit, met | `make formal` |
| Proofs, covers and wrapper simulations in CI, `JOBS=1` | counted in the CI run below | 779 s and 875 CPU-seconds in `.ci/run`, every proof and cover passed | `make formal` |
| CI run on a clean clone | about 7,000 CPU-seconds at most, well inside two hours on two cores | not met: 7,469 CPU-seconds and 1,889 s on 8 cores, "406 passed, 0 failed", peak 5.0 GB, about its first ten minutes beside a layout run with two threads. It was not measured on two cores | `make ci` |
| Protocol models, five sizes | every size passes | all five pass, 196 s | `make model` |
| One slice at 8,192 sets and the whole top level at the release sizes, ASAP7 slow corner at 2604 ps before placement | slack 260 ps or more | slice 400,599 cells and 120 macros, +354.7 ps; whole top level 3,348,224 cells and 979 macros, +330.7 ps | `make synth` |
| One slice at the layout configuration (16 trackers, 16 victim entries, 12 reads), ASAP7 slow corner at 2604 ps before placement | slack 260 ps or more | 183,471 cells and 54 macros, +627.9 ps | `make synth-layout` |
| The same with 8 trackers, 16 victim entries and 8 reads | slack 260 ps or more | 163,312 cells and 54 macros, +605.7 ps | `make synth-layout` |
| Largest unit at the layout configuration | 40,000 cells (one layout run) | 36,052 cells (`cvh_tracker`) | `make synth-layout` |
| Gate-level netlist of the layout-configuration slice, in slice 0: cell functions, `smoke`, `random_shared`, reset from X in Icarus | every check passes | 4 passed, 0 failed, and the output of both tests the same as the RTL model's but for the netlist's own count | `make gl` |
| Layout units at 2604 ps, both corners, with the port budgets of `syn/pnr/budgets.sdc` and of `cvh_unit.sdc` | every block of `cvh_top` laid out and passing | not met. On this tree 7 of the 19 runs were laid out and all 7 pass: `cvh_sf` (+32.7 ps setup at WC, before it -17.5 ps at best), `cvh_err`, `cvh_regs`, `cvh_hop_snpbuf`, `cvh_mem_flt`, `cvh_recover` and `cvh_egress`. The other 12 slice units passed on the tree before the bank-room change of `cvh_sf` and were not laid out again, and `cvh_iobridge` has no layout unit, so `make pnr` fails | `make pnr` |

## 6. Known issues

This tree is not a release, because `make pnr` fails: `cvh_iobridge` has no
layout unit (row Layout of the I/O bridge), and 12 slice units were not laid
out again after the last RTL change (row Layout not repeated).
Every item below is a missed target, an open proof, a check not run on this
tree or a weakness found by review. The list of known failing tests holds
`dberr_home_rows` and `dberr_home_rows_l16` (row Data-buffer upsets at the top
level) and the three entries of the row Reduced sizes, and no other item is a
failing test of `make test`. `make test-faults` fails on one row (row Unit
input rules on broken driving units). The known issues are listed in the
following table.

| Item | Reason |
|---|---|
| Layout of the I/O bridge | `cvh_iobridge` is not laid out, and `make pnr` fails on it. The flow maps it to 76,404 cells and 19 macros with 7,885 ports, most of them the line data of its eight slice slots, in its own module, so it fits neither one run of 40,000 cells nor its two sub-units. Laying it out needs its slot logic split into units of the RTL. The glue logic of `cvh_slice` (2,133 cells) and of `cvh_top` is not laid out either. |
| Layout not repeated | The bank-room change of `cvh_sf` and the registered init flags of `cvh_regs` reach the input hashes of every unit. `cvh_tracker`, `cvh_sf_store`, `cvh_ingress`, `cvh_victim`, `cvh_mem_rd`, `cvh_homeop`, `cvh_databuf`, `cvh_mem_wr`, `cvh_dsend`, `cvh_io_in`, `cvh_snoop` and `cvh_hop_payload` passed on the tree before with the same RTL of their own and the same budgets, but were not laid out on this tree, so `make pnr` fails them. `cvh_sf_store` was started and stopped in its detailed route after 2 h 25 min for lack of time. A full `make pnr` takes about five hours on 8 cores. |
| Layout memory | The detailed route of `cvh_sf_store` needed 23.4 GB with five threads and passed 24.4 GB with eight, so `config.mk` caps it at four threads. It must still run alone on a machine of 24 GB. |
| Budget table of an earlier RTL | The committed port budgets were derived from the RTL before the bank-room change of `cvh_sf` and the registered init flags of `cvh_regs`. `make pnr-budgets` on this tree gives a table that differs in 12,361 of 22,701 rows, which was not adopted because every unit was laid out against the committed one, whose sides add up to the period whatever the RTL. |
| Synthesis and gate level not run again | `make synth`, `make synth-layout` and `make gl` were not run on this tree. Their figures are those of the tree before the bank-room change of `cvh_sf` and the registered init flags of `cvh_regs`. |
| CI budget | `.ci/run` took 7,469 CPU-seconds on this tree against about 7,000, of which `make test` took 5,128 against 3,592 in the last run of the tree before, whose runs were on another machine. The growth has not been examined, and the run was not repeated alone or on two cores, where it would take about an hour. |
| Tracker proof at small sizes only | The full proof is at 2 trackers with one CompAck entry and one line buffer, and at 4 trackers with 2 CompAck entries and 2 line buffers, both with one victim entry and 2 sets. The release and layout sizes are not proved. The larger size needs `m_res_ack_comp`, which the snoop-filter proof proves and `cvh_sf_chk` asserts in every simulation. |
| Slice proof | Bounded to step 22 on a tree before the answer masks, and not run again. Two of its six broken copies were not caught in the time given and three were not run. |
| Unit proof assumptions not asserted | The snoop-filter proof holds injection off and cuts the row decoder, and no unit guarantees either. The line compares and AXI read rules assumed by the tracker and read unit proofs are asserted in simulation only. |
| Unit input rules on broken driving units | 31 of the 35 unit input rules (`a_env_*`, `a_trk_*`, `a_dsend_sent_asked` and `a_snoop_ack_asked`) were seen to fire on a broken copy of their driving unit (`make test-faults`), 29 of them on earlier trees. `a_env_recover_start` did not fire in two attempts, so the target fails on its row, and `a_env_rsp_owed`, `a_env_ack_owed` and `a_env_res_snoop_some` have no row, the first two because no broken driver can make them fire. |
| Recall compare faults seen only by an assertion | `recall_low_entries` fails on each copy whose recall compare skips victim entry 0, 1, 2 or 3, but only through `a_recall_hit_any`, because the lookup's own recall compare makes the request wait and the ports show nothing. |
| Forged SnpRespFwded | The tracker takes the Fwded flag of an answer to a snoop that forwards nothing as it comes, so a core that sets it wrongly leaves its tracker in the CompAck table waiting for a CompAck that no core owes. It was found by reading the RTL, and no test sends it. With `m_res_fwd_fallback` assumed, it is the only route by which the tracker proof was seen to reach a CompAck table entry that no core owes. |
| Refused answers | A SnpRespData that arrives before its SnpRecall has gone out is accepted. A few other forged answers are recorded as code 4 rather than 5, or are covered by checkers only. |
| Coverage | Measured on the 256-set build only, without toggle coverage. Expression points are measured by `make coverage` alone, outside CI. On this tree it reached 98.8 % of them and left 48 unreached, 38 of which have not been examined. |
| Top-level mutant rows | They run on one combined copy, which was compared with single-row copies on four rows only. |
| Mutant rows whose line is gone | Eight rows no longer find their text and are kept in the table as gone. |
| Data-buffer upsets at the top level | Every reader of a line-buffer or victim row is upset at `sf256` and `l16` (tests `dberr_buffer`, `dberr_victim`, `dberr_recall`, `dberr_recovery`, `dberr_io_merge`, `dberr_home_copy`, `dberr_write_retry`). The line that a far atomic, a partial I/O write or an I/O read takes from SnpRespData, and the line of a full I/O write, cannot be upset, because INJ_CTRL with the line-buffer target does not land there (`dberr_home_rows` and `dberr_home_rows_l16` fail and are listed as known failing). RANDOM injection is not covered. |
| Plan points reached only in this design's order | O6 is reached only by holding `m_rsp_ready` low, and F19 only on lines that keep a poisoned beat. |
| Long entries | The long entries and the `l8` build (`LONG=1`) are outside CI. In one run of all 74 on this tree, every entry passed but the two `l8` entries of the known-failing list, and the two `sf256` entries ran on a build without coverage points. |
| Reduced sizes | The corner, far atomic, I/O, completion and most answer tests run at the release sizes only. `throughput` has no reduced entry, because its target and its 48 reads in flight hold at the release sizes only. Three reduced entries fail because the case they must reach does not arise. In `order_io_grant_l16` the I/O reads of the burst hold the trackers the read class could take, and in `atomic_tracker_ack_due_l8` and `mem_read_retry_limit_full_l8` the class minimums leave the read class one tracker. |
| Snoop data row error records | An error found in the snoop data rows of `cvh_hop_snpbuf` is recorded as a line-buffer error with the word, syndrome, beat and HTID of the line buffer's last read, so the record does not describe that row. Found by reading the RTL. |
| Requester obligation 12 at the ports | A CompAck held behind a request to another line, or behind one not yet sent, cannot be told at the ports from a timed hold, so the monitor reports only a CompAck that a later request for the same line has waited 4,000 cycles behind. A `txn` used again before the CompAck of its previous request is not driven, because the reference model fails it. |
| Requester wait limit of `hot_set_l8` | The test passes as listed (longest wait 11,791 cycles against 12,800), but seeds 85 to 88 reach up to 12,712, and with every reset shortened to one edge seed 84 reached 13,681. The limit is tight at the `l8` sizes. |
| Late answers in the reference model | The model checks a late SnpRespData only against the line as it was before the far atomic or I/O write that snooped it. The `late_*` tests produce late answers with two holders, one of them late, and not with three or more holders or with a poisoned copy. |
| Whole top level timed with interface logic | `make synth` times the whole top level with the interface logic of the slice under each slice instance, which has not been compared with the complete slice netlist. |
| Gate level | `make gl` puts the netlist in slice 0 only, because eight netlist slices did not build in the memory available, and runs two top-level tests on it. |
| Home operations one at a time | `cvh_homeop` serves one far atomic or I/O line operation per slice at a time, 10 to 15 cycles each. No target covers their rate. |
| Home operation bounds | The 48-cycle bounds hold only while no other home operation runs in the slice, five victim entries are free and no completion waits for its CompAck. |
| `s_dat` credit hold | A home operation's victim write can hold back `s_dat` credits for up to 13 cycles. No target covers snoop round trips under that load. |
| Orders the reference model cannot tell | When a far atomic and a partial I/O write wait on one held line, the model checks both orders until a message decides, and merges one pending I/O write at a time. |
| Recovery timing at the ports | A recovery found by the scrubber is seen only by `irq_error`, whose delay the specification does not bound, so its measured time may be short by that delay. |
| Snoop-filter injection count | `err_inject_repeat` bounds the snoop-filter writes from the lookups at the ports, because the specification does not say whether an unchanged entry is written. |
| Protocol models | Neither rumur model covers atomics, I/O or credits, and the htid rules are checked in the pipeline model only. |
| Check gaps in the flow scripts | Found by reading the scripts and left as they are. A difference between the budget table derived by `make synth-layout` and the committed one is reported, not failed. `budgets.tcl` only prints the through paths left shorter than their delay plus the pad, drops unit pins it cannot time, whose ports then keep the even split of `cvh_unit.sdc`, and stops its path search at 100,000 paths without a notice. `sta.tcl`, `budgets.tcl` and `unit_ports.tcl` link without `-no_black_boxes`, so a missing module would be timed as a black box. `rst_n` is untimed in `make synth`. The libraries of each corner are not checked by `report.py`, and the flow's reports other than the step logs are not checked for age. Slew, capacitance, fanout and antenna counts are written by the flow but are not layout criteria. Partly routed nets are found by `retime.tcl` from the extracted parasitics of driven nets, so a net without a driver is caught only when it has no wire at all (`unit_checks.tcl`). `make gl` does not map the netlist again after a change of `syn/cvh.sdc` or `syn/sta.tcl`, and `make pnr` does not run the netlist test of `make gl`. The period of 2604 ps is written in five files, and only `report.py` compares its own with the clock of `cvh_unit.sdc`. |
| Check gaps in the testbench scripts | Found by reading the scripts and left as they are. SVA cover properties are printed with their counts but not gated. Single-row mutant copies have no run on an unmutated copy to compare with. `coverage.py` skips a test plan table whose header it does not know without a notice. |
