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
| `make synth` | OpenROAD flow synthesis on ASAP7 and post-synthesis timing: the lane alone, then the top with the lanes as black boxes, timed together (`DESIGN_NAME` selects a single unit instead); fails on negative slack, or on an endpoint below the synthesis margin outside the units listed in `syn/laid_out_clean.txt` |
| `make pnr`, `make pnr-corners`, `make pnr-report` | Layout of the design unit by unit with the layout checks on every unit, or of one unit (`DESIGN_NAME`), a unit's corner report again from its final database, and a table of every layout's cells, area, utilization, slack before placement and at both corners, reset recovery and removal, port hold budgets, DRC count, unrouted nets and pins over the maximum slew and capacitance limits (outside CI) |
| `make gate-synth`, `make gate-reset`, `make gate-reset-jobq`, `make gate-smoke` | Netlist of the one-lane top, its reset from X in Icarus, the same for the job queue alone, and the `smoke` test on the netlist (outside CI) |

## Release 1.0

Release 1.0 of Dunbar-TQ is the tree of commit 6c98be5. It met every target
of the requirements that could be measured here but the layout of the whole
design, and its sign-off was not complete: not every unit was laid out, the
layout report did not check maximum slew, the whole design was timed only
after synthesis, gate level ran on a one-lane top, and two proofs were
bounded. This tree adds joint Cb-Cr quantization, whose closure has not been
done (section Joint Cb-Cr quantization), and changes the layout constraints,
so that every unit layout times its reset release and the hold budgets of
both sides of a port meet. The layouts and the synthesis margin of release
1.0 no longer describe it. The state of its sign-off is below, and each
unmet item is described again under Known issues.

| Sign-off item | State |
| --- | --- |
| Layout of every unit at both corners with this tree's constraints | Twenty-one units and parts laid out clean (the coefficient writer, dequantizer, traceback, metric unit, job queue, QP unit, lane slot, registers, the coefficient buffer's page unit, reader and walker, the done tracker, the accountant's settle and coefficient-group stages, the group tree, the candidate set-up, the reset synchronizer, the table loader, the tile stream and the loop's transform-skip and record stages). The result ring and the survivor memory miss the slew limit on a clock branch net at their second attempt. The largest units and parts have no layout that this machine can route, so `make pnr` does not pass here (section Layout and gate level). |
| Synthesis margin | 550 ps, the largest loss from synthesis to layout measured (540.8 ps, `dtq_trellis_ts`), at every endpoint outside a unit laid out clean. The timing step of `make synth` passed its check on this tree with the margin at 520 ps, before that loss was measured. The worst endpoint outside the units then laid out clean had +564.1 ps, above 550 ps as well, and the worst inside them +434.1 ps, but the check has not been run with 550 ps. The margin stands for the loss of a layout that was not made, and is no layout. |
| Reset release | Timed from the reset port in every unit layout. The net from the top's synchronizer to the units is timed nowhere. |
| Hold between units | One 25 ps budget on both sides of every unit port. Clock skew between units is in no figure. |
| Gate level | The job queue's netlist of this tree passes its reset check from X. The one-lane top of this tree has not been run at gate level. |
| Proofs | The dispatch order and progress properties are proved to a bounded depth only, and the output unit has no proof. |

The waivers are those of the requirements' rules, each with its reason
under Known issues: mutant m53, and the coverage points C7, C10 and C41,
which cannot be seen at the ports. No check of `.ci/run` is skipped.

## Measured results

