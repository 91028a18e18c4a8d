# Frostburg-ME

Frostburg-ME is an HEVC encoder analysis and mode-decision engine. For every
64x64 luma CTU of up to eight concurrent 4:2:0 10-bit streams it measures
spatial homogeneity and dominant direction, searches integer motion over two
reference pictures, classifies temporal homogeneity, and writes one decision
record with the CU quadtree and its intra and inter shortlists, together with
an 8x8 motion field and a 4:1 decimated copy of the source. Firmware drives it
through an AXI4-Lite register file and one ring of 64-byte descriptors per
context, and all memory traffic goes through one 256-bit AXI4 manager. The
RTL is SystemVerilog for one 320 MHz clock in ASAP7.

```
   AXI4-Lite                                                   notify
       |                                                          ^
  +----v-----+   +-------------+  slot table  +-----------------+ |
  | register |-->| job and     |------------->| record writer   |-+
  | file     |<--| context unit|<-------------|                 |
  +----------+   +--+-------+--+  CTUs done   +--------^--------+
                    |       |                          |
              pictures     pictures             write beats
                    v       v                          |
          +--------------+ +--------------+     +------+------+
          | source fetch | | window cache |     |  decision   |
          | + decimator  | | (2 refs)     |     +--^-------^--+
          +--+--------+--+ +------+-------+        |       |
             |        |           | rows, columns  |       |
        rows |        | CTU token v                |       |
             |        +----->+--------------+  +---+-----+ |
             v               | motion search|->| temporal| |
      +-------------+        | SAD engines  |  +---------+ |
      | spatial and |        +--------------+              |
      | direction   |--------------------------------------+
      +-------------+
               every unit's reads and writes: 256-bit AXI4 manager
```

## Features

- Two builds from one set of top-level parameters: the large build
  (`fme_top_large`: 8 contexts, 4 SAD engines, pictures up to 3840x2160) and
  the small build (`fme_top_small`: 4 contexts, 1 engine, up to 1920x1080).
- Per context a descriptor ring, three configuration banks (edit, staged,
  active) with epochs that bind at the picture boundary, per-QP threshold and
  lambda tables, abort, and a shared completion queue with an interrupt.
- Spatial classes from exact sums and sums of squares of every quadtree node,
  compared with the QP's thresholds without division.
- Sobel direction histograms mapped onto HEVC's 33 angular modes, and a
  shortlist of four intra modes per node.
- Coarse full search of the decimated reference over up to +/-128 by +/-64,
  refinement of +/-3 around three predictors, and the minimum SAD and vector
  of all 169 partitions per reference, with an order-independent tie-break.
- Temporal classes, skip candidates and early termination per node, and the
  quadtree decision with a lambda-weighted rate estimate.
- Picture-wide search windows per reference, so each reference sample is read
  once per picture, and pictures of one context overlap at their boundary.
- A notify beat per CTU once its record is in memory, held under backpressure.

The interface specification (doc/interface.rst) defines the ports, registers,
descriptor, memory layouts, records, completion codes and reset, and
doc/algorithm.rst fixes every computation to the bit. doc/microarchitecture.rst
describes the units, and doc/design_review.rst the faults found in the plan
and the tests that cover them. The register header for software is
include/fme_regs.h.

## Building and testing

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | the synthesis tool's lint of both builds, refusing latches, loops, undriven and multiply driven nets |
| `make test` | the unit testbenches and the top-level testbench at both builds, with the reference model's expectations |
| `make -C dv perf` | the performance case alone |
| `make formal` | the formal proofs in formal/ |
| `make coverage` | line and branch coverage of rtl/ (doc/coverage.rst) |
| `make mutants` | the 30 drawn mutants, deliberate test bugs, each on a copy of the tree |
| `make synth-unit TOP=... UNIT_FILES=...` | synthesis and timing of one unit |

`.ci/run` installs what the tests need and runs `make lint elab test formal
coverage mutants`. The tools behind each step, and their versions, are listed
in tools/README.rst.

The top-level testbench (dv/tb) runs cases defined in dv/tests/cases. For each
case the generator (dv/model/gen_case.py) makes the clip with ffmpeg, lays it
out in the block's tiled format, runs the Python reference model
(dv/model/fme_model.py) and writes the memory image, the host script and the
expected output. The testbench then runs the host script over the register
port against an AXI4 memory with random latency and backpressure, and
compares every record, motion field and decimated tile with the model, checks
quadtree coverage, epochs and notify order, and fails on its cycle watchdog.

