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
| `make test` | unit testbenches, the top-level testbench at both builds (directed, measurement, same-cycle, four random cases a build and one more that draws a write error), all against the reference model, steps run side by side |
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

`.ci/run` installs what the tests need and runs `make lint elab test coverage
mutants` one after another, with `make formal` alongside. `make -C dv perf`,
`make synth`, `make pnr` and `make gate` are release steps outside CI. The
tools behind each step, and their versions, are listed in tools/README.rst.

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
backpressure on every channel and a stalling notify port, unless the row says
otherwise.

| figure | large build | small build | target | measured by |
| --- | --- | --- | --- | --- |
| sustained cycles per CTU, full width (3840x320, 1920x320), two references, full range | 1,968 | 7,571 | at most 2,500 / 10,000 | `make -C dv perf` |
| worst interval between notify beats of that run | 7,269 | 9,095 | | `make -C dv perf` |
| sustained cycles per CTU, all contexts at once (8 / 4), mixed geometries, references and ranges | 1,403 | 4,411 | at most 2,500 / 10,000 | `make -C dv perf` |
| sustained cycles per CTU, 512x320 pan | 1,925 | 6,570 | at most 2,500 / 10,000 | `make test` |
| sustained cycles per CTU, narrowest picture (64x640), two references, full range | 2,763 | 9,303 | stated, not held | `make test` |
| motion search engine cycles per CTU, full range, two references | 2,405 | 9,053 | 2,406 / 9,094 | `make -C dv/unit/motion test` |
| bytes read and written per CTU, full width | 25,972 and 1,091 | 25,121 and 1,108 | | `make -C dv perf` |
| memory traffic at 122,400 CTUs per second, full width | 3.31 GB/s | | of 10.24 GB/s | `make -C dv perf` |
| staged reconfiguration, idle cycles of its own context (range, thresholds and tables / resolution and references) | 0 / -32 | 0 / -32 | at most 64 | `make -C dv timing` |
| staged reconfiguration, added wait of the other contexts | 0 | 0 | none | `make -C dv timing` |
| register read of another context behind two back-to-back commits, idle port / worst | 5 / 6 cycles | 5 / 6 cycles | no wait for the table copy | `make -C dv timing` |
| textured 8x8 blocks at the true displacement, 1920x256 pans (-124,0), (0,+60) and noise (-100,+48) | 100%, 100%, 100% | | at least 98% each | `make -C dv perf` |
| the same, 3840x320 pan (+120,-60) | 100% | | at least 98% | `make -C dv perf` |
| the same, 1920x256 test pattern pan (-100,+48) | 98.10% | | at least 98% | `make -C dv perf` |
| cells, area, flops | 1,021,728 cells, 1,017,440 um2, 228,156 flops | 690,012 cells, 477,613 um2, 159,470 flops | | `make synth` |
| RAM macros, macro bits | 463 (240 fakeram7_2048x39, 120 fakeram7_256x32, 8 fakeram7_128x64, 13 fakeram7_64x25, 58 fakeregfile_128x64, 10 fakeregfile_64x64, 14 fakeregfile_32x46), 20,775,360 bits | 1,131 (960 fakeram7_256x32, 76 fakeram7_128x64, 13 fakeram7_64x25, 58 fakeregfile_128x64, 10 fakeregfile_64x64, 14 fakeregfile_32x46), 9,044,416 bits | | `make synth` |
| worst setup slack at the slow corner, layout estimated | +32.3 ps | +53.8 ps | at least 0 at 3,125 ps | `make synth` |
| worst setup slack at the slow corner of any unit, netlist with buffer trees built, no wires | +583.2 ps (analysis unit) | +557.4 ps (analysis unit) | at least 0 at 3,125 ps in every unit | `make synth` |
| line and branch coverage of rtl/ | 98.1% of lines, 98.8% of branches | | at least 90% | `make coverage` |
| `make test` time on 8 cores, with two layouts and a `make -C dv perf` run beside it | 871 s | | | `.ci/run` |
| `.ci/run` time on 8 cores, clean clone, empty HOME, the same load beside it | 2,247 s | | at most 30 minutes | `.ci/run` |