The figures below were measured in this repository by the make target named
beside each. `make test`, `make coverage`, `make formal` and `make mutants`
ran in `.ci/run` on a clean clone of commit 3a8e952, whose code and tests
are those of this tree (later commits change only the list of units laid
out clean and this file), with CI=true and an empty HOME, in 35 min 38 s. The other figures name their commit. The targets are
the requirements' figures.

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Sustained throughput on the fixed mix, every output ready on 90% of cycles, batches two to five of six, added over eight seeds | at least 4.0 coefficients per cycle | 4.158 over eight seeds (921,600 coefficients in 221,626 cycles); slowest seed 3.936, slowest single batch 3.434 | `make test`, test `throughput` and its `combined` line |
| The same with the DQ jobs spread over the scalar methods | at least 4.0 coefficients per cycle | 4.275 over eight seeds (921,600 coefficients in 215,571 cycles); slowest seed 4.211, slowest single batch 3.920 | `make test`, test `throughput_scalar` and its `combined` line |
| The same with a scaling list on every job | at least 4.0 coefficients per cycle | 4.217 over eight seeds (921,600 coefficients in 218,519 cycles); slowest seed 4.086, slowest single batch 3.396 | `make test`, test `throughput_lists` and its `combined` line |
| Latency of a dense 16x16 block into an idle lane, first input beat to last level | at most 720 cycles | 605 cycles for every method | `make test`, tests `latency` and `latency_scalar` |
| Double-precision J within 0.1% of a double-precision trellis | 99% of 10,000 blocks | 99.88% (9,298 of 9,309 blocks of DQ, RDOQ and SDH; 11 misses printed) on the RTL of release 1.0, not run on this tree | `make quality` on f1ded8b (5 min 32 s) |
| Post-synthesis setup slack at 400 MHz, ASAP7 slow corner, ideal clock | at least 0, and the synthesis margin of 550 ps at every endpoint outside a unit laid out clean | +434.1 ps at the worst endpoint, a walker's `skipped_q` in a part laid out clean; +564.1 ps at the worst endpoint outside those parts (`prdata_o[8]`); hold +7.6 ps. The margin check passed with the margin at 520 ps and has not been run at 550 ps, which every endpoint outside those parts meets in the same run | `make synth` on e4629ab, its timing step run again on 2b337fd (table under Synthesis) |
| Top-level tests against the reference model | all pass | 135 passed, 0 failed, no known issue | `make test` |
| Unit testbenches | all pass | 10 of 10 pass | `make test` |
| Line and branch coverage of `rtl/` | 90% each, every cover point hit | 98.3% of lines (5,591 of 5,689) and 97.6% of branches (2,090 of 2,142), 46 of 46 cover points met and 3 waived, 69 lines and 23 branches excluded; 105 of the 106 RTL cover properties hit | `make coverage` |
| Proofs | all pass | 8 passed, 0 failed: 3 unbounded proofs, 2 bounded at 20 and 16 steps, 3 cover runs | `make formal` |
| Mutants (31 deliberate one-line faults, 16 of them in control logic) | every one killed, at most two waived | 29 killed, 1 proved equivalent by eqy (m24), 1 waived (m53) | `make mutants` |
| Layout at 400 MHz, both corners, with this tree's constraints | routed, no DRC, no negative slack, no slew or capacitance violation | Twenty-one units and parts clean, among them the coefficient writer (71,878 cells) and the dequantizer (67,428). The result ring (one pin 4.3 ps over the slew limit) and the survivor memory (three pins, up to 79.3 ps over) miss at their second attempt. The largest units and parts have no layout, so `make pnr` does not pass (section Layout and gate level) | `make pnr DESIGN_NAME=<unit>` or `make pnr PNR_UNITS=<units>`, and `make pnr-report`, on the commits in the layout table |

The throughput tests run six shuffled batches of the fixed mix back to back.
Each seed's line divides the coefficients of batches two to five by the
cycles between the last beats of the first and fifth batches, and the
`combined` line of `dv/tests.list` adds coefficients and cycles over the
eight seeds, which is the figure held to 4.0. Single seeds of `throughput`
span 3.936 to 4.371 and single batches fall to 3.434, so one seed of six
batches says little on its own.

The residence of a dense 32x32 DQ job in an idle design (test
`residence_32x32`, which holds the budgets of the verification plan) is 64
cycles of input, 8 from the last input beat to the first loop position
(budget 8), 2,047 in the loop, and 181 from the last loop position to the
metric beat (budget 200). The test runs the job on both phases of the
slots' alternating issue turns, and the 8 cycles before the loop are those
of the worse phase (7 on the other). A dense transform-skip 32x32 of each
method (test `residence_ts_32x32`) takes 8 and 7 cycles before the loop on
the two phases and 182 after it, because the coefficient buffer holds the
first tile of the latest whole block as well as its top tile, so a forward
walk starts without an SRAM read.

### Synthesis

`make synth` builds the whole design bottom up, because six flattened lanes
do not fit this machine's memory. The lane and the rate accountant are
synthesized alone (the accountant has no parameters, so one netlist serves
its six instances), then the top with both as black boxes, and the three
netlists are linked and timed together at the slow corner with an ideal
clock. The flow maps logic with its own ABC pass even with
`SYNTH_ARGS = -noabc`, which only skips Yosys's own quick mapping, so the
cell counts are of mapped ASAP7 cells. The table below gives the sizes of
the netlists of one `make synth` run on commit e4629ab, whose RTL is that of
this tree.

