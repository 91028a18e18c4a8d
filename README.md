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
- RAM arrays over 4,096 bits on the ASAP7 RAM macros behind two wrappers,
  with simulation models of the macros in rtl/macros/.

The interface specification (doc/interface.rst) defines the ports, registers,
descriptor, memory layouts, records, completion codes and reset, and
doc/algorithm.rst fixes every computation to the bit.
doc/microarchitecture.rst describes the units and their storage,
doc/design_review.rst the faults found in the plan and the tests that cover
them, doc/test_plan.rst the features with their tests and cover points, and
doc/formal.rst the formal proofs. The register header for software is
include/fme_regs.h.

## Building and testing

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | the synthesis tool's lint of both builds, refusing latches, loops, undriven and multiply driven nets, and failing on any warning not waived with its reason in tools/ (none is) |
| `make test` | unit testbenches, the reference model's unit test, the top-level testbench at both builds (directed, measurement, same-cycle, four random cases a build and one more that draws a write error), all against the reference model, steps run side by side |
| `make formal` | the formal proofs in formal/ (doc/formal.rst) |
| `make coverage` | line, branch and cover-point coverage (doc/coverage.rst, doc/test_plan.rst) |
| `make mutants` | the 30 drawn mutants, deliberate test bugs, each on a copy of the tree |
| `make -C dv perf` | the release measurements: full-width pictures, all contexts at once, true displacement clips |
| `make -C dv timing` | the reconfiguration cost at both builds, the same-cycle cases and another context's register access behind back-to-back commits |
| `make -C dv random SEEDS="1 2 ... 50"` | more random top-level cases |
| `make synth` | synthesis of both builds at full size with the RAM macros, timed at the slow corner by the layout estimate, and each unit and macro kind timed on the netlist with its buffer trees built |
| `make pnr` | place and route of each unit in `PNR_BLOCKS`, timed at both corners, with each routed netlist proved equal to its RTL |
| `make gate` | the large build's synthesized netlist (after `make synth`) against the reference model from unknown register values |
| `make synth-unit TOP=... UNIT_FILES=...` | synthesis and timing of one unit |

`.ci/run` installs what the tests need, runs `make lint` and `make elab`, and
then `make test`, `make coverage`, `make mutants` and `make formal` side by
side, each with a share of the cores. `make -C dv perf`, `make synth`, `make
pnr` and `make gate` are release steps outside CI. The tools behind each
step, and their versions, are listed in tools/README.rst.

The top-level testbench (dv/tb) runs cases defined in dv/tests/cases, or
drawn from a seed by dv/model/gen_random.py. For each case the generator
(dv/model/gen_case.py) makes the clip with ffmpeg, lays it out in the block's
tiled format, runs the Python reference model (dv/model/fme_model.py) and
writes the memory image, the host script and the expected output. The
testbench runs the host script over the register port against an AXI4
memory with random latency, backpressure and injected errors, and compares
every record, motion field, decimated tile, completion entry and notify beat
with the model. It checks quadtree coverage, epochs and notify order, and
fails on its cycle watchdog.

## Measured results

Every figure is at 200-cycle read and write-response latency with random
backpressure (AR and AW ready in 70% of cycles, W ready in 75%, gaps in R and
B in 20% of cycles, `notify_ready` high in 70%), unless the row says
otherwise. The `make -C dv timing` rows use a fixed 40-cycle latency with
every ready held high.

