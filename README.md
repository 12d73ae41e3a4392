# Dunbar-TQ

Dunbar-TQ is a quantization engine for a VVC (H.266) encoder. It sits between
the forward transform and the residual coder and quantizes 4x4 to 64x64 luma
and chroma transform blocks at 8- and 10-bit depth. Six trellis lanes run
dead-zone quantization, rate-distortion optimized quantization (RDOQ), RDOQ
with sign data hiding (SDH) and dependent (trellis-coded) quantization (DQ),
followed by the normative dequantization. The RTL is hand-written
SystemVerilog for one 400 MHz clock on ASAP7.

```
 descriptors ---> [job queue + dispatcher] <--- cancels        APB4 <--> [registers + table loader] ---> AXI4 read
                        |        ^                                          | two table banks
                        |    [QP + scaling]                                 | rate rows (broadcast)
 coefficients ---> [coefficient buffer + CG readers]                        |
 (AXI4-Stream)          |                                                   v
                        +---> lane 0..5: [candidate generator] -> [ACS loop + rate estimator]
                        |                -> [survivor pages] -> [traceback] -> [group decision + SDH]
                        |                -> [dequantizer]
                        +---> [result rings + rate accountants] ---> levels, reconstruction, metrics
                                                                      (three AXI4-Streams)
```

## Features

- Job queue of 32 jobs in flight, strictly in issue order on every output
  stream, with descriptor validation, cancels of uncommitted jobs and
  table-set binding with a bank swap at a slice start. One descriptor is
  taken and one job dispatched per cycle. A job is dispatched as soon as its
  coefficient block starts to arrive, to the eligible lane slot that will
  free first, and the lane starts it when the block report follows.
- 16,384-coefficient banked coefficient buffer in 64 pages, tag-checked block
  matching with TUSER resynchronization, sums of squares per tile, the last
  possible CG found on input and the block reported 4 cycles after its last
  beat.
- QP derivation over -6(B-8) to 63 with chroma QP tables, transform-skip
  minimum QP, scaling lists resampled by nearest neighbour, and lambda in
  fixed point from a per-QP table.
- Six lanes, each with two job slots interleaved through a two-stage
  add-compare-select loop on 48-bit rate-domain costs, survivor pages in
  even-row and odd-row banks, and traceback, group decision, sign-hiding
  fix-up and dequantization at eight positions per cycle.
- Transform skip end to end: forward processing over the whole coded region
  with one coded state, left and above templates, level remapping, sign
  contexts and the inferred group flag of the last CG, in the loop and in the
  accountant.
- Normative reconstruction for the scalar, dependent and transform-skip
  forms, clipped to signed 16 bits, and D over the whole coded region.
- Exact recomputation of R and J from the final levels by a per-lane
  accountant with its own copy of the rate tables, costing each CG while the
  block's tiles are written.
- APB4 registers, interrupts and counters, and an AXI4 read master that loads
  table images into the shadow bank while jobs run.

## Layout

| Folder | Content |
| --- | --- |
| `rtl/` | RTL, one module per file, with the file list `rtl/dtq_top.f`; `rtl/check/` holds property checkers bound into units in simulation |
| `dv/` | Testbench (`dv/tb`), unit testbenches (`dv/unit`), C reference model (`dv/model`), test inputs (`dv/tests/cases`), mutant table (`dv/mutants`), coverage run (`dv/coverage`), proofs (`dv/formal`), gate-level benches (`dv/gate`) |
| `doc/` | `interface.rst`, `specification.rst`, `verification.rst`, `design_review.rst` |
| `syn/` | Elaboration checks, OpenROAD flow configuration, constraints and the layout report |
| `sw/` | Register header `dtq_regs.h` and its generator |

## Build and test