| Part | Cells | Area | Macros |
| --- | --- | --- | --- |
| Top, own logic | 343,688 | 92,680.1 um2 | 4 `fakeram7_256x256`, 16 `fakeram7_256x32`, 114 `fakeregfile_128x64` |
| Lane, one of six | 672,122 | 98,612.4 um2 | 50 `fakeregfile_128x64` |
| Rate accountant, one of six | 148,339 | 21,597.1 um2 | 14 `fakeregfile_128x64` |
| Whole design | 5,266,454 | 813,937.2 um2 | 498 `fakeregfile_128x64`, 4 `fakeram7_256x256`, 16 `fakeram7_256x32` |

The timing step (`syn/sta.tcl`) fails unless every setup endpoint has at
least 0 ps of slack, every endpoint outside the units and parts listed in
`syn/laid_out_clean.txt` has at least the synthesis margin of 550 ps, and
hold is met. The list holds the units laid out clean on the RTL and
constraints of this tree (section Layout and gate level). The margin is the
largest loss of setup slack from synthesis to a finished layout that has
been measured on unchanged RTL, rounded up to 10 ps: `dtq_trellis_ts` went
from +777.9 ps before placement to +237.1 ps laid out (60266ea), 540.8 ps,
and `dtq_dequant` from +821.1 ps synthesized alone (388568b) to +306.3 ps
laid out (c65cc48), 514.8 ps. The architecture's margin of +400 ps is below
both, so it is not used. The other layouts of this tree lost at most 439.7
ps (`dtq_out_ring`) from the floorplan stage to the finished layout (`make
pnr-report`). The recovery and removal
checks of the top's reset net are left out of the check, because the net is
one unbuffered wire until placement. Each unit layout times its own reset
release from its port (section Layout and gate level).

The synthesis of e4629ab took 7 min 43 s and 15.1 GB for its timing step,
and that step was run again on the same netlists at commit 2b337fd, whose
RTL is that of e4629ab (4 min 31 s, 15.1 GB). Its check passed with the
margin at 520 ps, which was raised to 550 ps when the layout of the loop's
transform-skip stage lost 540.8 ps. Every endpoint outside the units laid
out clean had at least +564.1 ps in that run, but the check has not been run
again at 550 ps. The list of units laid out clean has gained units since
that run, and their endpoints were above the margin in it (table below). Every endpoint has positive
setup slack, the worst at +434.1 ps in a walker of the coefficient buffer,
which is laid out clean, and hold is met at +7.6 ps. The worst endpoint
outside the units laid out clean is the register read port `prdata_o[8]`
at +564.1 ps. The table below gives the worst endpoint of each unit.

| Unit | Worst setup slack | Endpoint |
| --- | --- | --- |
| Ports | +564.1 ps | `prdata_o[8]` |
| `u_coef_buf` | +434.1 ps | a walker's `skipped_q`, in a part laid out clean |
| `u_output` | +475.9 ps | the metric unit's `orth_ext`, in a unit laid out clean |
| `u_qp_scale` | +651.6 ps | `u_lambda.s6_q` |
| `u_regs` | +651.9 ps | `counter_q` |
| `u_lane/u_trellis` | +678.3 ps | `u_rec.surv_rec_o` |
| `u_lane/u_rate_est` | +693.7 ps | `b_q` |
| `u_table_loader` | +702.0 ps | `tbl_wr_o` |
| `u_lane/u_dequant` | +702.4 ps | `s3_err_q` |
| `u_job_queue` | +853.9 ps | `credits_q` |
| `u_lane/u_cand_gen` | +865.6 ps | `s4_zero_lo_q` |
| `u_lane/u_group_dec` | +899.8 ps | `u_cost.c2_sp_q` |
| `u_table_store` | +1,021.9 ps | `sl_dc_rd_q` |
| `u_lane/u_survivor` | +1,049.6 ps | `free_pages_o` |
| Lane glue | +1,182.3 ps | the traceback queue's `older_q` |
| `u_lane/u_slot` | +1,264.9 ps | `setup_q` |
| `u_lane/u_traceback` | +1,310.5 ps | `u_out.hdr_wr_q` |
| Rate accountants | above +1,450.3 ps | no endpoint among the worst 200,000 |

The units below were synthesized alone (`make synth DESIGN_NAME=<unit>`) on
the commit named beside each, where a port-to-port path takes the
constraint file's input and output delays. Only the job queue's row is of
this tree's RTL and constraints.

