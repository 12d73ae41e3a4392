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
  beat. The top and first tiles of the latest whole block are held in
  registers, so a dense block's first tile reaches its lane without an SRAM
  read in either scan direction.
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
- Joint Cb-Cr residual quantization (TuCResMode 1, 2 and 3 with the
  picture's CSign): the coefficient writer forms the joint block from the Cb
  and Cr tiles of one stream block (2N beats), rounds each joint coefficient
  and keeps its rounding remainder (3 bits) beside it in the coefficient
  buffer. The remainder travels with its coefficient through the lane, so
  every decision (candidate levels, zero and skip-edge distortions, the cost
  binary point, sign hiding and the sign of every level) is taken on the
  exact joint value in fixed point with 6 fraction bits. The QP unit derives
  Qp'CbCr from the image's CbCr table in the standard's order, takes lambda
  at Qp'Cb (modes 1 and 2) or Qp'Cr (mode 3) and weighs the inverse lambda
  and distortion scale by 2 or 5/4. The output unit reports D as the two
  components' exact error in the transform domain, formed from the lane's
  energy and remainder sums and the writer's totals, with the joint and
  saturation bits on the metric beat (saturation in modes 1 and 3 only).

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
| `make pnr`, `make pnr-report` | Layout of one unit (`DESIGN_NAME`) and a table of every layout's cells, area, utilization, slack at both corners, DRC count, unrouted nets and pins over the maximum slew and capacitance limits (outside CI) |
| `make gate-synth`, `make gate-reset`, `make gate-reset-jobq`, `make gate-smoke` | Netlist of the one-lane top, its reset from X in Icarus, the same for the job queue alone, and the `smoke` test on the netlist (outside CI) |

## Release 1.0

Release 1.0 of Dunbar-TQ is the tree of commit 6c98be5. This tree adds
joint Cb-Cr quantization, whose closure has not been done (section Joint
Cb-Cr quantization), so the statement below is that of release 1.0. It has
the features above but joint Cb-Cr quantization and meets
every target of the requirements that could be measured here but the layout of
the whole design, each with its figure, the make target that measured it and
the commit in section Measured results. `.ci/run` passes on a clean clone of
commit 6c98be5, whose code and tests are those of this tree, in 12 min 21 s at
a peak of 8.2 GB. Its sign-off is not complete. The items below are unmet, not
waived, and each is described again under Known issues.

| Sign-off item | State |
| --- | --- |
| Layout of every unit at both corners | 23 units and parts are laid out clean. The loop, the rate estimator, the group decision, the coefficient buffer, the accountant's tile stage and the candidate generator are not laid out whole (too large for this machine's 23 GB, or, for the candidate generator, not attempted), and the glue logic of the lane, the output unit and the top has no layout of its own. Their paths meet the +400 ps synthesis margin that stands in for a layout (section Layout and gate level, with their global-route figures and the memory measured). |
| Maximum slew in the layouts | Not checked by `make pnr-report`. The job queue has 10 pins and the survivor memory one above the 320 ps limit, by up to 45 ps. |
| Timing after placement of the whole design | Not run. The whole design is timed after synthesis only, at the slow corner with an ideal clock. |
| Gate level | The one-lane netlists of this RTL pass the reset check and 72 of the 87 test names of the list. Tests that wait on the lane probes cannot run on a netlist, and the gate-level model is of the one-lane top. |
| Proofs | The dispatch order and progress properties are proved to a bounded depth only, and the output unit has no proof. |

The waivers of this release are those of the requirements' rules, each with
its reason under Known issues: mutant m53, and the coverage points C7, C10
and C41, which cannot be seen at the ports. No check of `.ci/run` is
skipped.

## Measured results

The figures below were measured in this repository by the make target named
beside each. `make test`, `make coverage`, `make formal` and `make mutants`
ran in `.ci/run` on a clean clone of commit 6c98be5. The other figures name
their commit, whose RTL is that of this tree, but for assertions of the
coefficient buffer that synthesis does not read. The targets are the
requirements' figures.

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Sustained throughput on the fixed mix, every output ready on 90% of cycles, batches two to five of six, added over eight seeds | at least 4.0 coefficients per cycle | 4.135 over eight seeds (921,600 coefficients in 222,881 cycles); slowest seed 3.935, slowest single batch 3.420 | `make test`, test `throughput` and its `combined` line |
| The same with a scaling list on every job | at least 4.0 coefficients per cycle | 4.236 over eight seeds (921,600 coefficients in 217,564 cycles); slowest seed 4.082, slowest single batch 3.720 | `make test`, test `throughput_lists` and its `combined` line |
| Latency of a dense 16x16 block into an idle lane, first input beat to last level | at most 720 cycles | 606 cycles for every method | `make test`, tests `latency` and `latency_scalar` |
| Double-precision J within 0.1% of a double-precision trellis | 99% of 10,000 blocks | 99.88% (9,298 of 9,309 blocks of DQ, RDOQ and SDH; 11 misses printed) | `make quality` on f1ded8b (5 min 32 s) |
| Post-synthesis setup slack at 400 MHz, ASAP7 slow corner, ideal clock | at least 0; the architecture's margin of +400 ps at every endpoint in a unit not laid out clean | +567.7 ps for the whole design, at a port (`desc_ready_o`), and +583.8 ps at the worst internal endpoint (the loop's stage 1 register); every unit at or above +567.7 ps; hold +47.7 ps | `make synth` on f1ded8b (full linked timing, table under Synthesis) |
| Top-level tests against the reference model | all pass | 102 passed, 0 failed, no known issue | `make test` |
| Unit testbenches | all pass | 10 of 10 pass | `make test` |
| Line and branch coverage of `rtl/` | 90% each, every cover point hit | 98.3% of lines (5,001 of 5,087) and 97.7% of branches (1,876 of 1,921), 43 of 43 cover points met and 3 waived, 90 lines and 25 branches excluded | `make coverage` |
| Proofs | all pass | 8 passed, 0 failed: 3 unbounded proofs, 2 bounded at 20 and 16 steps, 3 cover runs | `make formal` |
| Mutants (30 deliberate one-line faults) | every one killed, at most two waived | 28 killed, 1 proved equivalent by eqy (m24), 1 waived (m53) | `make mutants` |
| Layout at 400 MHz, both corners | routed, no DRC, no negative slack | 23 units and parts complete and clean, among them the traceback, survivor memory and job queue of this RTL and the coefficient buffer's four parts; the dequantizer whole; the loop, rate estimator, group decision, coefficient buffer, accountant's tile stage and candidate generator not laid out whole, and not met as a whole (section Release 1.0) | `make pnr`, `make pnr-report` on the commits in the layout table |

