Test plan
=========

Each feature and corner case of the interface specification is listed below
with the top-level case or unit testbench that tests it and the cover point
that observes it.
Top-level cases live in ``dv/tests/cases`` and run in ``make test`` at the
large and small builds, with expected results from the reference model. Unit
testbenches run in ``make test`` through ``dv/unit``. Cover points are
``cover property`` statements in ``rtl/checkers/fme_cover_points.sv``, bound
to the top level and connected to the ports of the units, the same-cycle
points in ``rtl/checkers/fme_cover_timing.sv``, and the three reachability
points of the job checker in ``rtl/checkers/fme_job_checker.sv``.
``make coverage`` counts them in its own top-level runs at both builds, which
take every case of ``make test`` and every same-cycle case from
``dv/Makefile`` (see the code coverage manual), and fails when a point of the
table below is not hit at a build it names, unless the point is listed under
known gaps.

Features and tests
------------------

In the test column a case name stands for that top-level case in ``make
test`` at both builds, a unit name for that unit's testbench, and model for
the reference model's unit test (``dv/model/test_model.py``). A feature
whose test column reads none has no directed test.

===============================================  ==========================  ====================================
feature                                          test                        cover point
===============================================  ==========================  ====================================
picture completes with status OK                 quick_testsrc, every case   ``cov_status_ok``
abort of queued and running pictures (ABORTED)   abort_queued, regs          ``cov_status_aborted``,
                                                                             ``cov_abort_done``
epoch matching neither bank (EPOCH_ERROR)        retune_queued, regs         ``cov_status_epoch_error``
descriptor of a commit followed by 256 more      stale_epoch, regs           none
16-bit epoch wrap and skip of the active epoch   regs (``+epoch_wrap``)      none
malformed descriptor (DESC_ERROR)                malformed_skip, regs        ``cov_status_desc_error``
descriptor read error (DESC_READ)                descriptor_read_error,      ``cov_status_desc_read``,
                                                 regs                        ``cov_read_error_descriptor``
source read error (READ_ERROR)                   read_error_dependent        ``cov_status_read_error``,
                                                                             ``cov_read_error_source``
full-resolution window read error                window_read_errors,         ``cov_read_error_full_window``
                                                 window (mixed_errors)
decimated window read error                      window_read_errors,         ``cov_read_error_dec_window``
                                                 window (mixed_errors)
co-located field read error                      window_read_errors,         ``cov_read_error_colmv``
                                                 window (mixed_errors)
write error (WRITE_ERROR) on the last CTU        write_error_last,           ``cov_status_write_error``,
                                                 datapath (record writer),   ``cov_write_error``
                                                 regs
write error on a middle CTU's motion field       write_error_middle,         ``cov_write_error``
entry, decimated tile or record                  datapath (record writer),
                                                 large-random-22,
                                                 small-random-26
predecessor failed (DEPENDENCY)                  read_error_dependent, regs  ``cov_status_dependency``
failed output two pictures back (DEPENDENCY)     write_error_dependency,     ``job_dependency_two_back_c``
                                                 regs
write error and read error in one picture        write_error_read_error      ``cov_status_read_error``,
                                                                             ``cov_write_error``
write error in a picture that is then aborted,   write_error_abort           ``cov_status_aborted``,
and its successor ending with DEPENDENCY                                     ``cov_write_error``
write error reaching a picture before a later    write_first_read_error      ``cov_write_error_before_source_error``
CTU's source read error
write error reaching a running picture before    write_first_abort           ``cov_write_error_before_abort``
an abort of its context
source read error on the second-to-last or last  read_error_second_last      ``cov_status_read_error``
CTU, leaving every CTU done
source read error on the first source burst      read_error_first_ctu,       ``cov_read_error_source``,
after power-on reset, and its successor ending   datapath (source fetch)     ``cov_status_dependency``
with DEPENDENCY
abort of a picture that has started every CTU,   abort_all_started           ``cov_status_aborted``,
and its successor ending with DEPENDENCY                                     ``cov_status_dependency``
write error with successors that search its      write_error_dependency      ``cov_status_dependency``,
output, one of them failing a write of its own                               ``cov_write_error``
successor tied to a failed write by the          write_error_dependency      ``cov_status_dependency``
co-located field alone
picture cut short while running                  abort_queued,               ``job_limit_lowered_c``
                                                 read_error_dependent,
                                                 write_error_abort