| Unit | Cells | Worst setup slack | Commit |
| --- | --- | --- | --- |
| `dtq_job_queue` | 29,664 | +128.5 ps on a port-to-port path (`bank_state_i` to `swap_o`) | 520f444 |
| `dtq_survivor_mem` | 11,167 with 36 `fakeregfile_128x64` | +314.1 ps on a port-to-port path (`alloc_req_i` to `alloc_gnt_o`); +2,257.9 ps or more at every macro pin | dd5551f |
| `dtq_traceback` | | +477.3 ps at the port `rd_page_o`, +929.4 ps inside | 2bfeb73 |
| `dtq_rate_est` | 137,157 | +299.9 ps on a port path into stage A; +694.9 ps at `b_q` | aaa40f6 |
| `dtq_coef_buf` | 117,769 | +532.8 ps at the port `coef_tready_o`; +1,019.5 ps or more on the paths of the held first tile | fd94624 |
| `dtq_group_dec` | 133,490 | +768.1 ps | edec7a4 |
| `dtq_dequant` | 62,672 | +821.1 ps | 388568b |
| `dtq_trellis` | 195,960 | +177.6 ps | 66f6c4b |
| `dtq_trellis_ts` | 17,765 | +777.9 ps | 66f6c4b |

A port-to-port path of a unit alone carries the input and output delays of
both ends, so in the linked design it is a path between two units, which
the table above it times.

### Layout and gate level

No single layout of the whole design fits this machine, so `make pnr`
lays it out unit by unit (`PNR_UNITS` in `syn/Makefile`): the blocks that
route whole, then the parts of those that do not, then those blocks whole.
The units are laid out one at a time, a unit whose flow fails does not stop
the rest, and the target ends with the checks of `make pnr-report` on every
unit of the list, so it passes only when all of them are clean. The glue
logic of the lane, the output unit and the top is in no unit of the list.
`make pnr DESIGN_NAME=<unit>` lays out one unit.

Each unit is laid out alone from
`syn/config.mk` and `syn/constraint.sdc`, at 400 MHz with the slow (WC) and
fast (BC) corners. Port delays are taken from the clock pin of one
flip-flop of the unit, because the neighbouring units launch and capture on
the same clock tree. Every input has a maximum delay of 30% of the period,
the reset included, so a unit's reset release is timed from its `rst_ni`
port by recovery and removal checks. Only the top's own reset port, which
enters through the synchronizer, is false-pathed. Hold has one budget of
25 ps for both sides of a port between two units: an output must not change
earlier than 25 ps after the edge (a minimum output delay of -25 ps), and an
input is credited with exactly that. The budget is below a flip-flop's
clock-to-output delay at the fast corner, so an output driven straight from
a flip-flop needs no hold buffers.

`make pnr-report` reads each layout's reports and fails a layout with a
missing or unparsed section, an unrouted net, a DRC, negative slack at
either corner, a reset release with no timed path, port budgets that do not
meet, or a pin over the maximum slew or capacitance limit. `make
pnr-corners` writes the corner report of a finished layout again from its
final database. The table below gives the layouts made with this tree's
constraints, on the commit beside each, whose RTL of the unit is that of
this tree. Before placement is the slow-corner setup slack after
floorplanning, and loss is what the layout took from it. Wall time is the
sum of the flow steps, and peak memory is that of the largest step, with
other builds sharing the machine.

