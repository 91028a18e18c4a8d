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
| `make mutants` | the 31 mutants of dv/mutants/mutants.tsv (30 drawn and row 36 planted by hand), deliberate test bugs, each on a copy of the tree |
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
| sustained cycles per CTU, full width (3840x320, 1920x320), two references, full range | 1,986 | 7,765 | at most 2,500 / 10,000 | `make -C dv perf` |
| worst interval between notify beats of that run | 7,655 | 9,072 | | `make -C dv perf` |
| sustained cycles per CTU, all contexts at once (8 / 4), two references, range 128x64, pictures of one and of several CTU rows | 2,412 | 8,967 | at most 2,500 / 10,000 | `make -C dv perf` |
| the same, eight contexts on pictures of one to three CTUs (128x64, 64x64, 192x64, 64x128) | 2,354 | | at most 2,500 | `make -C dv perf` |
| the same, pictures of two CTU rows (64x128, 128x128) / three CTU rows (64x192, 128x192) | 2,340 / 2,416 | | at most 2,500 | `make -C dv perf` |
| sustained cycles per CTU, 512x320 pan | 1,934 | 6,594 | at most 2,500 / 10,000 | `make test` |
| sustained cycles per CTU, one context at 3840x192, two references, range 128x64 | 2,144 | | at most 2,500 | `make test` |
| sustained cycles per CTU, narrowest picture (64x640), two references, full range | 2,513 | 9,046 | stated, not held | `make test` |
| motion search engine cycles per CTU, full range, two references | 2,406 | 9,054 | 2,406 / 9,094 | `make -C dv/unit/motion test` |
| bytes read and written per CTU, full width | 25,976 and 1,091 | 25,159 and 1,107 | | `make -C dv perf` |
| memory traffic at 122,400 CTUs per second, full width | 3.31 GB/s | | of 10.24 GB/s | `make -C dv perf` |
| staged reconfiguration, idle cycles of its own context (range, thresholds and tables / resolution and references) | 0 / 0 | 0 / 0 | at most 64 | `make -C dv timing` |
| staged reconfiguration, added wait of the other contexts | 0 | 0 | none | `make -C dv timing` |
| register read of another context behind two back-to-back commits, idle port / worst | 5 / 6 cycles | 5 / 6 cycles | no wait for the table copy | `make -C dv timing` |
| textured 8x8 blocks at the true displacement, 1920x256 pans (-124,0), (0,+60) and noise (-100,+48) | 100%, 100%, 99.95% | | at least 98% each | `make -C dv perf` |
| the same, 3840x320 pan (+120,-60) | 100% | | at least 98% | `make -C dv perf` |
| the same, 1920x256 test pattern pan (-100,+48) | 98.25% | | at least 98% | `make -C dv perf` |
| the same, 22 noise and smooth clips off the 4-sample grid or near the range limits (256x128 at (30,2), (-61,-7), (13,45), (-120,-52) and (125,-61), two stills each, and 512x256 at (30,2)) | all 22 at 98% or more, the lowest 99.35% | the same | at least 98% each | `make -C dv perf` |
| the same, 12 noise clips whose true windows cross the top or left picture edge off the 4-sample grid (512x192 at the large build and 384x128 at the small build, at (26,-42), (46,-54) and (-87,-10), two stills each) | 5 of 6 at 98% or more, missed at (46,-54) on the second still, 94.12% (928 of 986 blocks) | 3 of 6 at 98% or more, missed at (26,-42) on both stills, 96.36% (424 of 440), and at (46,-54) on the second still, 88.89% (336 of 378) | at least 98% each | `make -C dv perf` |
| cells, area, flops | 1,177,639 cells, 1,324,902 um2, 269,615 flops | 812,780 cells, 712,686 um2, 194,806 flops | | `make synth` |
| RAM macros, macro bits | 604 (320 fakeram7_2048x39, 160 fakeram7_256x32, 8 fakeram7_128x64, 13 fakeram7_64x25, 89 fakeregfile_64x64, 14 fakeregfile_32x46), 27,341,248 bits | 376 (160 fakeram7_2048x39, 100 fakeram7_128x64, 13 fakeram7_64x25, 89 fakeregfile_64x64, 14 fakeregfile_32x46), 14,004,672 bits | | `make synth` |
| worst setup slack at the slow corner, layout estimated | +1.7 ps | +17.0 ps | at least 0 at 3,125 ps | `make synth` |
| worst setup slack at the slow corner of any unit, netlist with buffer trees built, no wires | +252.0 ps (motion search) | +270.7 ps (motion search) | at least 0 at 3,125 ps in every unit | `make synth` |
| line and branch coverage of rtl/ | 98.3% of lines, 98.9% of branches, on the RTL before the present rings and coarse alternate | | at least 90% | `make coverage` |
| `make test` time on 8 cores, in `.ci/run` beside the other steps, on the RTL before the present rings and coarse alternate | 1,007 s | | | `.ci/run` |
| `.ci/run` time on 8 cores, clean clone, empty HOME, on the RTL before the present rings and coarse alternate | 1,019 s | | at most 30 minutes | `.ci/run` |