two picture slots in use                         multi_context               ``job_two_slots_c``
co-located field after a picture that searched   quick_testsrc, every case   none
no reference                                     with a second picture
error completion raises IRQ_STATUS bit 1         read_error_dependent, regs  ``cov_cpl_error_posted``
interrupt, large build                           ``make coverage``,          ``cov_irq_raised``
                                                 quick_testsrc with +irq
interrupt, small build                           small-quick_testsrc-irq     ``cov_irq_raised``
completion queue full, fetch held for an entry   many_pictures               ``cov_cpl_queue_full``
pop while the queue is full                      many_pictures               ``cov_cpl_pop_at_full``
pop of an empty queue                            register_port, regs         ``cov_cpl_pop_empty``
completion posted in the cycle of a pop          same_cycle_registers        ``cov_pop_at_post``
search window clipped at the left edge           quick_testsrc, window       ``cov_window_left_edge``
search window clipped at the top edge            quick_testsrc, window       ``cov_window_top_edge``
search window clipped at the right edge          edge_partial, window        ``cov_window_right_edge``
search window clipped at the bottom edge         edge_partial, window        ``cov_window_bottom_edge``
full-resolution read held for a waiting fill     window (full_busy),         none
                                                 motion (held cases)
decimated read held for a waiting tile           window (dec_busy),          none
                                                 motion (dec_held cases)
coarse search's longest run of reads (270)       motion (longest_run)        none
coarse SAD of the counted samples alone, for     model, motion,              none
windows reaching past the reference's            coarse_partial_noise,
decimated plane                                  coarse_tiny_ctus
coarse eligibility of partial windows (counted   model, motion,              none
samples, share of the tile, source activity),    coarse_activity_gate
at and beside each bound
coarse score, the SAD times the weight of the    model, motion,              none
counted samples, ahead of the tie-break          coarse_partial_noise
coarse search of tiles of two decimated rows     coarse_tiny_ctus            none
or columns
coarse alternate of the other kind, and none     model, motion               none
when every eligible candidate is whole
fill list of the refinement predictors: first    model, motion (moved_up)    none
CTU, top row, with and without the field
true-displacement share with true windows        truth_edge clips of         none
across the top or left picture edge              dv/Makefile, one at each
                                                 build in ``make test``,
                                                 ``make -C dv perf``
true-displacement share of the coarse rule on    the two ``TRUTH_QUICK``     none
noise and smooth pans off the 4-sample grid or   clips of dv/Makefile at
near the range limits                            both builds, ``make -C dv
                                                 perf`` (22 truth clips)
step-0 fill of a narrow picture that waits on    window_step0_narrow,        none
a wider picture's last CTU row on one reference  window_step0_wide (large)
two pictures with no CTU to run between a        window_zero_limit           none
picture and the one using its co-located field
twelve pictures ending at dispatch between a     window_seq_wrap,            none
read error and pictures that search planes       window (seq_wrap)
the window has not held since
pictures of one to four CTU rows placed after    window_ring_share,          none
one another in each ring, bases wrapping the     window (placement)
ring, and a picture taller than the ring
pictures cut short by read errors and an abort   window_ring_cut             none
while later ones are placed, and pictures that
search two, one or no references in turn
3840-wide and 768-wide pictures taller than      window_alternating (large)  none
the ring taking turns on both references'
rings, with one-row pictures of a third
context placed among them
pictures of three CTU rows, 64 to 192 wide,      window_rows3_mixed,         none
before pictures of two and three rows of         window_rows23_range
other contexts, with upward vectors near the     (large)
range limit on both references
a picture taller than the ring before pictures   window_tall_short,          none
of one and two rows, and fill steps that         window_rows23_range
overwrite rows of their own picture one ring     (large)
earlier
sustained rate at 3840 wide with two references  wide_sustained (large)      none
last CTU row of 56 rows                          edge_partial, tall_1080     ``cov_last_row_56``
no reference searched                            no_refs, first pictures     ``cov_refs_zero``
one reference searched                           quick_testsrc, ref1_only    ``cov_refs_one``
two references searched                          edge_partial, pan_testsrc   ``cov_refs_two``
every picture slot in use                        multi_context               ``cov_all_slots_busy``
every context with a picture in flight           all_contexts_busy           ``cov_all_contexts_busy``
sixteen read bursts outstanding                  pan_testsrc, datapath       ``cov_reads_outstanding_max``
notify stalled while write responses arrive      quick_testsrc stall runs    ``cov_notify_stall_with_response``
register read and write in the same cycle        register_port, regs         ``cov_register_read_and_write``
commit rejected                                  commit_rejected, regs       ``cov_commit_rejected``
commit in the cycle of a dispatch check          commit_at_dispatch          ``cov_commit_at_dispatch_check``
commit in the cycle the last CTU retires         commit_at_retire            ``cov_commit_at_last_ctu_retire``
doorbell while an abort is pending               doorbell_in_abort           ``cov_doorbell_during_abort``
W1C write and a new event on the same bit        same_cycle_registers        ``cov_w1c_with_event``
table write in the cycle of a dispatch read      commit_at_dispatch          ``cov_table_write_at_dispatch_read``
partial register write strobes                   same_cycle_registers, regs  ``cov_partial_strobe``
partial strobes on RING_TAIL, W1C bits and       regs                        none
write-only registers
table reads and writes during a copy             regs                        none
binding and a rejected COMMIT during a copy      regs                        none
other context's access behind a rejected COMMIT  commit_back_to_back, regs   none
register write that saves a row at a dispatch    regs                        none
check
SUBMIT_EPOCH after every commit                  every case, regs            none
CNT_CLEAR or W1C against a delayed event         regs                        none
===============================================  ==========================  ====================================

