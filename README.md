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
| `make elab` | the synthesis tool's lint of both builds, refusing latches, loops, undriven and multiply driven nets |
| `make test` | unit testbenches, the top-level testbench at both builds (directed, measurement, same-cycle and four random cases a build), all against the reference model, steps run side by side |
| `make formal` | the formal proofs in formal/ (doc/formal.rst) |
| `make coverage` | line, branch and cover-point coverage (doc/coverage.rst, doc/test_plan.rst) |
| `make mutants` | the 30 drawn mutants, deliberate test bugs, each on a copy of the tree |
| `make -C dv perf` | the release measurements: full-width pictures, all contexts at once, true displacement clips |
| `make -C dv timing` | the reconfiguration cost at both builds and the same-cycle cases |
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
| cells, area, flops | 1,017,403 cells, 1,017,234 um2, 227,477 flops | 689,379 cells, 477,282 um2, 159,096 flops | | `make synth` |
| RAM macros, macro bits | 463 (240 fakeram7_2048x39, 120 fakeram7_256x32, 8 fakeram7_128x64, 13 fakeram7_64x25, 58 fakeregfile_128x64, 10 fakeregfile_64x64, 14 fakeregfile_32x46), 20,775,360 bits | 1,131 (960 fakeram7_256x32, 76 fakeram7_128x64, 13 fakeram7_64x25, 58 fakeregfile_128x64, 10 fakeregfile_64x64, 14 fakeregfile_32x46), 9,044,416 bits | | `make synth` |
| worst setup slack at the slow corner, layout estimated | +34.2 ps | +109.7 ps | at least 0 at 3,125 ps | `make synth` |
| worst setup slack at the slow corner of any unit, netlist with buffer trees built, no wires | +525.0 ps (analysis unit) | +551.3 ps (analysis unit) | at least 0 at 3,125 ps in every unit | `make synth` |
| line and branch coverage of rtl/ | 98.1% of lines, 98.8% of branches | | at least 90% | `make coverage` |
| `make test` time on 8 cores, with a synthesis and a layout running beside it | 474 s | | | `.ci/run` |
| `.ci/run` time on 8 cores, clean clone, empty HOME, the same load beside it | 1,559 s | | at most 30 minutes | `.ci/run` |

The rows of `make -C dv perf` and `make test` were measured together by one
`make -C dv perf` run, the first with write responses at the read latency.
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
slow (WC) and fast (BC) corners of ASAP7:

| unit | cells | area | WC setup / hold slack | BC setup / hold slack | routed DRC violations | routed netlist equal to its RTL |
| --- | --- | --- | --- | --- | --- | --- |
| fme_regfile | 2,021 | 240 um2 | 1,503.5 / 41.9 ps | 2,007.5 / 38.2 ps | 0 | proved |
| fme_axi_manager | 9,313 | 1,033 um2 | 2,101.7 / 53.7 ps | 2,289.1 / 38.5 ps | 0 | proved |
| fme_record_writer | 16,641 | 1,996 um2 | 1,059.9 / 59.0 ps | 1,782.7 / 37.4 ps | 0 | proved |
| fme_spatial | 15,363 | 1,894 um2 | 1,009.3 / 77.7 ps | 1,572.5 / 36.5 ps | 0 | proved |
| fme_direction | 131,193 | 17,788 um2 | 517.2 / 77.3 ps | 1,343.6 / 29.3 ps | 0 | proved |
| fme_decision | 38,629 | 5,160 um2 | 546.1 / 75.4 ps | 1,549.9 / 26.0 ps | 0 | proved |
| fme_job, 4 contexts, up to 1920x1080 | 113,883 | 15,991 um2 | 1,158.3 / 78.1 ps | 1,530.6 / 33.7 ps | 0 | proved |
| fme_motion_sad_engine, one of 4 | 72,217 | 7,844 um2 | 1,374.5 / 72.3 ps | 2,103.8 / 34.6 ps | 0 | proved |
| fme_motion_coarse, 4 engines | 70,626 | 7,167 um2 | 635.5 / 99.6 ps | 1,766.2 / 35.0 ps | 0 | proved |
| fme_motion_refine, 4 engines | 567,182 | 64,632 um2 | 514.6 / 92.5 ps | 1,622.4 / 30.3 ps | 0 | proved, an x of the reference taken as any value |
| fme_motion_partition | 116,639 | 14,809 um2 | 841.8 / 95.8 ps | 1,512.2 / 27.0 ps | 0 | proved |
| fme_motion_mv_line, up to 3840 wide | 12,274 | 2,373 um2 | 2,141.0 / 49.1 ps | 2,286.2 / 20.6 ps | 0 | proved |