The test command is `make -j4 --output-sync=target ci` (lint, test, elab,
formal, mutants and coverage), which `.ci/run` calls. It needs Verilator with
`verilator_coverage`, Yosys with the slang front end and `yosys-abc`,
SymbiYosys with Bitwuzla, eqy, Verible, GCC, Python 3 and NumPy. The gate-level
targets also need Icarus Verilog, and synthesis and layout need the OpenROAD
flow in `FLOW_HOME`.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the whole design, and a Verible format check of every RTL and testbench source |
| `make test` | Reference-model checks, unit testbenches and the top-level test list, all from random initial state, and a 500-block quality subset |
| `make elab` | Yosys elaboration: no latch, loop, undriven or multiply driven net, no unwrapped array above 4,096 bits |
| `make coverage` | Line, branch and cover-point coverage over the top-level list and the unit testbenches |
| `make formal` | SymbiYosys proofs of job order, page ownership and survivor pages at reduced sizes |
| `make mutants` | Runs the mutant table against the named tests |
| `make quality` | 10,000 seeded blocks through `dtq_top`, J of the emitted levels against the double-precision trellis (outside CI) |
| `make synth` | OpenROAD flow synthesis on ASAP7 and post-synthesis timing: the lane alone, then the top with the lanes as black boxes, timed together (`DESIGN_NAME` selects a single unit instead) |
| `make pnr`, `make pnr-report` | Layout of one unit (`DESIGN_NAME`) and a table of every layout's cells, area, utilization, slack at both corners, DRC count and unrouted nets (outside CI) |
| `make gate-synth`, `make gate-reset`, `make gate-reset-jobq`, `make gate-smoke` | Netlist of the one-lane top, its reset from X in Icarus, the same for the job queue alone, and the `smoke` test on the netlist (outside CI) |

## Measured results

The figures below were measured in this repository by the make target named
beside each, on the RTL of commit d54e006, which is the RTL of this tree,
unless a commit is named. The targets are the requirements' figures.

This tree is not released as 1.0. A release needs every unit of the design
laid out clean at both corners, and the Known issues below say which units
are still open. The synthesized netlist of the one-lane top passes top-level
tests (section Layout and gate level).

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Sustained throughput on the fixed mix, every output ready on 90% of cycles, batches two to five of six, added over eight seeds | at least 4.0 coefficients per cycle | 4.158 over eight seeds (921,600 coefficients in 221,651 cycles); slowest seed 4.008, slowest single batch 3.581 | `make test`, test `throughput` and its `combined` line |
| The same with a scaling list on every job | at least 4.0 coefficients per cycle | 4.241 over eight seeds (921,600 coefficients in 217,302 cycles); slowest seed 4.087, slowest single batch 3.399 | `make test`, test `throughput_lists` and its `combined` line |
| Latency of a dense 16x16 block into an idle lane, first input beat to last level | at most 720 cycles | 604 cycles for every method | `make test`, tests `latency` and `latency_scalar` |
| Double-precision J within 0.1% of a double-precision trellis | 99% of 10,000 blocks | 99.88% (9,298 of 9,309 blocks of DQ, RDOQ and SDH; 11 misses printed) | `make quality` |
| Post-synthesis setup slack at 400 MHz, ASAP7 slow corner, ideal clock | at least 0 | +182.3 ps for the whole design (lane internal path to the survivor read address), hold +47.7 ps, timed in full with the top of commit 35ea3be; the top of this RTL timed with models of the lane and the accountant, every unit at or above it (table under Synthesis) | `make synth` |
| Top-level tests against the reference model | all pass | 100 passed, 0 failed, 1 known issue (`residence_ts_32x32`) | `make test` |
| Unit testbenches | all pass | 10 of 10 pass | `make test` |
| Line and branch coverage of `rtl/` | 90% each, every cover point hit | 98.5% of lines (4,917 of 4,993) and 97.6% of branches (1,843 of 1,888), 43 of 43 cover points met and 3 waived, 90 lines and 25 branches excluded | `make coverage` |
| Proofs | all pass | 8 passed, 0 failed: 3 unbounded proofs, 2 bounded at 20 and 16 steps, 3 cover runs | `make formal` |
| Mutants (30 deliberate one-line faults) | every one killed, at most two waived | 28 killed, 1 proved equivalent by eqy (m24), 1 waived (m53) | `make mutants` |
| Layout at 400 MHz, both corners | routed, no DRC, no negative slack | 10 units and parts complete and clean (table under Layout and gate level); `dtq_job_queue` not finished after two attempts; 6 more global-routed only or stopped at pin placement; the larger units not laid out | `make pnr`, `make pnr-report` |

The throughput tests run six shuffled batches of the fixed mix back to back.
Each seed's line divides the coefficients of batches two to five by the
cycles between the last beats of the first and fifth batches, and the
`combined` line of `dv/tests.list` adds coefficients and cycles over the
eight seeds, which is the figure held to 4.0. Single seeds of `throughput` span 4.008 to
4.376 and single batches fall to 3.581, so one seed of six batches says
little on its own. The same eight seeds gave 3.926 combined before the three
changes described next.

