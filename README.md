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

The test command is `make lint test elab`, which `.ci/run` calls. It needs
Verilator, Yosys with the slang front end, GCC, Python 3 and NumPy.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the whole design |
| `make test` | Reference-model checks, unit testbenches and the top-level test list |
| `make elab` | Yosys elaboration: no latch, loop, undriven or multiply driven net, no unwrapped array above 4,096 bits |
| `make mutants` | Runs the mutant table against the named tests |
| `make synth` | OpenROAD flow synthesis on ASAP7 and post-synthesis timing |

## Measured results

RESULTS_PLACEHOLDER

## Known issues

KNOWN_PLACEHOLDER
