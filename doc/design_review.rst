Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and saw only the requirements and the plan. Each row gives the failing case
they showed, its severity, the fix taken into the design, and the test or run
that covers it. Rows 11 to 15 come from a second reading of the plan against
the requirements. Rows 53 to 60 come from a reading of the new coarse search
rule against the requirements. Every test named here runs in ``make test``
unless the row names another target.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - A window that slid only horizontally read every reference row about
       three times, 1,968 beats per CTU, and took a CTU past 2,800 cycles at
       70% read availability.
     - high
     - Picture-wide rings of 200 full-resolution and 48 decimated rows per
       reference, one 64x64 region and one decimated tile per CTU and
       reference.
     - ``make -C dv perf``: cycles and bytes per CTU at 200-cycle latency
       with random backpressure on every channel.
   * - 2
     - Edge CTUs of a 1080-row picture read rows 1080 to 1087, and A1 named a
       block that was never searched.
     - high
     - The source fetch clamps rows and columns, the coarse SAD masks
       decimated samples outside the picture, neighbours are taken relative
       to the in-picture part, and blocks outside the picture are
       unavailable.
     - Top-level comparison on 128x1080 and 200x120 pictures with random
       memory past the edge; motion unit test of the edge cases.
   * - 3
     - The above-left vector was overwritten by the left CTU's bottom row
       before the next CTU read it.
     - medium
     - A hold register keeps the above-left entry.
     - Motion unit test of the neighbour snapshot on three CTU rows with
       non-uniform motion; top-level comparison on pans.
   * - 4
     - Firmware edited a committed bank while a picture was being dispatched
       from it.
     - high
     - Three banks per context (edit, staged, active).
     - Register unit test of commit and binding, and top-level case
       ``retune_queued``.
   * - 5
     - A second commit before binding changed the meaning of an epoch
       already submitted.
     - medium
     - A second commit takes a new epoch and the replaced epoch is rejected.
     - Register unit test of two commits before a bind, and top-level case
       ``retune_queued``.
   * - 6
     - A partly written co-located field stayed usable after a read error.
     - medium
     - The field is usable only after an error-free predecessor of the same
       geometry.
     - Register unit test of the co-located flag across a geometry change.
   * - 7
     - A descriptor read that returned after an abort ran into reclaimed
       buffers.
     - medium
     - A descriptor that returns while an abort is pending retires as
       ABORTED, and abort done waits for the outstanding descriptor read.
     - Top-level case ``abort_queued`` at 200-cycle latency, which retires
       every queued descriptor as ABORTED and fences the context's reads and
       writes after abort done.
   * - 8
     - Reset in mid-traffic left torn AXI transactions.
     - medium
     - ``rst_n`` resets both AXI interfaces, and assertions catch responses
       without requests.
     - Top-level reset step ``large-pan_testsrc-reset``: reset in mid-run,
       checks that no port is ready in reset and an access in the first cycle
       after it.
   * - 9
     - Ties broken toward the shortest vector gave wrong vectors on edges.
     - medium
     - Ties go to the vector nearest a per-CTU anchor first.
     - Motion unit test with deliberate ties; true-displacement share on
       edge-rich pans.
   * - 10
     - A context running alone idled about 3,350 cycles at every picture
       boundary.
     - medium
     - The next picture is dispatched once the previous one's last CTU has
       started.
     - ``make -C dv perf`` runs one context alone, and its sustained cycles
       per CTU include every picture boundary after the first.
   * - 11
     - A picture cut short by an error left its successor waiting forever
       for writes that never come, and all contexts with it.
     - high
     - The predecessor's end also releases the wait, and a successor that
       reads the output of a failed predecessor ends with DEPENDENCY.
     - Top-level case ``read_error_dependent``: the failing picture ends
       READ_ERROR with an exact prefix and an untouched tail, and its
       dependant ends DEPENDENCY.
   * - 12
     - An abort was reported done while started CTUs still had records to
       write.
     - high
     - Abort done waits for every completion, every write response and every
       read of the context.
     - Top-level case ``abort_queued``: any write of the context after abort
       done fails the test.
   * - 13
     - Whether a co-located field was usable depended on when the doorbell
       was rung.
     - medium
     - Usability is decided at dispatch from the predecessor's state, which
       is the same whatever the timing, and a later failure of that
       predecessor ends the dependent picture with DEPENDENCY.
     - Register unit test of the flag, and top-level case
       ``doorbell_timing`` with both doorbell timings against one
       expectation.
   * - 14
     - The motion field of an unsearched reference was undefined but later
       used.
     - medium
     - The motion field is always written, with zero vectors for references
       that were not searched.
     - Top-level comparison of motion fields for first pictures and refs=1.
   * - 15
     - Descriptors dropped by an abort produced no completion, so a host
       waiting on them hung.
     - medium
     - Every descriptor up to the tail at the time of the abort is read and
       retired as ABORTED before abort done.
     - Top-level case ``abort_queued``: exactly one completion for every
       descriptor submitted before the abort.

Closure changes
---------------