The throughput tests run six shuffled batches of the fixed mix back to back.
Each seed's line divides the coefficients of batches two to five by the
cycles between the last beats of the first and fifth batches, and the
`combined` line of `dv/tests.list` adds coefficients and cycles over the
eight seeds, which is the figure held to 4.0. Single seeds of `throughput`
span 3.935 to 4.362 and single batches fall to 3.420, so one seed of six
batches says little on its own. The figure was 4.158 before the traceback's
survivor reads were registered for timing (section Synthesis). Each read now
reaches the survivor memory a cycle after it is decided, which adds a cycle
between the last beat of a block and the first beat of the block queued
behind it in the traceback, and a cycle from the hand-off of a block to an
idle traceback to its first beat. The eight seeds moved by -117 to +779
cycles each, unevenly, which suggests that the extra cycle also changes
the order of dispatch.

The residence of a dense 32x32 DQ job in an idle design (test
`residence_32x32`, which holds the budgets of the verification plan) is 64
cycles of input, 8 from the last input beat to the first loop position
(budget 8), 2,047 in the loop, and 180 from the last loop position to the
metric beat (budget 200). The test's intervals after the loop are 17 cycles
to the traceback hand-off, 23 more to the first level beat, 139 level beats
and 2 cycles from the last level beat to the metric beat. The test runs the
job on both phases of the slots' alternating issue turns, and the 8 cycles
before the loop are those of the worse phase (7 on the other). A dense
transform-skip 32x32 of each method (test `residence_ts_32x32`) takes 8 and
7 cycles before the loop on the two phases and 181 after it, because the
coefficient buffer now holds the first tile of the latest whole block as
well as its top tile, so a forward walk starts without an SRAM read.

### Synthesis

`make synth` builds the whole design bottom up, because six flattened lanes
do not fit this machine's memory. The lane and the rate accountant are
synthesized alone (the accountant has no parameters, so one netlist serves
its six instances), then the top with both as black boxes, and the three
netlists are linked and timed together at the slow corner with an ideal
clock. The flow maps logic with its own ABC pass even with
`SYNTH_ARGS = -noabc`, which only skips Yosys's own quick mapping, so the
cell counts are of mapped ASAP7 cells. The table below gives the sizes of
the netlists of one `make synth` run on commit f1ded8b, whose RTL is that of
this tree.

| Part | Cells | Area | Macros |
| --- | --- | --- | --- |
| Top, own logic | 269,682 | 80,440.4 um2 | 4 `fakeram7_256x256`, 8 `fakeram7_256x32`, 114 `fakeregfile_128x64` |
| Lane, one of six | 663,053 | 97,266.8 um2 | 50 `fakeregfile_128x64` |
| Rate accountant, one of six | 148,440 | 21,593.0 um2 | 14 `fakeregfile_128x64` |
| Whole design | 5,138,640 | 793,599.1 um2 | 498 `fakeregfile_128x64`, 4 `fakeram7_256x256`, 8 `fakeram7_256x32` |

The whole design meets 400 MHz with +567.7 ps of setup slack, and hold is
met at +47.7 ps. Every figure of the table below comes from one run of the
timing step of `make synth` (`syn/sta.tcl` on the three linked netlists),
which took 3 min 43 s and 14.8 GB. Its per-unit list takes the worst
endpoint of each unit among the worst 200,000 endpoints of the design, and
every unit has one there, so no row is a bound. The lane synthesis took 18
min 18 s in 2.6 GB, the top 7 min 26 s and the accountant 2 min 42 s. The
steps of this run were those of `make synth`, with the timing step held
until no layout was in detailed routing, for memory. The figures equal
those of the run before it, on the lane of commit 4c3bbd6 and the top of
6c7ff2d, whose logic is the same. The
recovery checks of the unbuffered reset tree are reported apart from the
clock group, because the flow builds that tree only after placement.