The rows of `make -C dv perf` and `make test` were measured together by one
`make -C dv perf` run on the present RTL, the reconfiguration and
register-access rows by `make -C dv timing`, and the synthesis rows by `make
synth`. The all-contexts rows measure only pictures that search two
references at range 128x64, from the last notify beat of the contexts' first
pictures, which search nothing.

Throughput and reconfiguration cost are defined in the
interface specification (sections Throughput and Reconfiguration cost), and
the true-displacement share in the algorithm specification (section True
displacement).

Every top-level case reports its true-displacement share, which only the
truth and release clips of dv/Makefile hold. On the cases of `make test`'s
case list in the table below the share stays under the 98% target, although
every counted block moves inside its picture's search range. The two builds
and the reference model give the same figures (`make test`).

| case | pictures | blocks at the true displacement | share |
| --- | --- | --- | --- |
| `diagonal_ties` | 256x192 | 440 of 2,170 | 20.28% |
| `descriptor_read_error` | 128x64 | 106 of 138 | 76.81% |
| `stale_epoch` | 128x64 | 58 of 71 | 81.69% |
| `commit_rejected` | 100x64, 128x64 | 201 of 243 | 82.72% |
| `unused_ref1` | 192x64 | 189 of 212 | 89.15% |
| `all_contexts_busy` | 64x128, 128x64, 192x64 | 424 of 473 | 89.64% |
| `retune_queued` | 128x128 | 444 of 486 | 91.36% |
| `coarse_partial_noise` | 200x120 | 347 of 374 | 92.78% |
| `doorbell_timing` | 192x128 | 278 of 298 | 93.29% |
| `crafted_colmv` | 256x192 | 380 of 407 | 93.37% |
| `window_zero_limit` | 216x64, 256x192, 320x64 | 380 of 407 | 93.37% |
| `address_4g` | 192x128 | 282 of 302 | 93.38% |
| `window_seq_wrap` | 128x128 | 661 of 707 | 93.49% |
| `read_error_second_last`, `write_error_last`, `write_error_middle`, `write_first_read_error` | 192x128 | 144 of 154 | 93.51% |
| `read_error_first_ctu` | 192x128 | 152 of 162 | 93.83% |
| `abort_all_started`, `write_first_abort` | 192x128 | 146 of 154 | 94.81% |
| `window_rows3_mixed` | 64x128, 64x192, 128x128, 128x192 | 541 of 565 | 95.75% |
| `window_ring_share` | 64x128, 64x192, 128x200, 128x256, 192x64 | 3,190 of 3,294 | 96.84% |
| `pan_testsrc` | 320x192 | 581 of 611 | 95.09% |
| `malformed_skip` | 192x128 | 316 of 332 | 95.18% |
| `coarse_activity_gate` | 168x120 | 405 of 419 | 96.66% |
| `write_error_dependency` | 128x128, 192x128 | 297 of 305 | 97.38% |
| `multi_context` | 128x128, 192x128, 256x64 | 559 of 573 | 97.56% |
| `window_rows23_range` (large build) | 64x128 to 192x192, 64x320 | 1,145 of 1,169 | 97.95% |