Every net of these units is routed. The direction analyzer holds 14 macros
(fakeregfile_32x46), the decision unit 2 (fakeregfile_128x64) and the job unit
4 (fakeram7_128x64). The direction analyzer's figures come from its own
`make pnr` run (`PNR_BLOCKS=fme_direction`), the others from one run over the
six units before it joined them. The direction analyzer is laid out whole
(85,788 cells after synthesis, past the 40,000-cell limit), because it has no
parameter that shrinks it and the flow took it at its first attempt.

The decision unit registers its temporal inputs right at its ports, and its
clock tree is longer at the slow corner than the 100 ps minimum input delay
allows for, so those registers miss hold until they are padded. Its layout
therefore runs a second hold repair after the clock tree, with a budget of up
to 60% of the instance count in buffers (the flow stops at 20%), in a core
sized for 38% utilization. Its synthesized netlist holds 24,488 cells, and
the repairs add about 7,000 hold buffers. The layout SDC takes the far
register's clock to arrive 60 ps after the edge, from trees of 60 to 100 ps,
which this unit's own tree exceeds, so the padding is on the safe side.

The job unit is laid out at the small build's sizes (`PNR_PARAMS_fme_job`: 4
contexts, pictures up to 1920x1080), because with the large build's 8 contexts
it is far past the 40,000-cell limit. Its contexts are copies of one module
beside a shared fetch, dispatch, slot table and completion queue, so the
reduced unit holds every kind of logic of the full one. At 78,964 cells after
synthesis it is still past the limit, and the flow took it whole, with about
25,000 hold buffers from the flow's own repair. Fewer contexts were not tried.

The motion search is laid out unit by unit at the large build's parameters,
because whole it holds 521,730 cells after synthesis (`make synth-unit
TOP=fme_motion`, with the files of rtl/motion, rtl/common and the package). A
smaller build does not serve. With one engine and pictures up to 1920x1080 it
still holds 247,711 cells (the same target with those parameters), and one
engine builds a different coarse pick and a narrower refinement patch than
four, so it lacks logic of the large build. The SAD engine stands for its four
identical copies. The refinement contains the partition unit, which was laid
out alone first and stays in `PNR_BLOCKS`. The motion search's own logic (the
CTU sequencer, the token and tile registers, predictor selection, the result
handoff and the select of engine inputs between the coarse search and the
refinement) is not laid out. It comes to about 22,600 cells, the whole unit's
count less those of its units synthesized alone, with the engine counted four
times. The vector line buffer holds 13 macros (fakeram7_64x25), and the
partition unit and the refinement 4 each (fakeregfile_64x64). Each of these
units has its own `make pnr` run, but the vector line buffer and the partition
unit share one. The hold buffers below are those of the flow's repair and of
the second repair together, and they and the clock trees come from the runs
made before the read holds of the window's rings, which changed the coarse
search and the refinement.

| unit | cells after synthesis | pins | hold buffers | clock tree at WC |
| --- | --- | --- | --- | --- |
| fme_motion_sad_engine | 35,258 | 5,219 | 28,499 | 206 to 210 ps |
| fme_motion_coarse | 31,887 | 15,985 | 19,776 | 216 to 220 ps |
| fme_motion_refine | 320,466 | 29,671 | 162,215 | 424 to 441 ps |
| fme_motion_partition | 74,016 | 7,765 | 17,860 | 208 to 271 ps |
| fme_motion_mv_line | 5,754 | 1,551 | 1,704 | 147 to 161 ps |

The SAD engine registers its 5,120 sample inputs right at its ports. With the
common config it missed hold by 45.1 ps at WC, after the flow's hold repair
stopped at its limit of 8,525 buffers, so it passed at its second attempt with
the decision unit's settings. The coarse search's first attempt stopped at pin
placement, because its pins need a die perimeter of 767 um and the common
utilization gave 404 um. Its second attempt, which passed, places the pins on
M6 and M7 as well as M4 and M5, in a core sized for 25% utilization, and takes
the second hold repair for the tile register behind its input ports. Once the
coarse search honoured the decimated read hold, the same settings left three
router violations beside its pins (two end-of-line spacing faults on M5 and a
short on M6, which stopped parasitic extraction), and a core sized for 22%
passed at the next run. The
refinement was laid out at its first attempt with the coarse search's pin
layers and hold repair, in a core sized for 40% utilization. Its clock tree is
long, and hold buffers make up more than a quarter of its cells. The
vector line buffer and the partition unit passed with the common config at
their first attempt.