| Unit | Worst setup slack | Endpoint |
| --- | --- | --- |
| Ports | +567.7 ps | `desc_ready_o` |
| `u_lane/u_trellis` | +583.8 ps | the loop's stage 1 register `s1_q` |
| `u_output` | +626.0 ps | the metric unit's `part_q` |
| `u_coef_buf` | +652.7 ps | a walker's `skipped_q` |
| `u_qp_scale` | +691.9 ps | `s5_q` |
| `u_regs` | +716.5 ps | `counter_q` |
| `u_lane/u_rate_est` | +729.0 ps | `b_q` |
| `u_lane/u_group_dec` | +750.2 ps | `u_cost/c3_down_q` |
| `u_table_store` | +832.3 ps | `sl_dc_rd_q` |
| `u_lane/u_cand_gen` | +835.8 ps | `s9_prod_q` |
| `u_lane/u_dequant` | +858.9 ps | `s5_sum_q` |
| `u_table_loader` | +886.0 ps | `rate_row_q` |
| `u_job_queue` | +954.3 ps | `credits_q` |
| `u_lane/u_survivor` | +971.3 ps | `free_pages_o` |
| Lane glue | +1,120.6 ps | the traceback queue's `older_q` |
| `u_lane/u_slot` | +1,200.5 ps | `run_q` |
| `u_lane/u_traceback` | +1,285.3 ps | `rd_take_page_q` |
| Rate accountants | above +1,433.2 ps | no endpoint among the worst 200,000 |

The previous full run, on a lane of commit c8fcae1, had its worst path at
+182.3 ps at the survivor memory's read address: one gate drove the address
pins of all 36 survivor macros, behind about 1.9 ns of logic from the lane's
abandon input through the slot match and the traceback's page select. The
traceback now decides each read a cycle before the memory takes it, and the
memory holds the read's enable and address, and likewise each row write, in
one kept register copy per macro column, so no gate drives more than one
column's pins. The rate estimator's `b_q` (+335.6 ps from a rate RAM read)
now adds 16-bit table entries before it shifts them to the cost point, and
forms the sig sums a stage later. The units below were synthesized alone
(`make synth DESIGN_NAME=<unit>`) on the commit named beside each, where a
port path takes the constraint file's input and output delays.

| Unit | Cells | Worst setup slack | Commit |
| --- | --- | --- | --- |
| `dtq_survivor_mem` | 11,167 with 36 `fakeregfile_128x64` | +314.1 ps on a port-to-port path (`alloc_req_i` to `alloc_gnt_o`); +2,257.9 ps or more at every macro pin | dd5551f |
| `dtq_traceback` | | +477.3 ps at the port `rd_page_o`, +929.4 ps inside | 2bfeb73 |
| `dtq_rate_est` | 137,157 | +299.9 ps on a port path into stage A; +694.9 ps at `b_q` | aaa40f6 |
| `dtq_coef_buf` | 117,769 | +532.8 ps at the port `coef_tready_o`; +1,019.5 ps or more on the paths of the held first tile | fd94624 |
| `dtq_job_queue` | 28,044 | +116.4 ps on a port-to-port path (`bank_state_i` to `swap_o`) | 888ed7c |
| `dtq_group_dec` | 133,490 | +768.1 ps | edec7a4 |
| `dtq_dequant` | 62,672 | +821.1 ps | 388568b |
| `dtq_trellis` | 195,960 | +177.6 ps | 66f6c4b |
| `dtq_trellis_ts` | 17,765 | +777.9 ps | 66f6c4b |

A port-to-port path of a unit alone carries the input and output delays of
both ends, so in the linked design it is a path between two units, which
the table above times.

### Layout and gate level

Each unit is laid out alone by `make pnr DESIGN_NAME=<unit>` from
`syn/config.mk` and `syn/constraint.sdc`, at 400 MHz with the slow (WC) and
fast (BC) corners. Port delays are taken from the clock pin of one flip-flop
of the unit, because the neighbouring units launch and capture on the same
clock tree. `make pnr-report` reads each layout's reports and gives the
table below. Cells are the standard cells of the final layout, or after
global routing where the layout did not finish. Wall time is the sum of the
flow steps, and peak memory is that of the largest step. The rows come from
runs on four commits: c65cc48 for the rows marked so, 814f560 and d5bec9a
for the rows without a commit, and 4fbb93f or c8fcae1 for the earlier rows
marked so. The RTL of each laid-out unit at those commits is that of this
tree, but for formatting at 814f560, 4fbb93f and c8fcae1, and for the
traceback, job queue, survivor memory and accountant settle stage, which
were laid out again on c65cc48 or d5bec9a after their RTL changed.