Units laid out by `make pnr`, each alone with its own pins as ports, at the
slow (WC) and fast (BC) corners of ASAP7. The layout SDC gives every port
delay against the unit's own clock. Once the clock tree is built, the delays
are tied with `-reference_pin` to the clock pin of the register nearest the
middle of the tree at both corners, because on one balanced chip tree the
neighbouring unit's register is clocked about as late as this unit's. Each
corner therefore times its ports against its own tree, in the flow's repairs
and in the timing after routing. The port delays are 625 and 40 ps at
inputs and 625 and 20 ps at outputs (maximum and minimum), and a skew of
30 ps between units is added to the maximum delays and taken off the minimum
ones. The minimum input delay is the far register's clock-to-output and wire
alone, because the reference register's arrival already holds the clock
insertion, so an input assumes new data no sooner than 10 ps after the
reference register, which is what every unit keeps at its outputs. Inputs
that come straight from the block's pins (`s_axil_*` of the register file,
`m_axi_*` of the AXI manager and `notify_ready` of the record writer, named
by `LAYOUT_CHIP_INPUTS`) take the top-level SDC's minimum of 50 ps.

The synchronized reset enters every unit as `rst_n` and takes the budgets of
a data input, because the second flop of the reset synchronizer hangs on the
same chip tree and switches no sooner than 37 ps after its clock at BC. It is
left untimed in synthesis and placement, where it is one unbuffered net and
the ports are timed against an ideal clock, and is timed from the clock tree
on, so the repairs after the tree buffer and delay the reset tree. The timing
after routing gives the worst recovery and removal slack of the reset-cleared
registers and the worst hold path from an input port at both corners, and
`make pnr` fails a unit whose recovery or removal slack is negative or
missing. The synchronizer's own output net runs at the top level, outside
every unit, where `make synth` times its recovery at the slow corner on the
buffered netlist.

`make pnr` lays out the units that the top instantiates (`PNR_BLOCKS`), with
the window cache as its control and its ring unit, and `make pnr
PNR_BLOCKS="$(PNR_INNER_BLOCKS)"` the units inside the analysis unit and the
motion search, which were laid out alone as well. Only the two flops of the
reset synchronizer are laid out in no block.