The architecture changes made during closure were reviewed in the same way,
from the requirements and the plan alone: the RAM wrappers and the macros
behind them, the per-QP tables split into an edit bank in flops and one RAM
per context, the registered unit boundaries, and the temporal classifier's
result store. Rows 16, 17 and 19 were then checked against the RTL by
directed tests in the register unit testbench, with expected values from the
specification. The RTL had the fault of row 17, which is fixed, and not those
of rows 16 and 19. Row 18 is corrected in the microarchitecture.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 16
     - A descriptor that already carries the epoch of the next commit is
       held, so the first dispatch after the commit binds that epoch while
       its rows are still being copied, and a second COMMIT follows before
       the copy ends. The plan holds back only table and field writes, so the
       second commit starts a copy into the other slot, and the slot now
       active keeps its old rows from the row the first copy had reached up
       to row 51. In the same way, a QP_THR read during a copy meets the
       copy on the one multiplexer over the edit rows.
     - medium
     - Not in the RTL, which held COMMIT, table reads and all edit-bank
       writes during the copy, so the second commit waited for it. Since the
       fix of row 17 only COMMIT waits, and table reads have a row
       multiplexer of their own. The specification's table of requests that
       meet says which requests wait.
     - ``make -C dv unit-regs``: the binding test (held descriptor of the
       next epoch, binding at copy row 10, second commit sent at row 18,
       every QP row given under the bound epoch checked) passed before and
       after the fix, and fails, rows 23 to 51 undefined, on a copy of the
       old RTL that lets COMMIT through during the copy. The table read test
       starts reads at six cycle offsets into a copy and checks their
       values.
   * - 17
     - Context 2 commits and then writes one QP_THR row, which waits without
       ``bvalid`` for the copy (52 rows and two skipped cycles for the one
       dispatch read of the context that can fall inside it). The port takes
       one write at a time, so a following RING_TAIL write of context 5, and
       its first CTU, come up to about 50 cycles later than in the reference
       run, where the other contexts' cost must be 0. If the copy holds every
       request of its context, as the Job and context unit section can be
       read, the EPOCH read of a submit to context 2 delays context 5 in the
       same way.
     - medium
     - In the RTL. After a commit of one context, a write to another context
       was answered 47 cycles late (55 cycles against 8 in the reference
       sequence), and table reads during a copy took up to 53 cycles against
       4. Fixed as proposed: table and field writes and table reads go ahead
       during the copy, a 52-bit mask marks the copied rows, and a write to
       a row not yet copied first saves its committed value into the RAM,
       waiting only while its context is checked or picked for dispatch.
       Only COMMIT waits, and the specification states that a second commit
       within a copy delays every context's register accesses. The mask and
       the second row multiplexer take the job unit from 124,108 to 135,948
       cells (``make synth-unit TOP=fme_job``), still met by the estimate.
     - ``make -C dv unit-regs``: the port test (commit, table write and a
       write to another context, against the same sequence with an unmapped
       offset in place of the commit) answers both writes in the reference
       cycles, table reads take 4 cycles, and the binding test's writes
       during the second copy fail on a copy of the RTL without the save.
       ``make -C dv timing`` measured the reconfiguration cost again at both
       builds, with the figures of the README (own 0 cycles, other 0). No
       top-level case runs this host sequence.
   * - 18
     - The Storage section was not updated. It lists the per-QP tables as
       48 x 156 x 8 and says they stay as flops, while the plan places one
       128 x 48 RAM per context as a macro, and neither of its tables holds
       the result store (90 x 430). Recomputed, the RAMs hold 16,672,570 bits
       in the large build and 8,497,594 in the small build, not 16,644,622
       and 8,464,270, and the macros number 2,180 and 1,468, not 2,141 and
       1,445 (4 ``fakeram7_64x25`` per table, 7 ``fakeregfile_128x64`` for
       the store).
     - low
     - Corrected. The Storage table gives the per-QP tables as 8 x 128 x 48
       (4 in the small build) and adds the result store, 16,672,570 and
       8,497,594 bits. The RAM macros section places every array on macros
       and gives the macros by cell as ``make synth`` reported them (2,178
       and 1,468), because the cell follows the wrappers' choice rule. The
       design needs no change.
     - Shapes and bits from the RTL parameters (128 rows of 48 bits per
       context, 2 x 45 result words of 430 bits). ``make synth`` was not run
       again, since the fix of row 17 adds no RAM.
   * - 19
     - The CTU-done and completion-error pulses reach the register file one
       cycle after the event in the job unit. A CNT_CLEAR that takes effect
       in the cycle a CTU retires is followed by that CTU's count, and a W1C
       of IRQ_STATUS bit 1 in the cycle an error completion is posted clears
       the bit, and ``irq`` with it, for one cycle before the pulse sets it
       again. The specification gives no outcome for a clear meeting a
       counter event, and its rule for W1C and a new event does not say in
       which cycle the event arrives.
     - low
     - Not a fault of the RTL, which follows the rule now in the
       specification's section Requests that meet. The events reach CNT_CTUS
       and IRQ_STATUS one cycle after the job unit retires or posts them,
       CNT_CLEAR wins over an event in its cycle, and a W1C of bit 1 in the
       posting cycle clears the bit and ``irq`` for one cycle. No change to
       the design.
     - ``make -C dv unit-regs``: CNT_CLEAR and the W1C swept from 4 cycles
       before to 4 after the pulse of a CTU retirement and of an error
       completion, CNT_CTUS and IRQ_STATUS read after each, and ``irq``
       compared with the rule in every cycle. The W1C sweep of
       ``same_cycle_registers`` uses the same rule.

These cases were worked through without finding a fault.

RAM wrappers:

- A read and a write of one word in one cycle of ``fme_ram_1r1w`` return the
  old word, because the write reaches the macro one cycle later, and a read
  in that later cycle returns the waiting word, also when a second write to
  the same word is issued then.
- A read of the waiting word followed by a write to another word in the next
  cycle returns the right word only if the wrapper captures it in the read
  cycle, which the plan's wording implies but does not state.
- A read of ``fme_ram_sp`` after a write of the same word returns the new
  word, because the single-port wrapper writes at once, and a read and a
  write never share its port (reads win at every ring bank, and the table
  copy skips dispatch reads).
- The held word across a gap serves the write buffer's drain while its bank
  is read, the decision unit's emitter while the record writer stalls, and
  the QP row taken one cycle after the dispatch read.
- The direction histograms (neighbouring words one cycle apart), the
  refinement partial sums (49 cycles apart), the source buffer (complete
  entries only) and the write buffer (read after the write cycle) never
  read a word in the cycle it is written.
- A reset with a write waiting loses that write, and no RAM content is used
  after reset before it is written again.
- The cell, tiles and macros of every array in the RAM macros table, as it
  stood before the correction of row 18, follow from its depth and width,
  and sum to 2,141 and 1,445.