Features that every case exercises are checked by assertions rather than by a
cover point: the AXI burst rules (size, INCR, 16 beats, no 4 KB crossing, all
write strobes set), valid and ready low in reset, and the write order of
motion field, decimated tile and record ahead of the notify beat. Record
contents, motion fields and decimated tiles are compared with the reference
model in every top-level case.

The error cases check only what the interface specification defines. A window
or field read error can land after the last CTU of its picture has started, so
window_read_errors holds the CTUs done to at most the picture's count. The
memory model returns the stored data beside an error response, and the data of
a failed read is used as it arrives, so those records are still compared with
the model. After a write error the testbench requires the CTUs done to equal
the earliest CTU whose write got an error response in the memory model, fails
a notify beat of any CTU that is not done, and compares only the CTUs done.
Its counters check compares CNT_CTUS with the CTUs done of the completions
and CNT_WR_BEATS with its own count of W handshakes, because the writes of
CTUs that finish after the error depend on timing. write_error_last,
write_error_middle, the three combined write error cases and the random cases
with a write error run it. The records of a picture that ends with DEPENDENCY
are not compared. In
register_port a read whose handshake comes after the write's
may return either value, because a context register changes only when the job
unit applies the write.

Where a write error meets a read error, an abort or a failed dependency in
one picture, the reference model gives the set of statuses that timing allows
and the CTUs done that hold whichever event comes first. The CTUs done are
exact when the write error is alone or the failed source read belongs to a
later CTU, because every CTU before that read has started and finishes.
Otherwise the earliest CTU with a failed write may never start, and the CTUs
done are only held below it. write_first_read_error and write_first_abort fix
the order instead. The testbench memory holds one source read of the picture
(``rhold``) until the write error has been answered and no write has moved for
64 cycles, and only then releases it with its error, or writes the abort and
releases it 100 cycles later. The held read keeps the picture in flight, so
the model expects WRITE_ERROR alone with exactly the CTUs before the failed
write done.

After a source read error at CTU ``r`` the model holds the CTUs done from
``r + 1`` to ``r + 3``, at most the CTU count, because that CTU had started
and the source fetch takes at most two more. window_seq_wrap fails one beat
of the first source burst of a picture, which must end with one to three
CTUs done. read_error_first_ctu fails the first source burst after reset,
that of CTU 0 of the first picture, which must likewise end with one to
three CTUs done and its successor with DEPENDENCY. In
read_error_second_last the memory holds the failed last burst of CTU 4 until
the first read of CTU 5 is outstanding, so all six CTUs must be done. In
abort_all_started the host aborts while the first read of the last CTU is
held, so the picture is known to have run, must end with ABORTED and every
CTU done, and its successor must end with DEPENDENCY. A picture that only an
abort ended counts as never run elsewhere, because it may have been retired
before dispatch, so no case lets a later picture read its output. A successor that reads a failed predecessor's
co-located field but searches no failed output ends with DEPENDENCY when it
was dispatched before the failure and with OK otherwise, so the model accepts
both, and its records are compared only in the second case.

Runs outside the case list
--------------------------