| Unit (commit) | Cells | Before placement | Setup WC / BC | Loss | Hold WC / BC | Recovery WC / BC | Removal WC / BC | Pins over slew limit | Wall time, peak memory | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `dtq_out_done` (9265788) | 305 | +1,579.0 ps | +1,506.2 / +1,640.5 ps | 72.8 ps | +17.4 / +22.2 ps | +1,618.2 / +1,695.3 ps | +17.4 / +22.2 ps | 0 | 0.03 h, 1.1 GB | clean |
| `dtq_regs` (e4629ab) | 2,580 | +646.5 ps | +394.3 / +723.6 ps | 252.2 ps | +29.7 / +26.2 ps | +1,424.3 / +1,597.5 ps | +29.7 / +26.2 ps | 0 | 0.07 h, 2.8 GB | clean |
| `dtq_cand_setup` (612f3b8) | 4,338 | +773.2 ps | +483.6 / +740.4 ps | 289.7 ps | +33.9 / +22.2 ps | +1,560.8 / +1,675.6 ps | +33.9 / +22.2 ps | 0 | 0.18 h, 3.3 GB | clean |
| `dtq_coef_walker` (9265788) | 6,126 | +816.8 ps | +589.5 / +877.8 ps | 227.3 ps | +26.4 / +20.1 ps | +1,524.1 / +1,654.9 ps | +26.4 / +20.1 ps | 0 | 0.22 h, 3.9 GB | clean, one of twelve |
| `dtq_group_tree` (612f3b8) | 7,541 | +1,038.1 ps | +810.8 / +1,305.0 ps | 227.3 ps | +22.7 / +20.8 ps | +1,725.9 / +1,735.8 ps | +22.7 / +20.8 ps | 0 | 0.27 h, 4.3 GB | clean |
| `dtq_acct_settle` (612f3b8) | 8,774 | +683.4 ps | +533.4 / +790.7 ps | 150.1 ps | +40.4 / +29.1 ps | +1,568.9 / +1,658.8 ps | +40.4 / +29.1 ps | 0 | 0.19 h, 4.3 GB | clean |
| `dtq_coef_pages` (9265788) | 10,610 | +601.8 ps | +452.7 / +815.8 ps | 149.1 ps | +17.6 / +20.2 ps | +1,139.1 / +1,444.8 ps | +17.6 / +20.2 ps | 0 | 0.43 h, 5.3 GB | clean |
| `dtq_lane_slot` (612f3b8) | 13,128 | +583.5 ps | +407.3 / +744.5 ps | 176.2 ps | +33.7 / +24.4 ps | +1,553.1 / +1,659.0 ps | +33.7 / +24.4 ps | 0 | 0.22 h, 6.0 GB | clean, one of two |
| `dtq_coef_reader` (9265788) | 13,440 | +663.0 ps | +527.6 / +791.6 ps | 135.4 ps | +10.6 / +13.3 ps | +1,389.1 / +1,570.1 ps | +10.6 / +13.3 ps | 0 | 0.40 h, 5.6 GB | clean, one of six |
| `dtq_qp_scale` (e3db52f) | 25,034 | +694.0 ps | +589.9 / +1,219.4 ps | 104.1 ps | +22.5 / +15.5 ps | +1,606.2 / +1,683.5 ps | +22.5 / +15.5 ps | 0 | 0.52 h, 8.5 GB | clean |
| `dtq_job_queue` (e4629ab) | 37,761 and 3 macros | +128.5 ps | +52.3 / +561.3 ps | 76.2 ps | -17.1 / -18.3 ps | +1,032.8 / +1,385.1 ps | +16.4 / +19.0 ps | 0 | 0.80 h, 15.5 GB | hold missed at both corners, first attempt |
| `dtq_job_queue` (0b3ee15) | 38,385 and 3 macros | +128.5 ps | +52.9 / +557.1 ps | 75.6 ps | +36.1 / +9.4 ps | +1,019.4 / +1,370.7 ps | +43.1 / +33.6 ps | 0 | 0.54 h, 15.2 GB | clean, second attempt |
| `dtq_traceback` (612f3b8) | 44,229 | +400.6 ps | +235.7 / +649.9 ps | 164.9 ps | +10.1 / +11.4 ps | +1,414.7 / +1,580.4 ps | +10.1 / +11.4 ps | 0 | 0.62 h, 14.3 GB | clean |
| `dtq_dequant` (612f3b8) | 67,428 | +750.3 ps | +371.5 / +825.6 ps | 378.8 ps | +16.1 / +20.2 ps | +1,333.7 / +1,549.3 ps | +16.1 / +20.2 ps | 0 | 0.81 h, 19.3 GB | clean |
| `dtq_coef_writer` (612f3b8) | 71,878 | +271.3 ps | +115.8 / +596.7 ps | 155.5 ps | +4.9 / +12.0 ps | +1,212.5 / +1,454.6 ps | +4.9 / +12.0 ps | 0 | 0.76 h, 21.4 GB | clean |
| `dtq_out_metric` (9265788) | 48,544 | +273.1 ps | +46.0 / +615.6 ps | 227.1 ps | +28.0 / +8.1 ps | +1,386.2 / +1,562.5 ps | +28.0 / +21.1 ps | 38, up to 11.6% over | 0.81 h, 15.7 GB | slew missed, first attempt |
| `dtq_out_metric` (612f3b8) | 48,522 | +273.1 ps | +40.5 / +617.8 ps | 232.6 ps | +38.0 / +7.7 ps | +1,390.7 / +1,564.7 ps | +38.0 / +28.7 ps | 34, up to 11.4% over | 0.65 h, 15.9 GB | slew missed, second attempt |
| `dtq_out_metric` (ae2d4bf) | 49,222 | +273.1 ps | +43.6 / +614.2 ps | 229.4 ps | +38.4 / +10.2 ps | +1,366.0 / +1,572.9 ps | +38.4 / +28.0 ps | 0 | 0.75 h, 15.7 GB | clean, third attempt |
| `dtq_out_ring` (9265788) | 13,269 and 16 macros | +929.0 ps | +489.2 / +1,137.4 ps | 439.7 ps | +31.7 / -1.4 ps | +1,419.8 / +1,586.5 ps | +31.7 / +16.2 ps | 0 | 0.69 h, 8.0 GB | hold missed at BC, first attempt |
| `dtq_out_ring` (612f3b8) | 12,555 and 16 macros | +929.0 ps | +528.8 / +1,165.3 ps | 400.2 ps | +35.0 / +16.8 ps | +1,423.5 / +1,588.7 ps | +35.0 / +17.4 ps | 1, 1.4% over | 0.28 h, 7.8 GB | slew missed, second attempt |
| `dtq_survivor_mem` (9265788) | 30,364 and 36 macros | +290.6 ps | +146.6 / +617.8 ps | 144.0 ps | +52.5 / +12.9 ps | +1,381.2 / +1,553.6 ps | +55.3 / +39.7 ps | 3, up to 3.8% over | 0.75 h, 13.2 GB | slew missed, first attempt |
| `dtq_survivor_mem` (612f3b8) | 30,293 and 36 macros | +290.6 ps | +153.6 / +621.8 ps | 137.0 ps | +48.4 / +16.1 ps | +1,379.5 / +1,542.5 ps | +59.1 / +38.5 ps | 3, up to 24.8% over | 0.48 h, 13.4 GB | slew missed, second attempt |
| `dtq_rst_sync` (d57c571) | 70 | +1,648.3 ps | +1,613.9 / +1,688.8 ps | 34.4 ps | +11.2 / +15.8 ps | +1,745.8 / +1,747.7 ps | +11.2 / +15.8 ps | 0 | 0.04 h, 0.9 GB | clean |
| `dtq_table_loader` (60266ea) | 6,213 | +969.3 ps | +602.6 / +956.5 ps | 366.8 ps | +14.5 / +13.0 ps | +1,555.4 / +1,651.4 ps | +14.5 / +13.0 ps | 0 | 0.56 h, 2.8 GB | clean |
| `dtq_trellis_rec` (60266ea) | 8,028 | +630.3 ps | +331.0 / +1,333.7 ps | 299.3 ps | +12.7 / +17.4 ps | +1,711.3 / +1,733.6 ps | +12.7 / +17.4 ps | 0 | 0.88 h, 3.4 GB | clean |
| `dtq_trellis_ts` (60266ea) | 18,109 | +777.9 ps | +237.1 / +841.8 ps | 540.8 ps | +17.9 / +20.0 ps | +1,311.2 / +1,531.6 ps | +17.9 / +20.0 ps | 0 | 1.05 h, 6.2 GB | clean |
| `dtq_out_tile_stream` (60266ea) | 18,486 | +436.5 ps | +137.3 / +577.6 ps | 299.2 ps | +17.5 / +18.4 ps | +1,440.4 / +1,584.0 ps | +17.5 / +18.4 ps | 0 | 1.42 h, 7.7 GB | clean, one of two |
| `dtq_acct_cg` (60266ea) | 28,071 | +496.8 ps | +269.9 / +661.0 ps | 226.9 ps | +13.4 / +17.3 ps | +1,510.0 / +1,641.5 ps | +13.4 / +17.3 ps | 0 | 2.09 h, 9.4 GB | clean |

