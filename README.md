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
  taken and one job dispatched per cycle, each job to the eligible lane slot
  that will free first.
- 16,384-coefficient banked coefficient buffer in 64 pages, tag-checked block
  matching with TUSER resynchronization, sums of squares per tile and the last
  possible CG found on input.
- QP derivation over -6(B-8) to 63 with chroma QP tables, transform-skip
  minimum QP, scaling lists resampled by nearest neighbour, and lambda in
  fixed point from a per-QP table.
- Six lanes, each with two job slots interleaved through a two-stage
  add-compare-select loop on 48-bit rate-domain costs, survivor pages and
  traceback at four coefficients per cycle.
- Transform skip end to end: forward processing over the whole coded region
  with one coded state, left and above templates, level remapping, sign
  contexts and the inferred group flag of the last CG, in the loop and in the
  accountant.
- Normative reconstruction for the scalar, dependent and transform-skip
  forms, clipped to signed 16 bits, and D over the whole coded region.
- Exact recomputation of R and J from the final levels by a per-lane
  accountant with its own copy of the rate tables.
- APB4 registers, interrupts and counters, and an AXI4 read master that loads
  table images into the shadow bank while jobs run.

## Layout

| Folder | Content |
| --- | --- |
| `rtl/` | RTL, one module per file, with the file list `rtl/dtq_top.f` |
| `dv/` | Testbench (`dv/tb`), unit testbenches (`dv/unit`), C reference model (`dv/model`), test inputs (`dv/tests/cases`), mutant table (`dv/mutants`) |
| `doc/` | `interface.rst`, `specification.rst`, `verification.rst`, `design_review.rst` |
| `syn/` | Elaboration checks, OpenROAD flow configuration and constraints |
| `sw/` | Register header `dtq_regs.h` and its generator |

## Build and test

The test command is `make -j4 --output-sync=target ci` (lint, test, elab and
mutants), which `.ci/run` calls. It needs Verilator, Yosys with the slang
front end, GCC, Python 3 and NumPy.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the whole design |
| `make test` | Reference-model checks, unit testbenches and the top-level test list |
| `make elab` | Yosys elaboration: no latch, loop, undriven or multiply driven net, no unwrapped array above 4,096 bits |
| `make mutants` | Runs the mutant table against the named tests |
| `make quality` | 10,000 seeded blocks through `dtq_top`, J of the emitted levels against the double-precision trellis (outside CI; `make test` runs a 500-block subset) |
| `make synth` | OpenROAD flow synthesis on ASAP7 and post-synthesis timing: the lane alone, then the top with the lanes as black boxes, timed together (`DESIGN_NAME` selects a single unit instead) |

## Measured results

The figures below were measured in this repository by the make target named
beside each. The targets are the requirements' figures.

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Sustained throughput on the fixed mix, every output ready on 90% of cycles, batches two to five of six | at least 4.0 coefficients per cycle | 3.967 (scalar-only variant 3.856), slowest single batch 3.570; missed | `make test`, tests `throughput` and `throughput_scalar` |
| The same with a scaling list on every job | at least 4.0 coefficients per cycle | 3.747, slowest single batch 3.629; missed | `make test`, test `throughput_lists` |
| Latency of a dense 16x16 block into an idle lane, first input beat to last level | at most 720 cycles | 649 to 650 for every method | `make test`, tests `latency` and `latency_scalar` |
| Double-precision J within 0.1% of a double-precision trellis | 99% of 10,000 blocks | 99.88% (9,298 of 9,309 blocks of DQ, RDOQ and SDH; 11 misses printed) | `make quality` |
| Post-synthesis setup slack at 400 MHz, ASAP7 slow corner, ideal clock, whole `dtq_top` with six lanes | at least 0 | -590.1 ps at the write enables of the accountants' rate-row copies (commit b0feeea; the reset tree apart, below); every unit outside the output unit +345.1 ps or more; the output unit alone after the fix -166.1 ps; missed | `make synth` |
| Top-level tests against the reference model | all pass | 71 passed, 0 failed, 3 known issues failing (the three throughput tests) | `make test` |
| Unit testbenches | all pass | 10 of 10 pass | `make test` |
| Mutants (30 deliberate one-line faults) | every one killed, at most two waived | 28 killed, 1 proved equivalent by eqy (m24), 1 waived (m33) | `make mutants` |