| unit | cells | hold buffers | area | WC setup / hold slack | BC setup / hold slack | WC / BC recovery slack | WC / BC removal slack | worst BC hold from an input port | routed DRC violations | routed netlist equal to its RTL |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| fme_regfile | 2,134 | 279 | 249 um2 | 1,321.7 / 53.3 ps | 1,593.9 / 37.6 ps | 2,150.3 / 2,296.8 ps | 93.1 / 39.8 ps | 37.7 ps | 0 | proved |
| fme_axi_manager | 10,210 | 3,117 | 1,122 um2 | 1,911.3 / 46.5 ps | 2,183.2 / 26.1 ps | 2,144.4 / 2,291.1 ps | 89.9 / 37.2 ps | 33.2 ps | 0 | proved |
| fme_record_writer | 17,093 | 4,712 | 2,036 um2 | 948.9 / 92.3 ps | 1,704.8 / 33.9 ps | 2,245.4 / 2,340.4 ps | 92.3 / 33.9 ps | 37.3 ps | 0 | proved |
| fme_analysis, whole | 166,076 | 35,570 | 22,123 um2 | 513.4 / 89.8 ps | 1,870.7 / 30.8 ps | 1,935.8 / 2,196.0 ps | 147.6 / 55.8 ps | 42.8 ps | 0 | proved |
| fme_mode_decision (classifier and decision unit) | 87,122 | 17,926 | 14,740 um2 | 1,060.9 / 78.0 ps | 1,849.7 / 32.5 ps | 1,820.3 / 2,140.5 ps | 120.6 / 50.8 ps | 33.6 ps | 0 | proved |
| fme_job, 4 contexts, up to 1920x1080 | 114,585 | 22,176 | 15,997 um2 | 1,269.1 / 89.0 ps | 1,878.4 / 34.0 ps | 1,386.6 / 1,940.0 ps | 118.2 / 49.5 ps | 39.1 ps | 0 | proved |
| fme_source_fetch | 133,497 | 31,033 | 28,839 um2 | 910.8 / 82.5 ps | 1,368.6 / 23.5 ps | 1,894.8 / 2,154.5 ps | 92.8 / 41.1 ps | 32.5 ps | 0 | proved |
| fme_window_control, up to 3840x2160 | 179,813 | 47,028 | 23,742 um2 | 1,089.2 / 73.2 ps | 1,793.7 / 24.5 ps | 1,432.1 / 1,954.6 ps | 96.8 / 39.7 ps | 29.8 ps | 0 | proved |
| fme_window_ring, one of 2, up to 3840 wide | 349,561 | 17,272 | 588,804 um2 | 824.1 / 12.7 ps | 1,551.7 / 0.9 ps | 824.1 / 1,551.7 ps | 106.9 / 54.7 ps | 11.6 ps | 0 | proved |
| fme_motion, whole, 4 engines, up to 3840 wide | 853,101 | 172,116 | 104,387 um2 | 313.6 / 35.7 ps | 1,567.0 / 16.2 ps | 1,447.0 / 1,949.8 ps | 137.0 / 52.9 ps | 16.2 ps | 0 | proved |
| fme_spatial | 15,630 | 3,036 | 1,907 um2 | 868.2 / 100.0 ps | 1,572.4 / 35.7 ps | 2,152.6 / 2,289.6 ps | 121.4 / 53.0 ps | 40.0 ps | 0 | proved |
| fme_direction | 126,838 | 27,495 | 17,281 um2 | 598.2 / 88.7 ps | 1,378.9 / 31.9 ps | 2,156.9 / 2,285.0 ps | 105.3 / 44.2 ps | 39.2 ps | 0 | proved |
| fme_motion_sad_engine, one of 4 | 59,540 | 16,848 | 6,816 um2 | 1,371.4 / 90.8 ps | 2,077.7 / 35.0 ps | 2,233.2 / 2,324.7 ps | 118.9 / 47.9 ps | 35.0 ps | 0 | proved |
| fme_motion_coarse, 4 engines | 109,865 | 21,279 | 12,534 um2 | 319.2 / 88.3 ps | 1,447.0 / 29.5 ps | 2,077.3 / 2,247.8 ps | 108.2 / 42.9 ps | 37.6 ps | 0 | proved |
| fme_motion_refine, 4 engines | 502,450 | 114,892 | 59,669 um2 | 815.5 / 42.4 ps | 1,751.7 / 26.4 ps | 1,598.2 / 2,032.7 ps | 88.9 / 37.5 ps | 28.0 ps | 0 | proved |
| fme_motion_partition | 113,923 | 23,597 | 14,537 um2 | 846.5 / 82.0 ps | 1,477.9 / 28.7 ps | 1,741.8 / 2,100.4 ps | 101.7 / 40.7 ps | 32.7 ps | 0 | proved |
| fme_motion_mv_line, up to 3840 wide | 12,176 | 3,722 | 2,351 um2 | 1,853.4 / 49.1 ps | 2,131.8 / 19.3 ps | 2,271.9 / 2,339.9 ps | 93.5 / 42.1 ps | 20.2 ps | 0 | proved |