The residence of a dense 32x32 DQ job in an idle design (test
`residence_32x32`, which holds the budgets of the verification plan) is 64
cycles of input, 7 from the last input beat to the first loop position
(budget 8), 2,047 in the loop, and 180 from the last loop position to the
metric beat (budget 200): 17 to the traceback hand-off, 22 to the first
level beat, 139 of level beats and 2 to the metric beat. Three changes gave
this. Traceback reads a row pair of the survivor memory per cycle and follows
eight stages per cycle, with the group decision and the dequantizer at the
same rate. The rate accountant takes each result tile as the lane writes it
and costs a CG once its right and below neighbours are in, so its result
follows the block summary by 23 cycles at most. A job is dispatched once its
block's first beat is matched, and the lane starts it when the block report
comes 4 cycles after the last beat.

### Synthesis

`make synth` builds the whole design bottom up, because six flattened lanes
do not fit this machine's memory. The lane and the rate accountant are
synthesized alone (the accountant has no parameters, so one netlist serves
its six instances), then the top with both as black boxes, and the three
netlists are linked and timed together at the slow corner with an ideal
clock. The flow maps logic with its own ABC pass even with
`SYNTH_ARGS = -noabc`, which only skips Yosys's own quick mapping, so the
cell counts are of mapped ASAP7 cells. The table below gives the sizes of
the netlists of this RTL (the lane synthesized at commit 0736558 and the
accountant at commit 1f3a50a, whose RTL of those units is unchanged since,
and the top at commit d54e006).

| Part | Cells | Area | Macros |
| --- | --- | --- | --- |
| Top, own logic | 267,058 | 79,947.6 um2 | 4 `fakeram7_256x256`, 8 `fakeram7_256x32`, 114 `fakeregfile_128x64` |
| Lane, one of six | 667,068 | 97,763.5 um2 | 50 `fakeregfile_128x64` |
| Rate accountant, one of six | 148,430 | 21,578.7 um2 | 14 `fakeregfile_128x64` |
| Whole design | 5,160,046 | 796,000.8 um2 | 498 `fakeregfile_128x64`, 4 `fakeram7_256x256`, 8 `fakeram7_256x32` |

The whole design meets 400 MHz with +182.3 ps of setup slack, and hold is
met at +47.7 ps. The timing step of `make synth` (`syn/sta.tcl` on the three
linked netlists) gave these figures on the top of commit 35ea3be with the
same lane and accountant netlists. The top was synthesized again at commit
d54e006, whose job queue drives the cancel counter from the cancel match
(one register and one port more), and timed with extracted timing models of
the lane and the accountant, because the full run needs 14.5 GB, which the
layouts running beside it left no room for. That run reports every unit of
the top positive (table below) and the worst top path into a lane at +431.9
ps, as before, and the worst path of the design is inside the lane, whose
netlist is unchanged. The full step lists only the units among its worst
20,000 endpoints, so the figures of the other units in the table come from
the timing-model runs and from the lane and the accountant timed alone.
These agreed with the full run of 35ea3be to 0.1 ps on the paths both
report. The recovery checks of the unbuffered reset tree are reported apart
from the clock group, because the flow builds that tree only after
placement.

| Unit | Worst setup slack | Endpoint |
| --- | --- | --- |
| `u_lane/u_survivor` | +182.3 ps | survivor `raddr_in` from the slot state |
| `u_lane/u_rate_est` | +335.6 ps | `b_q` from a rate RAM read |
| Lane inputs | +431.9 ps | `abandon_job_i` through the slot match and the traceback to the survivor read address |
| `u_coef_buf` | +502.4 ps | a walker's `skipped_q` |
| `u_qp_scale` | +547.5 ps | `s5_q` |
| `u_output` | +556.8 ps | the metric unit's `part_q` |
| Ports | +583.1 ps | `desc_ready_o` |
| `u_lane/u_trellis` | +622.5 ps | `u_rec/surv_rec_o` |
| `u_regs` | +750.7 ps | `counter_q` |
| `u_lane/u_dequant` | +798.6 ps | `s3_err_q` |
| `u_job_queue` | +879.7 ps | `credits_q` |
| `u_table_store` | +891.0 ps | `sl_dc_rd_q` |
| `u_lane/u_group_dec` | +931.1 ps | `u_cost/c2_sp_q` |
| `u_lane/u_cand_gen` | +959.5 ps | `s2_sq_q` |
| `u_table_loader` | +967.7 ps | `tbl_wr_o` |
| `u_lane/u_traceback` | +1,105.3 ps | `u_out/hdr_q` |
| Rate accountant, own paths | +1,186.2 ps | `u_tile/e_rate_q` |