| figure | large build | small build | target | measured by |
| --- | --- | --- | --- | --- |
| sustained cycles per CTU, full width (3840x320, 1920x320), two references, full range | 1,970 | 7,572 | at most 2,500 / 10,000 | `make -C dv perf` |
| worst interval between notify beats of that run | 7,234 | 9,084 | | `make -C dv perf` |
| sustained cycles per CTU, all contexts at once (8 / 4), mixed geometries, references and ranges | 1,408 | 4,416 | at most 2,500 / 10,000 | `make -C dv perf` |
| sustained cycles per CTU, 512x320 pan | 1,931 | 6,574 | at most 2,500 / 10,000 | `make test` |
| sustained cycles per CTU, one context at 3840x192, two references, range 128x64 | 2,146 | | at most 2,500 | `make test` |
| sustained cycles per CTU, narrowest picture (64x640), two references, full range | 2,771 | 9,309 | stated, not held | `make test` |
| motion search engine cycles per CTU, full range, two references | 2,406 | 9,054 | 2,406 / 9,094 | `make -C dv/unit/motion test` |
| bytes read and written per CTU, full width | 25,968 and 1,091 | 25,122 and 1,108 | | `make -C dv perf` |
| memory traffic at 122,400 CTUs per second, full width | 3.31 GB/s | | of 10.24 GB/s | `make -C dv perf` |
| staged reconfiguration, idle cycles of its own context (range, thresholds and tables / resolution and references) | 0 / -32 | 0 / -32 | at most 64 | `make -C dv timing` |
| staged reconfiguration, added wait of the other contexts | 0 | 0 | none | `make -C dv timing` |
| register read of another context behind two back-to-back commits, idle port / worst | 5 / 6 cycles | 5 / 6 cycles | no wait for the table copy | `make -C dv timing` |
| textured 8x8 blocks at the true displacement, 1920x256 pans (-124,0), (0,+60) and noise (-100,+48) | 100%, 100%, 100% | | at least 98% each | `make -C dv perf` |
| the same, 3840x320 pan (+120,-60) | 100% | | at least 98% | `make -C dv perf` |
| the same, 1920x256 test pattern pan (-100,+48) | 98.10% | | at least 98% | `make -C dv perf` |
| cells, area, flops | 1,106,036 cells, 1,032,932 um2, 256,872 flops | 845,155 cells, 504,137 um2, 211,190 flops | | `make synth` |
| RAM macros, macro bits | 484 (240 fakeram7_2048x39, 120 fakeram7_256x32, 8 fakeram7_128x64, 13 fakeram7_64x25, 89 fakeregfile_64x64, 14 fakeregfile_32x46), 20,623,808 bits | 1,152 (960 fakeram7_256x32, 76 fakeram7_128x64, 13 fakeram7_64x25, 89 fakeregfile_64x64, 14 fakeregfile_32x46), 8,892,864 bits | | `make synth` |
| worst setup slack at the slow corner, layout estimated | +68.4 ps | +29.0 ps | at least 0 at 3,125 ps | `make synth` |
| worst setup slack at the slow corner of any unit, netlist with buffer trees built, no wires | +600.0 ps (analysis unit) | +541.2 ps (analysis unit) | at least 0 at 3,125 ps in every unit | `make synth` |
| line and branch coverage of rtl/ | 98.3% of lines, 98.8% of branches | | at least 90% | `make coverage` |
| `make test` time on 8 cores, in `.ci/run` beside the other steps | 968 s | | | `.ci/run` |
| `.ci/run` time on 8 cores, clean clone, empty HOME, nothing beside it | 989 s | | at most 30 minutes | `.ci/run` |

The rows of `make -C dv perf` and `make test` were measured together by one
`make -C dv perf` run on the released RTL, after the window cache was split
and its reads took 9 cycles (full resolution) and 8 (decimated). Against the
run before the split, every sustained figure moved by at most 0.4%. The
reconfiguration and register-access rows come from `make -C dv timing`, and
the synthesis rows from `make synth`, both on the released RTL.

The negative reconfiguration figure means the first picture of a new
geometry started sooner than in the same run without the retune, because it
searches no reference. Throughput and reconfiguration cost are defined in the
interface specification (sections Throughput and Reconfiguration cost), and
the true-displacement share in the algorithm specification (section True
displacement).

Units laid out by `make pnr`, each alone with its own pins as ports, at the
slow (WC) and fast (BC) corners of ASAP7. The layout SDC gives every port
delay against the unit's own clock. Once the clock tree is built, the delays
are tied with `-reference_pin` to the clock pin of the register nearest the
middle of the tree at both corners, because on one balanced chip tree the
neighbouring unit's register is clocked about as late as this unit's. Each
corner therefore times its ports against its own tree, in the flow's repairs
and in the timing after routing. The port delays are 625 and 100 ps at
inputs and 625 and 20 ps at outputs (maximum and minimum), and a skew of
30 ps between units is added to the maximum delays and taken off the minimum
ones.

