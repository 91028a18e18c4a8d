Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and saw only the requirements and the plan. Each row gives the failing case
they showed, its severity, the fix taken into the design, and the test or run
that covers it. Rows 11 to 15 come from a second reading of the plan against
the requirements. Every test named here runs in ``make test`` unless the row
names another target.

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