======================================  ===========================================
run in ``make test``                    what it adds
======================================  ===========================================
small-quick_testsrc-irq                 host waits on ``irq``, notify ready 30%
large-pan_testsrc-reset                 reset asserted at cycle 3000, in mid-picture
large-read_error_first_ctu-reset        reset asserted at cycle 1000, after the
                                        failed burst and before any completion, so
                                        the rerun's failed burst is the first
                                        source read after reset
large-read_error_dependent-error-data   junk read data on the failed read
large-quick_testsrc-stall,              every notify beat held 1,000 cycles before
small-quick_testsrc-stall               ready is drawn, so later write responses
                                        arrive behind it
large-quick_testsrc-random-state        random power-up state of every flop
event-large-quick_testsrc               the event simulator
perf-large-pan_edges,                   sustained cycles per CTU and true
perf-small-pan_edges                    displacement share
======================================  ===========================================

Cover points
------------

A point is hit when its condition holds on a clock edge outside reset. The
builds column names where ``make coverage`` must see it.

=======================================  ======  ==================================================
point                                    builds  condition
=======================================  ======  ==================================================
``cov_status_ok``                        both    a completion entry of that status is popped
``cov_status_aborted``                   both
``cov_status_epoch_error``               both
``cov_status_desc_error``                both
``cov_status_desc_read``                 both
``cov_status_read_error``                both
``cov_status_write_error``               both
``cov_status_dependency``                both
``cov_abort_done``                       both    the job unit reports abort done
``cov_cpl_error_posted``                 both    the job unit reports an error completion
``cov_commit_rejected``                  both    the job unit reports a rejected commit
``cov_irq_raised``                       both    ``irq`` rises
``cov_cpl_queue_full``                   both    32 entries in the completion queue
``cov_cpl_pop_at_full``                  both    a pop while 32 entries are queued
``cov_cpl_pop_empty``                    both    a pop with the queue empty
``cov_read_error_descriptor``            both    an error beat to read client 0
``cov_read_error_source``                both    an error beat to read client 1
``cov_read_error_full_window``           both    an error beat to read client 2
``cov_read_error_dec_window``            both    an error beat to client 3 for a decimated window
``cov_read_error_colmv``                 both    an error beat to client 3 for a co-located field
``cov_write_error``                      both    an error write response
``cov_write_error_before_source_error``  both    a source read error beat of a picture already failed
                                                 after a write error response of its own
``cov_write_error_before_abort``         both    an ABORT write while a picture of its context is in
                                                 flight, failed after a write error response
``cov_reads_outstanding_max``            both    16 read bursts outstanding
``cov_window_left_edge``                 both    a full-resolution row read left of column 0
``cov_window_top_edge``                  both    a full-resolution row read above row 0
``cov_window_right_edge``                both    a row read that runs past the picture width
``cov_window_bottom_edge``               both    a row read below the last picture row
``cov_last_row_56``                      both    a source row of a CTU 56 rows high
``cov_refs_zero``                        both    a picture dispatched searching no reference
``cov_refs_one``                         both    a picture dispatched searching one reference
``cov_refs_two``                         both    a picture dispatched searching both references
``cov_all_slots_busy``                   both    all four picture slots in use
``cov_all_contexts_busy``                small   every context of the build with a picture in flight
``cov_notify_stall_with_response``       both    notify held by ``notify_ready`` during a write response
``cov_register_read_and_write``          both    AR and W handshakes of the register port in one cycle
``cov_commit_at_dispatch_check``         large   as named, in ``fme_cover_timing.sv``
``cov_commit_at_last_ctu_retire``        large
``cov_doorbell_during_abort``            large
``cov_w1c_with_event``                   large
``cov_table_write_at_dispatch_read``     large
``cov_pop_at_post``                      large
``cov_partial_strobe``                   large
``job_two_slots_c``                      both    two or more picture slots in use, in the job
                                                 checker
``job_dependency_two_back_c``            both    a slot allocated while the older picture of its
                                                 context has failed, in the job checker
``job_limit_lowered_c``                  both    the CTU limit of a running picture lowered, in the
                                                 job checker
=======================================  ======  ==================================================

Because the contexts outnumber the picture slots at the large build,
``cov_all_contexts_busy`` can be hit at the small build only.

Known gaps
----------

Every point of the cover point table is hit by the runs of ``make coverage``
at the builds it names, so no point is listed as a known gap.