The previous whole-design run (lane of commit c8fcae1, top and
accountant of commit 1f3a50a, linked in full, 14.5 GB for the timing) missed
400 MHz by -899.7 ps at 3,239 endpoints. Every failing path started at the
dispatcher's offer register and ran through the abandon broadcast, which the
job queue formed from the offer with a compare per job and a 32-entry
priority encoder (1,377 ps) and sent to six lanes and six accountants. In a
lane it reached the survivor memory's read address through the slot's entry
match and the traceback's page select, and in the output unit the metric
arbiter's grant through the accountants' result valid. The broadcast now
leaves the job queue from a register, one cycle later, with one kept
register copy per lane (commits 4604af6 and 35ea3be). The lane took 1 h 38
min and the top 24 min on a loaded machine, and the lane 1 h 0 min on the
second run.

The units below were synthesized alone (`make synth DESIGN_NAME=<unit>`) on
the commit named beside each, and each meets 400 MHz.

| Unit | Cells | Worst setup slack | Commit |
| --- | --- | --- | --- |
| `dtq_output` with two lanes (`SYNTH_LANES=2`) | 357,020 with 63 `fakeregfile_128x64` | +422.0 ps at a port; +904.5 ps at the ring read copy register, the path that failed at -166.1 ps before | 1f3a50a |
| `dtq_traceback` | 37,239 | +320.1 ps on a port path, +952.3 ps inside | 50e1047 |
| `dtq_survivor_mem` | 7,411 with 36 `fakeregfile_128x64` | +91.7 ps at a macro write address | bcbcaf3 |
| `dtq_group_dec` | 133,490 | +768.1 ps | edec7a4 |
| `dtq_dequant` | 62,672 | +821.1 ps | 388568b |
| `dtq_lane_slot` | | +563.9 ps at a port | 97998e8 |
| `dtq_trellis` | 195,960 | +177.6 ps | 66f6c4b |
| `dtq_rate_est` | 145,085 with 14 `fakeregfile_128x64` | +115.7 ps | 66f6c4b |
| `dtq_trellis_ts` | 17,765 | +777.9 ps | 66f6c4b |

### Layout and gate level

Each unit is laid out alone by `make pnr DESIGN_NAME=<unit>` from
`syn/config.mk` and `syn/constraint.sdc`, at 400 MHz with the slow (WC) and
fast (BC) corners. Port delays are taken from the clock pin of one flip-flop
of the unit, because the neighbouring units launch and capture on the same
clock tree. `make pnr-report` reads each layout's reports and gives the
table below. The units were laid out on the RTL of commit 4fbb93f
(`dtq_trellis_ts` and `dtq_survivor_mem` on commit c8fcae1), which for each
of them but the job queue is the RTL of this tree. The job queue has since
gained the `cancel_done_o` register and port. Cells are the standard cells of the final
layout, or after global routing where the layout did not finish. Wall time
is the sum of the flow steps, and peak memory is that of the largest step.