| Unit | Cells | Utilization | Setup WC / BC | Hold WC / BC | DRC | Unrouted | Wall time, peak memory | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `dtq_traceback` (c65cc48) | 43,043 | 41.5% | +254.1 / +668.4 ps | +84.7 / +38.4 ps | 0 | 0 | 0.82 h, 13.1 GB | complete, rerun after its RTL change |
| `dtq_survivor_mem` (c65cc48) | 30,051 and 36 macros | 43.1% | +186.6 / +618.5 ps | +89.0 / +24.6 ps | 0 | 0 | 0.74 h, 11.8 GB | complete, third attempt |
| `dtq_job_queue` (c65cc48) | 36,467 and 3 macros | 26.6% | +83.8 / +556.3 ps | +82.1 / +37.3 ps | 0 | 0 | 0.64 h, 13.9 GB | complete, third attempt |
| `dtq_dequant` (c65cc48) | 63,931 | 40.8% | +306.3 / +840.0 ps | +76.9 / +34.1 ps | 0 | 0 | 0.66 h, 17.6 GB | complete, whole unit, 8 router threads |
| `dtq_coef_pages` (c65cc48) | 10,606 | 44.7% | +442.9 / +818.2 ps | +105.6 / +47.5 ps | 0 | 0 | 0.33 h, 4.1 GB | complete |
| `dtq_coef_walker` (c65cc48) | 5,790 | 47.1% | +719.6 / +878.2 ps | +79.7 / +35.8 ps | 0 | 0 | 0.09 h, 2.8 GB | complete, one of twelve |
| `dtq_coef_reader` (c65cc48) | 12,328 | 44.8% | +545.0 / +794.9 ps | +77.5 / +33.1 ps | 0 | 0 | 0.29 h, 4.4 GB | complete, one of six |
| `dtq_coef_writer` (c65cc48) | 42,012 | 41.5% | +64.6 / +576.8 ps | +43.0 / +15.8 ps | 0 | 0 | 0.49 h, 12.5 GB | complete |
| `dtq_group_tree` (c65cc48) | 7,540 | 43.9% | +809.7 / +1,305.4 ps | +103.1 / +50.9 ps | 0 | 0 | 0.18 h, 3.2 GB | complete |
| `dtq_out_metric` | 22,691 | 42.1% | +64.8 / +501.5 ps | +50.7 / +23.5 ps | 0 | 0 | 0.24 h, 7.9 GB | complete |
| `dtq_qp_scale` | 18,237 | 41.2% | +265.8 / +671.2 ps | +88.0 / +41.6 ps | 0 | 0 | 0.15 h, 5.7 GB | complete |
| `dtq_table_store` | 21,341 | 42.4% | +628.5 / +1,205.1 ps | +102.3 / +47.0 ps | 0 | 0 | 0.24 h, 8.4 GB | complete |
| `dtq_acct_cg` | 28,080 | 41.6% | +299.2 / +678.0 ps | +84.5 / +38.2 ps | 0 | 0 | 0.37 h, 11.4 GB | complete |
| `dtq_lane_slot` | 12,719 | 35.0% | +386.2 / +728.0 ps | +91.1 / +40.0 ps | 0 | 0 | 0.13 h, 4.8 GB | complete |
| `dtq_out_tile_stream` | 18,266 | 19.8% | +116.0 / +577.2 ps | +71.9 / +31.2 ps | 0 | 0 | 0.24 h, 7.8 GB | complete, second attempt |
| `dtq_out_ring` | 12,338 and 16 macros | 42.7% | +511.4 / +1,169.0 ps | +69.0 / +9.5 ps | 0 | 0 | 0.24 h, 7.7 GB | complete, rerun at 8 router threads |
| `dtq_acct_settle` (d5bec9a) | 8,398 | 44.9% | +477.1 / +748.3 ps | +84.2 / +38.4 ps | 0 | 0 | 0.10 h, 5.4 GB | complete, rerun after its RTL change |
| `dtq_trellis_ts` (c8fcae1) | 18,123 | 41.0% | +303.9 / +856.2 ps | +81.7 / +37.0 ps | 0 | 0 | 1.91 h, 7.0 GB | complete |
| `dtq_trellis_rec` (4fbb93f) | 9,162 | 43.0% | +303.6 / +1,449.0 ps | +71.1 / +32.4 ps | 0 | 0 | 0.99 h, 2.7 GB | complete |
| `dtq_table_loader` (4fbb93f) | 6,028 | 46.9% | +815.2 / +956.7 ps | +87.6 / +39.0 ps | 0 | 0 | 0.34 h, 2.3 GB | complete |
| `dtq_cand_setup` (4fbb93f) | 4,109 | 42.9% | +463.3 / +719.6 ps | +94.7 / +46.4 ps | 0 | 0 | 0.34 h, 1.9 GB | complete |
| `dtq_regs` (4fbb93f) | 2,605 | 45.3% | +410.7 / +724.5 ps | +84.6 / +37.8 ps | 0 | 0 | 0.16 h, 1.7 GB | complete |
| `dtq_out_done` (4fbb93f) | 305 | 55.6% | +1,506.2 / +1,640.5 ps | +100.2 / +46.2 ps | 0 | 0 | 0.08 h, 0.9 GB | complete |

The survivor memory's second attempt routed clean but missed fast-corner hold
by -77.3 ps, from a write copy register to a macro's `wdata_in`. Its 36
register files stand in rows along the die edges with 2 um halos, so no cell
row lay beside their clock pins, and each clock leaf buffer of four macros
stood 30 to 50 um away. Those macros were clocked about 200 ps after the
registers that feed them, and hold repair stopped at -120 ps. The third
attempt widens the side halo to 4 um, gives each macro its own clock leaf and
repairs hold with a 20 ps margin (`syn/config.mk`). The job queue's third
attempt, with no other detailed route on the machine, routed clean at a peak
of 13.9 GB. Its second was killed by the kernel at 12.8 GB while other work
shared the machine. The coefficient reader has 2,338 port bits, so its die is
sized from its pins as the tile stream's is.