The throughput tests run six shuffled batches of the fixed mix back to back
and divide the coefficients of batches two to five by the cycles between the
last beats of the first and fifth batches. Their `NOTE` lines break those
cycles down (test `throughput`, whose mean residence of a job is 2,334.9 cycles against the 2,304 that the 32-job window allows at 4.0).

In that run the window holds 32 or more jobs in 96.5% of the cycles. Of
the slots' issue turns, 68.1% carry a position, 0.2% a set-up record, 1.3%
find only blocks past their last position and 30.3% find both block entries
free (16.8% to 42.0% by slot). Of those idle turns, 90.1% fall where every
accepted block is dispatched and the next accepted job's block is still
streaming in with the window full, and 6.8% where a block is in but not yet
dispatched. A dense 32x32 job spends 193 cycles on average from its
descriptor to its last input beat, 10 to its dispatch, 19 to its first
position, 2,046 in the loop and 398 from its last position to its metric
beat. Because retirement is in issue order, every size stays between about
1,700 and 2,600 cycles (4x4 jobs 2,218, 8x8 2,298, 16x16 2,190), so the
window is held by job count more than by size.

The figure depends on the seed as much as on the design. The testbench
binary of `make test`, run on the same tree with `+test=throughput` and
seeds 1 to 7, gave 3.892, 4.010, 3.931, 3.993, 3.739, 3.768 and 4.125, so
nine seeds (with 28 and 128) span 3.739 to 4.125 with a mean of 3.920. The
scalar-only variant gives exactly the figure of `throughput` at the same
seed: it keeps the mix and its random draws and only renames the DQ jobs as
scalar methods, and no stall in the lanes or the output unit depends on the
method. Its 3.856 is therefore the figure of seed 128. An earlier tree gave
3.947 at seed 128; of the changes since, only the move to one set-up record
per block alters lane timing (a few cycles less per block), and the earlier
tree was not rebuilt to confirm that it accounts for the whole difference.

In an idle block the test `residence_32x32` finds 64 cycles of input, 15 from the last input beat to the first loop position, 2,047 in the loop, 17 to the traceback hand-off, 32 to the first level beat, 257 of level beats and 81 from the last level beat to the metric beat.

`make synth` builds the whole `dtq_top` bottom up, because six flattened
lanes did not fit this machine's 24 GB in earlier runs. The lane is
synthesized once on its own, the top with the six lanes as black boxes, and
the two netlists are linked for timing at the slow corner with the project's
constraints. The last whole-design run (commit b0feeea) gives the figures
below. The whole design holds 4,465,827 cells and 710,229 um2 of cell and
macro area: the top's own 972,111 cells and 184,330 um2, and 582,286 cells
and 87,650 um2 in each lane. The RAM wrappers map to 498
`fakeregfile_128x64` macros (50 in each lane), 4 `fakeram7_256x256` and 8
`fakeram7_256x32`.

| Unit (all six lanes folded together) | Worst setup slack | Endpoint |
| --- | --- | --- |
| `u_output` | -590.1 ps | write enable of an accountant's rate-row copy macro |
| `u_lane/u_survivor` | +345.1 ps | free-page count |
| `u_lane/u_rate_est` | +367.2 ps | rate stage register |
| `u_lane/u_traceback` | +476.7 ps | level output register |
| `u_lane` (own logic) | +493.7 ps | traceback queue age matrix |
| ports | +513.3 ps | `desc_ready_o` |
| `u_lane/u_slot` | +528.2 ps | run state |
| every other unit | above +533.6 ps | |