Every layout in the table is routed with no DRC and no unrouted net, and
no pin is over the capacitance limit. Twenty-one units and parts are clean.
Every layout was made with the RTL and unit settings of this tree, but for
the metric unit's fanout limit, which 612f3b8 lacks and only the metric
unit's layout reads. The units of 60266ea were laid out by `make pnr
PNR_UNITS=<units>`, two units to a run and three runs side by side, so
their wall times are long. Two units miss the slew limit at
their second attempt, and their best layouts are those of 612f3b8:

- `dtq_out_ring`: the first attempt missed hold at the fast corner by -1.4
  ps, because one leaf buffer of the default clock tree drove the clock pins
  of four register files. With one leaf per macro (`syn/config.mk`) hold is
  met, but the branch net `clknet_1_0__leaf_clk_i` drives seven BUFx24 leaf
  buffers and one macro clock pin across about 100 um, and the input of one
  leaf buffer sees 324.3 ps of slew against the 320 ps limit.
- `dtq_survivor_mem`: the first attempt had 3 data pins up to 12 ps over the
  limit. With its nets repaired to 20% below the limit, the second attempt
  has 2 data pins up to 10.4 ps over and one clock leaf buffer input at
  399.3 ps, on a branch net of the same per-macro clock tree as the result
  ring's.

Both misses are on clock branch nets built by the per-macro clock tree
settings, which the slew margin of the resizer does not reach. Neither unit
was laid out a third time.

The metric unit's first two attempts had 38 and 34 input pins up to 37 ps
over the slew limit, all on one net where a BUFx6f placed by the resizer
drove 89 inputs. Its nets are now held to a fanout of 24 (`MAX_FANOUT` in
`syn/config.mk`, applied by `syn/constraint.sdc` to that unit alone), and
the third attempt is clean. The job queue is clean at its second attempt
with a 30 ps hold margin, after the first missed hold where parameter inputs
are written into register files straight from their ports. The coefficient
writer's detailed routing peaked at 21.4 GB, close to this machine's 23 GB.

The largest loss from before placement to the finished layout was 540.8 ps
(`dtq_trellis_ts`), which set the synthesis margin of 550 ps.

Detailed routing is the step that limits this machine. Every step before it
stays near 1 to 3 GB, while detailed routing needed up to 21.4 GB in the
runs above (the coefficient writer's 71,878 cells), so the largest units
were routed one at a time. Its memory hardly depends on the router's thread
count (`dtq_out_ring` on one global route: 6.0 GB at 2 threads, 6.8 GB at 4
and 8.2 GB at 8).

The units and parts of `make pnr` below have no layout with this tree's
constraints. Layouts made of some of them for release 1.0 used a constraint
file that false-pathed every unit's reset and credited each input with a
125 ps hold budget that no sending unit was held to, so none counts as laid
out clean, and their endpoints are held to the synthesis margin. Cell counts
are those of this tree's synthesis.

| Unit or part | State |
| --- | --- |
| Table store `dtq_table_store` (22,734 cells) | clean on 814f560 with the old constraint file. Its layout on 60266ea was stopped in detailed routing, to leave the memory to `.ci/run` |
| Loop's add-compare-select stage `dtq_trellis_acs` (14,677 cells) | 10,298 port bits. On a die sized from its cells the pin placer had 2,648 slots (PPL-0024 on d57c571), so it needs a die sized from its pins, which it does not have |
| Loop's edge stage `dtq_trellis_edge` (35,611 cells), candidate generator `dtq_cand_gen` (54,723) | not attempted, for lack of machine time |
| Loop's front stage `dtq_trellis_front` (93,137 cells), group cost stage `dtq_group_cost` (94,505), accountant's tile stage `dtq_acct_tile` (97,057), rate estimator `dtq_rate_est` (140,261), and whole, the group decision `dtq_group_dec` (135,566), coefficient buffer `dtq_coef_buf` (156,962), rate accountant `dtq_rate_acct` and loop `dtq_trellis` | larger than the coefficient writer, whose detailed routing took 21.4 GB of this machine's 23 GB. The loop, the rate estimator, the group decision, the coefficient buffer and the accountant's tile stage, or parts of them, had global routes for release 1.0 (c65cc48) |

`make pnr` has not been run over its whole list on this machine, and it
cannot pass here while the units above have no clean layout. A run of the
whole list stopped after synthesis (`make pnr PNR_TARGET=synth` on
60266ea) read the netlists of 31 of its 33 units into the flow's database
with no error. It was stopped during the synthesis of the rate accountant
whole, before the loop whole, for lack of machine time.

The gate-level runs below used the netlists of release 1.0 (commits 6c7ff2d
and 4c3bbd6) and have not been repeated on this tree, but for `make
gate-reset-jobq`.

`make gate-reset` starts the one-lane top (`SYNTH_LANES=1`) from X in Icarus
Verilog with the platform's cell models and passes. Its 10 control outputs
(every TVALID and TREADY, `desc_ready_o`, `cancel_ready_o`, `pready_o`,
`m_axi_arvalid_o`, `m_axi_rready_o` and `irq_o`) are known from the second
reset cycle through 200 cycles after reset. `make gate-reset-jobq` makes the
same check on the job queue alone and passes for its control outputs, among
them the six lane copies of the abandon, `cancel_done_o` and both bits of
`job_error_o` (netlist of commit 520f444, whose job queue differs from this
tree's only in the width of one reset constant, +128.5 ps of setup slack
alone, at a port path).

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
mutant rows on the joint lines, layouts of every changed unit, gate level
and a release statement) has not been done. The joint figures below were
measured in the `.ci/run` of section Measured results.

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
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

Synthesis of the changed units alone (`make synth DESIGN_NAME=<unit>` on
commit c0cf82e, in which a port-to-port path carries both constraint delays)
gave the figures below. The whole design of this tree is timed in section
Synthesis, and the changed units laid out with this tree's constraints are
in section Layout and gate level.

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
  buffering, at the slow corner only. The full timing step needs about 15
  GB.
- Reset: every unit layout times its reset release from its `rst_ni` port,
  which the 30% input budget gives 750 ps after the edge. The net from the
  top's reset synchronizer to the units' reset ports is timed nowhere,
  because the whole design is not laid out and before placement that net is
  one unbuffered wire to every reset pin. Nothing shows that it reaches
  every unit's port within that budget.
- Hold between units: each unit is laid out with a 25 ps hold budget at its
  ports, taken from the clock pin of one of its own flip-flops. Clock skew
  between two units at the top is in no figure.
- Throughput: the combined figure is 4.158, above the 4.0 target, but one
  seed of the eight (4028) gives 3.936 and single batches fall to 3.434.
  Deciding the next block's first survivor read before the current block
  ends would win back a cycle at every traceback turnover, but needs the
  state of two blocks and new abandon and page-return rules in the
  traceback, and was not done.
- Layout: twenty-one units and parts are laid out clean with this tree's
  constraints, and the rest of the design is not (section Layout and gate
  level), so `make pnr` does not pass. The result ring and the survivor
  memory miss the slew limit at their second attempt, by 4.3 ps and 79.3 ps
  at a clock leaf buffer's input. The loop's add-compare-select stage needs
  a die sized from its 10,298 port bits, and its edge stage and the
  candidate generator were not attempted, for lack of machine time. The
  loop's front stage, the group cost stage, the rate estimator and the
  accountant's tile stage, and the loop, group decision, coefficient buffer
  and rate accountant whole, are larger than this machine can route. The
  glue logic of the lane, the output unit and the top is in no unit of
  `make pnr`. All of these are held to the synthesis margin of 550 ps,
  which is the largest loss measured but is no layout. Detailed routing
  needs up to 21.4 GB for units of 30,000 to 72,000 cells, at any thread
  count, so the largest units are routed one at a time and never beside
  `.ci/run`.
- Gate level: only the job queue's netlist of this tree has been checked
  (`make gate-reset-jobq`). `make gate-reset` and `make gate-smoke` have not
  run on this tree. The one-lane netlists of release 1.0 passed 72 of its 87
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
  `dv/coverage/exclusions`. One RTL cover property of 106 has no hit.
  `ReportWhileOffered` (`dtq_lane_slot`) is aimed at by
  `dispatch_report_offer`, but at the top an offer is taken in its first
  cycle by the dispatch rules, as it is for `CoverDispOfferHeld`, which only
  the job-queue unit testbench hits. The unit coverage builds use `-O1`, because GCC 12
  crashes at `-Os` on the lane testbench's largest function. The lines and
  branches not hit are listed in the verification plan, section Coverage.
- Formal: the dispatch order and dispatch progress properties are proved to
  a bounded depth only (20 steps with two jobs, 15 with four), the output
  unit has no proof, and the lane side of the dispatch handshake is checked
  in simulation only.
- Mutant m53 is waived: its line drives only a cover point inside the
  assertion block of the dispatcher. 24 rows have left the table because
  their lines are gone, and later draws added rows m31 to m55. Row m09 left
  once for a line that had only changed its spacing and is back, so the
  table holds 31 rows, 16 of them in control logic.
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
  added, and the coefficient writer, the dequantizer, the candidate
  generator, the traceback and the other lane parts have no layout with the
  RTL and constraints of this tree.
- Joint Cb-Cr: the model-only joint share is 95.75% (1,149 of 1,200 blocks,
  `make -f dv/model/model.mk joint-share`), below the 99% that the quality
  target asks of the whole run, because of clipped coefficients in modes 1
  and 3 (41 misses) and the 6 fraction bits of x at the lowest QPs (9
  misses).
- Joint Cb-Cr: the metric unit alone has +300.2 ps on the port-to-port path
  from its accountant handshake inputs to its ready outputs. In the linked
  design its worst endpoint has +475.9 ps (`orth_ext`).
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
- Each remainder RAM (256 x 48 bits) maps to two `fakeram7_256x32` macros,
  so the top's own macros grow by 8; a 64-bit macro of the platform would
  halve that but is not in the flow configuration.