`make pnr` lays out the units that the top instantiates (`PNR_BLOCKS`), with
the window cache as its control and its ring unit, and `make pnr
PNR_BLOCKS="$(PNR_INNER_BLOCKS)"` the units inside the analysis unit and the
motion search, which were laid out alone as well. Only the two flops of the
reset synchronizer are laid out in no block.

| unit | cells | hold buffers | area | WC setup / hold slack | BC setup / hold slack | routed DRC violations | routed netlist equal to its RTL |
| --- | --- | --- | --- | --- | --- | --- | --- |
| fme_regfile | 2,036 | 182 | 241 um2 | 1,400.7 / 50.3 ps | 1,939.6 / 37.4 ps | 0 | proved |
| fme_axi_manager | 9,088 | 1,995 | 1,020 um2 | 2,005.8 / 67.1 ps | 2,226.4 / 37.9 ps | 0 | proved |
| fme_record_writer | 16,317 | 3,948 | 1,967 um2 | 906.4 / 67.6 ps | 1,685.6 / 37.2 ps | 0 | proved |
| fme_analysis, whole | 163,887 | 33,385 | 21,890 um2 | 506.6 / 71.8 ps | 1,867.9 / 30.4 ps | 0 | proved |
| fme_mode_decision (classifier and decision unit) | 81,872 | 12,675 | 14,308 um2 | 1,072.6 / 57.4 ps | 1,865.8 / 29.6 ps | 0 | proved |
| fme_job, 4 contexts, up to 1920x1080 | 114,730 | 22,388 | 16,073 um2 | 1,250.4 / 59.2 ps | 1,934.3 / 35.0 ps | 0 | proved |
| fme_source_fetch | 133,646 | 31,185 | 28,858 um2 | 905.4 / 65.3 ps | 1,365.0 / 27.2 ps | 0 | proved |
| fme_window_control, up to 3840x2160 | 162,748 | 36,177 | 21,873 um2 | 1,121.6 / 35.7 ps | 1,900.0 / 26.5 ps | 0 | proved |
| fme_window_ring, one of 2, up to 3840 wide | 269,963 | 13,567 | 441,711 um2 | 1,535.1 / 44.9 ps | 1,967.5 / 5.7 ps | 0 | proved |
| fme_motion, whole, 4 engines, up to 3840 wide | 777,158 | 154,577 | 95,929 um2 | 923.7 / 38.7 ps | 1,742.7 / 28.9 ps | 0 | proved |
| fme_spatial | 15,784 | 3,173 | 1,922 um2 | 885.1 / 98.5 ps | 1,630.7 / 35.5 ps | 0 | proved |
| fme_direction | 136,518 | 37,974 | 18,354 um2 | 522.9 / 73.3 ps | 1,390.3 / 27.7 ps | 0 | proved |
| fme_motion_sad_engine, one of 4 | 53,236 | 10,569 | 6,169 um2 | 1,376.5 / 100.9 ps | 2,118.5 / 35.7 ps | 0 | proved |
| fme_motion_coarse, 4 engines | 53,861 | 9,713 | 5,905 um2 | 695.8 / 57.9 ps | 1,852.6 / 35.2 ps | 0 | proved |
| fme_motion_refine, 4 engines | 502,031 | 109,307 | 59,611 um2 | 740.0 / 57.4 ps | 1,712.7 / 25.0 ps | 0 | proved |
| fme_motion_partition | 129,230 | 39,483 | 15,937 um2 | 782.9 / 63.6 ps | 1,511.7 / 12.6 ps | 0 | proved |
| fme_motion_mv_line, up to 3840 wide | 12,216 | 3,733 | 2,340 um2 | 2,082.2 / 45.6 ps | 2,219.2 / 18.2 ps | 0 | proved |

Every net of these units is routed, and every proof ran with no unknown value
taken as any value, with the RAM macros compared at their pins. Hold buffers
are the cells of the flow's hold repairs in the final netlist, and cells
include the tap cells, which are 198,996 of the ring unit's on its 1 mm die.
The clock trees measure, from the earliest to the latest register at WC, 66
to 76 ps in the register file, 82 to 98 ps in the AXI manager, 120 to 138 ps
in the record writer, 194 to 273 ps in the analysis unit, 188 to 228 ps in
the classifier and decision unit, 77 to 296 ps in the job unit, 312 to
349 ps in the source fetch, 216 to 293 ps in the window cache's control, 673
to 798 ps in its ring unit, 455 to 526 ps in the motion search, 173 to 204 ps
in the coarse search and 333 to 391 ps in the refinement. After routing the
reference register sits up to 26 ps past the middle of the WC tree and within
7 ps of it at BC.

