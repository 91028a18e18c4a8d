Formal proofs
=============

The proofs in ``formal/`` are SymbiYosys jobs. Each job instantiates one unit
in a property module (``formal/*_props.sv``) that drives the unit's inputs
freely, constrains them only where the unit's neighbours are bound by the
interface specification, and checks the unit's outputs with immediate
assertions. ``make formal`` runs every task of every job, three at a time
(``FORMAL_PARALLEL``), with a limit of 600 s each, and passes only on PASS.
The tasks named in ``FORMAL_FIRST`` start first, because they take the
longest. A task listed in ``FORMAL_KNOWN`` would run with a limit of 60 s and
be reported as not proved without failing the target. The list is empty.

Every proof is unbounded except the record writer's ``acks_bounded`` check,
which repeats the acknowledgement assertions at the writer's own queue sizes
up to the first acknowledgement, and its ``acks_reach`` cover. Two methods
are used for the unbounded proofs. ABC's property-directed reachability
(``abc pdr``, after ``scorr`` where the engine line says so) finds its own
invariant. k-induction (``smtbmc yices`` with a depth) needs the
property set to be inductive, so those jobs add lemmas: assertions that relate
the property module's counters to the unit's registers, reached by
hierarchical names. The lemmas are proved with the rest, but they name
registers inside the unit, so a change to those registers needs the lemmas
changed with it. Reset is applied in the first cycle only, so the proofs start
from reset and never from a reset in mid-run.

Ordering and loss are proved with tracked items. A free input picks one item
(a burst, a beat, a CTU or a descriptor) as it enters the unit, the property
module counts the items still ahead of it, and the assertions require that
the item leaves exactly when that count reaches zero and carries its own
fields. Because the pick is free, the assertions hold for every item.

Each proved property also runs in simulation as concurrent SVA in a twin
checker, bound to the unit by the twin's own file in ``rtl/checkers/``. The
twins keep full reference queues instead of one tracked item.

Jobs
----

=========================  ==============  ========================================
job                        tasks           properties
=========================  ==============  ========================================
``fme_fifo``               depth3,         occupancy, flags, order of every word
                           depth4
``fme_skid``               (one)           occupancy, registered ready, order
``fme_axi_manager``        reads,          read limit, R routing by ID, W bursts
                           routing,        in AW order with their lengths
                           writes
``fme_window_full_write``  runs,           fill writes of the full-resolution
                           rows,           ring drain within a bound, reach
                           search          the banks two cycles later on banks
                                           no read takes, and the motion
                                           search is never held
``fme_job_context``        epochs,         epoch check, refused descriptors,
                           binding         abort, every request answered in
                                           the next cycle, no dispatch
                                           readiness during a row save,
                                           COMMIT rejected during the copy,
                                           configuration bound with the
                                           epoch, staged epoch never the
                                           active one, EPOCH, SUBMIT_EPOCH
                                           and CTX_STATUS fields
``fme_job``                (one)           completion queue and credits, slot
                                           table
``fme_record_writer``      bursts,         bursts, beats, acknowledgements and
                           beats,          notify beats in order, and a cover
                           acks,           of a failed picture followed by the
                           acks_bounded,   slot's next picture
                           acks_reach,
                           notify
=========================  ==============  ========================================

Results
-------

Each task runs on one core. The times below were measured with ``make
formal`` on a machine that other jobs loaded to about 11 runnable processes
on 8 cores, where the target took 69 s. With every task pinned to one
core (``taskset -c 6 make formal``), so that the times add up, it took 215 s.
Under load the pdr tasks slow down far more than the others, so the times are
a guide only. The window's three tasks were measured alone, with
``make formal FORMAL_JOBS=formal/fme_window_full_ring.sby``, after the write
stage was added to the ring.

==================================  ==================  ========================  ========  ======
task                                method              size                      time (s)  result
==================================  ==================  ========================  ========  ======
``fme_axi_manager_reads``           pdr                 as built                  3         PASS
``fme_axi_manager_routing``         pdr                 as built                  2         PASS
``fme_axi_manager_writes``          pdr                 burst numbers modulo 4    8         PASS
``fme_fifo_depth3``                 pdr                 3 entries, 4-bit words    1         PASS
``fme_fifo_depth4``                 pdr                 4 entries, 4-bit words    2         PASS
``fme_skid``                        pdr                 4-bit words               1         PASS
``fme_window_full_ring_runs``       pdr                 rows of 1920, words free  30        PASS
``fme_window_full_ring_rows``       pdr                 rows of 1920, words free  7         PASS
``fme_window_full_ring_search``     pdr                 rows of 1920, words free  18        PASS
``fme_job_context_epochs``          scorr, then pdr     one context, 128x128      19        PASS
``fme_job_context_binding``         k-induction, k = 3  one context, 128x128      2         PASS
``fme_job``                         k-induction, k = 8  one context, 2x2 CTUs     4         PASS
``fme_record_writer_bursts``        k-induction, k = 3  two slots, 20 leaves      2         PASS
``fme_record_writer_beats``         k-induction, k = 3  two slots, 20 leaves      1         PASS
``fme_record_writer_notify``        k-induction, k = 4  two slots, 20 leaves      16        PASS
``fme_record_writer_acks``          k-induction, k = 4  as notify, queues of 4    19        PASS
                                                        and 2, 4-bit counts
``fme_record_writer_acks_bounded``  bounded, 40 cycles  as notify                 33        PASS
``fme_record_writer_acks_reach``    cover, 110 cycles   one slot, one leaf        4         PASS
==================================  ==================  ========================  ========  ======

``make formal`` ends with 18 passed and 0 failed.

The writes task numbers bursts modulo 4. In single runs on the loaded
machine it took 7 s, against 14 s with numbers modulo 8 and from 73 to 280 s
with numbers modulo 16. The numbers still wrap within the proof, and the
manager's AW and W skids hold at most two bursts, so no two bursts inside the
manager share a number. The epochs task maps the context's edit table to
gates and reduces them with ``abc`` in its own script, because the model
flow's mapping of the table's read muxes took two thirds of the task's time.
Neither change removes a property.

Record writer
-------------

A generator in the property module produces the beat stream of the interface
specification: per CTU 16 motion-field beats, 16 decimated-tile beats, the
header and one beat a leaf, with ``last`` on the final record beat. Slot, CTU
index and leaf count are free. The slot table is a free constant chosen in
the reset cycle, with 512-byte aligned regions. A write response may arrive
for any slot that has a burst whose last beat was taken at the input and
that is not yet answered. This allows responses before the burst's address or
data have left, which no memory does, so the proofs cover more than the real
traffic.

======  ==============================================================
task    assertions
======  ==============================================================
bursts  every burst gives exactly one AW, in input order, with the slot
        as ID, its own length, and the address of its region, CTU and
        position
beats   every beat gives exactly one W beat, in input order, with its
        data and ``last`` on the final beat of its burst
acks    every CTU is acknowledged once, in input order, with its slot,
        after the responses of all its bursts, with an error when one
        of them failed or when the slot's last acknowledgement carried
        an error and the CTU is not CTU 0 of a picture
notify  notify beats leave in CTU order, only for CTUs acknowledged
        without an error, with the slot's context and POC and the CTU's
        index
======  ==============================================================

Two abstractions keep these proofs small, and both only add behaviour. The
input skid is replaced by a pass-through (``formal/fme_skid_pass.sv``), so
the unit behind it sees any stream the proved skid can deliver. The ready of
the queues that carry none of a task's items is cut to a free value (the
burst and notify queues for bursts and beats, the AW and W queues for acks
and notify). The notify task also cuts the retirement of the burst queue, so
CTUs are acknowledged in any cycle the queue's head allows. What the notify
task assumes of the acknowledgements is the subject of the acks task.
Sizes: two of the four slots carry CTUs, CTU indices are below 4, records
have at most 20 leaves, and data, POC and region bases are compared in the
low bits that the generator varies.

The acks task closes only with smaller queues. The writer's ``BURST_DEPTH``
and ``CTU_DEPTH`` parameters, 16 and 8 in every build, are set to 4 and 2 for
this task, and the property module's open counts are cut from 7 to 4 bits.
The per-slot sequence numbers and done bits shrink with the burst queue. A
CTU has three or four bursts, so the 4-entry queue holds one CTU and the
first burst of the next, and a CTU of four bursts fills it and stalls the
input. The 2-entry notify queue lets two CTUs be in flight. The proof is
unbounded and the tracked CTU is free, so the assertions hold for every CTU
of every picture at these sizes. This includes the rule that a failed CTU
fails every later CTU of its picture and that CTU 0 of the slot's next
picture is acknowledged on its own writes alone. With the writer's own queues
the induction step stayed undecided in runs of up to 40 minutes, and with a
burst queue of 8 entries and a notify queue of 4 it was still undecided after
10 minutes.

The ``acks_bounded`` task checks the assertions of the acks task at the
writer's own queue sizes, without the lemmas, by bounded model checking
(``abc bmc3``) to a depth of 40 cycles. The first CTU of a stream can be
acknowledged at cycle 38 at the earliest, so the check covers the
acknowledgement of that CTU under every response order and error, and no
later one.

The ``acks_reach`` task is a cover at the sizes of the acks task that shows
the failed-picture rule is reached. The stream is pinned so that ``btormc``
finds the cover in seconds: one slot, a beat in every cycle, records of one
leaf, AW, W and notify always ready, and a response in every cycle that has
a burst of the slot taken and not yet answered. Each of these only narrows
the environment of the acks task, so the trace is one of its traces. The
cover asks for a CTU acknowledged with an error only because of its slot's
mark, and then a CTU of the slot acknowledged without an error. The trace
found has 107 cycles, with reset in cycle 0:

=====  ============================================================
cycle  event
=====  ============================================================
1      first beat of CTU 0 of the first picture
17     error response to its motion-field burst
35     first beat of CTU 2 of the same picture
37     CTU 0 acknowledged with an error
69     first beat of CTU 0 of the next picture
71     CTU 2 acknowledged with an error, its own writes having passed
105    CTU 0 of the next picture acknowledged without an error
=====  ============================================================

Three planted bugs, each applied to a copy of the writer and run by hand,
fail the acks task in its induction step: the slot's mark left out of the
error, the mark not cleared by CTU 0, and a CTU's burst errors not merged.
In the pinned stream of ``acks_reach``, checked with the acks assertions to
110 cycles, they give counterexamples of 73, 73 and 39 cycles, and the writer
as built passes.

Job unit
--------

``fme_job_context`` is proved on its own ports, with the fetch unit and the
dispatch as its environment: a grant only when the context needs a
descriptor, two beats per grant, a check only while the context is ready, and
a fire only on a check whose epoch matched. A shadow of the specification
follows the register writes (with their byte strobes), the commits it
accepts, the staged and active epochs and the binding at dispatch. The shadow
accepts a commit when its fields are valid and the context's copy is not
running, and it takes the copy's state from the context's flop that CTX_STATUS
bit 11 reads. The epochs task asserts that every register request is answered
in the next cycle, that a table write to a row the copy has not marked (the
context's own mask) takes the context's dispatch readiness away in its cycle,
that the context rejects exactly the commits the shadow does not accept,
that the descriptor's epoch is checked exactly as the
specification gives, that a descriptor refused for its epoch is never offered
again and retires with EPOCH_ERROR (ABORTED while an abort is pending), that
every descriptor leaves once, that none runs while an abort is pending, that
every descriptor read during an abort retires as ABORTED, and that abort done
comes only with no descriptor held, no read open and no picture in flight.
The binding task follows one epoch, chosen freely, and asserts that a picture
with that epoch runs under the configuration last committed with it, that
the staged epoch never equals the active one, and that EPOCH, SUBMIT_EPOCH and
bits 11, 16 and 17 of CTX_STATUS read as the specification lays them out. Both tasks hold
for any number of commits, so the 16-bit epoch count wraps within them, and
both leave every configuration field and byte strobe free. The copy's length
is not modelled, so no task bounds it.

The shadow compares the epoch that the context offers at dispatch, which the
epochs task asserts to be the epoch of the descriptor's first beat. Its commit
leaves out the skip test in the cycle of a binding, because the next epoch
then follows the staged one being bound, and the binding task asserts that
this form agrees with the specification's. In this form the shadow's epoch
registers correspond one to one to the context's, which signal correspondence
merges before pdr starts.

``fme_job`` is proved with one context, pictures of at most 2x2 CTUs
(maximum size 128x128) and the pipeline's inputs free. The memory returns two
beats for each accepted read. Reservations are counted from the request
edges, and entries from the queue count and the pops alone. The assertions
are that the entries in the queue and the reservations not yet posted never
exceed the 32 entries of the queue, that no entry is posted without a
reservation, that abort done comes only when every reservation is posted, and
that a running slot keeps its epoch and configuration. The lemmas place every
reservation in the unit: a read in flight, a descriptor waiting for dispatch,
a picture between selection and its slot, or a slot whose entry is not yet
pushed. Entry order by POC is checked by the job twin in simulation and is
not proved.

Window cache
------------

The full-resolution ring's write buffer drains its head word in any cycle its
bank is not taken by the read of the same cycle, and both reach the macros two
register stages later. When the head word has lost its bank for 23
cycles running (``FULL_DRAIN_WAIT``), the ring raises its hold for one cycle,
and the window takes no read request in that cycle. The proof drives the
ring's push and read ports freely, with no read in the cycle after a hold, and
asserts that while beats are held no more than ``WAIT_LIMIT`` cycles in a row
pass without a drain. It also asserts that every drain leaves the write stage
exactly two cycles later as a write to a bank that no read takes in that
cycle, and that every read keeps its bank.

======  ================================================  ==========
task    reads                                             wait limit
======  ================================================  ==========
runs    any banks in any cycle                            26
rows    at most six neighbouring banks a read, each read  5
        of a run one row below the last
search  as runs, at most 22 read cycles in a row, and     24
        the hold is asserted never to rise
======  ================================================  ==========

The proofs are about drains, not about the words drained, so the RAM wrapper
of the write buffer is replaced in these jobs by a model that stores nothing
(``formal/fme_ram_1r1w_free.sv``). It keeps the wrapper's ports and read
timing: a read loads a free word, which appears in the next cycle and is held
until the next read. Any word the real wrapper can return is one the model can
return, so the proofs cover the wrapper over every macro choice. The banks
sit in the ring units and are outside the proved module. The bank
field of the head word, which steers the drain, is then free when the head
loads, as it already was at the push.

The runs task covers any reader, among them one with no idle cycle that reads
one row at one column for ever. The refinement loads a patch as one run of 22
rows at one column with an idle cycle before the next run, so the search task
covers every pattern of the motion search, including a run clamped to the
picture's top or bottom row, and proves that the motion search never meets
the hold. The rows task covers a run inside the picture, where the banks turn
by two each row. All three limits are tight (one cycle less fails). The
assumption on the cycle after a hold is what the window's read pipeline
provides, and the window twin checks it in simulation.

Twins
-----

==============================  ==========================  ====================
checker                         bound to                    testbenches
==============================  ==========================  ====================
``fme_fifo_twin``               ``fme_fifo``                top level, regs
``fme_skid_twin``               ``fme_skid``                top level, regs
``fme_axi_manager_twin``        ``fme_axi_manager``         top level, regs
``fme_record_writer_twin``      ``fme_record_writer``       datapath, top level
``fme_job_context_twin``        ``fme_job_context``         regs, top level
``fme_job_twin``                ``fme_job``                 regs, top level
``fme_window_full_write_twin``  ``fme_window_full_write``   window, top level
``fme_window_dec_write_twin``   ``fme_window_dec_write``    window, top level
==============================  ==========================  ====================

The window twin checks the wait limit of the runs task on every wait, that no
read follows a hold, and that a hold comes only after a run of at least 23
reads. The decimated write twin checks that a ready tile is done within
16 x 273 cycles, that no read follows a hold, and that a hold comes only after
a run of at least 271 reads. The job twin follows each context's descriptors by POC and posts by
context, so it checks order and abort done for every context. The context twin
also checks every SUBMIT_EPOCH read against its own epochs.

Limits
------

- The ring tasks prove the drains of the write buffer with every stored word
  abstracted. The words themselves are checked in simulation only, where the
  window testbench compares every full-resolution row read from the ring with
  its picture.
- The acks task of the record writer is proved with a burst queue of 4
  entries and a notify queue of 2, not with the writer's own 16 and 8. At the
  writer's own sizes only the first acknowledgement of a stream is checked
  formally (``acks_bounded``), and the record writer twin checks every CTU in
  simulation, with the record writer testbench failing the motion field,
  decimated tile and record of a middle CTU. The induction step was undecided
  at the writer's own sizes in runs of up to 40 minutes, and at 8 and 4
  entries after 10 minutes.
- The record writer proofs use two slots, CTU indices below 4 and records of
  at most 20 leaves, and compare data, POC and addresses in the bits the
  generator varies.
- The decimated ring's hold has no proof. Its wait limit and hold are checked
  by its twin in simulation only, with a busy reader in the window testbench
  (dec_busy runs).
- ``fme_job`` is proved with one context only, and the order of completion
  entries is checked in simulation only.
- Dispatch's rules for the co-located field and for DEPENDENCY through the
  predecessor or the picture before it have no proof. They are checked by the
  regs testbench (dispatch, errors, dependency chain and dependency two
  pictures back) and, against the reference model, by the top-level cases.
- The AXI manager's writes task numbers bursts modulo 4, which relies on its
  AW and W skids holding at most two bursts. A deeper write path needs a
  wider number.
- ``make formal`` runs one cover, ``acks_reach``. The antecedents of the
  other main assertions (a tracked burst and beat leaving, a pushed entry,
  abort done, a dispatch with the followed epoch, a refused descriptor
  retiring, a wait of 26 cycles, a hold of the ring's reader) were each shown
  reachable by a run that asserted their negation and failed, a bounded run
  for most and a pdr run for the ring's wait and hold.