Per-QP tables (beyond rows 16 to 18):

- A commit in the cycle of a dispatch check that binds the old staged epoch
  leaves the check and its RAM read on the old staged slot, and the copy
  targets the old active slot, skipping that cycle and the next.
- A dispatch that binds an epoch while its slot is still copied takes the
  row from the edit bank, which equals the slot's final rows while table
  writes wait. Since the fix of row 17 this holds for the rows not yet
  copied, and copied rows are read from the RAM.
- A commit in the cycle the context's last CTU retires is bound by the next
  picture, which does not wait for the copy, so the copy adds no idle cycle
  to its own context.
- An abort in mid-copy does not touch the copy, and a reset in mid-copy
  clears the epochs, so nothing reads the partly written slot before a new
  commit copies all 52 rows.
- A table write in the cycle of a dispatch read meets only the edit flops,
  while the dispatch reads the RAM, so the dispatch still sees the old row.

Registered unit boundaries:

- The registered ``rd_req_ready`` of each two-entry client buffer takes one
  request a cycle without overflow, the 16-burst limit is counted from the
  grant, and AR, AW and W leave from buffers whose valid and payload hold
  until the memory's ready.
- The AXI4-Lite ready signals, taken from the holding registers, keep one
  read and one write at a time, accept AW and W in either order, and return
  the old value to a read that meets a write in one cycle.
- A completion posted in the cycle of a pop and the pop both take effect in
  the queue, and IRQ_STATUS bit 0 follows the queue's valid one cycle later
  through ``cpl_valid_q``.
- Each posted error completion and each retired CTU gives exactly one pulse,
  at most one a cycle, so no event is lost or counted twice.
- The client buffer, the AR buffer and the R register add about three
  cycles to a read round trip of about 220, so a full-resolution walker with
  64 beats of credit still fills a reference's 256 beats of a CTU in about
  900 cycles, well inside the 2,500-cycle budget.

Result store:

- The copy of 45 words, one a cycle, reads a result register that the
  motion search does not change while it is valid, and the motion search
  needs that register again only at its next refinement store, hundreds of
  cycles later, or 45 cycles later for a picture that searches nothing,
  where the source fetch's 256 beats a CTU set the pace.
- Classification reads the registered view, not the store, and outlasts the
  copy, so an entry is offered only after its last word is written.
- The decision unit reads only the entry it holds, while copies write only
  the free entry, and every beat needs at most one store word, read in the
  cycle of its request and held while the record writer stalls.
- The cost pipeline's store read overlaps the load state, so the store adds
  no cycle per node.

Later changes
-------------

Four architecture changes that came after the closure changes were reviewed
in the same way, from the requirements and the plan alone: the macro choice
by floor with the placement halo, the decision unit's analysis RAM, the
result handoff from the motion search into the classifier's store, and the
refinement predictors with the row-start anchor. The cell outlines and
Liberty areas of the platform, the layout config and the history of the
README's figures were also read. The RTL, the testbench and the model were
not opened, so no row below has been checked against the RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 20
     - The RAM macros table gives 463 macros in the large build and 1,131 in
       the small build, 58 of them ``fakeregfile_128x64``, as ``make synth``
       counts them. The README's ``make synth`` row gives 462 and 1,130 with
       57, and 20,767,168 and 9,036,224 macro bits. That run was made before
       the result store became one RAM a reference (one 90 x 430 array on
       seven macros, now two 128 x 215 arrays on four each) and before the
       result handoff and the predictor change, and the README does not say
       so. By the plan's own choice rule the design has 463 and 1,131 macros
       and 20,775,360 and 9,044,416 macro bits, and its cells, area and
       slacks are not known.
     - low
     - ``make synth`` was run again on the design with the result handoff
       and the predictor change. It reports 463 and 1,131 macros, 58 of them
       ``fakeregfile_128x64``, and 20,775,360 and 9,044,416 macro bits, and
       the README gives its cells, area and slacks.
     - ``make synth``, which reports the macros by cell.
   * - 21
     - At the last CTU column of a picture of the build's full width (60
       columns at 3,840 samples, 30 at 1,920) with ``cy > 0``, the snapshot
       reads the above-right word ``cx + 1``, which is word 60 (30) of the
       60-word (30-word) ``u_line``. The plan reads both words without a
       condition. The wrapper's rule that row selects past the last tile row
       read zero does not cover this word, which lies inside the single
       64-word ``fakeram7_64x25`` tile and is never written, so the held
       word takes data that no write defined. B0 is unavailable
       there and the word is not used, but elsewhere the plan pads its
       tables so that no read passes their end.
     - low
     - Not in the RTL. The vector line reads the above-right word only when
       a CTU to the right exists, and the RAM checkers already assert that
       every address is below the array's depth. The plan now says so.
     - The full-width runs of ``make -C dv perf`` (3840x320 and 1920x320,
       five CTU rows) with the RAM checkers bound.
   * - 22
     - The RAM macros section says that all cells of a kind cost nearly the
       same cell area per bit. In the Liberty files every ``fakeram7`` cell
       costs 0.042 um2 a bit except ``fakeram7_64x256`` at 0.093, and
       ``fakeregfile_128x64`` costs 0.034 um2 a bit against 0.056 for
       ``fakeregfile_64x64`` and ``fakeregfile_32x46``. The choice itself is
       not affected, because it compares floors directly.
     - low
     - The sentence now gives the areas per bit as they are.
     - No test, because only the reasoning is wrong. ``make synth`` reports
       the cells chosen.

These cases were worked through without finding a fault.

Macro choice by floor (beyond rows 20 to 22):

- The cell of every array in the RAM macros table was recomputed from the
  cells' LEF outlines grown by the layout config's 2 um halo on every side,
  and matches the table with no ties. Without the halo the per-QP tables, the
  large build's full-resolution rings, the small build's decimated rings and
  the vector line would take other cells, so the halo and the rule do have to
  change together. The large rings' cell area growth (22%, about
  144,000 um2) follows from the Liberty areas, and their floor shrink (9%)
  from the outlines.