The units of `PNR_BLOCKS`, the coarse search and the refinement were laid out
under this SDC. The window units, the motion search, the coarse search, the
job unit and the record writer were laid out on the released RTL. The other
runs were made before the window cache was split, and the RTL of those units
has not changed since, apart from the window's read latencies in the common
package, which they do not use. The spatial and direction analyzers, SAD
engine, partition unit and vector line buffer keep their runs under the earlier SDC, which timed every port against
a virtual clock holding one latency for setup and one for hold. At BC that
clock took the WC tree's latency for the hold checks of outputs, which
padded outputs with 150 to 190 ps of hold buffers more than the chip needs.
None of the later RTL changes touched those units. Against the earlier SDC,
the hold buffers of the eight units that were laid out under both fell from
393,061 to 260,335.

The analysis unit, the classifier and decision unit, the window control and
ring unit, the motion search and the refinement are past the 40,000-cell
guide of the block limit and are laid out whole, because none has a
parameter that shrinks it. The job unit is laid out at the small build's
sizes (`PNR_PARAMS_fme_job`), because with 8 contexts it is far past that
limit. Its contexts are copies of one module beside a shared fetch,
dispatch, slot table and completion queue, so the reduced unit holds every
kind of logic of the full one. The SAD engine stands for its four copies,
and one ring unit for its two.

Units that need settings of their own (`PNR_FLOW_<unit>` in the Makefile):
the classifier and decision unit takes a core sized for 38% utilization, a
5 um macro halo and pins on M6 and M7 as well as M4 and M5, because the
router left spacing faults in the channel between its macros and the pin
placer filled the M5 tracks of one edge. The coarse search, the refinement,
the window control and the motion search place their pins on the same four
layers, in cores sized for 22%, 40%, 40% and 40%. The ring unit and the
window control take the 5 um halo in cores sized for 40%, because the ring
unit's 120 fakeram7_2048x39 and 60 fakeram7_256x32 make up 97% of its area.
The source fetch takes a 6 by 3 um halo in a core sized for 30%. The motion
search keeps a second hold repair (`HOLD_BUFFER_PERCENT`), with which its
released RTL was laid out. Under this SDC the refinement no longer needs it,
because the flow's repair after global routing finishes what its repair
after the clock tree leaves at its buffer limit, and a run of the motion
search without it passed on the RTL before its last change (155,003 hold
buffers against 156,715).

The window cache is laid out as the two units that `fme_window` connects,
its control (`fme_window_control`) and its ring unit (`fme_window_ring`),
both at the large build's sizes. Every signal between them leaves a register
on one side and enters one on the other, so each side is timed against the
port budget alone, and both passed at their first attempt. Laid out whole
before this split, with 366 macros on a 1.4 mm die and a clock tree of 1.1
to 1.5 ns at WC, the window missed setup at WC by 593.2 ps on the read from
the ring macros into the row register and on the co-located address
counter, in its second of two attempts.

The classifier could not be laid out alone: its 5,593 pins on 30,092 cells
left router shorts in four attempts. In `fme_mode_decision`, the module that
the top instantiates for the classifier and the decision unit, the result
bus between the two is internal. Attempts with fakeregfile_128x64 left
router violations at that cell's pins, whose M4 supply rails start 24 nm
past the pin ends where wide metal needs 72 nm, and the source fetch showed
the same. The register-file wrapper no longer takes that cell, and the
source fetch holds each buffer entry in a RAM of its own on
fakeregfile_64x64.

`make gate` ran `quick_testsrc` on the large build's synthesized netlist
of the present RTL (1,040,465 cells and its 484 RAM macros) in the event
simulator from unknown register values: every record matched the model, and
every control output was known from reset on.

## Release 1.0