| Unit | Cells | Utilization | Setup WC / BC | Hold WC / BC | DRC | Unrouted | Wall time, peak memory | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `dtq_trellis_ts` | 18,123 | 41.0% | +303.9 / +856.2 ps | +81.7 / +37.0 ps | 0 | 0 | 1.91 h, 7.0 GB | complete |
| `dtq_survivor_mem` | 16,669 and 36 macros | 42.3% | +165.9 / +607.2 ps | +99.0 / +35.8 ps | 0 | 0 | 1.53 h, 11.3 GB | complete, second attempt |
| `dtq_traceback` | 38,874 | 42.2% | +89.2 / +592.5 ps | +86.8 / +39.1 ps | 0 | 0 | 1.26 h, 12.3 GB | complete |
| `dtq_out_ring` | 12,338 and 16 macros | 42.7% | +511.4 / +1,169.0 ps | +69.0 / +9.5 ps | 0 | 0 | 0.80 h, 6.5 GB | complete, second attempt |
| `dtq_acct_settle` | 8,296 | 44.9% | +504.8 / +772.7 ps | +84.2 / +38.5 ps | 0 | 0 | 0.42 h, 6.0 GB | complete, second attempt |
| `dtq_trellis_rec` | 9,162 | 43.0% | +303.6 / +1,449.0 ps | +71.1 / +32.4 ps | 0 | 0 | 0.99 h, 2.7 GB | complete |
| `dtq_table_loader` | 6,028 | 46.9% | +815.2 / +956.7 ps | +87.6 / +39.0 ps | 0 | 0 | 0.34 h, 2.3 GB | complete |
| `dtq_cand_setup` | 4,109 | 42.9% | +463.3 / +719.6 ps | +94.7 / +46.4 ps | 0 | 0 | 0.34 h, 1.9 GB | complete |
| `dtq_regs` | 2,605 | 45.3% | +410.7 / +724.5 ps | +84.6 / +37.8 ps | 0 | 0 | 0.16 h, 1.7 GB | complete |
| `dtq_out_done` | 305 | 55.6% | +1,506.2 / +1,640.5 ps | +100.2 / +46.2 ps | 0 | 0 | 0.08 h, 0.9 GB | complete |
| `dtq_job_queue` | 33,745 and 3 macros | 26.7% | +49.6 ps after global route | +39.4 ps after global route | | | 0.90 h, 12.3 GB | detailed route killed by the kernel at 12.8 GB, at 60% of its first pass; second attempt with this floorplan |
| `dtq_lane_slot` | 11,961 | 35.0% | +374.6 ps after global route | +43.7 ps after global route | | | 0.30 h, 0.6 GB | global route without overflow, detailed route not run |
| `dtq_qp_scale` | 17,428 | 41.2% | +200.8 ps after global route | +39.3 ps after global route | | | 0.22 h, 0.7 GB | global route without overflow, detailed route not run |
| `dtq_table_store` | 19,643 | 42.4% | +614.9 ps after global route | +49.3 ps after global route | | | 0.27 h, 0.9 GB | global route without overflow, detailed route not run |
| `dtq_acct_cg` | 26,807 | 41.6% | +265.1 ps after global route | +40.9 ps after global route | | | 0.61 h, 1.0 GB | global route without overflow, detailed route not run |
| `dtq_out_metric` | 21,546 | | +20.1 ps after global route | +4.8 ps after global route | | | 0.30 h, 0.8 GB | global route without overflow, detailed route not run |
| `dtq_out_tile_stream` | 13,186 synthesized | | | | | | 0.04 h, 0.4 GB | pin placement failed: 4,492 pins on 2,604 slots |

Detailed routing is the step that limits this machine. Every step before it
stays under 1.1 GB for these units, while detailed routing grows through its
first pass to 6 to 13 GB, so it was run for one large unit at a time and
the units whose global routing converged late in the run were not routed.
The job queue's detailed route needed more than the 12.8 GB it reached; a
third attempt would need the machine to itself. Its earlier congestion came
from its pins: on a 108 um die the pin placer filled every M5 and M7 slot
along 70 um of the bottom edge with the scaling-list feed-through
(`sl_rd_list_i` and `disp_list_o`, 793 pins), beside the parameter macros.
Its die is now sized from its 3,203 pins (140 by 140 um, pins four tracks
apart) with a 6 um macro halo, and global routing converges with no
overflow. The lane slot has the same cause at a smaller scale (2,605 pins,
2,484 slots on one layer per edge), and its pins are now placed on two
layers per edge. The result ring's register files have a 50 ps hold time at
their read enable, and its first layout missed hold at the fast corner by
4.6 ps after detailed routing, so hold is repaired with a 20 ps margin,
which adds about 1,670 hold buffers and leaves +9.5 ps.

The loop (`dtq_trellis`, 195,960 cells), the rate estimator (145,085), the
group decision (133,490), the coefficient buffer (116,254), the accountant's
tile stage (`dtq_acct_tile`, 97,057), the dequantizer (62,672) and the
candidate generator are too large to route here whole, and are laid out by
their parts. Of the parts, the loop's registered transform-skip part and its
survivor record stage, the candidate generator's set-up stage and the
accountant's settle stage have been laid out. The loop's add-compare-select
and edge parts are combinational and are timed only inside the loop. The
coefficient buffer's pages, walkers and writer, the group decision's parts,
the dequantizer, the rate estimator, the accountant's tile stage and the
glue logic of the lane, the output unit and the top have not been laid out.