- A read and a write on different tile rows of one ``fme_ram_1r1w`` (source
  buffer, analysis words) and a read of a ring bank followed by a write to
  another of its tiles give the same old-word and held-word results as on a
  single tile, whatever the cell.
- The analysis words (170 on two 128-word tiles) and the result store (45
  words an entry from addresses 0 and 64) are addressed only below their
  depth.

The cases worked for the analysis RAM were a result held across the
85-cycle copy, a reset and an abort in mid-copy, back-to-back CTUs with the
FIFO full, and an emitter read of the head entry while the copy writes the
other entry.

The cases worked for the result handoff were CTUs that search two
references, one (either one) or none, an open refused under decision
backpressure when a refinement ends, the first eight words read and cleared
before the second reference's first candidate in cycle 8 and the rest before
cycle 57 (204 in the small build), a second reference whose first patch
lands after its handoff has begun, the next CTU's first refinement during
the handoff, the line buffer and anchor vectors taken at the handoff start,
and a reset in mid-handoff. The budgets of 2,406 and 9,094 engine cycles are
not derived in the plan and were not rebuilt here, but by the plan's
sequencing the handoff adds no engine cycle to a full-range CTU with two
references.

The cases worked for the predictors and the anchor were the first CTU of a
picture, the first CTU of every later row, a picture one CTU wide, the last
column and the 56-row bottom row of a 1080-row picture, and a picture that
follows an aborted or failed picture or a picture of another context. A row
start reads the 64x64 register only after the last CTU of the row above in
the same picture, because the CTUs of a picture reach the motion search
together and in raster order, and a picture cut short stops at its CTU
limit.

Code review of the closure landing
----------------------------------

A code review of the design as it stood after closure found the faults of
rows 23 to 28 against the requirements. The specification changes that fix
them were then reviewed like the plan, from the requirements and the
specification alone, which gave rows 29 to 36. The RTL, the testbench and
the model follow the fixes, and every row names the test that covers it, or
says that none does. Where a row says that a test fails on the old
behaviour, that run was made.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 23
     - The requirements name three refinement predictors: the coarse best,
       the first available spatial neighbour and the co-located vector. The
       algorithm took the first two entries of a list of left, above,
       co-located and zero, so a CTU with left and above candidates that
       differ never searched the co-located vector.
     - medium
     - P1 is the first available of A0, A1, B0, B1 and B2, P2 the co-located
       vector of the centre block when the field is used, each with a stated
       stand-in (Algorithm specification, section Refinement).
     - ``make -C dv/unit/motion test``: case ``colocated_only``, whose true
       vector lies only near the co-located vector, fails on the old
       selection. Every top-level case compares the records.
   * - 24
     - Under the rule of row 23 the second picture of a geometry uses the
       field of the first, which searched nothing and holds zero vectors.
       In the bottom CTU row of ``truth_testsrc`` the left candidate and the
       coarse best match past the picture edge, the above candidate is no
       longer searched, and the share of textured blocks at the true
       displacement fell to 92.9%.
     - high
     - The co-located field is used only after a picture that searched a
       reference (Interface specification, section Descriptor). The share
       is back at 98.10%.
     - ``make -C dv perf``: ``truth_testsrc`` at the 98% limit. The model's
       own test of the rule.
   * - 25
     - Epochs were 8 bits. An epoch that was neither staged nor active came
       back after 255 further commits, and a descriptor written before them
       ran under a configuration it was never submitted for.
     - medium
     - 16-bit epochs in the descriptor, the record and the registers, and a
       limit of 65,534 commits that software keeps (Interface specification,
       section Configuration and epochs).
     - ``stale_epoch``: a descriptor behind 256 commits retires with
       EPOCH_ERROR, where the 8-bit rule would have matched. The register
       unit testbench's 256-commit and 16-bit wrap tests.
   * - 26
     - A second COMMIT during the context's post-commit table copy was held
       until the copy ended, and the one-at-a-time register port held every
       other context's accesses behind it for 52 cycles or more.
     - medium
     - The COMMIT is rejected with the commit-rejected status, and
       CTX_STATUS bit 11 shows the copy.
     - ``commit_back_to_back`` (timing case): another context's register
       read behind two back-to-back commits takes the idle port's time
       plus at most 2 cycles. The register unit testbench's copy tests.
   * - 27
     - The outcome of a write error on a CTU in the middle of a picture was
       not defined, and the RTL counted every later CTU whose own writes
       succeeded, so the CTUs done depended on how many CTUs had started.
     - medium
     - No CTU from the first failed one on is done. The completion, the
       notify beats, CNT_CTUS and CNT_WR_BEATS are defined (Interface
       specification, section Errors and abort), and the record writer
       fails every later CTU of the picture.
     - ``write_error_middle``, ``write_error_last`` with the counters
       check, random seeds 22 (large) and 26 (small), and the record
       writer unit testbench's middle-CTU case, which fails on the old RTL.
   * - 28
     - The testbench's memory answered writes after 0 to 12 cycles, while
       the requirements give 200 cycles of memory latency.
     - medium
     - Write responses take the read latency, with random gaps, in every
       random, directed and measurement run.
     - ``make -C dv perf`` and ``make test`` measurement cases, record
       writer and AXI manager unit testbenches at 200 cycles.
   * - 29
     - ``fme_submit`` read the epoch from EPOCH and its valid bits from
       CTX_STATUS. A binding between the two reads made a correct picture
       retire with EPOCH_ERROR.
     - high
     - SUBMIT_EPOCH gives the epoch to submit and its valid bit in one read.
     - Every top-level case submits through SUBMIT_EPOCH and checks it
       against its own epoch sequence. The register unit testbench.
   * - 30
     - The reuse limit counted 65,535 commits, but the skip of the active
       epoch can bring a value back after 65,535, and the limit counted to
       the descriptor's read rather than to its dispatch.
     - low
     - 65,534 commits, counted to the completion.
     - No test, because only the rule changed.
   * - 31
     - A table write to a row the copy had not reached waited while its
       context was checked for dispatch, and the port held another
       context's access behind it for 1 to 2 cycles.
     - medium
     - The context with a row save pending skips the dispatch check in
       that cycle, so the write goes ahead at once.
     - Register unit testbench, row save against a dispatch check, which
       fails on the old RTL.
   * - 32
     - The specification did not say in which cycles the copy rejects a
       COMMIT, nor that only a valid epoch can match.
     - low
     - Both are stated, and bit 11 reads 1 exactly in the copy's cycles.
     - The context proofs check bit 11 and SUBMIT_EPOCH.
   * - 33
     - A write error together with a read error, an abort or a failed
       dependency in one picture had two outcomes in the specification.
     - medium
     - The first event sets the status, the CTUs done end at the first
       failed write, and tests accept either status where timing decides.
     - No test reaches both errors in one picture.
   * - 34
     - With two references, picture N + 2 searches the decimated plane of
       picture N, and dispatch compared only with N + 1, so after a write
       error in N it read undefined tiles and posted OK.
     - medium
     - Dispatch also keeps the output and failure of the picture before the
       predecessor, and such a picture ends with DEPENDENCY.
     - Register unit testbench, dependency two pictures back.
       ``doorbell_in_abort`` failed on the first version of this fix,
       which also took the failure of a later picture in the same slot.
   * - 35
     - A picture that ends with DEPENDENCY had no stated CTUs done or exact
       records.
     - medium
     - It reports its CTUs done as any picture does, and none of its
       records is guaranteed exact.
     - The testbench does not compare its records.
   * - 36
     - The ports section gave a notify beat to every CTU whose own writes
       succeeded, and CNT_CTUS was called CTU records written.
     - low
     - Both now speak of CTUs done.
     - No test, because only the wording changed.