This is release 1.0 of Frostburg-ME. It contains the RTL of both builds with
their file lists and the simulation models of the RAM macros (rtl/), the
interface, algorithm and microarchitecture specifications with the design
review, test plan, coverage and formal documents (doc/), the register header
(include/fme_regs.h), the reference model, testbenches, cases and mutant
table (dv/), the formal proofs (formal/), the synthesis and layout
constraints and scripts (syn/), and the tool settings (tools/). The register
map has no version field. The ID register reads 0x464D4531 ("FME1"), and
BUILD and MAX_SIZE give the contexts, engines and largest picture of the
build.

Every feature of the requirements is built, and no known issue below is a
data corruption or a hang. The figures of the measured results were taken
for this release by the make target named beside each, on the released RTL
or as the paragraphs under the tables state. Outside CI, `make -C dv perf`,
`make -C dv timing`, `make synth` and `make gate` passed on the released RTL.
`make pnr` passed, block by block (`make pnr-block`), on every unit of
`PNR_BLOCKS`, the window cache as its control and its ring unit among them,
on the released RTL and under the per-corner port timing, and on every unit
of `PNR_INNER_BLOCKS`, five of them under the earlier SDC (see Measured
results). `.ci/run` passed on a clean clone with an empty HOME in 989 s,
with nothing beside it. The known issues below stand for this release.

## Known issues

Each line is a missing step, an unmet target or a weakness, with its reason.

- Each unit is laid out alone, with its ports timed against a budget. The
  units are not laid out together, so the full design has no layout, no
  chip-level clock tree and no routed-netlist equivalence proof as a whole.
  The window cache is laid out as its control and its ring unit, so the paths
  between them, each from a register to a register, are timed only against
  the port budget. The ring unit meets hold at BC by 5.7 ps, the thinnest
  margin of any unit. The register that the port delays follow is chosen
  right after the clock tree is built, and after routing it sits up to 26 ps
  past the middle of the WC tree (analysis unit and motion search).
- Hold buffers are about a fifth of the largest units' cells (154,577 of the
  motion search's 777,158 and 109,307 of the refinement's 502,031). Most sit
  at registers that load straight from input ports, such as the refinement's
  patch and source banks, because hold is repaired at BC with a 40 ps margin
  against a register in the middle of the tree. The spatial and direction
  analyzers, SAD engine, partition unit and vector line buffer were not laid
  out again under the per-corner port timing, so their rows still carry the
  earlier SDC's output padding.
- The window checker and the AXI manager checker assert that no burst's
  first beat arrives in the cycle after the burst's request transfer, which
  the window's landing queue relies on. Beats of older bursts do arrive in
  that cycle, so a check of no beat at all would be wrong. The window
  registers the slot-table fields it uses, except the head CTU's
  `ctu_limit`, which is read from the port so that the head leaves a picture
  cut short by an error or abort in the same cycle. The co-located reader
  takes the registered limit and can read one field burst past an aborted
  picture's limit, which it drops. That a fill released by
  `me_win_ctu_done` reaches its macro only after the passed CTU's last read
  rests on reasoning (the first burst is raised two cycles after the done and
  nothing is written before memory answers), not on an assertion.
- The design review of the window cache split proposed a top-level case of
  3840x2160 and 1920x1080 contexts alternating and a unit check of the landed
  position during a continuous step-0 stream. Neither was added. The step-0
  clip is covered by `window_step0_narrow` and `window_step0_wide`, and the
  landed position per item by `wide_sustained`.