Detailed routing is the step that limits this machine. Every step before it
stays near 1 GB, while detailed routing needs 5 to 18 GB for units of 12,000
to 64,000 cells. Its memory hardly depends on the router's thread count, as
the table below shows for `dtq_out_ring`, whose detailed route was run three
times from one global route with `NUM_CORES` set to 2, 4 and 8, while other
builds ran beside it. The units laid out on commits 814f560, d5bec9a and
c65cc48 used 4 threads, except the `dtq_out_ring` row above.

| Router threads | Detailed route wall time | Peak memory |
| --- | --- | --- |
| 2 | 15 min 24 s | 6.0 GB |
| 4 | 8 min 52 s | 6.8 GB |
| 8 | 5 min 56 s | 8.2 GB |

The metric unit's hold is repaired with a 20 ps margin, as the result
ring's is, because it had +4.8 ps after global routing. The tile stream has
4,492 port bits. Its first attempt sized the die from its pins at the job
queue's spacing of four tracks (185 um), which left the cells at 6%
utilization, stretched its port wires and was killed by the kernel at 16.2
GB in detailed routing. Its pins now sit two tracks apart on two layers per
edge of a 100 um die, 63% of the slots filled, and it routes clean in 7.8
GB.

The units in the table below are not laid out whole. The candidate
generator's detailed route was not attempted, and the others are too large
for this machine, so they are laid out by their parts where a part has
ports of its own. Their
paths, and those of the glue logic of the lane, the output unit and the top,
are held to the +400 ps margin in synthesis instead, which the full timing
run meets (table under Synthesis). Cells are those of the unit synthesized
alone. Global routes were run by `make pnr DESIGN_NAME=<unit>
PNR_TARGET=grt` on commit c65cc48 with two threads, and their slack is read
from the global-route database with its estimated parasitics at both
corners. No global route left overflow. Detailed routing has measured 17.6
GB for the dequantizer's 63,931 cells, 13.1 GB for the traceback's 43,043, 11.8 GB for the survivor memory's
30,051 and 11.4 GB for the accountant's CG stage's 28,080, and the machine
has 23 GB in all.

| Unit | Cells | Full-run setup slack | Parts laid out clean | Global route of a part or the whole | Not laid out |
| --- | --- | --- | --- | --- | --- |
| Loop `dtq_trellis` | 195,960 | +583.8 ps | `dtq_trellis_ts`, `dtq_trellis_rec` | `dtq_trellis_front`: 85,062 cells, 38.6%, setup -40.0 / +429.5 ps, hold +103.7 / +51.2 ps, 35.7 min, 2.26 GB | the front part past global route; the add-compare-select and edge parts, which are combinational and timed only inside the loop |
| Rate estimator `dtq_rate_est` | 137,157 | +729.0 ps | none | not run | the whole unit, which has no part but its rate RAM wrapper |
| Group decision `dtq_group_dec` | 133,490 | +750.2 ps | `dtq_group_tree` | `dtq_group_cost`: 94,858 cells, 40.4%, setup +514.7 / +1,302.8 ps, hold +72.3 / +28.8 ps, 23.3 min, 2.25 GB | the cost part past global route; the unit's own logic |
| Coefficient buffer `dtq_coef_buf` | 117,769 | +652.7 ps | `dtq_coef_pages`, `dtq_coef_walker`, `dtq_coef_reader`, `dtq_coef_writer` | | the unit's own logic (the SRAM banks, the held tiles and the read arbitration) |
| Accountant's tile stage `dtq_acct_tile` | 97,057 | above +1,433.2 ps | none | not run | the whole stage |
| Candidate generator `dtq_cand_gen` | 51,616 | +835.8 ps | `dtq_cand_setup` | whole: 52,545 cells, 40.8%, setup +411.0 / +1,081.8 ps, hold +64.8 / +23.3 ps, 15.3 min, 1.35 GB | detailed routing, not attempted |

The front part of the loop misses setup at the slow corner by -40.0 ps after
global routing on its 30 port-to-port paths, from `rd_slot_i` through the
slot read multiplexer to `class15_o` and `skip_class15_o`. A part alone
carries both ports' constraint delays on such a path. In the loop these are
paths from the loop's phase register to its stage 1 register `s1_q`, which
the full timing run times at +583.8 ps (the design's worst internal
endpoint), and the front part's paths into its own registers have +475.0
ps after global routing. The dequantizer (62,672 cells in synthesis, 63,931
after global routing, +243.4 / +813.3 ps there) was routed whole with the
machine otherwise idle, at a peak of 17.6 GB with 8 router threads (table
above). Detailed routing of the candidate generator was not attempted for
lack of time.