The thirty worst endpoints are write enables of the accountants' copy
macros, all at -590.1 ps. The accountant's copy of the rate rows spans
fourteen macros, and the first run (commit 5b7fb13, -372.0 ps) drove their
write enables from one gate. Commit b0feeea registers the copy's write and
read ports once per macro column in the RAM wrapper, but synthesis merged
the copies, because every copy has the same input, and it also merged them
across the six accountants, which all take the same broadcast. One register
then drove 84 write enables, which is worse. The copies now sit in
`dtq_copy_reg`, a register shell that keeps its own hierarchy so that no
copy is merged. The output unit alone with this change (`make synth
DESIGN_NAME=dtq_output SYNTH_HIERARCHICAL=0`, commit 2178aee, 796,201 cells)
puts the accountants at +554.6 ps. The same run shows two paths of the
output unit that the copy path had hidden in the whole-design figure: the
reconstruction stream's ring read address, which one register sends to the
macros of all six rings (-166.1 ps), and the row select of a ring's read
data (-40.3 ps). Both are the same kind of macro fan-out and are not fixed.
The whole design was not synthesized again after the change. An earlier run (commit
d1a7b3a) failed by 4,856 ps on the rate-row broadcast from the table
loader, which now passes a register stage at each lane and accountant.
The reset tree is left out of the unit figures: the synchronizer drives every
asynchronous reset through one inverter, so its recovery checks fail by up
to 219.8 ns until placement builds the tree. The hold check passes with
+47.7 ps.

## Known issues

Each line gives a known issue and its reason. Tests marked `known` in
`dv/tests.list` run in every CI pass and do not fail it.

- Throughput: 3.967 coefficients per cycle against 4.0 (tests `throughput`,
  `throughput_scalar`, `throughput_lists`). The 32-job window is full in
  almost every cycle, and a job admitted into it must still stream its
  coefficients in, behind the jobs ahead of it, before it can be dispatched.
  Retirement is in issue order, so small jobs wait behind large ones and
  every size stays about as long as a dense 32x32. The traceback still runs
  at four positions per cycle, and the accountant still reads the tiles
  after the last one is written.
- Quality: the double-precision trellis and the C model come from one reading
  of the specification. Misses gather at a small cost binary point (large
  coefficients below about QP 10), which the random mix holds few of.
- Timing: the output unit misses 400 MHz after synthesis (-166.1 ps on the
  reconstruction stream's ring read address, -40.3 ps on a ring's read-data
  row select, both macro fan-outs), and the whole design was last timed
  before the rate-copy fix (-590.1 ps).
- Synthesis is checked before placement with an ideal clock. The reset tree
  and the buffer trees of nets that cross into the lanes are built only by
  placement, so the recovery checks of the reset are reported but left out
  of the unit figures, and the run gives no wire delay.
- Layout: `make pnr DESIGN_NAME=dtq_job_queue` (27,164 cells) was run twice
  and stopped both times in global routing with congestion, at 349
  overflowing edges with the configuration's 40% core utilization and at 71
  with `CORE_UTILIZATION=25 PLACE_DENSITY=0.45`. Setup timing after the
  clock tree was met in both (+3.8 ps and +15.2 ps worst slack). The
  congestion was not traced to its place, and no other unit was laid out. The lanes of the linked netlist all carry the
  lane number 0 in the tile records, a field that only an assertion of the
  output unit reads.
- Not yet built: the coverage and formal targets, a routed layout and the
  gate-level simulation from X.
- The unit testbenches were written by the designers of their units, from the
  specification. Only the top-level testbench, the reference model and the
  double-precision trellis were written without reading the RTL.
- Mutant m33 (reset value of the accountant's last-position flag) is waived:
  the flag is read only in the run state, which is entered only from the load
  state, and that state sets it, so the reset value is never seen. Row m22
  left the table with its line (the loop's per-entry drop bit). Rows m38 to
  m43 were drawn to bring the table back to 30, and none of them fell on the
  loop's drop of an abandoned job's records, so no row covers it.