The refinement's equivalence check gives no answer within its 30 minutes
unless an x of the reference may stand for any value
(`PNR_EQ_X_fme_motion_refine`), with the window request's address bits as
the points that differ. The request indexes the three-entry predictor arrays
with the load step's predictor field. Once the last step of a job was loaded
that field read 3 while the request was not valid, and the load sequencer now
stays on the job's last step, but a register state of the proof can still
hold 3, so the reference keeps its x. A fourth array entry or a clamped index
would close this and was not tried. The refinement's figures above come from
`make pnr PNR_BLOCKS=fme_motion_refine` on the present RTL, whose proof gave
no answer without the setting and passed with it, run by hand on the same
routed netlist.

`make gate` ran `quick_testsrc` on the large build's synthesized netlist
(1,017,403 cells and its 463 RAM macros) in the event simulator from unknown
register values: every record matched the model, and every control output was
known from reset on.

## Known issues

Each line is a missing step, an unmet target or a weakness, with its reason.

- Twelve units are laid out and pass (`make pnr`: register file, AXI manager,
  record writer, spatial analyzer, direction analyzer, decision unit, the job
  unit at reduced size, and five units of the motion search). The source
  fetch (48 fakeregfile_128x64 macros) missed twice: its first attempt left
  nets unrouted, and its second (wider macro halo, core at
  30% utilization) stood at 4,881 router DRC violations, nearly all within
  1 um of the macros' pins, when it was stopped after 14 iterations. The
  temporal classifier missed twice as it was before the result handoff (22,246
  pins: nets unrouted, then 571 DRC violations) and twice since (5,593 pins,
  30,092 cells: 647 violations with the low-utilization settings of those
  attempts, then 374 with the common config, each with shorts that stopped
  parasitic extraction). The window cache (116,575 cells after synthesis,
  366 macros) missed twice, laid out whole (`make pnr PNR_BLOCKS=fme_window`)
  with every net routed and no DRC violation each time. Its clock tree is
  about 1.2 ns long at WC across its 1.4 mm die, far longer than the 60 ps
  that the layout SDC's 100 ps minimum input delay allows the far register,
  so every register behind an input port misses hold by up to 1.15 ns before
  repair. The first attempt, with the flow's own hold repair (14,688
  buffers), missed hold by 903.6 ps at WC and 527.5 ps at BC and setup by
  43.3 ps at WC. The second (`PNR_FLOW_fme_window`: the library's hold
  buffers freed and the larger hold repair after the tree) met hold at both
  corners (89.7 ps at WC, 20.6 ps at BC, 453,463 cells), but 11 input paths
  that pass through logic before their registers (from `job_win_pic_valid`,
  `win_rd_dec_req_ready` and `me_win_full_req`) missed setup by up to
  79.3 ps at WC. The worst of them carries about 3.5 ns of hold cells at WC,
  because the padding that hold needs at BC takes about twice as long at WC.
  The second attempt's routed netlist, with its 366 macros compared at their
  pins, was proved equal to its RTL by the check that `make pnr` runs after a
  pass, run by hand once the layout check had failed. Both attempts were
  made on the window cache as it was before the read holds of its two rings,
  which add a counter and a hold flop to each ring and ready outputs toward
  the motion search, and it has not been laid out since.
  The motion search (about 520,000 cells) is laid out unit by unit at the
  large build's parameters, and its SAD engine, coarse search, refinement,
  partition unit and vector line buffer pass, the refinement's proof with an
  x of the reference taken as any value. Its own sequencer, result
  handoff and engine input select (about 22,600 cells) are not laid out, and
  its units are not laid out together. So the full design has no layout and
  no routed-netlist equivalence proof.
- Synthesis timing is an estimate before layout, with margins of 34 ps
  (large) and 110 ps (small), both in the partition unit's win comparison.
  The estimate moves by tens of picoseconds with changes elsewhere in the
  design: over the last three small changes, none of which touched the
  partition unit or the direction analyzer, the large build's margin went
  from 102 ps to 76, 42 and 34 ps, with the worst path moving between the
  motion search and the direction analyzer. The worst path
  of each unit is also timed on the synthesized netlist once the buffer trees
  that synthesis leaves to layout are built, but without wires or a clock
  tree, so its margins (525 ps and 551 ps) are far wider than the estimate's.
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
- ffmpeg's `gradients` source gives different pictures on each run, so no
  case uses it.
- The full-HD pan (`pan_hd`, three 1920x1080 pictures) is outside `make test`
  because of its run time (`make -C dv test CASES=pan_hd`).