`make gate-reset` starts the one-lane top (`SYNTH_LANES=1`) from X in Icarus
Verilog with the platform's cell models and passes. Its 10 control outputs
(every TVALID and TREADY, `desc_ready_o`, `cancel_ready_o`, `pready_o`,
`m_axi_arvalid_o`, `m_axi_rready_o` and `irq_o`) are known from the second
reset cycle through 200 cycles after reset. `make gate-reset-jobq` makes the
same check on the job queue alone and passes for its 24 control outputs,
among them the six lane copies of the abandon and `cancel_done_o` (netlist
of commit 888ed7c, +116.4 ps of setup slack alone, at a port path).

`make gate-smoke` runs the `smoke` test (seed 1, random initial state) on
the same netlists in Verilator and passes against the reference model. The
test loads a table set over the AXI master and sends one 8x8 job, whose
levels, reconstruction and costs are compared. The netlists are too large
for one Yosys or Verilator run on this machine, so the build works on parts.
The lane netlist is cut into its modules and the flat top netlist into its
output unit (the unit's flip-flops and macros with their input cones) and
the rest. Each part is flattened into plain gates in its own Yosys run, and
the output unit and the five largest lane subtrees are built as separate
Verilator libraries that the testbench links. The combinational cells are
simulated by the platform's models and the flip-flops by
`dv/gate/dtq_gate_seq_cells.v`.

Both runs linked the one-lane top's netlist (311,122 cells, lane black-boxed,
from `make gate-synth` on commit 6c7ff2d, whose top RTL is that of this tree)
with the lane's netlist of `make synth` on commit 4c3bbd6 (663,053 cells). The
same model passed 71 more tests of `dv/tests.list`, each with its listed seed
(`make gate-smoke GATE_TEST=<test> GATE_SEED=<seed>`), so 72 of the list's 87
test names have passed on the netlist, each with the cycle counts and
measurements of the one-lane RTL. Ten of them ran on the first build of the
model (`cancel_early`, `len_and_tid`, `dispatch_early_block`,
`methods_random`, `random_backpressure`, `reset_mid_block`, `reg_access`,
`access_after_reset`, `dz_offsets` and `qp_extremes`), and the other 61 on a
second build from copies of the same netlists with the testbench of commit
c65cc48, whose build took 18 min 19 s at 2.9 GB with two jobs. The longest
were `soak_random` (33 min), `cancel_traceback` (25 min) and three seeds of
`throughput` and `throughput_lists` (42 to 43 min each). Those three seeds
pass on their data only, since one lane gives about 1.0 coefficient per cycle,
and the `combined` lines, which need all eight seeds, have not run on the
netlist. The 14 other tests cannot run there, because they wait on the lane
probes, which the gate-level top holds idle: the cancel tests aimed at the
loop and the traceback (`ts_cancel`, `cancel_traceback_held`,
`cancel_tb_queued`, `cancel_metric_waiting`, `cancel_traceback_start`,
`cancel_traceback_sweep`), `finish_queue`, the dispatch tests
`dispatch_free_first`, `dispatch_unreported_slot` and `dispatch_report_offer`,
`chain_small`, `chain_alternate` and both residence tests. On one lane,
`dense_32x32` and `slot_sequence` queue the jobs that would fill twelve slots,
and `dispatch_early_block` checks data but not early dispatch. The costs of
the steps on this machine, with layouts and testbench builds running beside
them, are given below.

| Step | Target | Wall time | Peak memory |
| --- | --- | --- | --- |
| Top netlist, lane black-boxed | `make gate-synth` (its `gate-synth-top` step) | 6 min 45 s | 1.5 GB |
| Icarus compile of both netlists | `make gate-reset` | 1 min 3 s | 10.0 GB |
| Icarus run, 16 reset and 200 idle cycles | `make gate-reset` | 1 min 8 s | 3.6 GB |
| Whole build and `smoke` run from the netlists | `make gate-smoke` | 14 min 3 s | 2.9 GB |
| `random_backpressure`, 121 us of simulated time | `make gate-smoke GATE_TEST=random_backpressure GATE_SEED=4` | 4 min 52 s | 0.1 GB |

## Joint Cb-Cr quantization

Joint Cb-Cr quantization is specified in the functional specification
(section Joint Cb-Cr Blocks) and the interface. The coefficient writer keeps
the rounding remainder rho = t - k c of every joint coefficient in a
remainder RAM beside the tile, and rho travels with its coefficient through
the candidate generator, the survivor records, traceback and the group
decision to the dequantizer. Every decision is taken on the exact joint value
x = c + rho / k in fixed point (6 fraction bits, exact in mode 2 and within
1/160 of a coefficient unit in modes 1 and 3), and the cost binary point of a
joint job is taken from max |c| + 1. D is the two components' exact squared
error in the transform domain, floored, formed by the output unit from the
lane's energy E and remainder sum Q and the writer's totals P and orth (a
lower bound for a block with a clipped coefficient, which only modes 1 and 3
can have, and which the metric beat flags). The joint totals reach the output
unit from the coefficient buffer's block report, so the job queue no longer
carries them, and its ports fell from 5,897 to 3,356 bits. The QP unit is
split into its QP and quantizer part and its lambda and cost-scale part, and
it answers the fields of the block announcement after 7 cycles, ahead of its
full answer after 11.