Row 16's fault cannot occur since row 26, because a second COMMIT during a
copy is rejected.

Window cache split
------------------

The split of the window cache into a control unit and two ring units was
reviewed from the requirements and the plan alone, without the RTL, which
gave rows 37 to 42. Some rows were written against plan text that had
already changed. Each row was then checked against the RTL of the split
design. None of the six faults is present there, so the RTL is unchanged.
The plan text of rows 38 to 42 was corrected or made explicit, and the
checks the rows suggest were added where they were cheap. The top-level
cases named below were run on the split RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 37
     - The coarse search took each column three cycles after its request,
       while ``WIN_DEC_LATENCY`` is larger, so every candidate met the
       window of another ``dx``.
     - high
     - No fault in the RTL. The coarse search carries each column's flags on
       a pipe of ``WIN_DEC_LATENCY`` stages (8) and takes the column at its
       end, and Coarse search already says so.
     - ``make -C dv/unit/motion test``, whose window model returns data at
       the parameter latency. Every top-level case compares the records.
   * - 38
     - A step-0 gate clipped to the last column of the walker's own picture
       opens too early when the previous picture is wider, so a 1920-wide
       picture overwrote rows that the last CTUs of a 3840-wide picture
       still read.
     - high
     - No fault in the RTL. The walker registers the previous picture's
       column count and last-row start when it finishes that picture and
       clips the step-0 reach to that picture's last column. Fill order
       now says so, and that an item of a column the previous picture does
       not have opens at once.
     - ``window_step0_narrow`` (wide picture before a narrow one, both
       builds) and ``window_step0_wide`` (perf-quick, large build), run on
       the split RTL.
   * - 39
     - The Read pipelines table read as if each cycle loaded a register at
       its end, which gives ten registers and a row in cycle 11, and a
       write three cycles after its drain decision.
     - medium
     - No fault in the RTL, whose stages match the latencies. The table
       now names the register loaded at the end of each cycle: command
       registers in 1, ring bank registers in 2, macro read in 3,
       ``OUTPUT_REG`` in 4, ring words in 5, reference select in 6, shift
       in 7 and the row register in 8, seen in cycle 9 (the column in 8).
       The drain decision is in 1 and the write in the macro in 3.
     - Window unit testbench, which checks every row and column exactly
       ``WIN_FULL_LATENCY`` and ``WIN_DEC_LATENCY`` cycles after its
       request against the picture model, with a request in three cycles
       of four.
   * - 40
     - A landed position that moves only when every credit is back stalls
       a wide picture's first CTUs behind the whole step-0 stream.
     - medium
     - No fault in the RTL. The landing flags the last kept word or tile of
       an item, two cycles after its decision, and the walker then takes
       the item's position from its tag FIFO. The every-credit rule is
       kept only for items without a burst. Landing and write stage now
       says so.
     - ``wide_sustained`` (perf-quick, large build), figure in the
       results below. The window unit testbench's wide runs hold every
       picture after the first within two cycles of waiting.
   * - 41
     - Pictures with a CTU limit of 0 leave the head without a done, and
       ready bits formed for an earlier head could be high for the next
       picture before its field had landed.
     - medium
     - No fault in the RTL. Every ready bit requires a loaded head below
       its limit, so an unloaded head or one at its limit gives all bits
       low, and a new picture's bits are first formed from its own loaded
       head. Slot table and picture queue now says so.
     - Window unit testbench scenario ``zero_limit`` (two zero-limit
       pictures back to back between pictures that use their own fields,
       at 200 and 20 cycles a CTU) with the field check of row 42, and
       ``window_zero_limit`` on both builds. A copy with the bits formed
       from the loaded head alone fails both the new check and the
       window checker.
   * - 42
     - Field outputs loaded through select registers cannot follow a done
       of their own cycle, so the ready bit would be high for one cycle
       with the previous CTU's vectors.
     - low
     - No fault in the RTL. Each group's select is its register copy
       exclusive-ored with the pop of the head entry, which happens in the
       done cycle, so the outputs and the ready bit change on the same
       edge. Co-located field now says which.
     - The window unit testbench follows the head from the done pulses and
       slot limits and compares ``win_me_colmv`` with that CTU's field in
       every cycle ``win_me_colmv_ready`` is high. A copy without the
       exclusive-or fails it in each of the three runs tried.

