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
                        |        |                                          | two table banks
 coefficients ---> [coefficient buffer + CG readers] <-- [QP + scaling]     | rate rows (broadcast)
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
  table-set binding with a bank swap at a slice start.
- 16,384-coefficient banked coefficient buffer in 64 pages, tag-checked block
  matching with TUSER resynchronization, sums of squares per tile and the last
  possible CG found on input.
- QP derivation over -6(B-8) to 63 with chroma QP tables, transform-skip
  minimum QP, scaling lists resampled by nearest neighbour, and lambda in
  fixed point from a per-QP table.
- Six lanes, each with two job slots interleaved through a two-stage
  add-compare-select loop on 48-bit rate-domain costs, survivor pages and
  traceback at four coefficients per cycle.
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
| `make synth` | OpenROAD flow synthesis on ASAP7 and post-synthesis timing |

## Measured results

The figures below were measured in this repository by the make target named
beside each. The targets are the requirements' figures.

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Sustained throughput on the fixed mix, every output ready on 90% of cycles | at least 4.0 coefficients per cycle | 3.853 (scalar-only variant 3.744); missed | `make test`, tests `throughput` and `throughput_scalar` |
| Latency of a dense 16x16 block into an idle lane, first input beat to last level | at most 720 cycles | 658 (DQ), 657 (DZ, RDOQ, SDH) | `make test`, tests `latency` and `latency_scalar` |
| Double-precision J within 0.1% of a double-precision trellis on 99% of 10,000 blocks | 99% | not measured on the RTL | none yet |
| Post-synthesis setup slack at 400 MHz, ASAP7 slow corner, ideal clock | at least 0 | `dtq_trellis` (the ACS loop) +132.8 ps; `dtq_job_queue`, `dtq_coef_buf`, `dtq_acct_tile` met (worst slack 0 or better) | `make synth DESIGN_NAME=<module>` |
| Top-level tests against the reference model | all pass | 46 passed, 0 failed, 9 known issues failing (listed below) | `make test` |
| Unit testbenches | all pass | 10 of 10 pass | `make test` |
| Mutants (30 deliberate one-line faults) | every one killed, at most two waived | 27 killed, 1 proved equivalent by eqy (m24), 2 surviving (m12, m22) listed as known issues | `make mutants` |

The throughput test runs three shuffled batches of the fixed mix back to back
and divides the second batch's 28,800 coefficients by the cycles between the
last beats of the first and second batches. Synthesis was run unit by unit;
the whole `dtq_top` has not been synthesized, and no layout (`make pnr`) has
been run.

## Known issues

Each line gives a known issue and its reason. Tests marked `known` in
`dv/tests.list` run in every CI pass and do not fail it.

- Transform skip: the forward transform-skip path of the specification is not
  built in the lane, so transform-skip jobs give wrong levels. Tests
  `ts_sizes`, `methods_random`, `random_backpressure`, `qp_extremes`,
  `reset_mid_block`, `stale_tag_after_reset` and `table_unused_set` fail on
  their transform-skip jobs only.
- Throughput: 3.853 coefficients per cycle against 4.0 (tests `throughput`,
  `throughput_scalar`). A lane slot waits about 30 cycles for its loop to
  drain before starting its next block, the dispatcher takes at least three
  cycles per job, and the descriptor port takes one descriptor every two
  cycles.
- Quality target: the RTL has not been run on the 10,000 seeded blocks. Only
  the reference model has been compared with the double-precision trellis.
- Scaling-list weights: the weight port serves one CG every four cycles for
  scaling-list jobs on small blocks, below six lanes' peak demand.
- Not yet built: the coverage and formal targets, the full-size synthesis of
  `dtq_top`, the layout run and the gate-level simulation from X.
- The unit testbenches were written by the designers of their units, from the
  specification. Only the top-level testbench and the reference model were
  written without reading the RTL.
- Mutants m12 and m22 survive their unit testbenches. `tb_dequant` does not
  check for a spurious result in the first cycle after reset. With m22 every
  started block is dropped, and `dtq_trellis_tb` still passes with far fewer
  checks; the cause is not yet analysed. Both are marked `# open` in
  `dv/mutants/mutants.tsv`, and `make mutants` prints them on every run.
- `dtq_group_dec.sv` and `dtq_trellis.sv` are longer than the 600-line guide.