The closure of the feature (the 10,000-block quality run with joint jobs, new
mutant rows on the joint lines, full timing, layouts of the changed units,
gate level and a release statement) has not been done, so the release
statement above is that of release 1.0. The figures below were measured on
commit c0cf82e, whose code is that of this tree, unless another commit is
named.

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Top-level tests against the model | all pass | 123 passed, 0 failed, no known issue | `make test` |
| Unit testbenches | all pass | 10 of 10 pass | `make test` |
| Fixed-mix throughput, 90% ready, eight seeds | at least 4.0 | 4.158 over eight seeds (921,600 coefficients in 221,626 cycles); slowest seed 3.936, slowest batch 3.434 | test `throughput`, `combined` line |
| The same with scaling lists | at least 4.0 | 4.217 over eight seeds (921,600 coefficients in 218,519 cycles); slowest seed 4.086, slowest batch 3.396 | test `throughput_lists`, `combined` line |
| Latency of a dense 16x16 | at most 720 | 605 cycles for every method | test `latency` |
| Dense 32x32, last input beat to first loop position, and last loop position to metric beat | at most 8 and at most 200 | 8 and 181 cycles (the worse of the two arrival phases) | test `residence_32x32` |
| Dense joint 32x32, last Cr beat to first loop position | at most 8 | 8 and 7 cycles on the two arrival phases; 185 cycles from the last loop position to the metric beat | test `joint_residence_32x32` |
| Joint blocks within 0.1% of the double-precision J, model only | none set (the 99% target applies to the 10,000-block quality run) | 1,149 of 1,200 (95.75%); 1,103 of the 1,113 blocks without a clipped coefficient (99.10%) | `make -f dv/model/model.mk joint-share` (in `make test`) |

Every joint job of every top-level test has its D checked by the testbench
against the two components' error computed from the Cb and Cr blocks it sent
and the joint reconstruction it received (equal without the saturation flag,
no greater with it). Of the 51 joint-share misses, 41 are blocks with a
clipped coefficient, which the double-precision trellis sees unclipped. Nine
of the other ten are blocks of modes 1 and 3 at QP 7 or below where a
near-tie decision falls the other way because x carries 6 fraction bits (in
a model copy with 20 fraction bits all nine met the double-precision J), and
one is a full-scale block at a cost binary point of 2, which misses by 3.8%
as an ordinary Cb job too.

Synthesis of the changed units alone (`make synth DESIGN_NAME=<unit>`, in
which a port-to-port path carries both constraint delays) gave the figures
below. The whole design was not synthesized or timed after the change, and
no changed unit was laid out again. On commit 16d26bc, whose RTL of the
table units is that of this tree, `make pnr` laid out the table loader
(6,213 cells, setup +606.2 / +956.7 ps, hold +83.3 / +38.3 ps, 0.16 h, 3.7
GB) and the registers (2,528 cells, setup +378.6 / +720.9 ps, hold +81.5 /
+37.3 ps, 0.06 h, 1.9 GB), both with no DRC, no unrouted net and no pin over
the slew or capacitance limit in `make pnr-report`. A layout of the table
store on the same commit was killed by the kernel in detailed routing at 9.8
GB while other builds shared the machine, and was not run again.

| Unit | Cells | Worst setup slack |
| --- | --- | --- |
| `dtq_cand_gen` | 54,723 (51,466 before) | +892.8 ps at `s9_prod_q`, an unchanged stage; the new stages at +895.1 ps or more |
| `dtq_dequant` | 65,769 | +750.3 ps at the port `in_ready_o`, +876.3 ps inside; the Q stages at +1,058.1 ps or more |
| `dtq_out_metric` | 45,581 | +300.2 ps on the port-to-port path `acct_valid_i` to `acct_ready_o`, +500.6 ps inside |
| `dtq_qp_step` | 4,773 | +767.9 ps |
| `dtq_qp_lambda` | 18,126 | +765.6 ps at the port `cost_o`, +1,102.9 ps inside |
| `dtq_coef_writer` | 70,139 (90,864 before) | +633.2 ps inside, at `psum2_q`; +271.3 ps on the port-to-port paths from `cancel_free_job_i` to the block-end outputs, whose logic is unchanged (+316.5 ps before) |

## Known issues

Each line gives a known issue and its reason.

- Timing: synthesis is checked before placement with an ideal clock and no
  buffering, so the reset tree and the buffer trees of high-fan-out nets are
  in no figure, and only the slow corner is timed. The full timing step
  needs 14.8 GB. The unit-alone figures below +400 ps in the table under
  Synthesis are port-to-port paths that carry both ends' constraint delays,
  and the linked run times those paths between units at +567.7 ps or more.
- Throughput: the combined figure is 4.135, above the 4.0 target, but one
  seed of the eight (4028) gives 3.935 and single batches fall to 3.420.
  Registering the survivor reads cost a cycle at every traceback turnover
  (4.158 before). Deciding the next block's first read before the current
  block ends would win it back, but needs the state of two blocks and new
  abandon and page-return rules in the traceback, and was not done.
