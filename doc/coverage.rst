Code coverage
=============

Line and branch coverage of the RTL is measured with Verilator's own counters,
because the simulator's compiled mode writes coverage files without counts.
``make coverage`` builds every testbench with ``--coverage-line`` and
``--coverage-user``, runs it, merges the counts with ``verilator_coverage`` and
writes the figures to ``build/coverage/report.txt``. The target is 90% of
lines and 90% of branches over ``rtl/``, and every cover point of the test
plan hit at the builds the plan names.

Builds, case generation and runs go side by side in ``COVERAGE_JOBS`` slots,
the core count unless ``JOBS`` or the variable itself says otherwise. A build
takes ``COVERAGE_THREADS`` slots (2) and no more than ``COVERAGE_BUILDS``
builds (3) run at once, to bound memory. The analysis build, whose C++ is the
largest, starts first with twice the threads, and the two top-level builds
follow. Each run starts as soon as its build and its case are ready, and the
report gives the time of every step.

What is measured
----------------

Only files under ``rtl/`` are counted. The checkers in ``rtl/checkers/`` and
everything in ``dv/`` are left out. A point is identified by its file, line,
column and arm, and it counts as covered when any instance of the module ran
it, so a parameterized module such as ``fme_fifo`` is counted once.

========  ==================================================================
measure   definition
========  ==================================================================
line      a source line inside a procedural block, covered when a statement
          block or branch arm that spans it ran at least once
branch    one arm of an ``if`` or ``case`` item, or one side of a
          conditional operator, covered when it was taken at least once
========  ==================================================================

Verilator places no line point on a continuous assignment, so such a line
counts only through the conditional operators it contains.

Figures are given for each folder of ``rtl/`` and in total, followed by the
lines and branch arms that were never reached. A file of ``rtl/`` without points
is listed by name in the report, because it is not measured at all. That is
the case for a file that no testbench builds, and for the tops and
``fme_mode_decision``, which hold only instances and continuous assignments.

Testbenches
-----------

Each testbench is built from its own file list and top, as its makefile gives
them. Lists that name a checker file twice are flattened with every file kept
once, because Verilator stops on a second copy of a bind. The top-level
testbench is built with Verilator's ``IMPURE`` check turned off, because the
tasks of its memory model read testbench variables. So is the window
testbench, whose setup tasks are kept out of line because their inlined calls
made one C++ function of 40 MB.

===========  ==========================  ==========================================
testbench    top                         runs
===========  ==========================  ==========================================
regs         ``tb_regs``                 seed 5, with the epoch wrap
analysis     ``fme_analysis_tb``         seeds 1 and 2
datapath     ``tb_fme_axi_manager``,     seeds 1 and 2 each
             ``tb_fme_source_fetch``,
             ``tb_fme_record_writer``
decision     ``fme_decision_tb``         seeds 1 and 2, 12 pictures each
motion       ``tb_fme_motion``           4 engines
window       ``tb_fme_window``           mixed_small, mixed_errors and
                                         mixed_dependency
top level    ``tb_fme``, large and       every case of ``make test`` and every
             small build                 same-cycle case, with the options that
                                         ``dv/Makefile`` gives them, and
                                         quick_testsrc with ``+irq
                                         +notify_ready=30`` and with
                                         ``+notify_stall=1000``
===========  ==========================  ==========================================

The regs run includes the epoch wrap test, whose 65,536 commits take about
4 million cycles, so the regs build and its run are placed ahead of the
top-level runs in the schedule. It also includes the row save test, whose
writes to rows the table copy has not reached meet their context's dispatch
check, the test of DEPENDENCY through the picture two before, and the partial
strobe tests.

A run counts only when it exits with status 0 and prints its testbench's own
pass line. A run named in ``COVERAGE_KNOWN_FAILING`` (as
``top_large/abort_queued__latency_200``, say) is reported as a known issue
without failing the target, and the list is empty. The motion and window
testbenches are skipped when their folders are absent, and the report lists
every step that ran.

The host script of the top-level testbench runs its parallel sections as
threads of one module. Verilator inlines tasks and keeps the string variables
of an inlined task in the module, so two threads waiting in the same task
share them, where the simulator of ``make test`` gives every call its own.
This made abort_queued, multi_context and doorbell_in_abort fail in this build
alone: a thread that waited for a completion marked the picture of another
context as complete, and the counters check and the end-of-run check then
found pictures without a completion entry. Every task that holds a string
across a wait is therefore marked ``/* verilator no_inline_task */``, and a
new task of that kind needs the same mark.

Cover points
------------

The cover points are ``cover property`` statements, and Verilator writes one
counter for each into the coverage file under the statement's label. The
report takes the points from the cover point table of the test plan and reads
their counters from the merged runs of each build, since the counters that
Verilator's runtime returns to the testbench stay at zero. A point that the
coverage file does not hold counts as not hit. Each point is printed with its
hits at each build it must be seen at, and a point that misses fails the
target unless the known gaps of the test plan list it with its reason.

The job context checker holds two cover points outside that table, a row save
in the cycle after a pick (``job_context_save_after_pick_c``) and a row save
while the context's descriptor waits for dispatch
(``job_context_save_holds_dispatch_c``). The report does not read them.

Results
-------

``make coverage`` measured the figures below on the unit testbenches and the
top-level runs at both builds, in the ``.ci/run`` of this release. The total
meets the target. The common folder does not, because the macro choice
function of the RAM wrappers (``fme_ram_1r1w``, ``fme_ram_sp``) runs only at
elaboration, so its lines and branch arms are never counted as run. All 46
cover points of the test plan were hit at every build they name.

==========  =========  ========
unit        lines %    branch %
==========  =========  ========
analysis    98.9       100.0
axi         100.0      100.0
common      69.6       90.0
decision    99.3       99.5
job         100.0      100.0
macros      100.0      100.0
motion      98.8       97.6
source      100.0      99.1
window      98.3       99.4
writer      100.0      100.0
total       98.3       98.9
==========  =========  ========

Lines or branches under 90% fail ``make coverage``, and so do a build, run or
merge that fails, a run without its pass line and a cover point missed outside
the known gaps.

Exclusions
----------

No line or branch is excluded. Unreachable ``default`` arms and defensive
branches are counted as they stand, so they lower the figures. The body of
``bound_low`` in ``fme_motion_coarse`` (its lines 442 to 447) counts as never
run, although every coarse column calls it from the bounds stage and
``bound_high`` beside it counts as run. The cause was not found.
