Formal proofs
=============

The proofs in ``formal/`` are SymbiYosys jobs. Each job instantiates one unit
in a property module (``formal/*_props.sv``) that drives the unit's inputs
freely, constrains them only where the unit's neighbours are bound by the
interface specification, and checks the unit's outputs with immediate
assertions. ``make formal`` runs every task of every job, three at a time
(``FORMAL_PARALLEL``), with a limit of 600 s each, and passes only on PASS. Tasks listed in ``FORMAL_KNOWN`` run with a limit of
60 s, are reported as not proved and do not fail the target.

Every proof is unbounded except one bounded check, which stands in for the
record writer's open acknowledgement proof (see the limits below). Two methods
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
``fme_window_full_ring``   runs,           fill writes of the full-resolution
                           rows,           ring drain within a bound, and the
                           search          motion search is never held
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
                           beats,          notify beats in order
                           acks,
                           acks_bounded,
                           notify
=========================  ==============  ========================================

Results
-------

The times were measured with ``make formal``, each task on one core.

======================================  ==================  ========  ==========
task                                    method              time (s)  result
======================================  ==================  ========  ==========
``fme_axi_manager_reads``               pdr                 3         PASS
``fme_axi_manager_routing``             pdr                 3         PASS
``fme_axi_manager_writes``              pdr                 71        PASS
``fme_fifo_depth3``                     pdr                 2         PASS
``fme_fifo_depth4``                     pdr                 2         PASS
``fme_skid``                            pdr                 0         PASS
``fme_window_full_ring_runs``           pdr                 41        PASS
``fme_window_full_ring_rows``           pdr                 6         PASS
``fme_window_full_ring_search``         pdr                 16        PASS
``fme_job_context_epochs``              scorr, then pdr     58        PASS
``fme_job_context_binding``             k-induction, k = 3  2         PASS
``fme_job``                             k-induction, k = 8  6         PASS
``fme_record_writer_bursts``            k-induction, k = 3  4         PASS
``fme_record_writer_beats``             k-induction, k = 3  3         PASS
``fme_record_writer_notify``            k-induction, k = 4  21        PASS
``fme_record_writer_acks``              k-induction, k = 4  60        not proved
``fme_record_writer_acks_bounded``      bounded, 40 cycles  62        PASS
======================================  ==================  ========  ==========

``make formal`` ends with 16 passed, 0 failed and one known issue, the acks
task, which is stopped at its limit of 60 s. The run shared the machine with
other jobs, so the times are a guide only. The three job unit rows come from a
later run of their two files alone, with SUBMIT_EPOCH and a register port that
never waits.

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
task assumes of the acknowledgements is the subject of the acks task, which
is not proved (see the limits below).

The ``acks_bounded`` task checks the assertions of the acks task without its
lemmas by bounded model checking (``abc bmc3``) to a depth of 40 cycles. The
first CTU of a stream can be acknowledged at cycle 38 at the earliest, so the
check covers the acknowledgement of that CTU under every response order and
error, and no later one. A failed CTU failing the later CTUs of its picture
needs a second acknowledgement of the slot. A CTU has at least 34 beats, so
that acknowledgement comes at about cycle 72, and the rule is outside every
result of this job (see the limits below).
Sizes: two of the four slots carry CTUs, CTU indices are below 4, records
have at most 20 leaves, and data, POC and region bases are compared in the
low bits that the generator varies.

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

The full-resolution ring's write buffer drains its head word into its bank in
any cycle that bank is not read. When the head word has lost its bank for 23
cycles running (``FULL_DRAIN_WAIT``), the ring raises its hold for one cycle,
and the window takes no read request in that cycle. The proof drives the
ring's push and read ports freely, with no read in the cycle after a hold, and
asserts that while beats are held no more than ``WAIT_LIMIT`` cycles in a row
pass without a drain.

======  ================================================  ==========
task    reads                                             wait limit
======  ================================================  ==========
runs    any banks in any cycle                            26
rows    at most six neighbouring banks a read, each read  5
        of a run one row below the last
search  as runs, at most 22 read cycles in a row, and     24
        the hold is asserted never to rise
======  ================================================  ==========

The proofs are about drains, not about the words drained, so the RAM wrappers
of the write buffer and of the eight banks are replaced in these jobs by
models that store nothing (``formal/fme_ram_1r1w_free.sv`` and
``formal/fme_ram_sp_free.sv``). Each keeps the wrapper's ports and read
timing: a read loads a free word, which appears in the next cycle and is held
until the next read. Any word the real wrapper can return is one the model can
return, so the proofs cover the wrappers over every macro choice. The bank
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
``fme_window_full_ring_twin``   ``fme_window_full_ring``    window, top level
``fme_window_dec_ring_twin``    ``fme_window_dec_ring``     window, top level
==============================  ==========================  ====================

The window twin checks the wait limit of the runs task on every wait, that no
read follows a hold, and that a hold comes only after a run of at least 23
reads. The decimated ring twin checks that a ready tile is done within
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
- The acks task of the record writer is not proved and is listed in
  ``FORMAL_KNOWN``. Its k-induction of depth 4 first failed in the induction
  step on the lemma that the burst ahead of the tracked CTU's first burst
  ends a CTU. Lemmas were added that place the open CTU's bursts at the tail
  of the burst queue, count the retired bursts of the CTU at its head and
  give every CTU in the queue from three to four bursts. With them the
  induction step is undecided. Runs of 5 to 40 minutes with yices, boolector,
  bitwuzla and z3 at depths 2 and 4 were stopped unfinished, among them runs with
  one slot in place of two and with records of at most 15 leaves. ``abc pdr``
  without the lemmas, alone or after ``scorr``, did not converge in runs of 3
  to 11 minutes, at these sizes, with CTU indices below 2 and records of at
  most two leaves, or with at most two CTUs unacknowledged. The best result is
  the bounded check of ``acks_bounded``, which covers the first CTU of a
  stream only. The record writer twin checks the same properties for every
  CTU in simulation.
- The rule that a failed CTU fails every later CTU of its picture, up to CTU
  0 of the slot's next picture, is an assertion of the acks task and so
  shares its open status. A bounded check to 80 cycles with one slot, CTU
  indices below 2 and records of one leaf, deep enough for two
  acknowledgements of the slot, was stopped unfinished. ``abc bmc3`` had
  reached 42 cycles after 3 minutes, and ``smtbmc yices``, on a copy of the
  writer with the rule taken out, 31 cycles after 2.5 minutes. The rule is
  checked in simulation by the record writer twin and by the record writer
  testbench, whose directed pictures fail in the motion field, decimated tile
  and record of a middle CTU.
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
- ``make formal`` runs no cover checks. The antecedents of the main
  assertions (a tracked burst and beat leaving, a pushed entry, abort done, a
  dispatch with the followed epoch, a refused descriptor retiring, a wait of
  26 cycles, a hold of the ring's reader) were each shown reachable by a run
  that asserted their negation and failed, a bounded run for most and a pdr
  run for the ring's wait and hold.