`make gate-reset` starts the one-lane top (`SYNTH_LANES=1`) from X in Icarus
Verilog with the platform's cell models and passes. Its 10 control outputs
(every TVALID and TREADY, `desc_ready_o`, `cancel_ready_o`, `pready_o`,
`m_axi_arvalid_o`, `m_axi_rready_o` and `irq_o`) are known from the second
reset cycle through 200 cycles after reset. `make gate-reset-jobq` makes the
same check on the job queue alone and passes for its 24 control outputs,
among them the six lane copies of the abandon and `cancel_done_o` (netlist
of commit d54e006, +141.9 ps of setup slack alone, at a port path).

`make gate-smoke` runs the `smoke` test (seed 1, random initial state) on
the same netlists in Verilator and passes against the reference model. The
test loads a table set over the AXI master and sends one 8x8 job, whose
levels, reconstruction and costs are compared, and it ends in cycle 478, as
it does on the RTL. The netlists are too large for one Yosys or Verilator
run on this machine, so the build works on parts. The lane netlist is cut
into its 24 modules and the flat top netlist into its output unit (the
unit's flip-flops and macros with their input cones) and the rest. Each
part is flattened into plain gates in its own Yosys run, and the output unit
and the five largest lane subtrees are built as separate Verilator libraries
that the testbench links. The combinational cells are simulated by the
platform's models and the flip-flops by `dv/gate/dtq_gate_seq_cells.v`.

Both runs linked the top's netlist (310,177 cells, lane black-boxed, from
`make gate-synth` on commit d54e006) with the lane's netlist (667,068
cells, from the lane step of `make synth` on commit 0736558, whose lane RTL
is unchanged in this tree). Both passed on these netlists and, earlier, on
the top netlist of commit 4fbb93f (309,648 cells). The table below gives
the cost of each gate-level step on this machine, from the run on commit
4fbb93f with the machine otherwise lightly loaded; the run on d54e006 took
16 min for the top netlist and 47 min for `make gate-smoke` beside the
layouts.

| Step | Target | Wall time | Peak memory |
| --- | --- | --- | --- |
| Top netlist, lane black-boxed | `make gate-synth` (its `gate-synth-top` step) | 15 min 4 s | 1.6 GB |
| Icarus compile of both netlists | `make gate-reset` | 2 min 2 s | 10.1 GB |
| Icarus run, 16 reset and 200 idle cycles | `make gate-reset` | 2 min 12 s | 3.6 GB |
| Cut of the top netlist | `make gate-smoke` | 1 min 12 s | 2.8 GB |
| Flattening of the 24 lane parts, one run each | `make gate-smoke` | 3 min 58 s | 2.0 GB |
| Flattening of the 2 top parts, one run each | `make gate-smoke` | 2 min 2 s | 2.3 GB |
| Verilator, 6 libraries, one run each | `make gate-smoke` | 14 min 5 s | 2.8 GB |
| C++ compile of the 6 libraries | `make gate-smoke` | 5 min 29 s | 0.6 GB per job |
| Verilator, testbench with the other parts | `make gate-smoke` | 3 min 58 s | 2.8 GB |
| C++ compile of the testbench model | `make gate-smoke` | 1 min 23 s | 0.6 GB per job |
| `smoke` test, 478 cycles | `make gate-smoke` | 7 s | 0.1 GB |

The whole `make gate-smoke` took 32 min 30 s from the synthesized netlists.
The model of commit d54e006 also passed `cancel_early`, `len_and_tid` and
`dispatch_early_block`, the last of which reads the cancel counters after
two length errors, and `methods_random` and `random_backpressure`. Tests
that wait on the lane probes cannot run on the netlist, because the
gate-level top holds those probes idle: `cancel_metric_waiting` was started
and reported traceback hand-offs that were never seen. The model of commit
4fbb93f passed nine further tests of
`dv/tests.list`, each with
its listed seed (`make gate-smoke GATE_TEST=<test> GATE_SEED=<seed>`):
`reg_access`, `access_after_reset`, `dz_offsets`, `qp_extremes`,
`len_and_tid`, `reset_mid_block`, `stale_tag_after_reset`, `methods_random`
(61 jobs, 13,914 cycles in 3 min 6 s) and `random_backpressure`. The other
tests of the list have not run on the netlist.

## Known issues

Each line gives a known issue and its reason.