## Measured results

| figure | large build | small build | target | measured by |
| --- | --- | --- | --- | --- |
| cycles per CTU, sustained, 200-cycle latency, random backpressure | 1,989 | 6,837 | 2,500 / 10,000 | `make -C dv perf` |
| motion search engine cycles per CTU, full range, two references | 2,405 | 9,053 | 2,406 / 9,094 | `make -C dv/unit/motion test` |
| bytes read per CTU (512x320 pan, two references) | 17,239 | 17,239 | | `make -C dv perf` |
| bytes written per CTU | 1,362 | 1,362 | | `make -C dv perf` |
| textured 8x8 blocks reporting the true displacement | 100% of 1,397 | 100% | at least 98% | `make -C dv perf` |
| analysis cycles per CTU | 513 | 513 | | `make -f dv/unit/analysis/Makefile test` |

At 122,400 CTUs per second the large build's measured traffic is about
2.3 GB/s, against the 10.24 GB/s of the port. `make coverage` reported 98.7%
of lines and 98.4% of branches of rtl/ (target 90%), and `make formal` proves
the FIFO, the skid buffer and the AXI manager's limits, routing and write
order without a depth bound. The synthesis tool's timing
estimate at the slow corner meets 3,125 ps for every unit run through
`make synth-unit` (RAMs held as black boxes), which is not a sign-off.

## Known issues

Each line is a missing step, an unmet target or a weakness, with its reason.

- The full design has not been synthesized, placed and routed, or checked for
  equivalence (`make synth` and `make pnr` do not exist yet). The RAM wrapper
  models are behavioural and are not yet mapped onto the ASAP7 macros. Only
  the unit timing probes of `make synth-unit` were run, with RAMs as black
  boxes, so a RAM's own timing is a guess there.
- The motion search meets its engine budget at the large build by one cycle
  (2,405 against 2,406 per CTU), so any added step in the search misses it.
- Some paths run from a unit's input to its output through logic with no
  register (the job unit from its enable to the completion-error pulse, the
  AXI manager from a client's valid to its ready, and the register file).
  They met timing alone, but they add to the neighbouring unit's path.
- The temporal classifier holds its two motion results, about 38 kbit, in
  flops rather than behind the RAM wrapper, and each context's per-QP table
  is six small RAMs, which makes the job unit large.
- The full-HD pan (`pan_hd`, three 1920x1080 pictures, 1,530 CTUs) is outside
  `make test` because it takes about seven minutes at one build. It runs with
  `make -C dv test CASES=pan_hd` and matched the model at the large build at
  200-cycle latency.
- The true-displacement share is measured on one edge-rich pan. On a wider
  pan of the same clip the model itself reports 96.9%, because blocks whose
  match lies outside the picture miss. That pan was not run on the RTL.
- These cases of the interface specification are not tested directly: a
  doorbell while an abort is pending, a W1C write and a new event on the same
  bit in one cycle, a commit in the cycle of a dispatch check, a table write
  in the cycle of a dispatch read, a pop in the cycle a completion is posted,
  and partial register write strobes at the top level. The interrupt is
  tested at the small build only.
- The window cache lets fill writes wait while a reader repeats one row at one
  column. This cannot deadlock, but it was not checked against every read
  pattern of the motion search.
- The record writer's ordering has no formal proof (the bounded proof needed
  past 80 cycles and ran far over the time budget), and the formal proofs
  start from reset, never from a reset in mid-run.
- Coverage runs the top-level testbench in plain Verilator with `-Wno-IMPURE`,
  because its memory model's tasks read testbench variables.
- Of the 30 drawn mutants (dv/mutants/mutants.tsv, run by `make mutants`),
  rows 12 and 13 are waived with their reasons in the table, row 30 is proved
  equivalent by eqy, and rows 8, 19, 24 and 25 survive their tests. Those four
  are equivalent by reading (two loop bounds one past the end of an array, a
  comparison whose two arms agree at the boundary, and an absolute value at
  zero), but their eqy proofs did not finish in the time allowed, so they are
  listed in `MUTANT_KNOWN` and do not fail the target.