- Layout: 23 units and parts are laid out clean at both corners,
  and the rest of the design is not (section Layout and gate level). The
  loop, the rate estimator, the group decision, the coefficient buffer, the
  accountant's tile stage and the candidate generator are not laid out
  whole (the dequantizer is). The parts of them that have ports of their
  own and fit are laid out, but the loop's front part, the group decision's
  cost part and the candidate generator have global routes
  only, and the rate estimator and the accountant's tile stage have none.
  The units' own logic and the glue logic of the lane, the output unit and
  the top cannot be laid out apart from the parts they hold. All of these
  are held to the +400 ps synthesis margin. Detailed routing needs 11 to 18
  GB for units of 28,000 to 64,000 cells, at any thread count.
  The result ring meets fast-corner hold by +9.5 ps with about 1,670 hold
  buffers, and the survivor memory by +24.6 ps. `make pnr-report` now
  reads the counts of pins over the maximum slew and capacitance limits
  from each layout's final metrics and fails a layout that has any, but the
  layouts of the table above were made before that and their folders are
  gone. The final job queue has 10 pins above the 320 ps limit (the worst at
  364.6 ps) and the survivor memory one (365 ps), read from their flow
  reports then. The other layouts of commit c65cc48 and the settle stage's
  of d5bec9a have none, and the slew of the older rows was not read.
- Gate level: the one-lane netlists of this RTL have passed 72 of the 87
  test names of the list. The 14 tests that wait on the lane probes cannot
  run on a netlist, the throughput `combined` lines have not run there, and
  no six-lane netlist has been simulated. The Icarus compile of `make
  gate-reset` needs 10.0 GB. The gate-level Verilator model simulates
  flip-flops with simplified models, and its libraries make every output
  depend on every input, so the build reports combinational loops
  (UNOPTFLAT), each through a library wrapper.
- Residence: a dense job's first loop position comes 8 cycles after its
  last input beat in an idle design, the whole 8-cycle budget, when it
  arrives on the unlucky phase of the slots' issue turns, and 7 on the other.
  The coefficient buffer holds the top and first tiles of the latest whole
  block only. If another block ends within a few cycles before a dense
  block's read request, the first tile comes from the SRAM and that block
  misses the budget. The budget also assumes an idle slot.
- The coefficient writer keeps the first beat of every block (256 flip-flops
  besides the 256 of the held tile), because its block record has no
  transform-skip flag.
- A cancel is honoured until the job's first tile beat is offered, which
  with forward tile writes is early in its traceback, so most cancels that
  arrive during a traceback are dropped as committed.
- From random initial state, the outputs between power-on and the first
  clock edge are not checked, because the simulator treats an asynchronous
  reset as an edge and logic behind a synchronizer flop that starts at 0
  clears only on the first clock edge (verification plan, Limitations).
- Coverage: C7, C10 and C41 cannot be seen at the ports and are waived in
  `dv/coverage/exclusions`. Two RTL cover properties have no hit at the top
  level. `ReportWhileOffered` (`dtq_lane_slot`) is aimed at by
  `dispatch_report_offer`, but at the top an offer is taken in its first
  cycle by the dispatch rules, as it is for `CoverDispOfferHeld`, which only
  the job-queue unit testbench hits. `AbandonWithLastReadTaken`
  (`dtq_traceback`), an abandon in the cycle the survivor memory takes the
  last read of a page, is aimed at by the lane unit testbench, whose hits the
  figure does not count. The unit coverage builds use `-O1`, because GCC 12
  crashes at `-Os` on the lane testbench's largest function. The lines and
  branches not hit are listed in the verification plan, section Coverage.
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
- Joint Cb-Cr: the closure of the feature has not been done. The quality
  run holds no joint blocks, no mutant row lies on a line the joint work
  added, the whole design has not been synthesized or timed since, and the
  changed units (job queue, coefficient writer and buffer, QP unit, lane
  units, metric unit) have not been laid out again, so their layout rows
  above are of the earlier RTL.
- Joint Cb-Cr: the model-only joint share is 95.75% (1,149 of 1,200 blocks,
  `make -f dv/model/model.mk joint-share`), below the 99% that the quality
  target asks of the whole run, because of clipped coefficients in modes 1
  and 3 (41 misses) and the 6 fraction bits of x at the lowest QPs (9
  misses).
- Joint Cb-Cr: the metric unit alone has +300.2 ps on the port-to-port path
  from its accountant handshake inputs to its ready outputs, below the +400
  ps margin where it is not laid out again. That path runs between the
  accountants and the metric unit in the linked design, which has not been
  timed since the change.
- Joint Cb-Cr: `finish_queue` reaches its directed case (two finished
  blocks of one slot waiting together for the traceback) by an overlap of 8
  cycles, so a later timing change of a few cycles can lose the case again.
  `joint_chain_pages` infers page reuse from port timing, because pages are
  not visible at the ports.
- `dtq_job_queue.sv` holds 666 lines of logic and `dtq_coef_writer.sv` 776,
  past the style's split point of about 600. A split of the writer into the
  tile path and a block-summary module was synthesized at 69,278 cells but
  with only +407.3 ps at its worst internal endpoint, against +633.2 ps
  whole, and was not taken.
- The coefficient writer alone has +271.3 ps on port-to-port paths from its
  cancel input to its block-end outputs, below the +400 ps margin; the logic
  on them did not change (+316.5 ps before), and inside the coefficient
  buffer they end in the page unit's registers.
- Each remainder RAM (256 x 48 bits) maps to two `fakeram7_256x32` macros,
  so the top's own macros grow by 8; a 64-bit macro of the platform would
  halve that but is not in the flow configuration.