The window checker also asserts that a read in stage 1 follows a cycle in
which the head was loaded and on the same picture as the cycle before, so
the picture edges registered from the head are those of the read's own
picture. The window unit testbench's search model stops its requests one
cycle before the done, and the interface allows that, so reads of a CTU can
still be in the pipeline when the head moves, and no assertion that the
pipeline is then empty was added. A fill that the done
releases raises its first burst two cycles later and is written only after
the memory's reply, which is not asserted.

The review worked these cases through without finding a fault:

* A read of a row in the cycle its last word lands, which only delays the
  drain, and a read and a write of one stage-1 cycle, which reach the
  macros together on different banks.
* A picture switch with reads in flight, and an abort with reads
  outstanding, where the head leaves at once, stale bursts land in client
  order and ``win_job_slot_reading`` stays set until the last beat.
* The registered slot fields, which are seen before a released slot is
  written again.
* 2160 to 1080 rows in one context, the edge clamps, and both holds with
  the write stage added.
* The budget of the longer decimated latency, six cycles a CTU after the
  last coarse column (twelve in the small build), and the landing queue,
  which holds each burst before its first beat.

Faults found in the released design
-----------------------------------

Runs against the released design found the faults of rows 43 to 47. Rows 43,
44, 46 and 47 are fixed. Row 45 was a miss of the requirements' target that
the algorithm as then specified could not meet. Its fix is a new coarse
search rule, whose review gave rows 53 to 60.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 43
     - A source read error, then twelve pictures that end with DEPENDENCY at
       dispatch and leave the window's queue at once, then pictures that
       search planes read long before. The landed position of the last
       picture walked to its end fell more than half the 4-bit sequence
       range behind the head, compared as ahead of it, and raised the ready
       bits of a CTU whose window had not landed, so its records were wrong.
     - high
     - Each walker and the co-located reader mark the picture the head
       leaves, move from it to the head's picture, and clear every kept
       position of it, so a sequence number without the mark always names a
       queued picture. Checkers assert that a ready bit rises only on a
       landed position of a queued picture.
     - window_seq_wrap at both builds and the window unit run seq_wrap, each
       failing on the design before the fix.
   * - 44
     - Every context of the large build at once on pictures of one to three
       CTUs, two references at range 128x64: 2,847 cycles per CTU. Each
       picture's first fill step started at the first ring row and waited
       for the previous picture's last CTU, so the first CTU of every
       picture waited for its windows.
     - medium
     - Each walker places a picture after the rows of the ring's previous
       user and gates its first step on the three earlier users whose rows
       it overlaps (Review of the ring placement), which gives 2,305.
       Pictures of two and three CTU rows still overlap the picture before
       (row 52).
     - perf_contexts_narrow in ``make -C dv perf``.
   * - 45
     - Noise and smooth pans off the 4-sample grid or near the range limits:
       as few as 20% of textured blocks at the true displacement.
     - medium
     - The coarse SAD leaves out reference samples outside the decimated
       plane, and a window that reaches outside competes by its SAD per
       counted sample, raised for small counts, only when enough of its
       samples are counted and they carry enough source activity
       (Algorithm specification, section Coarse search).
     - The 22 truth clips of ``make -C dv perf``, the reference model's
       unit test (``dv/model/test_model.py``), and the top-level cases
       coarse_partial_noise, coarse_activity_gate and coarse_tiny_ctus.
   * - 46
     - The layouts took 100 ps as every input's minimum delay, counting the
       clock insertion twice once the port delays follow a register of the
       unit's tree, so each input was assumed to hold 60 ps longer than the
       driving unit guarantees.
     - medium
     - The minimum input delay is the far register's clock-to-output and
       wire (40 ps less 30 ps of skew), and 50 ps at the block's own pins.
     - ``make pnr`` of every unit, which reports each unit's worst BC hold
       path from an input port.
   * - 47
     - ``rst_n`` was cut in every SDC, so no layout timed the recovery and
       removal of the reset-cleared registers.
     - medium
     - ``rst_n`` takes a data input's budgets and is timed from the clock
       tree on. The synchronizer's own net is timed for recovery at the top
       level by ``make synth``.
     - ``make pnr``, which fails a unit whose recovery or removal slack is
       negative or missing.

Review of the ring placement
----------------------------