The rows of `make -C dv perf` and `make test` were measured together by one
`make -C dv perf` run, the first with write responses at the read latency, and
a second run on the present RTL gave the same figures.
Against the run before, with write responses after 0 to 12 cycles and the
former refinement predictors, the narrowest picture's figures grew by less
than 0.3% and every other sustained figure fell by 1.0% to 3.9%. The
reconfiguration and register-access rows come from `make -C dv timing`.

The negative reconfiguration figure means the first picture of a new
geometry started sooner than in the same run without the retune, because it
searches no reference. Throughput and reconfiguration cost are defined in the
interface specification (sections Throughput and Reconfiguration cost), and
the true-displacement share in the algorithm specification (section True
displacement).

Units laid out by `make pnr`, each alone with its own pins as ports, at the
slow (WC) and fast (BC) corners of ASAP7. The layout SDC times every port
against a virtual clock whose source latency is the middle of the unit's own
clock tree at that corner, measured after the tree is built, because on one
balanced chip tree the neighbouring unit's register is clocked about as late
as this unit's. A skew of 30 ps between units is taken off hold and added to
setup, and the maximum and minimum port delays are those of the earlier
budget, which took the far register's clock 60 ps after the edge.

| unit | cells | hold buffers | area | WC setup / hold slack | BC setup / hold slack | routed DRC violations | routed netlist equal to its RTL |
| --- | --- | --- | --- | --- | --- | --- | --- |
| fme_regfile | 2,210 | 353 | 257 um2 | 1,397.5 / 75.5 ps | 1,942.6 / 37.7 ps | 0 | proved |
| fme_axi_manager | 10,206 | 3,115 | 1,091 um2 | 2,017.4 / 73.7 ps | 2,234.6 / 22.7 ps | 0 | proved |
| fme_record_writer | 17,868 | 5,459 | 2,072 um2 | 908.1 / 77.9 ps | 1,682.5 / 23.9 ps | 0 | proved |
| fme_spatial | 15,784 | 3,173 | 1,922 um2 | 885.1 / 98.5 ps | 1,630.7 / 35.5 ps | 0 | proved |
| fme_direction | 136,518 | 37,974 | 18,354 um2 | 522.9 / 73.3 ps | 1,390.3 / 27.7 ps | 0 | proved |
| fme_decision | 38,754 | 7,616 | 5,141 um2 | 755.7 / 100.8 ps | 1,655.5 / 26.1 ps | 0 | proved |
| fme_job, 4 contexts, up to 1920x1080 | 129,425 | 38,004 | 17,476 um2 | 1,196.6 / 91.4 ps | 1,884.8 / 33.8 ps | 0 | proved |
| fme_motion_sad_engine, one of 4 | 53,236 | 10,569 | 6,169 um2 | 1,376.5 / 100.9 ps | 2,118.5 / 35.7 ps | 0 | proved |
| fme_motion_coarse, 4 engines | 63,237 | 19,314 | 6,786 um2 | 673.1 / 26.9 ps | 1,848.3 / 0.7 ps | 0 | proved |
| fme_motion_refine, 4 engines | 570,381 | 174,282 | 66,907 um2 | 639.0 / 31.1 ps | 1,686.0 / -18.4 ps | 0 | proved, run by hand |
| fme_motion_partition | 129,230 | 39,483 | 15,937 um2 | 782.9 / 63.6 ps | 1,511.7 / 12.6 ps | 0 | proved |
| fme_motion_mv_line, up to 3840 wide | 12,216 | 3,733 | 2,340 um2 | 2,082.2 / 45.6 ps | 2,219.2 / 18.2 ps | 0 | proved |
| fme_window, whole | 532,415 | 160,505 | 899,022 um2 | -347.5 / 53.1 ps | 1,147.8 / 18.4 ps | 0 | proved, run by hand |

Every net of these units is routed, and every proof ran with no unknown value
taken as any value. Hold buffers are the cells of the flow's hold repairs in
the final netlist. The clock trees measure, from the earliest to the latest
register at WC, 68 to 77 ps in the register file, 83 to 100 ps in the AXI
manager, 121 to 137 ps in the record writer, 93 to 118 ps in the spatial
analyzer, 196 to 280 ps in the direction analyzer, 138 to 166 ps in the
decision unit, 208 to 246 ps in the job unit, 166 to 189 ps in the SAD
engine, 179 to 204 ps in the coarse search, 177 to 257 ps in the partition
unit, 86 to 138 ps in the vector line buffer, and 988 to 1,354 ps in the
window cache.