Every net of these units is routed, and every proof ran with no unknown value
taken as any value, with the RAM macros compared at their pins. Hold buffers
are the cells of the flow's hold repairs in the final netlist, and cells
include the tap cells, which are 250,695 of the ring unit's on its 1.2 mm die.
The hold slacks include removal. Every unit was laid out under the present
SDC on the present RTL. Against the runs before, when every input was assumed
to hold 60 ps longer, hold buffers grew most where registers load straight
from input ports (the SAD engine, coarse search, window control and AXI
manager). The clock trees measure, from the earliest to the latest register
at WC, 65 to 74 ps in the register file, 82 to 99 ps in the AXI manager, 121
to 136 ps in the record writer, 194 to 272 ps in the analysis unit, 189 to
232 ps in the classifier and decision unit, 223 to 254 ps in the job unit,
312 to 348 ps in the source fetch, 196 to 280 ps in the window cache's
control, 730 to 864 ps in its ring unit, 481 to 562 ps in the motion search,
229 to 273 ps in the coarse search and 351 to 418 ps in the refinement.
After routing the reference register sits within 28 ps of the middle of the
WC tree and within 14 ps of it at BC.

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
layers, in cores sized for 20%, 40%, 40% and 40%. The ring unit and the
window control take the 5 um halo in cores sized for 40%, because the ring
unit's 160 fakeram7_2048x39 and 80 fakeram7_256x32 make up 97% of its area.
The source fetch takes a 6 by 3 um halo in a core sized for 30%. The motion
search is laid out with a second hold repair (`HOLD_BUFFER_PERCENT`). The
refinement, laid out alone, does not need it, because the flow's repair after
global routing finishes what its repair after the clock tree leaves at its
buffer limit.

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
of the present RTL (1,177,639 cells and its 604 RAM macros, from `make
synth`) in the event simulator from unknown register values: every record
matched the model, and every control output was known from reset on.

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
data corruption or a hang. One target is missed on loads that the tests
include: the true-displacement share, on four of the twelve noise clips whose
true windows cross the top or left picture edge, on a one-row 3840-wide pan
and on 28 small cases of `make test` (Known issues). The figures of the
measured results were taken by the make target named beside each, on the
present RTL. Outside CI, `make -C dv perf` passed apart from its 4 listed
known failures, and `make -C dv timing`, `make synth` and `make gate` passed,
on the present RTL. `make pnr` passed, block by block (`make pnr-block`), on
every unit of `PNR_BLOCKS` and `PNR_INNER_BLOCKS`, the window cache as its
control and its ring unit among them, on the present RTL and SDC. The window
control, the ring unit, the whole motion search and the coarse search, the
units whose logic changed with the present rings and the coarse alternate,
were laid out on the present RTL, and the other units' logic is the same as
in their layouts. `.ci/run` runs on a clean clone with an empty HOME, and its
coverage and time figures in Measured results were taken on the RTL before
the present rings and coarse alternate. The known issues below stand for this release.

## Known issues

Each line is a missing step, an unmet target or a weakness, with its reason.

- Each unit is laid out alone, with its ports timed against a budget. The
  units are not laid out together, so the full design has no layout, no
  chip-level clock tree and no routed-netlist equivalence proof as a whole.
  The window cache is laid out as its control and its ring unit, so the paths
  between them, each from a register to a register, are timed only against
  the port budget. The ring unit meets hold at BC by 0.9 ps, the thinnest
  margin of any unit. The register that the port delays follow is chosen
  right after the clock tree is built, and after routing it sits up to 28 ps
  past the middle of the WC tree (analysis unit, and 23 ps in the window
  control).
- Hold buffers are about a fifth of the largest units' cells (172,116 of the
  motion search's 853,101 and 114,892 of the refinement's 502,450). Most sit
  at registers that load straight from input ports, such as the refinement's
  patch and source banks and the motion search's token register, because
  hold is repaired at BC with a 40 ps margin against a register in the
  middle of the tree, and an input may change 10 ps after that register's
  clock.
- The window checker and the AXI manager checker assert that no burst's
  first beat arrives in the cycle after the burst's request transfer, which
  the window's landing queue relies on. Beats of older bursts do arrive in
  that cycle, so a check of no beat at all would be wrong. The window
  registers the slot-table fields it uses, except the head CTU's
  `ctu_limit`, which is read from the port so that the head leaves a picture
  cut short by an error or abort in the same cycle. The co-located reader
  takes the registered limit and can read one field burst past an aborted
  picture's limit, which it drops. The window fill checker asserts that no
  fill write reaches a ring location that the head CTU can read while the
  ring's ready bit is high, nor one that the passed CTU could read within the
  three cycles after its done. It takes the largest ranges, because the
  window does not see a context's range, so it checks the worst case rather
  than the range in use. Deliberate test bugs that open the fill gate one
  column early, planted in copies, fired the first check (the decimated one
  in `window_ring_share` and every window unit run, the full-resolution one
  in `pan_testsrc` and 20 of the 22 unit runs). No planted bug fired the
  check after the done.