Placing each picture after the previous user of its ring (row 44) changes
the window's architecture, so the plan of that change was reviewed in the
same way before it was built. The reviewer saw the requirements and the
window's plan and worked cases through it by hand. Rows 48 to 52 are the
faults shown, and each fix was taken into the plan and the design.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 48
     - Two 1920x64 pictures at ring bases 0 and 64. A predictor of the
       second with ``vy = -3`` reads rows -3 to 18, and a clamp to row 0 that
       kept the constant row base of ring row 0 would read the first
       picture. The clamp past the last row has the same fault.
     - high
     - The read pipelines keep the row bases of the picture's first and
       last rows for each ring with its base, and the clamps pick those.
     - window_ring_share and window_ring_cut at both builds, and the window
       unit run placement.
   * - 49
     - The head leaves a picture cut short by an abort and loads the next
       in the following cycle, while a walker still issues a burst of the
       cut picture and writes the next picture's base a few cycles later.
       Bases registered only when the head moves would keep a stale base
       for the whole picture.
     - medium
     - The head's bases are copied from its queue entry in every cycle.
       The ring's landed position stays clear until the picture's own
       items land, and the window checker asserts that every read in stage
       1 uses the base at which its picture was placed.
     - window_ring_cut at both builds and the window unit runs
       mixed_errors and placement.
   * - 50
     - Three one-row pictures at bases 0, 64 and 128, then a fourth at 192
       whose step 0 overwrites rows of the first. Had the fourth entered
       the history when it was loaded, the first would have been dropped
       while the head still read it.
     - high as built that way
     - The overlap marks are taken at load against the pictures before the
       walker's own, which enters the history only once it is walked to
       its end. The walker checker asserts that no step-0 burst writes a
       unit of an active user's rows, from the user's base and height
       alone.
     - The window unit run placement (28 pictures, mostly of one CTU row)
       and window_ring_share.
   * - 51
     - A 1080-row picture that ends with DEPENDENCY passes the idle walker
       and is placed, moving the next free position by 270 units, so the
       next one-row picture overlaps a picture that is still read and
       waits for it.
     - low (rate only)
     - A picture that does not search the ring's reference, or that the
       head has left when the walker loads it, moves neither the position
       nor the history.
     - window_ring_cut, whose third context switches between two, one and
       no references.
   * - 52
     - Every context on pictures of two CTU rows (64x128): the second
       picture's step 0 is the whole picture, 32 of the ring's 50 units,
       and overlaps the first, whose last CTU row reads every one of its
       rows, so the first CTU of every picture still waits for its windows.
     - medium
     - None yet. A release of each ring by the motion search when the last
       CTU's coarse search or refinement of that reference ends, or a ring
       of 256 rows and four tiles, would hide the wait.
     - perf_contexts_rows2 and perf_contexts_rows3 in ``make -C dv perf``,
       known failures.

Six deliberate test bugs, each planted in a copy of the placed design, were
run against the new tests: a clamp to the first row without the base, the
same on the decimated ring, reads of reference 1 at reference 0's base,
step-0 marks never set, a history entry never active, and an entry never
released. Each failed ``large-window_ring_share`` and the window unit runs
placement and placement_large (the marks by ``walker_step0_unit_free_a``,
the release by ``walker_user_queued_a`` and a stall, the others by wrong
rows, columns or records). The unit run seq_wrap, which sends one picture at
a time, caught only three of them.

The review also worked these cases through without finding a fault: a
picture taller than the ring over its own rows, where step ``s`` waits on
row ``s - 1``; later steps over earlier users, whose gate needs the head in
the walker's own picture; three history entries against a queue of four;
stale bursts of an abandoned picture, which land in client order before any
later burst of that ring; the bank of a word, which no base moves because
the ring of 200 rows is a multiple of 4; one-row pictures on the decimated
ring at slots 0, 1, 2 and 0; and circular waits on credits, which cannot
form because a step-0 gate waits only on older pictures whose items were
all raised before.

Coarse search rule
------------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 53
     - The rule still misses the 98% target on the 3840x64 pan shifted 30
       rows down, a picture of one CTU row where windows of half the tile
       height that reach past the reference win by chance, and on the
       test-pattern pan, where only exact SAD ties are lost. Two noise
       cases whose CTUs all lie against a picture edge miss as well
       (coarse_partial_noise and coarse_activity_gate).
     - medium
     - None yet.
     - Listed as known issues.
   * - 54
     - The True displacement section of the algorithm specification counts
       only the blocks whose true match lies wholly inside the reference,
       a narrower set than the textured 8x8 blocks that the requirements
       name.
     - low
     - None. The section states the definition it uses.
     - The truth clips of ``make -C dv perf``.
   * - 55
     - ``L(n)`` of a partial window has a zero or negative divisor for
       ``n <= 4``. The rule applies ``L`` to eligible candidates alone,
       whose ``n`` is 16 or more, but the specification does not say so.
     - low
     - The specification says that ``L`` is taken of eligible candidates
       only.
     - The eligibility boundary tests of the reference model's unit test.
   * - 56
     - Nothing shows that the gate pipeline adds no cycle to the coarse
       search or that it meets the clock.
     - medium
     - The gate runs beside the column pipeline, within the window's
       decimated read latency.
     - The engine-cycle budget of the motion unit testbench, and ``make
       pnr`` of fme_motion_coarse and fme_motion.
   * - 57
     - The activity table is built again when the second reference's
       search starts. Both searches of a CTU take the same tile, so the
       rebuild writes the values the table already holds.
     - low
     - The coarse checker asserts that no gate read of the table falls in
       a rebuild (``coarse_table_stable_a``), so a rebuild never changes a
       value that a search reads.
     - The coarse checker, bound in every top-level case and in the motion
       unit testbench.
   * - 58
     - The counted rows depend on ``dy``, which differs from lane to lane,
       so one row mask shared by the engines of a column would count the
       wrong rows.
     - medium
     - Each engine lane takes a row mask of its own.
     - The top-level cases coarse_partial_noise, coarse_activity_gate and
       coarse_tiny_ctus, and the motion unit testbench.
   * - 59
     - The anchor and the spatial and co-located predictors are vectors
       refined over the clamped full-resolution reference, so the
       refinement still sees the repeated edge samples.
     - low
     - None. The refinement rule is unchanged, and its share is measured.
     - The truth clips of ``make -C dv perf``.
   * - 60
     - The change leaves stale text in the Coarse search and SAD engine
       sections and the storage table of the microarchitecture, the
       README, the test plan and row 45.
     - low
     - Updated with the change.
     - This document set.

Ring sharing and the coarse alternate
-------------------------------------