The new budget took the SAD engine's hold buffers from 29,416 to 10,569 and
the coarse search's from 26,531 to 19,314, and both now take the common
config in place of the second hold repair. The partition unit (27,342 before),
the direction analyzer (31,512) and the spatial analyzer (2,678) took more,
on register and macro endpoints rather than ports, and the reason was not
isolated. One constraint mode cannot hold a latency for each corner, so
during the flow setup takes the WC tree and hold the BC tree, and hold at WC
is padded by the difference of the two, about 50 to 100 ps in small units.
Outputs, which the earlier budget left free, now have a hold check as well.

Units that need settings of their own (`PNR_FLOW_<unit>` in the Makefile):
the decision unit takes a core sized for 38% utilization and a 5 um macro
halo, because the router left spacing faults on M4 in the channel between its
two macros. The coarse search and the refinement place their pins on M6 and
M7 as well as M4 and M5, in cores sized for 22% and 40%, because their pins
need about twice the perimeter of a core at the common utilization. The job unit is laid out at the
small build's sizes (`PNR_PARAMS_fme_job`), because with 8 contexts it is far
past the 40,000-cell limit. Its contexts are copies of one module beside a
shared fetch, dispatch, slot table and completion queue, so the reduced unit
holds every kind of logic of the full one. The direction analyzer is laid out
whole, because it has no parameter that shrinks it.

The motion search is laid out unit by unit at the large build's parameters,
because whole it holds about 520,000 cells after synthesis, and with one
engine it builds a different coarse pick and refinement patch. The SAD
engine stands for its four copies. The refinement contains the partition
unit, which is also laid out alone. The motion search's own sequencer, token
and tile registers, predictor selection, result handoff and engine input
select (about 22,600 cells) are not laid out.

The window cache, laid out whole at its first attempt under this budget,
meets hold at both corners but misses setup at WC by up to 347.5 ps on 40
endpoints. The worst are the walker's address paths (`walk_row_addr_q` to
`walk_req_q`, -347.5 ps, and `walk_step_q` to `walk_step_addr_q`, down to
-250.2 ps), about 2 ns of repeater chains across its 1.4 mm die, and input
paths through logic from `me_win_dec_req` (-190.0 ps), `me_win_full_req`
(-127.0 ps) and `win_rd_full_req_ready` (-116.9 ps), which carry up to
1.1 ns of hold cells at WC. Its routed netlist, with its 366 macros compared
at their pins, was proved equal to its RTL by the check that `make pnr` runs
after a pass, run by hand once the layout check had failed.

`make gate` ran `quick_testsrc` on the large build's synthesized netlist
of the present RTL (1,021,728 cells and its 463 RAM macros) in the event simulator from unknown
register values: every record matched the model, and every control output was
known from reset on.

## Known issues

Each line is a missing step, an unmet target or a weakness, with its reason.

- Layout (`make pnr`) under the port budget that follows each unit's own
  clock tree: eleven units pass, the refinement and the window cache miss,
  and the source fetch and temporal classifier were not laid out again. The
  refinement's first attempt, without the second hold repair, missed hold at
  BC by 18.4 ps inside its partition unit once the flow's repair reached its
  buffer limit, and its routed netlist was proved equal to its RTL by hand.
  The next attempt takes the second repair again (`PNR_FLOW_fme_motion_refine`).
  Of its 174,282 hold buffers, 65,692 sit in chains that end at output ports,
  because the port clock's early latency comes from the BC tree and its late
  latency from the WC tree, so an output's hold check at BC captures on the
  WC latency. The check of each corner after routing uses that corner's own
  tree, so the figures are exact, but the repair pads outputs by about 150 to
  190 ps more than needed in the refinement. The window cache's
  first attempt missed setup at WC by 347.5 ps on the walker's address paths
  and on input paths through logic from the motion search. Registering
  `me_win_dec_req`, `me_win_full_req` and `win_rd_full_req_ready` at its
  ports and splitting the walker's address computation over two stages would
  be the second attempt, with the motion search's cycle budget checked again,
  and was not made. The source fetch (48 fakeregfile_128x64 macros) missed
  twice under the earlier budget: its first attempt left nets unrouted, and
  its second (wider macro halo, core at 30% utilization) stood at 4,881
  router DRC violations, nearly all within 1 um of the macros' pins. The
  temporal classifier missed four times under the earlier budget, the last
  two (5,593 pins, 30,092 cells) at 647 and 374 router violations with
  shorts that stopped parasitic extraction. The motion search's own
  sequencer and handoff logic is not laid out, and its units are not laid
  out together. So the full design has no layout and no routed-netlist
  equivalence proof. The hold padding at WC is larger than the chip needs,
  because the flow's one constraint mode times hold against the BC tree.