- Timing: the timing step of the whole design needs about 14.5 GB, and its
  per-unit list is filled by the worst endpoints first, so part of the unit
  table comes from runs with timing models (section Synthesis). The top of
  this RTL has been timed with timing models of the lane and the
  accountant only, not in the full linked run. Synthesis is checked before placement with an ideal
  clock and no buffering, so the reset tree and the buffer trees of
  high-fan-out nets (the survivor memory's read address drives 36 macro pins
  from one gate) are in no figure, and only the slow corner is timed.
- Layout: 10 units and parts are laid out clean at both corners, and the
  rest of the design is not (section Layout and gate level). The job
  queue's detailed route did not finish in either attempt with the
  pin-count floorplan: it was stopped at 9.0 GB in the first and killed by
  the kernel at 12.8 GB in the second, while its global routing converges
  with +49.6 ps of setup slack. The lane slot, the QP and scaling unit, the
  table store, the accountant's CG stage and the metric unit converge in
  global routing but were not detail-routed, the metric unit with +20.1 ps
  of setup and +4.8 ps of hold slack after global routing. The tile stream
  has 4,492 port bits and its pin placement failed on a die sized from its
  cells. The loop, the rate estimator, the group decision, the coefficient
  buffer, the accountant's tile stage, the dequantizer and the candidate
  generator are too large to route here whole, and most of their parts
  have not been laid out. The result ring meets fast-corner hold by +9.5 ps
  with about 1,670 hold buffers.
- Gate level: the netlist of the one-lane top of this RTL has run
  `smoke` and five more tests, and that of commit 4fbb93f
  nine more tests (`make gate-smoke`); the rest of the list has not run on
  a netlist, and tests that wait on the lane probes cannot run there. The
  Icarus compile of
  `make gate-reset` needs 10.1 GB. The gate-level Verilator model simulates flip-flops with
  simplified models, and its libraries make every output depend on every
  input, so the build reports 6 combinational loops (UNOPTFLAT), each
  through a library wrapper. The lane netlist is of commit 0736558.
- A dense transform-skip 32x32 job reaches its first loop position 10 or
  11 cycles after its last input beat, over the 8-cycle budget of a dense
  1,024-coefficient job (test `residence_ts_32x32`, a known issue), because
  its first tile is read from the coefficient SRAM rather than from the
  register of the last top tile, which only serves transform-coded blocks.
  Its residence after the loop is 180 cycles, within the 200-cycle budget.
- The coefficient buffer's register of the last top tile holds one tile. If
  another block ends within a few cycles before a dense block's read
  request, the first tile comes from the SRAM and that block misses the
  8-cycle budget from its last input beat. The budget also assumes an idle
  slot.
- A cancel is honoured until the job's first tile beat is offered, which
  with forward tile writes is early in its traceback, so most cancels that
  arrive during a traceback are dropped as committed.
- From random initial state, the outputs between power-on and the first
  clock edge are not checked, because the simulator treats an asynchronous
  reset as an edge and logic behind a synchronizer flop that starts at 0
  clears only on the first clock edge (verification plan, Limitations).
- Coverage: C7, C10 and C41 cannot be seen at the ports and are waived in
  `dv/coverage/exclusions`. The RTL cover property `ReportWhileOffered`
  (`dtq_lane_slot`) has no hit although `dispatch_report_offer` aims at it,
  and `CoverDispOfferHeld` is hit only in the job-queue unit testbench,
  because at the top an offer is taken in its first cycle by the dispatch
  rules, so neither can be reached there. The
  unit coverage builds use `-O1`, because GCC 12 crashes at `-Os` on the
  lane testbench's largest function. The lines and branches not hit are
  listed in the verification plan, section Coverage.
- Formal: the dispatch order and dispatch progress properties are proved to
  a bounded depth only (20 steps with two jobs, 15 with four), the output
  unit has no proof, and the lane side of the dispatch handshake is checked
  in simulation only.
- Mutant m53 is waived: its line drives only a cover point inside the
  assertion block of the dispatcher. Rows m44 to m54 were drawn to bring the
  table back to 30 after eleven rows left with their lines.
- Quality: the double-precision trellis and the C model come from one reading
  of the specification. Misses gather at a small cost binary point (large
  coefficients below about QP 10), which the random mix holds few of.
- The unit testbenches were written by the designers of their units, from the
  specification. Only the top-level testbench, the reference model and the
  double-precision trellis were written without reading the RTL, except that
  the precondition of `chain_small` (the next block's data must be in time)
  was restated with the block report when dispatch moved ahead of the last
  input beat.