Two later changes were reviewed from the requirements and the plan alone: the
window rings of 272 rows and four tiles with the fill gate that waits on an
earlier picture only until its last CTU row that reads the overwritten rows,
and the coarse alternate that fills missing refinement predictors. The RTL,
the testbench and the model were not opened by the review. Rows 61 and 62
were then checked against the RTL, which already behaves as the fix column
says, so their severity is that of the text.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 61
     - The coarse best is the lesser of the two running bests, and its order
       (``partial_less_q``) follows three compares: the trees' keys against
       each other, and each tree's key against the other kind's running
       best. A restart clears only ``best_valid_q`` and leaves the old keys
       in ``best_q``, because the first eligible lane of a kind is taken
       whatever its key. None of the compares, and no rule for keeping the
       held order, takes the valid bits into account. Failing case: a
       1920x1080 picture, range 128x64. CTU (1, 1) has eligible partial
       candidates and its last search ends with a partial best of low score.
       At CTU (1, 2) every candidate is whole (``x0 / 4 = 32``,
       ``y0 / 4 = 16``). Its first column takes a whole lane and compares
       it with the stale partial key, which is lower, so
       ``partial_less_q`` is set and the coarse best of CTU (1, 2) is the
       vector of CTU (1, 1). The alternate valid bit is 0, so nothing shows
       the error, and the refinement runs around the wrong P0. The same
       happens when a search's first column has no eligible lane and the
       order held from the last search is kept. As worded,
       ``coarse_best_least_a`` can be met by the same stale key. A kind
       without a valid best must compare as the greater (or the restart
       must load the all-ones key), in the order and in the checker.
     - none, text only
     - None needed in the RTL. A kind whose running best holds no candidate
       of the current search is never chosen, because the pick of the coarse
       best tests each kind's valid bit, and the first take of a kind in a
       search sets the order from its key and the other kind's running best,
       so the order is used only when both keys belong to the search. The
       microarchitecture now says so.
     - The motion unit testbench compares the coarse best and the alternate
       of every search with its own model, and every top-level case compares
       the records. Interior CTUs whose candidates are all whole follow CTUs
       with partial bests in ``wide_sustained`` and the 1920-wide and
       3840-wide cases of ``make -C dv perf``.
   * - 62
     - The need rows and their first CTUs of every step are found at the
       start of that step, over three cycles, and the gate compares only
       these registers. The plan does not say that the step's first item
       stays closed until its own step's values are in them. Failing case:
       two 64x192 pictures A and B. B's step 0 overwrites A's units 0 to 12
       (need row 1), and B's step 1 overwrites A's units 13 to 27 (need
       row 2, A's last row). Step 0 opens once the head has passed A's
       CTU (1, 0). If B's step 1 item at column 0 is tested in its first
       cycle against step 0's need row still in the registers, it opens at
       once while A's CTU (2, 0) still reads rows 61 to 111 of them, and
       that CTU's refinement reads B's rows. Since every step now has marks, each
       step start has this window, not only a picture load.
     - none, text only
     - None needed in the RTL. At every step start the walker passes through
       its mark, row and need states before the step's first item reaches
       the gate, so the gate always compares the step's own values. The
       microarchitecture now says so.
     - The walker checker, which asserts for every burst, from the entries'
       bases, heights and columns alone, that no active entry and not the
       walker's own picture still needs the unit. The top-level cases
       ``window_rows3_mixed``, ``window_tall_short`` and
       ``window_rows23_range``.
   * - 63
     - Fill order says that an entry as tall as the ring has wrapped over
       itself and takes its last row as the need row. At equal height it
       has not wrapped. On the decimated ring a 64x256 picture fills exactly
       the four tiles. The next picture's step 0 overwrites its tiles 0 and
       1, which row 2 reads last, but the rule makes it wait for row 3. With
       one-column pictures the next picture's coarse search therefore waits
       for two tile bursts after the last CTU of every such picture, about
       230 cycles at 200 cycles of latency. Pictures taller than the ring
       keep their first rows until their own later steps reach them, so the
       rule also waits longer than needed there (64x320 at 80 units: the
       next step 0 overwrites rows 48 to 179, read last by row 3, not 4).
       No result is wrong. The cost for pictures of four or more CTU rows
       at every context at once is not in the plan.
     - low (rate only)
     - None. The rule costs rate only on pictures of four or more CTU rows,
       which the throughput cases do not include, and treating every entry
       of the ring's height as wrapped keeps one rule for both rings.
     - Not measured. Listed in the README's known issues.
   * - 64
     - The plan gives ``tile rows t - 1 to t + 1`` as the decimated rows
       that CTU row ``t`` reads, for the need rows and for the fill
       checker. The coarse search fetches 23 rows a column from
       ``dy_base``, also in the last of the nine passes, where
       ``dy_base = 16``, so its columns cover decimated rows
       ``16 t + 16`` to ``16 t + 38``, seven rows of tile row ``t + 2``.
       With four tiles that slot is the one that the picture's own step
       ``t + 1`` now fills while the head is in row ``t`` (``OWN_LAG`` of
       2), which the three-tile ring never allowed. Only lanes past the last
       ``dy`` use these rows and they are dropped, so no result is wrong,
       and the hold counter is reset by the tile's groups 2 and 3. A fill
       checker that takes the rows a CTU actually reads, rather than the
       plan's three tile rows, fails on every picture of three or more CTU
       rows. The plan should state the read rows and which set the checker
       uses.
     - low
     - None in the RTL, because only dropped lanes read those rows. The fill
       checker and the need rows take the three tile rows that the kept
       lanes read, and the microarchitecture says that the last pass also
       fetches seven rows of tile row ``t + 2`` for lanes that are dropped.
     - The window fill checker, bound in every top-level case.
   * - 65
     - The README gives 2,284 and 2,373 cycles per CTU on two and three CTU
       rows, and 2,406 for all contexts at once, as figures of the design,
       but they were taken on the ring change alone, before the motion
       change joined it. The motion change can add a distinct predictor on
       the first CTU of a picture and on top-row CTUs without a field,
       where ``(0, 0)`` used to repeat P0 or P2, at 196 engine cycles a
       reference (4 bands of 49 offsets). On 64x192 pictures with both
       references that is up to 131 cycles per CTU against a measured
       margin of 127. The worst case of the motion search stays 2,406,
       since three predictors were already possible, so whether the target
       still holds depends on the clips and was not measured on the merged
       design.
     - low
     - Measured again on the merged design.
     - ``make -C dv perf``, whose figures the README gives.