- The design review of the window cache split proposed a top-level case of
  3840x2160 and 1920x1080 contexts alternating and a unit check of the landed
  position during a continuous step-0 stream. The case runs in a reduced form
  (`window_alternating`, large build, in `make test`): a 3840x208 and a
  768x280 context, the second taller than the ring, with a one-row context
  beside them, because the full sizes run far past three minutes. Its
  pictures take turns in the window's queue by the dispatch rules, not by the
  case, so the wide picture follows the narrow one and precedes the next
  narrow one once each.
  The unit check was not added. The step-0 clip is also covered by
  `window_step0_narrow` and `window_step0_wide`, and the landed position per
  item by `wide_sustained`.
- Synthesis timing is an estimate before layout, with margins of 1.7 ps
  (large) and 17.0 ps (small), both on the coarse search's sum of each lane's
  counted row activities. The estimate moves by tens of picoseconds with
  changes elsewhere in the design, and its worst path moves between units.
  The worst path of each unit is also timed on
  the synthesized netlist once the buffer trees that synthesis leaves to
  layout are built, but without wires or a clock tree, so its margins (252 ps
  and 271 ps) are far wider than the estimate's. Every unit that passes `make
  pnr` meets setup at WC with at least 313 ps to spare (the motion search).
  `make synth` fails on
  a negative slack in either. The netlist as written, whose heavy nets have
  no buffers, misses by up to 40 ns and is not what layout times.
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
  which puts the full-resolution rings on fakeram7_2048x39 (320 at the large
  build in place of 2,560 fakeram7_256x32, 160 at the small build in place of
  1,280). Their cell area grows by 22%, since 35 of each 195 bits are
  padding.
  The register-file wrapper never takes fakeregfile_128x64, whose pins the
  router cannot reach, so the classifier's result store takes 16
  fakeregfile_64x64 in place of 8 larger cells, and the source fetch holds
  each buffer entry in a RAM of its own behind 480 flops that collect a row.
- A ring entry as tall as the ring is taken as wrapped over itself, so a
  fill step that overwrites its first rows waits for its last CTU row, also
  where an earlier row reads the overwritten rows last (Design review, row
  63). This costs rate only, on pictures of four or more CTU rows, and was
  not measured, because no throughput case has such pictures.
- The share of textured blocks at the true displacement stays below 98% on
  four of the twelve edge truth clips of Measured results, which are known
  failures of `make -C dv perf`. Their true windows lie partly outside the
  reference and two samples off the 4-sample grid in each direction, so the
  counted part of a top-row CTU keeps only two to six decimated rows, which
  match by little more than partial windows elsewhere match by chance. The
  coarse alternate (Algorithm specification, section Refinement) lets the
  refinement reach the true vector at full resolution when the best partial
  window of the first CTU of the top row, or of a later CTU, is the true one,
  and a top row then takes the vector from CTU to CTU through its left
  neighbour. Where no CTU's alternate is the true window, the whole top row
  misses, as on 384x128 at (26,-42), whose first CTU's alternate is a chance
  window at (-7,2) on both stills. In a study of the model on 48 stills of
  these displacements and sizes, 24 met 98% with the alternate and 2 without,
  and the true window was the best partial window of the first CTU in half of
  36 stills by any of three partial weights. A second rule tried in a copy of
  the model, with the best window of each shape of partial window (rows cut,
  columns cut, both) filling the predictors, gave the same shares and was not
  kept. A search of the decimated plane at half-sample phase would see these
  windows, but it takes four times the coarse search's work, and the motion
  search meets its budget with no margin.
- The share also stays below 98% on the 28 cases of `make test`'s case list
  in the table of Measured results, whose counted blocks all move inside the
  search range, and on the one-row pan `wide_pan` (3840x64, (-110,+30),
  range 128x64) at 62.05% (large build, `make test`). The 28 are pictures of
  at most 320x192 of the test pattern, Mandelbrot, colour bars and noise, and
  none of them fails its step, because only the measurement clips of
  dv/Makefile hold the share. The reference model gives the same shares.
  `coarse_partial_noise` and `coarse_activity_gate` have every CTU against a
  picture edge, and `coarse_activity_gate` draws a flat band into noise, so
  the activity gate rejects a true window whose counted part is partly flat.
  `diagonal_ties` draws stripes along the diagonal, on which every
  displacement along the stripes gives the same SAD, and `pan_testsrc` misses
  only on exact SAD ties of the pattern. On `wide_pan` a shift of 30 rows
  leaves the true window of every CTU about half its rows inside the
  reference, and partial windows of half the tile's height elsewhere win by
  chance. The misses of the other cases were not analysed. `edge_partial`
  (87.95%) moves by (12,-19) against a range of 32x16, outside the range,
  and `tall_1080` gives 98.88%. The share counts only blocks whose true match
  lies inside the reference (Algorithm specification, section True
  displacement), fewer than every textured block.
- The coarse gate is checked against the motion unit testbench's own model
  of the rule, which compares every coarse best, and in the top-level cases
  only through the records. A planted fault in a copy of the unit
  testbench's model that counted a horizontal activity term past the last
  column of a narrow tile failed no unit case, so such a fault in the RTL
  would likely pass as well. The row term at the last row was not tried.
- The reset synchronizer's output net, from its second flop to `rst_n` of
  every unit, is timed for recovery at the slow corner by `make synth`,
  before layout. Its removal and routed delay are not timed, because the
  block has no layout of its own.
- The test-pattern clip `truth_testsrc` (1,920x256, pan (-100,+48)) meets the
  98% true-displacement target by three blocks (98.25%, `make -C dv perf`).
  Its misses were not analysed again after the coarse rule. Before it, 24 of
  the 26 misses lay on vertical colour-bar edges in the first CTU row of a
  picture. Along such an edge every vertical
  displacement gives the same SAD, so the anchor decides, and in the first
  row the anchors descend from the co-located vector of CTU 0, which on this
  clip comes from a flat area. The other two
  lie in the bottom CTU row, where the left CTU's 64x64 vector, the anchor, is
  one pattern period off because most of that CTU matches past the picture
  edge. With the predictors that the requirements name, the second picture
  of a geometry took the zero field of the first as its co-located vectors,
  and the share fell to 92.9%. The field of a picture that searched nothing
  is therefore not used (Design review, row 24), which brought the share back
  to 1,346 blocks under the earlier coarse rule.
- The 64-sample-wide picture takes more than 2,500 cycles per CTU at the
  large build (2,513, Measured results), because the refinement waits for
  window regions at every row start. The figure is stated, not held to the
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
  and 35 were drawn by the script in their place. Row 29's line went with
  the window walker's single previous ring user, and the row now plants the
  same kind of fault on the clear of the walker's history of ring users when
  it abandons a picture. Row 20's line, the coarse search's row mask of the
  tile, went with the counted rows of each lane, and the row now plants the
  same off-by-one on each lane's row mask at launch. Row 36 is planted by
  hand, not drawn. It sets the source fetch's error flag of the CTU under
  receipt at reset, and runs against the top-level test, whose
  `read_error_first_ctu` fails the first source burst after reset.
- A one-shot read error of the top-level testbench's memory (`slverr_once`)
  that no burst has used when a mid-traffic reset (`+reset_at`) comes stays
  armed, and the host script's rerun arms a second one, which can then land
  on a later read of the same range. `large-read_error_first_ctu-reset`
  resets at cycle 1000, after its failed burst, so it is not affected.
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
  that the RTL does not make, and a wrong sentence, all since corrected. The
  272-row rings with their fill gate and the coarse alternate were reviewed
  the same way (section Ring sharing and the coarse alternate), and rows 61
  to 65 were then checked against the RTL.
- `.ci/run` took 1,019 s on a clean clone with an empty HOME and nothing else
  running, on the RTL before the present rings and coarse alternate. `make test`, `make coverage`, `make mutants` and `make formal` run
  side by side (1,007 s, 855 s, 840 s and 141 s), so a machine with fewer
  cores or other load can take it past the half hour.
- ffmpeg's `gradients` source gives different pictures on each run, so no
  case uses it.
- The full-HD pan (`pan_hd`, three 1920x1080 pictures) is outside `make test`
  because of its run time (`make -C dv test CASES=pan_hd`).