- Synthesis timing is an estimate before layout, with margins of 32 ps
  (large, from the job unit's register request to its completion queue) and
  54 ps (small, from the coarse search's range to the decimated reader). The
  estimate moves by tens of picoseconds with changes elsewhere in the design,
  and its worst path moves between units: before the latest changes it
  lay in the partition unit's win comparison, at 34 ps and 110 ps. The
  worst path of each unit is also timed on the synthesized netlist once the
  buffer trees that synthesis leaves to layout are built, but without wires
  or a clock tree, so its margins (583 ps and 557 ps) are far wider than the
  estimate's.
  `make synth` fails on a negative slack in either. The netlist as written,
  whose heavy nets have no buffers, misses by up to 16 ns and is not what
  layout times.
- The motion unit testbench's `random_range_3` case (88x104, range 108x60,
  two references) has one CTU of 2,407 engine cycles at the large build, one
  over the full-range budget of 2,406, which the testbench holds as a mean
  over the `full_range` case only.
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
- The 64-sample-wide picture takes 2,756 cycles per CTU at the large build,
  because the refinement waits for window regions at every row start. The
  figure is stated, not held to the full-width target.
- Random cases draw a write error rarely (9 of the 120 cases of seeds 1 to 60
  at the two builds, none of seeds 1 to 4), so `make test` adds seed 22 at the large
  build and 26 at the small build, which draw one. No case reaches a write
  error together with a read error, an abort or a failed dependency in one
  picture.
- Two runs reach their cover points by timing that suits the present design.
  `register_port` skews its register read and write by at most one cycle,
  which met in two of six trials, and the stall runs hold every notify beat
  1,000 cycles, where 300 cycles left no write response behind a stalled beat.
  A change of the register port's ready timing or of the record writer's
  buffering can take either point away, and `make coverage` then reports it.
- The same-cycle cases steer their register writes by offsets from port
  events that fit the present pipeline; a change of latency needs a new sweep,
  and the required cover point fails until then. Partial write strobes are
  not tested on RING_TAIL, W1C or write-only registers. The doorbell-during-
  abort cover point can undercount when two contexts abort at once.
- The record writer's acknowledgement proof does not close (`FORMAL_KNOWN`).
  With the added lemmas its induction step is undecided, and pdr without them
  does not converge (doc/formal.rst). The best result is a bounded check to 40
  cycles, which reaches only the first CTU's acknowledgement, and the
  simulation twin checks every CTU. The rule that fails every CTU after a
  picture's first failed write sits in that proof, so only the twin and the
  record writer's unit testbench check it. The job unit's rules for the
  co-located field and for a failed output two pictures back are checked in
  simulation only. The record writer is proved at small sizes,
  the job unit with one context, and completion-entry order and the QP table
  row given at dispatch are checked in simulation only. The AXI manager's read
  proof bounds the bursts on the bus but not the requests held in its client
  buffers. Proofs start from reset only.
- The register unit testbench's 16-bit epoch wrap test (65,536 commits,
  about 4 million cycles) runs only with the first seed of each build in the
  event simulator, not in the compiled run that `make coverage` uses.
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
- `.ci/run` took 2,247 s, past the half hour it aims at, on a machine that
  ran two layouts and a `make -C dv perf` run beside it (load average about
  12 on 8 cores). The proofs, which run one after another on one core beside
  the other steps, were the longest part at 2,242 s. No run without that load
  was made on the present RTL.
- ffmpeg's `gradients` source gives different pictures on each run, so no
  case uses it.
- The full-HD pan (`pan_hd`, three 1920x1080 pictures) is outside `make test`
  because of its run time (`make -C dv test CASES=pan_hd`).
