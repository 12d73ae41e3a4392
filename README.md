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
| `make synth` | OpenROAD flow synthesis on ASAP7 and post-synthesis timing (`DESIGN_NAME` selects a unit) |

## Measured results

The figures below were measured in this repository by the make target named
beside each. The targets are the requirements' figures.

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Sustained throughput on the fixed mix, every output ready on 90% of cycles, batches two to five of six | at least 4.0 coefficients per cycle | 3.943 (scalar-only variant 3.947), slowest single batch 3.558; missed | `make test`, tests `throughput` and `throughput_scalar` |
| The same with a scaling list on every job | at least 4.0 coefficients per cycle | 3.757, slowest single batch 3.580; missed | `make test`, test `throughput_lists` |
| Latency of a dense 16x16 block into an idle lane, first input beat to last level | at most 720 cycles | 653 to 654 for every method | `make test`, tests `latency` and `latency_scalar` |
| Double-precision J within 0.1% of a double-precision trellis | 99% of 10,000 blocks | 99.88% (9,298 of 9,309 blocks of DQ, RDOQ and SDH; 11 misses printed) | `make quality` |
| Post-synthesis setup slack at 400 MHz, ASAP7 slow corner, ideal clock | at least 0 | `dtq_trellis` +157.4 ps, `dtq_rate_est` +142.7 ps, `dtq_cand_gen` +860.6 ps, `dtq_job_queue` +145.6 ps, `dtq_acct_tile` +442.7 ps, `dtq_qp_scale` +426.1 ps; the whole `dtq_top` did not fit this machine (below) | `make synth DESIGN_NAME=<module>` |
| Top-level tests against the reference model | all pass | 70 passed, 0 failed, 4 known issues failing (three throughput tests, `chain_small`) | `make test` |
| Unit testbenches | all pass | 10 of 10 pass | `make test` |
| Mutants (25 deliberate one-line faults) | every one killed, at most two waived | 23 killed, 1 proved equivalent by eqy (m24), 1 waived (m33) | `make mutants` |

The throughput tests run six shuffled batches of the fixed mix back to back
and divide the coefficients of batches two to five by the cycles between the
last beats of the first and fifth batches. A dense 32x32 job stays 2,673
cycles on average from descriptor acceptance to its metric beat in that run,
against the 2,304 cycles that the 32-job window allows at 4.0. In an idle
block the test `residence_32x32` finds 64 cycles of input, 19 from the last
input beat to the first loop position, 2,047 in the loop, 17 to the
traceback hand-off, 32 to the first level beat, 257 of level beats and 81
from the last level beat to the metric beat.

The quality target covers DQ, RDOQ and RDOQ with sign hiding, because the
dead-zone method makes no rate-distortion decision. Its blocks cover every
size, luma and chroma, 8 and 10 bits, the whole QP range, intra and inter,
flat and scaling-list weights and transform skip. The double-precision
trellis (`dv/model/dtq_float_trellis.py`) is written from the specification
with its own table parser, and the check passes a block when its J is at most
1.001 times the trellis's J.

Synthesis of the whole `dtq_top` was run twice and did not complete. The
hierarchical flow spent about 30 minutes in each of its two resource-sharing
passes and was ended by the memory limit in technology mapping after 89
minutes. The flat flow without resource sharing reached 22 GB in technology
mapping after 68 minutes and was stopped. A top with two lanes
(`make synth SYNTH_LANES=2 SYNTH_HIERARCHICAL=0 SYNTH_ARGS='-noabc -noshare'`)
ran for 93 minutes and was ended by the memory limit at 16.4 GB while its
netlist was being handed to ABC, with other builds running. Synthesis was
therefore run unit by unit, and no layout (`make pnr`) has been run.

## Known issues

Each line gives a known issue and its reason. Tests marked `known` in
`dv/tests.list` run in every CI pass and do not fail it.

- Throughput: 3.943 coefficients per cycle against 4.0 (tests `throughput`,
  `throughput_scalar`, `throughput_lists`). Each lane slot now holds two
  blocks, but a dense 32x32 job still stays longer than the 32-job window
  allows, so slots run out of jobs. The traceback still runs at four
  positions per cycle and the accountant after the last tile is unchanged.
  The figure was measured with three set-up turns per block. A block now
  takes one set-up turn, and the figure has not been measured again.
- Set-up turns: `chain_small` holds a slot's next block to two issue turns
  after the previous block's last position. A block now takes one set-up
  turn, so its first position can enter on the second turn, but
  `chain_small` has not been run on this design. The test also failed to
  reach its case: the dispatcher spreads the chain over idle slots, so no
  pair of chain jobs ran back to back in one slot, and the test must load
  the other lanes first.
- Quality: the double-precision trellis and the C model come from one reading
  of the specification. Misses gather at a small cost binary point (large
  coefficients below about QP 10), which the random mix holds few of.
- Synthesis: the whole `dtq_top` does not fit this machine's 24 GB in the
  flow, and the top with two lanes did not finish either (see above). The
  lane alone has not been synthesized, so there are no cell, area or macro
  counts and no worst endpoints of the whole design.
- Not yet built: the coverage and formal targets, the layout run and the
  gate-level simulation from X.
- The unit testbenches were written by the designers of their units, from the
  specification. Only the top-level testbench, the reference model and the
  double-precision trellis were written without reading the RTL.
- Mutant m33 (reset value of the accountant's last-position flag) is waived:
  the flag is read only in the run state, which is entered only from the load
  state, and that state sets it, so the reset value is never seen.