- Synthesis timing is an estimate before layout, with margins of 68 ps
  (large, in the coarse search's pick of the best lane key) and 29 ps (small,
  in the partition unit's tracker). The estimate moves by tens of
  picoseconds with changes elsewhere in the design, and its worst path moves
  between units: before the window cache was split it lay in the coarse
  search and the direction analyzer, at 20 ps and 87 ps. The worst path of
  each unit is also timed on the synthesized netlist once the buffer trees
  that synthesis leaves to layout are built, but without wires or a clock
  tree, so its margins (600 ps and 541 ps) are far wider than the estimate's.
  Every unit that passes `make pnr` meets setup at WC with at least 506 ps to
  spare. `make synth` fails on a negative slack in either. The netlist as
  written, whose heavy nets have no buffers, misses by up to 25 ns and is not
  what layout times.
- The motion search meets its full-range engine budget at the large build
  with no margin (2,406 cycles per CTU against 2,406, `make -C dv/unit/motion
  test`), now that the window's decimated reads take 8 cycles and the first
  coarse search of a CTU starts beside the neighbour snapshot. The testbench
  holds the budget as a mean over the `full_range` case, whose every CTU
  takes exactly 2,406 cycles.
- The macros' Liberty files exist at the typical corner only, so the macros
  are timed there while the cells use the slow corner. Every fakeram7 and
  fakeregfile cell gives the same 218 ps read access and 50 ps setup whatever
  its size, so the 2,048-word macros of the large build's rings are timed no
  slower than the 256-word ones.
- The wrappers choose the macro of least floor, counting the placement halo,
  which puts the large build's full-resolution rings on 240 fakeram7_2048x39
  in place of 1,920 fakeram7_256x32. Their cell area grows by 22% (144,000
  um2, about the whole growth of the large build's area), since 35 of each
  195 bits are padding. The small build's rings keep 960 fakeram7_256x32.
  The register-file wrapper never takes fakeregfile_128x64, whose pins the
  router cannot reach, so the classifier's result store takes 16
  fakeregfile_64x64 in place of 8 larger cells, and the source fetch holds
  each buffer entry in a RAM of its own behind 480 flops that collect a row.
- The test-pattern clip `truth_testsrc` (1,920x256, pan (-100,+48)) meets the
  98% true-displacement target by one block (1,346 of 1,372 textured blocks,
  98.10%, `make -C dv perf`). Of the 26 misses, 24 lie on vertical colour-bar
  edges in the first CTU row of a picture. Along such an edge every vertical
  displacement gives the same SAD, so the anchor decides, and in the first
  row the anchors descend from the co-located vector of CTU 0, which on this
  clip comes from a flat area. The other two
  lie in the bottom CTU row, where the left CTU's 64x64 vector, the anchor, is
  one pattern period off because most of that CTU matches past the picture
  edge. With the predictors that the requirements name, the second picture
  of a geometry took the zero field of the first as its co-located vectors,
  and the share fell to 92.9%. The field of a picture that searched nothing
  is therefore not used (Design review, row 24), which brings the share back
  to the same 1,346 blocks.
- The 64-sample-wide picture takes more than 2,500 cycles per CTU at the
  large build (Measured results), because the refinement waits for window
  regions at every row start. The figure is stated, not held to the
  full-width target.
- Random cases draw a write error rarely (9 of the 120 cases of seeds 1 to 60
  at the two builds, none of seeds 1 to 4), so `make test` adds seed 22 at the large
  build and 26 at the small build, which draw one. `write_error_read_error`,
  `write_error_abort` and `write_error_dependency` meet a write error with a
  read error, an abort and a failed dependency in one picture by timing, and
  in every run the read error and the abort came first. `write_first_read_error`
  and `write_first_abort` fix the other order by holding a source read of the
  picture in the testbench memory until the write error has been answered and
  no write has moved for 64 cycles, a margin that suits the present job unit.
  The pictures that fail in these cases search no reference, so no window read
  waits behind a held burst. No case fixes the order of a write error and a
  failed dependency, or of a write error and a window or field read error.
- The reference model counts a picture that only an abort ended as never run,
  unless its case holds the abort until the picture has started every CTU
  (`abort_all_started`), because the host cannot otherwise tell whether it was
  dispatched. No other case lets a later picture read such a picture's output.
- Two runs reach their cover points by timing that suits the present design.
  `register_port` skews its register read and write by at most one cycle,
  which met in two of six trials, and the stall runs hold every notify beat
  1,000 cycles, where 300 cycles left no write response behind a stalled beat.
  A change of the register port's ready timing or of the record writer's
  buffering can take either point away, and `make coverage` then reports it.
- The same-cycle cases steer their register writes by offsets from port
  events that fit the present pipeline; a change of latency needs a new sweep,
  and the required cover point fails until then. The doorbell-during-abort
  cover point can undercount when two contexts abort at once.
- Partial write strobes on RING_TAIL, the W1C bits and the write-only
  registers are tested in the register unit testbench only. ABORT is tried on
  an idle context and COMMIT with a valid configuration only, and no cover
  point counts a partial strobe on these registers (`cov_partial_strobe`
  counts any partial strobe).
- The record writer's acknowledgement proof closes only with a 4-entry burst
  queue, a 2-entry notify queue and 4-bit counts (the writer has 16 and 8).
  It covers every CTU at those sizes, including the rule that a failed write
  fails the rest of its picture, and a cover reaches the slot's next picture
  at cycle 105 (doc/formal.rst). At the writer's own sizes only the first
  acknowledgement of a stream is checked formally, and the simulation twin
  checks every CTU. The AXI manager's write proof numbers bursts modulo 4,
  which holds because its write skids keep at most two bursts. The job unit's rules for the
  co-located field and for a failed output two pictures back are checked in
  simulation only. The record writer is proved at small sizes,
  the job unit with one context, and completion-entry order and the QP table
  row given at dispatch are checked in simulation only. The AXI manager's read
  proof bounds the bursts on the bus but not the requests held in its client
  buffers. Proofs start from reset only.
- The register unit testbench's 16-bit epoch wrap test (65,536 commits,
  about 4 million cycles) runs in the event simulator with the first seed of
  each build, and compiled only in the register run of `make coverage`. The
  compiled run of `make test` leaves it out, because there it took 4 to 15
  minutes depending on the load, against about 10 s in the event simulator.
- The decimated ring's read hold bounds a tile's wait at 16 x 273 cycles,
  a long wait for a reader that keeps its banks busy, because its limit must
  exceed the coarse search's runs of up to 270 reads. The bound and the hold
  are checked by a simulation twin with a busy reader (window dec_busy runs),
  not proved. The 270-read run was measured in the motion testbench's
  longest_run case with four engines (`make -C dv/unit/motion test`), which
  fails a longer run.
- Verilator, which builds the testbenches of `make coverage`, keeps the
  string variables of an inlined task in the module, so host threads of the
  top-level testbench that wait in one task at the same time share them. The
  tasks that hold a string across a wait are kept out of line (doc/coverage.rst,
  section Testbenches). A new task of that kind needs the same mark, or the
  parallel cases fail in `make coverage` alone.
- Mutant rows 8 and 24 are proved equivalent on the changed expression only,
  and rows 25 and 30 on the whole module from a common all-zero start. Row 12 is
  waived with its reason in the table. Row 5's line, the write
  enable of the single-port wrapper's flop array, is not elaborated in either
  build, because every single-port RAM now maps onto macros, so only the RAM
  wrappers' unit testbench reaches it. Rows 11 and 13 left the table when
  their lines went with the motion search's result register, and rows 34
  and 35 were drawn by the script in their place.
- A COMMIT during its context's post-commit table copy (52 cycles and more)
  is rejected, so firmware that retunes twice in quick succession polls
  CTX_STATUS bit 11 before the second commit. The reconfiguration-cost
  limits apply to a retune with one commit.
- A W1C of IRQ_STATUS bit 1 in the cycle an error completion is posted lowers
  the bit and `irq` for one cycle before the event sets it again, because the
  error pulse reaches the register file one cycle after the post. The
  specification states this outcome.
- The macro choice by floor, the decision unit's analysis RAM, the result
  handoff from the motion search into the classifier's store, and the
  refinement predictors and row-start anchor were reviewed from the
  requirements and the plan alone (Design review, section Later changes).
  Rows 20 to 22 found only a stale synthesis row, a read of the vector line
  that the RTL does not make, and a wrong sentence, all since corrected.
- `.ci/run` took 989 s on a clean clone with an empty HOME and nothing
  beside it, and 1,828 s in an earlier run with `make -C dv perf`, `make
  synth`, `make gate` and two layouts beside it, when coverage had half the
  cores. `make test`, `make coverage`, `make mutants` and `make formal` run
  side by side (968 s, 964 s, 955 s and 206 s), so a machine with fewer cores
  or other load can take it past the half hour. Coverage's analysis build
  alone takes 735 s under load.
- ffmpeg's `gradients` source gives different pictures on each run, so no
  case uses it.
- The full-HD pan (`pan_hd`, three 1920x1080 pictures) is outside `make test`
  because of its run time (`make -C dv test CASES=pan_hd`).
