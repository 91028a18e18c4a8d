Microarchitecture
=================

Frostburg-ME is one pipeline on one clock. Pictures are dispatched whole by
the job unit into one of four picture slots, and every unit walks the CTUs of
the pictures in its queue in raster order, strictly in dispatch order. Types
and widths are in ``fme_pkg``.

Units
-----

===================  =====================  =========================================
module               unit                   work per CTU
===================  =====================  =========================================
fme_regfile          register file          AXI4-Lite decode, global registers
fme_job              job and context unit   rings, banks, epochs, dispatch, completion
fme_axi_manager      AXI4 manager           read client arbitration, write path
fme_source_fetch     source fetch           64x64 source CTU, 3-entry buffer,
                                            clamping, decimator
fme_window           window cache           full-resolution and decimated rings of
                                            both references, co-located field
fme_spatial          spatial analyzer       sums, sums of squares, classes
fme_direction        direction analyzer     Sobel, histograms, intra shortlist
fme_analysis         analysis join          spatial and direction into one result
fme_motion           motion search          coarse search, refinement, partitions
fme_mode_decision    mode decision          temporal classifier and decision unit,
                                            their result bus inside
fme_temporal         temporal classifier    temporal classes and flags
fme_decision         decision unit          quadtree, shortlists, write beats
fme_record_writer    record writer          bursts, notify, CTU acknowledgements
===================  =====================  =========================================

Handshakes
----------

Every stream below is valid/ready: a beat moves in a cycle where both are
high, ``valid`` never waits for ``ready``, and payload is stable while
``valid`` is high and ``ready`` low. Pulses are one cycle wide.

Slot table
^^^^^^^^^^

``fme_job`` drives ``job_slot_cfg`` (``slot_t [SLOT_COUNT]``), written at
dispatch and stable until the slot is released, and ``job_slot_state``
(``slot_state_t [SLOT_COUNT]``). ``ctu_limit`` starts at the picture's CTU
count and drops to the first CTU the source fetch has not started when the
picture is aborted or marked by an error. ``ctus_acked`` counts CTUs whose
three writes are acknowledged. ``ended`` is set when the completion entry is
posted and the slot is released one cycle later. ``failed`` is set at the
first error or abort.

Job to source fetch and window
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``job_sf_pic`` and ``job_win_pic`` carry slot numbers in dispatch order, one
beat per picture. The source fetch reports ``sf_job_ctu_start`` (slot and
index) for every CTU it starts and ``sf_job_pic_started`` (slot) when it has
started the picture's last CTU or stopped at the limit. Any unit that sees an
error response reports it with ``*_job_err`` and the slot. The source fetch
and the window also drive ``sf_job_slot_reading`` and
``win_job_slot_reading``, one bit per slot, while a read of that slot may
still return, and the job unit posts no completion for the slot meanwhile.

Source fetch outputs
^^^^^^^^^^^^^^^^^^^^

``sf_ana_row`` (``src_row_t``) carries the 64 clamped rows of each CTU in
order to the analysis. ``sf_me_token`` (``me_token_t``) hands each CTU to the
motion search with its source buffer entry and decimated tile. The motion
search reads rows of an entry through ``me_sf_rd_en``, ``me_sf_rd_entry``,
``me_sf_rd_row`` and gets all 64 samples ``SRC_READ_LATENCY`` cycles later on
``sf_me_rd_samples``, with no stall. ``me_sf_release`` returns the oldest
entry to the source fetch.

Window reads
^^^^^^^^^^^^

The window follows the motion search's CTU sequence, which equals its own
dispatch sequence. For the CTU at the head of that sequence it drives
``win_me_coarse_ready[ref]`` once the decimated window for that CTU is
resident, ``win_me_fine_ready[ref]`` once the full-resolution window the
refinement can touch is resident, ``win_me_colmv_ready`` and
``win_me_colmv`` (``mv_t [REF_COUNT][BLOCK_COUNT]``, raster order, already
saturated) once the co-located field is read or known unused. References
that are not searched are reported ready. ``me_win_ctu_done`` moves the head
to the next CTU.

``me_win_full_req`` (``win_full_req_t``, valid/ready) returns
``win_full_row_t`` (70 samples from column ``x``, row ``y``, clamped to the
picture) exactly ``WIN_FULL_LATENCY`` (9) cycles after the cycle it is taken.
``win_me_full_req_ready`` is a register. It drops for one cycle at a time,
and only after a fill word has lost its bank to reads for 23 cycles running
(see Holds in the Window cache section), so a reader whose runs of requests are 22
cycles or shorter never sees it low. ``me_win_dec_req`` (``win_dec_req_t``,
valid/ready) returns ``win_dec_column_t`` (23 decimated samples of column
``x`` from row ``y`` down, clamped) exactly ``WIN_DEC_LATENCY`` (8) cycles after
the cycle it is taken. ``win_me_dec_req_ready`` is also a register, low for
one cycle at a time and only after a decimated tile has written nothing for
271 cycles running, so the coarse search, whose longest run of requests is
270 cycles, never sees it low. One request of each kind may be made every
cycle.

Motion search to temporal classifier to decision
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The motion search hands every CTU to the temporal classifier in two parts,
including CTUs of pictures that search no reference. ``me_tc_open``
(``motion_open_t``, valid/ready) opens the CTU with its tag, searched
references, anchors, neighbour snapshot and reference-0 co-located vectors.
``tc_me_open_ready`` is high only while no CTU is open, an entry is free and
every held entry is classified. The CTU's store words then follow on
``me_tc_write`` (``result_write_t``, valid only), one a cycle or with gaps,
and the classifier takes every one. A write names the word, the reference
halves it fills and their data, and flags the last word of the CTU
(``last``) and the last word that the classification needs (``view``). The
halves of a reference that is not searched are never written.

``tc_dec_result`` (``classified_t``) carries the tag, searched references and
anchors of the CTU with its temporal classes. The partition results and the
decimated tile stay in the classifier's result store, which the decision unit
reads through ``dec_tc_rd_en`` and ``dec_tc_rd_word`` (``result_addr_t``)
while it holds the CTU. The word (``result_word_t``) arrives on ``tc_dec_rd_data`` one cycle
after the request and is held until the next one. ``ana_dec_result``
(``analysis_t``) carries the analysis, with the intra lists already final.
The decision unit joins the two streams in order.

Decision to record writer
^^^^^^^^^^^^^^^^^^^^^^^^^

``dec_rw_beat`` (``wr_beat_t``) carries, per CTU, 16 motion-field beats, 16
decimated-tile beats and the record (header first, then one beat per leaf),
with ``last`` on the final record beat. The record writer turns them into
bursts of at most 16 beats, reports ``rw_job_ctu_done`` (slot, error) when a
CTU's last write response arrives and then sends the notify beat.

AXI manager clients
^^^^^^^^^^^^^^^^^^^

Read client ``c`` drives ``rd_req_valid[c]``, ``rd_req[c]`` (``rd_req_t``)
and sees ``rd_req_ready[c]``. Returned beats appear on ``rd_beat_valid[c]``
with ``rd_beat[c]`` (``rd_beat_t``) and cannot be refused. A client issues a
request only when it has room for every beat. ``rd_req_ready[c]`` is a
register and does not depend on ``rd_req_valid[c]``. The manager takes a
request into the client's own two-entry buffer and grants buffered requests
round-robin while fewer than 16 bursts are outstanding. The record writer
drives the write channels through the manager, which counts them.

Register file
-------------

``fme_regfile`` terminates the AXI4-Lite port, decodes the global registers
and forwards every context address to the job unit over a one-request
register bus (``reg_job_req_*``). It handles one read and one write at a
time. Each channel captures its address in a holding register with bits 1:0
cleared, and write data and strobes are captured in a holding register of
their own, in either order. ``arready``, ``awready`` and ``wready`` are
functions of these registers alone and stay low until that transfer's
response has been taken. Every request on the register bus comes from the
holding registers.

A global read returns ``rvalid`` two cycles after the AR handshake. A read of
a context address is issued on the bus the cycle after the AR handshake and
``rvalid`` follows one cycle after the job unit's response. A write is
forwarded once both its address and data are held, and ``bvalid`` rises the
cycle after the job unit accepts it (a global write is done at once). When a
read and a write are both ready for the bus, the read goes first and the
write waits until the read response is back, so the read sees the old value.

==========================  =====  ======================================
storage                     kind   contents
==========================  =====  ======================================
``enable_q``                flops  CTRL enable, 1 bit
``irq_event_q``             flops  IRQ_STATUS bits 3:1 (bit 0 is unused)
``irq_enable_q``            flops  IRQ_ENABLE, 4 bits
``counter_q``               flops  five 32-bit event counters
address and data holding    flops  2 x 16-bit addresses, 32-bit read data
==========================  =====  ======================================

IRQ_STATUS bit 0 is not stored. It is the completion queue's valid, so it
cannot be cleared by software. It is taken through a register
(``cpl_valid_q``), one cycle behind the queue. An event in the cycle of a W1C
write keeps its bit set because the event assignment follows the clear. A
write to CNT_CLEAR wins over a counter event in the same cycle. The CTU-done
and error pulses come from flops in the job unit, one cycle after the CTU
retires or the completion is posted, so a W1C of bit 1 in the posting cycle
clears the bit for one cycle before the pulse sets it. ``irq`` is a
combinational function of the register file's flops, and the top level gates
it, like every handshake output of both AXI ports and the notify port, with
the synchronized reset.

Job and context unit
--------------------

``fme_job`` owns the descriptor rings, the configuration banks, the picture
slots and the completion queue. It is built from one ``fme_job_context`` per
context and four shared blocks.

=====================  ==================================================
module                 role
=====================  ==================================================
``fme_job_context``    ring pointers, one held descriptor, three
                       configuration banks, per-QP table, abort and status
``fme_job_fetch``      round-robin descriptor reads, one request register
``fme_job_dispatch``   round-robin dispatch, three-stage slot fill
``fme_job_slots``      four picture slots, progress, errors, completion
                       requests
``fme_fifo``           32-entry completion queue
=====================  ==================================================

A register request is taken into a holding register (``job_reg_req_ready``
is low while it is full) and decoded by context region in the next cycle. An
address past the last context of the build is acknowledged at once and reads
as 0. The addressed context takes the request in that cycle and answers in the
next, so every request is answered two cycles after the register file hands it
over and the holding register is free again after one cycle. No state of the
table copy or of dispatch can hold a request (section Banks and the per-QP
table). The completion-error and CTU-done pulses to the register file leave
through flops, one cycle after the event, so no path runs through the unit
from an input to an output.

Each context reads its registers from its own flops. SUBMIT_EPOCH is formed
from the same epoch and valid flops as EPOCH and CTX_STATUS bits 16 and 17,
in one read, so no binding can fall between the epoch and its valid bit.

Descriptor fetch
^^^^^^^^^^^^^^^^

A context asks for a descriptor while it holds none, has no read pending,
and its ring head differs from the tail (the tail captured at an abort while
one is pending). ``fme_job_fetch`` grants one context a cycle, round-robin,
only while the completion queue has an unreserved entry, and reserves that
entry at the grant, so the queue can never overflow and its ``in_ready`` is
left unused. The request register issues a two-beat burst (64 bytes) on read
client 0. A FIFO of context numbers, one entry per context, routes the
returned beats, and a toggle marks the second beat. The context validates the
first beat (context field, QP, source and luma addresses) on arrival and the
second beat (decimated, co-located and output addresses) as it lands, and
ends with a held descriptor of status OK, DESC_ERROR or DESC_READ.

Dispatch
^^^^^^^^

Dispatch is a three-cycle pipeline.

=========  ============================================================
cycle      work
=========  ============================================================
select     eligibility and epoch check of every context, round-robin
           pick, lowest free slot, read of the picture's QP row, bank
           binding
s1         QP row returns, CTU columns and rows from the bound
           configuration
s2         slot contents, output region bases ``out + 2560 n`` and
           ``out + 3072 n`` as shifts and adds, reference and field use,
           dependency flags against the predecessor's slot
slot       ``fme_job_slots`` writes the slot, the slot number enters the
           source fetch and window queues
=========  ============================================================

A context is eligible when the scheduler is enabled, its held descriptor is OK,
no abort and no row save of the table copy is pending, a slot is free, and it
has no picture in flight or one whose last CTU has started. An eligible
context whose epoch matches neither bank has its descriptor marked for
retirement with EPOCH_ERROR. Slots held in s1 and s2 are not free, so a
picture can be selected every cycle.

Dispatch keeps per context the last two pictures it dispatched: their slots,
whether each has failed, and their decimated output addresses
(``last_dec_addr_q``, ``older_dec_addr_q``). Whether the last picture searched
a reference is taken at its pick from the context's descriptor, bound
configuration and geometry test, the same terms s2 uses for ``ref_use``. The
co-located field of a new picture is used when it is supplied, the picture is
not the first of its geometry, and the last picture searched a reference and
has not failed. CTX_STATUS bit 10 reads the last two conditions.

The dependency test compares the new picture's decimated-reference addresses
with both kept outputs, and its co-located address with the predecessor's
field region read from the slot table in s2.
While a context has a picture in select, s1 or s2, its completions are held,
so the predecessor named by the new slot is still in the table when the slot
is written. The
predecessor is named only while its completion is still to come. A
predecessor granted its completion in the cycle before the select is not
named, because its successor would wait for that grant forever. When the
previous picture has failed and the new picture searches its decimated output,
the slot is marked DEPENDENCY in the cycle after it is written, whether or not
the previous picture is still in flight. The same holds for the picture
dispatched before the previous one. It has always ended by the pick, because a
context has at most two pictures in flight, so its failure is final there.
Because that picture may still fail after its successor is picked, its failure
flag keeps following the slot's fail reports until the next pick shifts it out.

Banks and the per-QP table
^^^^^^^^^^^^^^^^^^^^^^^^^^

The edit bank (fields and the 52 table rows) is held in flops, and the
staged and active banks in two slots of one single-port RAM per context, 64
rows of 48 bits a slot at address ``64 slot + qp`` (bits 15:0
thr_homogeneous, 31:16 thr_flat, 47:32 lambda). One bit names the active slot,
and the staged bank is the other one. The RAM is 6,144 bits, so it is placed
as a macro, while byte strobes of a register write need a write mask that the
macros lack. Keeping the edit bank in flops gives the register port its byte
lanes and leaves the RAM port to dispatch reads and the copy, so a register
access never waits for a dispatch.

A commit is valid when the edit fields pass the checks of the interface
specification and the context's copy is not running. A valid commit copies
the edit fields into the new staged slot in the same cycle and starts the
copy of the 52 edit rows into it, one row a cycle. The
edit bank keeps its contents, so software edits on top of what it committed.
A binding in the commit cycle makes the old staged slot active, and the copy
then targets the old active slot. The commit takes the next 16-bit epoch, or
the value after it when the next epoch equals the active one and no binding
falls in the same cycle. A binding needs no such test, because the next epoch always
follows the staged epoch that it makes active. The copy skips the cycle of a dispatch read
of its context and the cycle after it, so the RAM output is held until
dispatch has taken the row.

Register reads and writes of the edit bank go ahead during the copy. The
fields are already in the staged slot. A
52-bit mask (``copied_q``) marks the rows the copy has written. A table write
to a row not yet marked first writes that row's committed value from the
edit flops into the RAM, in the cycle the new value enters the flops, and
marks it. The copy steps over marked rows without writing them. Such a save
uses the RAM port, so the context drops its dispatch readiness while the save
is pending and is neither checked nor picked in that cycle. The write never
waits, and only its own context's dispatch is delayed, by one cycle a save. A
save in the cycle after a pick is allowed, because the row read by the pick is
on the macro's output until the next clock edge, where s2 takes it. The copy
pauses for the save's cycle. A dispatch that reads the slot under copy takes
an unmarked row from the edit bank, which still holds the committed value, and
a marked row from the RAM. Two multiplexers over the edit rows serve the register port (reads
and saves) and the copy (copy writes and such dispatch reads).

A COMMIT during the copy is accepted at once and rejected, like a commit of
invalid fields. It changes no bank or epoch, sets the commit-rejected bit of
CTX_STATUS and raises the unit's commit-reject pulse to IRQ_STATUS. The copy
flop (``copy_busy_q``) reads as bit 11 of CTX_STATUS, so software commits
again once that bit is clear. The register port therefore never waits for a
copy or a save, and the accesses of other contexts behind such a COMMIT or
table write are not delayed.

Slots and completion
^^^^^^^^^^^^^^^^^^^^

``fme_job_slots`` counts started and acknowledged CTUs per slot. An error,
an abort of the slot's context or a failure of the predecessor it depends on
marks the slot failed and lowers ``ctu_limit`` to the CTUs started so far,
counting a start in the same cycle. A slot requests completion when the
source fetch has reported the picture started, every CTU up to the limit is
acknowledged, neither the source fetch nor the window has a read of the slot
outstanding (``unit_job_slot_reading``), its predecessor has completed, and
no dispatch of its context is in progress. Completions push in fixed priority,
lowest slot first and then retired descriptors of the lowest context. A
descriptor that does not run retires only while its context has nothing in
flight, so entries keep ring order. The cycle count of an entry starts when
the slot is written, two cycles after the select cycle.

======================  ====================  ================  ======================
storage                 kind                  size              contents
======================  ====================  ================  ======================
``u_table``             ``fme_ram_sp``        128 x 48          staged and active
                        per context                             tables, per context
``edit_table_q``        flops                 52 x 48           edit table, per
                                                                context
``copied_q``            flops                 52                rows already copied,
                                                                per context
``edit_cfg_q``,         flops                 3 x 57            configuration fields,
``slot_cfg_q``                                                  per context
``desc_q``              flops                 329               held descriptor, per
                                                                context
``last_dec_addr_q``,    flops                 2 x 40            decimated outputs of
``older_dec_addr_q``                                            the last two pictures,
                                                                per context
``cfg_q``               flops                 4 x 547           slot table
``u_cpl_queue``         ``fme_fifo`` (flops)  32 x 83           completion entries
``u_tag_fifo``          ``fme_fifo`` (flops)  8 x 3 (4 x 2      contexts of descriptor
                                              small)            reads in flight
``u_sf_queue``,         ``fme_fifo`` (flops)  4 x 2 each        slot numbers for the
``u_win_queue``                                                 source fetch and window
======================  ====================  ================  ======================

The slot contents are reset because their context and dependency fields
steer control. Descriptor and bank data flops are not reset.

AXI4 manager
------------

``fme_axi_manager`` merges the four read clients onto AR, routes R beats by
ID, and passes the record writer's AW and W streams through. Every address
and write data path is registered in an ``fme_skid`` (two entries, registered
ready), so the manager adds one cycle to AR, AW and W. R and B are captured
in a plain register and delivered to the client one cycle later.

Each read client's request enters a skid of its own (two entries), whose
registered ready is ``rd_req_ready[c]``, so a client can hand over a request
every cycle. A buffered request is granted round-robin, starting after the
last grant, when the AR skid has room and fewer than 16 bursts are
outstanding, so one request moves to AR a cycle at most. The outstanding
count rises at the grant and falls when a burst's last beat leaves the R
register. ARID is
the client number, and R beats are routed by RID with ``err`` taken from
``rresp[1]``. BID is returned to the record writer unchanged.

``rready`` and ``bready`` come from a flop set once the synchronized reset is
released, so they rise in the fourth cycle after ``rst_n`` rises, one cycle
after the block's other ready outputs, and stay high, because every client
reserved room for its beats before it asked. Nothing in
the manager stalls on a client. Address and data channels stall only on the
memory's AWREADY, WREADY and ARREADY. The write path keeps no count of open
writes, so the write-response latency never holds it. With a latency of 200
cycles, B ready 80% and AW and W ready 75%, the manager's testbench had up to
174 writes open and never held the write client while its bus channel was
free (``make -f dv/unit/datapath/Makefile test-tb_fme_axi_manager
DATAPATH_ARGS="+write_latency=200 +write_response_percent=80
+ready_percent=75"``, seeds 1 to 3). The manager does not check bursts. It
counts R beats and accepted W beats for CNT_RD_BEATS and CNT_WR_BEATS, both
from registers. The
checks on burst length, alignment and ordering are assertions of the
manager's checker, which is bound to it in simulation.

==================  ====================  ========  ==========================
storage             kind                  size      contents
==================  ====================  ========  ==========================
``u_req_skid``      ``fme_skid`` (flops)  2 x 44    address and length, per
                                                    read client
``u_ar_skid``       ``fme_skid`` (flops)  2 x 48    ID, address, length
``u_aw_skid``       ``fme_skid`` (flops)  2 x 48    ID, address, length
``u_w_skid``        ``fme_skid`` (flops)  2 x 257   data and last
R and B registers   flops                 262, 5    returned beat, response
==================  ====================  ========  ==========================

Source fetch and decimator
--------------------------

``fme_source_fetch`` walks the CTUs of one picture at a time, reads each
CTU's source tile into one of three buffer entries, clamps it at the right
edge, builds the decimated tile with ``fme_decimator``, and then serves the
same entry to the analysis as a row stream and to the motion search as a
random-access row port.

========  ================================================================
stage     work
========  ================================================================
walk      takes a slot from ``job_sf_pic``, starts one CTU a cycle into the
          entry at the allocation pointer while it is free and the index is
          below ``ctu_limit``, reports ``sf_job_ctu_start``
issue     one 16-beat burst per four rows, ``height_in / 4`` bursts a CTU
          (rows past the bottom edge are never read)
receive   beat counter of the receiving entry, right-edge clamp, first
          error per CTU to ``sf_job_err``
write     clamped quarter row into the row stage and the decimator, whole
          rows into both buffer copies
decimate  horizontal sums of four, vertical accumulation over four rows,
          tile row at every fourth row, bottom-edge fill after the last beat
serve     analysis rows in order, motion token, motion reads and release
========  ================================================================

Columns past ``W - 1`` take the sample of column ``W - 1``. Because widths
are multiples of 8, that sample is sample 7 or 15 of its beat, and a later
beat of the same row repeats the value held in ``recv_edge_q``. Rows past
``H - 1`` are never fetched. Both read ports clamp the row index to
``height_in - 1``, and the decimator writes the tile rows past the edge as
``(h + 2) >> 2`` of the last row's horizontal sums ``h``, which equals the
rounded mean of four copies of that row.

The buffer is held twice, one copy per reader, and every beat is written to
both, so the motion port never waits for the analysis stream. A motion read
returns all 64 samples of a row two cycles after ``me_sf_rd_en`` (RAM, then
``me_samples_q``). The analysis stream issues a row read only while the
3-entry row FIFO has room for it and the read in flight, which sustains one
row a cycle when the analysis takes every row.

An entry is complete when its decimated tile is finished. It is then
streamed to the analysis and offered as a token that carries the whole tile.
It becomes free only after its last row has been streamed and the motion
search has released it, all in entry order. A full CTU is 256 read beats,
and R beats arrive at most one a cycle. The walk stalls only on a busy entry,
and read data is never refused because the entry was allocated before its
first burst. ``sf_job_slot_reading`` is set for a slot while the walk can
still start its CTUs or an entry of the slot is still receiving beats.

====================  =====================  =========  =======================
storage               kind                   size       contents
====================  =====================  =========  =======================
``u_motion_rows``     ``fme_ram_1r1w`` x 3   64 x 640   motion copy, one RAM
                                                        an entry, one row a
                                                        word
``u_analysis_rows``   ``fme_ram_1r1w`` x 3   64 x 640   analysis copy, same
                                                        layout
``row_stage_q``       flops                  3 x 160    first three quarters
                                                        of the row being
                                                        received
``tile_q``            flops                  3 x 2560   decimated tiles
``acc_q``,            flops                  16 x 14,   decimator column
``last_row_hsum_q``                          16 x 12    accumulators
``u_row_fifo``        ``fme_fifo`` (flops)   3 x 685    analysis rows
entry tags and        flops                  3 x 79     CTU tag and source
addresses                                               address per entry
====================  =====================  =========  =======================

Each entry has a RAM of its own in each copy, one row of 64 samples a word.
The first three quarters of a row wait in ``row_stage_q`` and the whole row
is written with the fourth, in the cycle the last quarter would have been
written anyway. A read goes to the RAM of its entry, and the entry registered
with the read picks the output. Writes and reads never meet on one address
because the readers see only complete entries. The 640-bit words put the
buffers on ``fakeregfile_64x64``, whose pins the router reaches. With one RAM
for all three entries they took ``fakeregfile_128x64``, whose M4 supply rails
start 24 nm past the pin ends, and the router left thousands of spacing
faults there.

The three entries leave entry code 3 unused. Every read by an entry pointer or
by ``me_sf_rd_entry``, and the read of the 3-entry row FIFO, clamps the code to
entry 2, which gives code 3 a defined entry in the netlist. The pointers wrap
after entry 2 and the motion search reads only entries it was given, so code 3
never occurs and the clamps change no cycle.

Window cache
------------

``fme_window`` keeps picture-wide rings of reference rows, fills them ahead of
the motion search from memory, and serves the search's row and column
requests from them. A request is refused only when a fill word or tile has
waited too long for its banks. Each reference has a full-resolution ring of
272 rows and a decimated ring of 64 rows (four tile rows). A co-located
field reader keeps the vectors of the next CTUs.

The unit is split along its floorplan. Each reference's banks sit in a ring
unit of their own, and everything else sits in the control, which the ring
units surround. ``fme_window`` only connects the control and the two ring
units, so each can be laid out alone. Every signal between the control and a
ring unit leaves a register on one side and enters a register on the other,
and no path crosses the ring array more than once in a cycle.

===============================  ====================================================
module                           role
===============================  ====================================================
``fme_window``                   the control and two ring units, the ports of the
                                 window
``fme_window_control``           slot table registers, picture queue, head CTU, ready
                                 bits, errors, ``win_job_slot_reading``
``fme_window_walker`` x 4        fill order of one ring (full and decimated, per
                                 reference), gate, credits, landed position
``fme_window_colmv``             co-located field reads, two CTU entries, output
                                 registers
``fme_window_arbiter`` x 2       round-robin pick and two request entries per read
                                 client
``fme_window_full_land``         placement of full-resolution beats
``fme_window_full_write`` x 2    write buffer, drain, hold and bank commands of one
                                 reference's full-resolution ring
``fme_window_dec_land``          routing of decimated and co-located beats
``fme_window_dec_write`` x 2     tile buffer, group writes, hold and bank commands of
                                 one reference's decimated ring
``fme_window_full_read``         clamp and bank select of row reads, then reference
                                 select, shift and edge fill
``fme_window_dec_read``          clamp and group select of column reads, then
                                 reference select, row pick and edge repeat
``fme_window_ring`` x 2          bank command registers, eight full-resolution and
                                 sixteen decimated banks of one reference, bank output
                                 registers, word rotation
===============================  ====================================================

Slot table and picture queue
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The control registers the fields of ``job_slot_cfg`` it uses, and
``ctus_acked``, ``ended`` and ``busy`` of ``job_slot_state``, at its inputs.
The walkers, the co-located reader and the picture queue read only these
registers. A slot's configuration is written at dispatch, at least a cycle
before its picture beat reaches the window, so the registered copy always
holds it by the time the beat is queued. The registered progress fields only
delay a dependent fill or the end of a dependency by one cycle. The head
CTU's ``ctu_limit`` is taken from the port without a register, because the
head must leave a picture cut short by an error or abort in the same cycle as
before. The co-located reader's ``ctu_limit`` is registered, and at most one
extra field burst past the limit is then read and dropped as stale.

Slots from ``job_win_pic`` enter a 4-entry queue with 4-bit sequence
numbers. Numbers are ordered only inside the queue, where they lie less than
half their range apart. A picture behind the head is known by a flag, not by
its number, because any number of pictures can pass the head while a fill
burst waits or after the last picture walked to its end (pictures cut to no
CTU, such as those that end with DEPENDENCY at dispatch, enter the queue and
leave it at once). Each walker and the co-located reader set a flag in the
cycle the head leaves their picture, and one that moves on from such a
picture goes straight to the head's picture. Every kept position (a walker's
done position, its tags and landed position, the active flags of its
history of ring users, a co-located entry) is cleared or marked left in the
cycle the head leaves its picture, and one written for a picture already
left, such as the tag of a burst taken after the head left, is cleared or
marked as it is written. A
number without such a flag therefore always names a queued picture, at or
after the head, and the window checkers assert this. The beat
and the ready it met are registered at the port, and the
slot enters the queue in the next cycle. ``job_win_pic_ready`` and
``win_job_slot_reading`` count the slot while it waits there. The head CTU
follows the motion search. It moves on ``me_win_ctu_done`` in raster order
and leaves the picture when its index reaches the slot's ``ctu_limit``, so a
picture cut short by an error or abort is left at once. The ready bits are
registered. In the cycle of ``me_win_ctu_done`` they are computed for the
next CTU instead of the current one, so the bits are already valid for the
new head in the following cycle. After a picture's last CTU the next CTU is
outside the limit and every bit is low. A head that is not yet loaded, or
that has reached its limit, gives no bit either, so a picture whose limit is
0 passes in two cycles (load and leave) with every bit low, and the bits of a
new picture are first formed in the cycle after its head is loaded. A
reference the picture does not search is reported ready.

``win_me_coarse_ready[r]`` and ``win_me_fine_ready[r]`` compare the ring's
landed position with the last fill item the head CTU needs: the same CTU row
as the head and a column up to two (decimated) or three (full resolution)
columns to the right, clipped to the picture. A cleared landed position
covers nothing, so a bit rises only once an item of the head's picture, or of
a later queued one, has landed. ``win_me_colmv_ready`` is set when the head
entry of the co-located reader holds this CTU and is not marked left, or the
picture uses no field.

Fill order
^^^^^^^^^^

Each walker runs through the pictures of the queue in order and, per picture,
through items ``(step, col)``, one step per CTU row and one item per CTU
column. An item is a run of 16-beat bursts on read client 2 (full
resolution) or 3 (decimated).

===================  ========================  ============================
ring                 unit (one burst)          units per item
===================  ========================  ============================
full resolution      four rows of one tile     33 at step 0 (rows 0 to
                                               131), then 16 (64 rows),
                                               never past the picture
decimated            one decimated tile        2 at step 0, then 1
===================  ========================  ============================

Each walker places a picture in its ring when it loads it. The picture's
first unit goes to the ring position that follows the last unit of the
previous picture that used the ring, and the picture then fills the ring in
order from there, wrapping at its end. Heights are multiples of 8, so every
base on the full-resolution ring is a whole number of 8-row groups, which the
walker checker asserts. A picture therefore lands beside the one before it,
and four pictures of one CTU row, or two of two rows, share a ring without
waiting on each other. The position is the picture's ring base, kept per
queue entry and ring (in 8-row units on the full-resolution ring and in
tiles on the decimated one) for the read pipelines (see Read pipelines). The
walker keeps the next free position, which it moves by the picture's whole
height in units, modulo the ring, in the cycle after it loads the picture.
A picture that does not search the ring's reference, or that the head has
already left when the walker loads it, moves neither the position nor the
history below, because no read of that ring is made for it. A picture
abandoned while it is walked keeps its move of the position but never enters
the history.

Before its first burst an item passes a gate that keeps it from overwriting
ring rows that are still needed. Each walker keeps the last three pictures
that used its ring before the picture it walks, with their sequence number,
ring base, height in units, first CTU of the last row, CTU columns and an
active flag, which is cleared in the cycle the head leaves the picture.
Three are enough because only three pictures can be queued ahead of the
walker's own. The picture itself enters the history only once the walker has
finished it.

At the start of every step the walker marks the entries whose rows the step
overlaps, counting only the units the step fills within the picture's
height, and finds the need row of each, the last CTU row of that picture
that reads a unit the step overwrites. CTU row ``t`` searches
full-resolution rows from ``64 t - 67`` down (the vertical range and the
refinement's three rows) and tile rows ``t - 1`` to ``t + 1``. The last
coarse pass also fetches seven rows of tile row ``t + 2``, but only for lanes
past the range, whose results are dropped, so these rows are not counted and
the fill checker does not count them either. When the
overwritten units of an entry lie below its unit ``k``, the need row is
``(4 k + 66) / 64`` on the full-resolution ring and ``k`` on the decimated
ring, rounded down and at most the entry's last row. An entry as tall as the
ring has wrapped over itself, so its need row is its last row. The need row
takes two cycles and its first CTU a third, and the step's first item
reaches the gate only after them, so the gate compares registers
alone. An item at column ``c`` opens only when every marked entry allows it:
the entry is no longer active, ``c`` is past its last column, or the head is
in that picture past the CTU of its need row at ``c`` plus the reach (three
columns full, two decimated), clipped to its last column. An earlier picture
reads nothing in a column it does not have, because it replaces such samples
by its edge.

A step also overwrites its own picture's rows one ring earlier, which on
both rings are read last by the row two above the step (``OWN_LAG``). From
step 2 on an item therefore also waits until the head is in its own picture
past the CTU of row ``s - 2`` at ``c`` plus the reach, clipped to the last
column. With these ring sizes two pictures of two CTU rows sit side by side,
and the step 0 of a picture after one of three rows overwrites only rows 0
to 51 of it, which its row 1 reads last. The walker checker asserts that no
burst writes a unit of an active entry or of its own picture before the head
has passed the last CTU row that reads it, found per unit from the entry's
base, height and columns alone, without the marks.

A picture whose head has already moved past it is abandoned, and the walker
goes on with the head's picture. A decimated item whose source is the
predecessor's own output also waits until the predecessor has acknowledged
that CTU or has ended.

Each walker holds credits for its landing buffer (64 beats full resolution,
two tiles decimated) and raises a burst only when it can pay for all of its
beats, so the read client always has room for returned data.

Burst addresses are computed a cycle ahead of the raise, because the walkers'
address registers are loaded from the slot table and read out at the read
clients, which are placed far apart. A walker copies the picture's base
address from the slot table into a register of its own when it loads the
picture, and its step address counter loads from that register in the next
cycle. The co-located reader does the same with the field address. The
first burst address of an item is formed while the item waits at its gate,
and every later one adds the row stride or 512 bytes to the one before, so
the raise only copies a register. The step's address moves by a stride
registered at load, and the last column and last step are kept as flags, so
no address register waits on a compare of the step or column count.

Each arbiter keeps up to two requests. The port's ready is only registered,
so a transfer is known in the cycle after it. In that cycle the port already
shows the second entry, so the client can still take a request every cycle,
and the burst enters the landing queue and the count of bursts in flight. The
AXI manager returns no beat on a client in the cycle after that client's
request transfer, so the landing queue always holds the burst before its
first beat. The window checker and the AXI manager checker both assert this.
A tag FIFO of four items keeps the landed positions in request order.

Landing and write stage
^^^^^^^^^^^^^^^^^^^^^^^

Returned beats pass a beat register and are placed by the head of an 8-entry
burst FIFO. A full-resolution beat (one 16-sample word) of ring row ``y`` and
word column ``c`` goes to bank ``(c + 2 y) mod 8``. Words past the picture's
right edge are discarded and their credit returned. Kept words wait in the
reference's 64-entry write buffer. The head word drains in any cycle in which
the read in stage 1 (see Read pipelines) does not take its bank. Because a
read touches six consecutive banks and the mapping turns by two banks per
row, reads running down a column leave every bank free within four rows.

Decimated beats fill one of two tile registers per reference. A tile is then
written as four groups of four rows, one word of four columns by four rows a
group per cycle, into the bank of its ring slot and group. A group skips any
cycle its bank is taken by the read in stage 1.

Reads and writes of one cycle become one command per bank (enable, write
enable, address) and one write word per bank group, which cross to the ring
unit in two register stages: the control's bank command registers, one copy
per ring unit, and the ring unit's own registers beside each bank, which
drive the macros with no logic between. A write therefore reaches its macro
two cycles after the drain decision, in the same cycle as the reads decided
beside it, and never meets a read at its bank. The landed position and the
walker's credit of a drained word or a written tile move two cycles after the
decision, once the write is in the macro. The landing marks the last kept
word of an item's last burst, or its last tile, as the item's end, and the
walker then moves its landed position to the next entry of its tag FIFO, so
every item lands on its own while later bursts are still in flight. Items
without a burst (rows past the picture's bottom, or a reference the picture
does not search) are taken as landed only once every credit is back. No
ready bit can rise before the rows it covers are written, and a row is read
at the earliest four cycles after the ready bit that covers it rises.

Holds
^^^^^

A reader can still keep one bank busy without end, for example by reading the
same row, or rows four apart. Each full-resolution write buffer therefore
counts the cycles in a row in which its head word loses its bank to a read.
On the 23rd such cycle (``FULL_DRAIN_WAIT``, one more than the refinement's
run of 22 rows) it raises its hold, and ``win_me_full_req_ready`` is low in
the next cycle for both references, which share the read pipeline. The drain
decision is taken in stage 1, one cycle after the request, so the cycle after
the hold has no read in stage 1 and the head word drains. While the write
buffer holds words, at most 26 cycles in a row pass without a drain, whatever
the reader does (Formal proofs, section Window cache). The write stage delays
the drain and the read alike and does not change this bound. The refinement
leaves an idle cycle after every run of 22 rows and never meets the hold, and
the top-level testbench fails a run in which the motion search is held.

A decimated read takes seven of the sixteen banks, so a reader that keeps one
row can stop every group of a tile. Each tile buffer therefore counts the
cycles in a row in which a ready tile writes no group. On the 271st such
cycle (``DEC_DRAIN_WAIT``) it raises its hold, and ``win_me_dec_req_ready``
is low in the next cycle for both references. As on the full-resolution
side, the cycle after the hold has no decimated read in stage 1, so every
group left writes one word. A tile therefore waits at most 16 x 273 cycles
whatever the reader does, which the decimated write twin checks in
simulation. The limit is one more than the coarse search's longest run of
reads on one ring: nine passes of 30 columns back to back, at a ``range_y``
of 64 and a ``range_x`` below 32, where passes have no turn cycle. Wider
ranges give a free cycle at every turn and runs of at most 80 columns, and
every search ends with a cycle without a request. The motion testbench
reaches the 270-cycle run in its longest_run case and fails a longer one, and
the top-level testbench fails a run in which the motion search is held.

Co-located field
^^^^^^^^^^^^^^^^

Co-located beats are saturated to 10 bits per component as they land in one
of the reader's two entries. Once its beats are in, the head entry is
dropped as stale if it is marked left or holds an earlier CTU of the head's
picture. ``win_me_colmv`` leaves the window from
registers, which load the entry that the next cycle's ready bit describes:
the head entry, or the next one in the cycle of ``me_win_ctu_done``. The entry
select is kept in one register copy per group of 16 outputs, so no select
drives more than 160 output bits. Each group selects with its copy
exclusive-ored with the pop of the head entry, which is in the cycle of the
done, so the outputs and the ready bit of the next CTU change on the same
clock edge.

Read pipelines
^^^^^^^^^^^^^^

The full-resolution pipeline returns a row exactly nine cycles after the
request is taken (``WIN_FULL_LATENCY``), and the decimated pipeline a column
exactly eight cycles after it (``WIN_DEC_LATENCY``). Cycle 0 is the cycle of
the transfer at the port. The decimated pipeline picks the first row and
repeats the edge rows in one stage, because the coarse search meets its
latency once per CTU, where the refinement's loads hide the full-resolution
latency behind the search of the patch before.

=====  ==========  ====================================  ================================
cycle  unit        full resolution                       decimated
=====  ==========  ====================================  ================================
0      control     request and the ready it met          request and the ready it met
1      control     clamp ``y`` to the picture and ``x``  clamp ``x`` and ``y`` to the
                   to ``-69`` to ``W - 1``, row base,    decimated picture, ring row,
                   six banks and their addresses,        seven groups at one column
                   drain decision, into the bank         address, group writes, into the
                   command registers (one copy per       bank command registers
                   ring unit)
2      ring        bank registers beside the macros      bank registers beside the macros
3      ring        macro read                            macro read
4      ring        macro output registers                macro output registers
5      ring        bank depth select, six words in       pick the column, seven groups in
                   order                                 order
6      control     reference select                      reference select
7      control     shift by ``x mod 16``                 pick the first row, repeat the
                                                         edge rows, column register
8      control     fill left and right of the picture,
                   row register
=====  ==========  ====================================  ================================

Each row names the register loaded at the end of that cycle. The row is
therefore seen from cycle 9 and the column from cycle 8, and each holds
until the next result. A fill write decided in cycle 1 is in its macro in
cycle 3, beside the reads of that cycle. No request port drives logic
before its register. In cycle 1 the row base or ring row of ``y`` is looked
up, and the banks whose words lie in the row are found for each clamp of
``x``, while the request is compared with the picture, and the compares then
pick among them. The lookup adds the picture's ring base to ``y`` in units of
8 rows (full resolution) or tiles (decimated), and the table of ring rows
takes the sum modulo the ring. Since the ring of 272 rows is a multiple of 4
rows, a base shifts no word to another bank, and only addresses change. The
picture's last row and column, with their row base and banks, are
registered from the head, one cycle behind it. The ring bases of the head's
picture, with the row bases of its first and last rows that the clamps pick,
are copied from the head's queue entry in every cycle, not only when the head
moves, because a walker that still issues a burst of a picture cut short
writes the next picture's base a few cycles after the head has loaded it.
That ring's landed position stays clear until the picture's own items land,
so no ready bit rises on a stale base. The window checker asserts that every
read in stage 1 uses the base at which the walker placed its picture. The
table of ring rows covers ``y`` plus the largest base. A head's first
ready bit follows its load by a cycle, so these registers hold the head's
picture by the time its first request is read. A read in stage 1 also finds
them on its own picture after a head move, because the ready bit it met was
formed from the head a cycle before its request, and the head leaves a
picture only at its limit, when every bit is low. The window checker asserts
this. A fill whose gate a done has just opened raises its first burst two
cycles after the done and writes only after the memory's reply, long after
the last read of the passed CTU has left its macro. The window fill checker
asserts that no write reaches a location that the head CTU can read while
the ring's ready bit is high, or that the passed CTU could read within three
cycles of its done. Every later stage takes its
own copy of the fields it needs.

Each bank of the full-resolution ring spans four macros in depth at the
large build. The RAM wrapper registers every macro's output beside it
(``OUTPUT_REG``) and selects the macro of the read a cycle later, so no
macro output drives more than a flop. The ring unit's register of cycle 5
holds only the six words a row can touch (960 bits) and the decimated span
of 28 samples, and these are the only read data that cross to the control.

Reads have priority over fills at every bank, and only the holds above
refuse a read. Both references share one read pipeline of each kind in the
control, and ``ref_sel`` steers each read to one ring unit and picks its
data in cycle 6.

A burst with an error response gives one ``win_job_err`` pulse for its slot,
the two clients taking turns when both report together. A slot is reported
in ``win_job_slot_reading`` while it is in the window's queue, or has a burst
raised by a walker, waiting in an arbiter's request entries, or on either
client up to its last beat. A raised request is never withdrawn, so a burst
planned before the head left its picture is still issued and counted. The bit
is registered, so it follows these events by one cycle.

Storage
^^^^^^^

Sizes of the small build, where they differ, are in parentheses.

=============================  ===============================  =================  =================================
storage                        kind                             size               contents
=============================  ===============================  =================  =================================
``u_ring[r].g_full[b].u_ram``  ``fme_ram_sp`` x 8 a reference   8160 (4080) x 160  full-resolution ring
``u_write_buffer``             ``fme_ram_1r1w`` a reference     64 x 177           beats waiting for a bank
``u_ring[r].g_dec[b].u_ram``   ``fme_ram_sp`` x 16 a reference  240 (120) x 160    decimated ring
``tile_q``                     flops                            2 x 2 x 2560       decimated tiles waiting for banks
``entry_data_q``               flops                            2 x 2560           co-located vectors
``colmv_out_q``                flops                            2560               co-located field outputs
``u_desc_fifo`` x 2            ``fme_fifo`` (flops)             8 x 22             bursts in flight
walker tags                    flops                            4 x 4 x 17         landed positions
walker ring users              flops                            4 x 3 x 37         earlier pictures on each ring
walker step needs              flops                            4 x 3 x 24         need row of each ring user
ring bases                     flops                            4 x 2 x 8          bases of the queued pictures
bank command registers         flops                            2 x 2 x 24 banks   one command a bank in the control
                                                                                   and one in the ring unit
read pipeline registers        flops                            cycles 5 to 8      words, span, row and column
=============================  ===============================  =================  =================================

Analysis
--------

``fme_analysis`` copies every source row into two 2-entry row FIFOs, one for
``fme_spatial`` and one for ``fme_direction``, and joins their per-CTU
results. A row is taken only when both FIFOs have room, so either analyzer
can run up to two rows ahead of the other. The join waits for both results,
replaces the intra list of every node that is not textured with planar, DC,
horizontal and vertical, and holds the ``analysis_t`` in an output register
until the decision unit takes it.

Both analyzers use eight lanes and take one 8-sample segment of a row a
cycle, so a row takes eight cycles. Per CTU the spatial analyzer issues 512
segment beats, and the direction analyzer issues 512 beats plus the one cycle
that loads row 0. Both analyzers build a 64x64 result over the CTU and then
copy it to their output register. The last row of a CTU (in the direction
analyzer, its tail pass) is held until that register is free, so a finished
CTU always has somewhere to go and the node pipelines behind the row input
never stall.

Both analyzers reduce blocks to nodes the same way. Per-column block
accumulators cover the current block row of eight 8x8 blocks. When a block's
eighth row has passed, its node enters the node stage, which adds it into the
parent accumulators (four 16x16, two 32x32, one 64x64). After the last block
of every odd block row, a step counter feeds the four finished 16x16 nodes,
then the two 32x32 nodes after every fourth block row, then the 64x64 node
after the last. Two idle steps between the levels let each parent take its
last child before it is read.

Spatial analyzer
^^^^^^^^^^^^^^^^

=======  ===============================================================
stage    work
=======  ===============================================================
r0       segment select, eight samples
r1       eight squares, segment sum
r2       segment sum of squares
block    per-column sums and sums of squares over eight rows
n0       node energy, parent accumulation
c1       partial products (sum halves, threshold times square halves)
c2       ``S_n^2`` and both threshold bounds
c3       comparison and class
build    class written into the 85-node result
=======  ===============================================================

The class compares ``S_n^2 * 65536 / N^2`` with ``T * Q_n``, both sides of
the specification's test divided by ``N^2``, which is a power of two, so the
comparison is exact and needs only a shift of 10, 8, 6 or 4 bits. The
22-bit sum and 32-bit sum of squares are split in halves in c1 so that no
multiplier is wider than 16 by 16 bits. Thresholds are read from the slot
table through the tag of the CTU being built.

Direction analyzer
^^^^^^^^^^^^^^^^^^

The direction analyzer keeps a window of three rows: ``dir_above_q``,
``dir_centre_q`` and the row at the input. Row 0 loads both registers without
a beat, so the border repeats. The gradients of row ``r`` run while row
``r + 1`` is at the input, and after row 63 is taken a tail pass runs row 63
again with the centre row standing in below. Columns are clamped to the CTU
when the ten-column window of a segment is selected.

=======  ===============================================================
stage    work
=======  ===============================================================
r0       3 x 10 window of the segment
r1       ``gx`` and ``gy`` of eight samples
r2       octant fold, magnitude
r3       boundary tests as shift-adds
r4       one-hot mode per lane
r5       per-mode sum of the eight lanes
block    read-modify-write of the block histogram in ``u_block_ram``
n0       node histogram, parent accumulation
l1-l7    shortlist: six ranking levels over 33 bins, then the list
build    list written into the 85-node result
=======  ===============================================================

The ranking tree merges pairs of bins with the lower bin as the left input,
so ties go to the lower mode. Each leaf carries the run ``prev + self +
next`` with modes 2 and 34 adjacent. Block histograms of the current block
row live in ``u_block_ram``, one word per block column. A beat reads its
block one cycle before its sums land, and consecutive beats are neighbouring
columns, so a read never meets a write of the same word.

======================  ======================  =========  ====================
storage                 kind                    size       contents
======================  ======================  =========  ====================
``u_spatial_rows``,     ``fme_fifo`` (flops)    2 x 685    source rows, each
``u_direction_rows``                            each       analyzer
``spa_block_*_q``       flops                   8 x 16,    block sums, sums of
                                                8 x 26     squares
``spa_quad*_q``         flops                   7 x 54     parent energies
``u_block_ram``         ``fme_ram_1r1w``        8 x 627    block histograms,
                                                           33 bins x 19 bits
``dir_quad*_q``         flops                   7 x 825    parent histograms,
                                                           33 bins x 25 bits
``dir_above_q``,        flops                   2 x 640    row window
``dir_centre_q``
result build, output    flops                   85 x 2,    classes and lists,
                                                85 x 24,   twice each, and the
                                                2249       joined result
======================  ======================  =========  ====================

Motion search
-------------

``fme_motion`` searches one CTU at a time: a coarse full search on the
decimated reference, then a refinement around up to three predictors on the
full-resolution reference, for each searched reference in turn. It shares
``ENGINES`` SAD engines (four in the large build, one in the small build)
between the two searches, which never use them in the same cycle.

================================  ==========================================
module                            role
================================  ==========================================
``fme_motion``                    token register, CTU sequencer, anchors,
                                  predictors, engine sharing, result handoff
``fme_motion_coarse``             column scan of the decimated window,
                                  activity table, candidate gate, lane keys,
                                  running bests of each kind
``fme_motion_coarse_weight``      weight table of the coarse score, one per
                                  lane, generated by ``gen_coarse_weight.py``
``fme_motion_refine``             patch and source loads, offset sequencer
``fme_motion_partition``          block masks, partition sums, 169 trackers
``fme_motion_sad_engine``         four 8x8 SADs of a 16x16 pair
``fme_motion_tie_key``            tie-break rank of a vector
``fme_motion_mv_line``            vector line buffer and neighbour snapshot
================================  ==========================================

CTU sequence
^^^^^^^^^^^^

A token from the source fetch waits in a token register while the previous
CTU runs. The sequencer then steps through these states.

================  ========================================================
state             work
================  ========================================================
snapshot          line buffer reads the above and above-right words and
                  builds the neighbour snapshot, and the first coarse
                  search starts once ``win_me_colmv_ready`` and
                  ``win_me_coarse_ready[r]`` are set
colmv             waits for ``win_me_colmv_ready``, latches the co-located
                  vectors, the centre-block vectors and the anchors
coarse wait, run  per searched reference, starts when
                  ``win_me_coarse_ready[r]`` is set
refine wait, run  per searched reference, starts when its first patch is
                  loaded
refine store      waits until the CTU is open at the classifier and no
                  handoff runs, then starts the reference's handoff
finish            waits until the CTU is open and its tile words are out,
                  line buffer write-back, then ``me_win_ctu_done`` and
                  ``me_sf_release`` one cycle later
================  ========================================================

A CTU of a picture with no searched reference goes from colmv straight to
finish. The second reference's coarse scan starts as soon as the first one's
scan has issued its last column, while the first one drains through the
engines. The coarse running bests are restarted by the first column of each
search, so the two never mix. Refinement loads are issued as soon as a
reference's predictors are known (its coarse search done) and
``win_me_fine_ready[r]`` is set, so the first patch of a reference lands
during the previous coarse search or refinement. The second reference's load
waits until the first reference's refinement has begun, so the patch banks
are used in order. The anchor reaches the coarse search one cycle after its
start, from the register written in the start cycle. A first coarse search
that starts during the snapshot takes its anchor again in the cycle after the
colmv state, five cycles after its start. Its first candidate column is scored
no sooner than 15 columns and the window's read latency later, so the anchor
is always in place. The early start overlaps the snapshot with the window's
decimated read latency, which the motion search otherwise meets once per CTU
between its last request and the first column of the next CTU.

The motion search stalls only on the window's ready bits, on a CTU that is not
yet open at the temporal classifier when a reference's refinement ends, and on
an empty token register. Window and source reads have fixed latency. The
window's hold of full-resolution reads is honoured (see Refinement), but the
refinement's runs are too short to meet it.

SAD engine
^^^^^^^^^^

An engine takes a 16x16 source and reference pair with a row and column mask
and returns the SADs of its four 8x8 quarters four cycles later (operand
register, absolute differences with 2x2 sums, 4x4 sums, 8x8 sums). Masked
samples add nothing. In the coarse search each engine takes the row mask of
its lane, whose ``dy`` differs from the other lanes', and all engines take one
column mask. The refinement sets both masks to all ones.

Coarse search
^^^^^^^^^^^^^

The coarse search scans the displacement range column by column. A
23-row by 16-column register of decimated samples holds the reference window
of the current pass. Each request on ``me_win_dec_req`` returns one column
``WIN_DEC_LATENCY`` cycles later, which is shifted in from the right or, on odd passes,
from the left, so passes alternate direction. Once 16 columns are held, every
arriving column is a candidate ``dx``, and engine ``e`` compares the tile
with rows ``e`` to ``e + 15`` of the register, that is ``dy = dy_base + e``.
A pass covers four ``dy`` rows. At the turn to the next pass the register
shifts up by four rows instead of fetching a column, so the 16 columns
already held give the first candidate of the next pass. This needs every
held column to have been fetched during the pass that ends, which holds when
``range_x`` is 32 or more. Narrower ranges (fewer than 16 columns a pass)
skip the turn and start each pass from the left, fetching 15 columns before
its first candidate. A request that the window refuses is offered again in
the next cycle, and the scan moves on only when a request is taken or at a
turn, which makes none. With one engine the four lanes of a column are launched
on consecutive cycles and the scan waits for them, also after the last
column of a search, so the next search's first column cannot overwrite the
register before those lanes are launched.

A candidate counts only the tile samples that lie inside the picture and
whose reference sample lies inside the reference's decimated plane. These
form a rectangle of the tile, from ``column_lo`` to ``column_hi - 1`` and
from ``row_lo`` to ``row_hi - 1``. The column bounds are common to the lanes
of a column, because they share ``dx``, while the row bounds follow each
lane's ``dy``. The bounds are formed from the CTU origin, the candidate,
the tile size and the decimated picture size (``ctl_coarse_dec_width`` and
``ctl_coarse_dec_height``, the picture size shifted right by two). At launch
they become the engine masks: one column mask for every engine and a row mask
for each engine, or with one engine the row mask of the lane it takes in that
cycle.

The activity table ``prefix_q`` holds, for each tile row, the running sums of
the sample activities along the row (16 x 16 entries of 15 bits), and
``tile_activity_q`` their sum over the tile. Both are rebuilt from the tile at
every search start, two tile columns a cycle in the eight cycles after the
start, and the tile sum in the ninth. The first candidate column is requested
16 cycles after the start at the earliest, so the table is complete before
the gate first reads it. The second search of a CTU rebuilds the table from
the same tile. It starts only after the first search has requested its last
column, and its first write comes after the last read of the first search.
The coarse checker asserts that no gate read falls in a rebuild
(``coarse_table_stable_a``).

A gate pipeline runs beside the column pipeline and gives each column its
lanes' bounds, eligibility and weights. Cycle 0 is the cycle of the scan
step, in which the column's request is taken or the turn is made, and each
stage is registered at the end of its cycle.

=======  ===============================================================
cycle    work
=======  ===============================================================
0        column bounds of the column's ``dx``, row bounds of its four lanes
1        activity of every tile row over the counted columns, as the
         difference of two prefix entries, and the counted samples ``n``
         of each lane
2        activity of each lane's counted rows
3        whole test, eligibility and weight of each lane
4 to 7   delay line ``gate_q``, taken with the column in cycle 8
=======  ===============================================================

Eligibility follows the rule of the algorithm specification (section Coarse
search), with the activity test done by cross-multiplication. The weight
comes from one ``fme_motion_coarse_weight`` per lane, a constant table
addressed by ``n`` and the whole test, which is 0 for counts it does not
hold. The gate is loaded into the launch register with the column
(``launch_meta_q.gate``), and its whole bits, eligibility bits and weights
travel with the engine metadata to the lane keys. Because the gate completes
within the window's read latency and the table is built before the first
candidate, neither adds a cycle to the search.

Each eligible lane's result forms a key ``{score, rank}``. The score is the
lane's SAD times its weight (27 bits), formed in the lane key stage. The rank
from ``fme_motion_tie_key`` concatenates the anchor distance, the vector
length, ``vy`` and ``vx`` (the last two offset to unsigned). One unsigned
comparison of keys therefore applies the whole tie-break, and the result does
not depend on the scan order. A lane that is not eligible, or that lies past
the last ``dy`` of the range, is dropped before the compare. The lane's whole
bit splits the remaining lanes by kind as they are registered, and two
two-level trees side by side reduce the whole lanes and the partial lanes.
Each tree's least key is compared with the running best of its kind
(``best_q``).

The first column of a search restarts both running bests, and its last column
ends the search even when none of their lanes is eligible. ``best_valid_q``
marks, for each kind, that the running best holds an eligible candidate of
the current search, so the first eligible lane of a kind is taken whatever
its key.

The coarse best is the lesser of the two running bests by ``{score, rank}``,
and the coarse alternate is the other one. The alternate is valid when both
kinds hold an eligible candidate. Both are registered in ``result_q`` in the
cycle of each compare, so both are in place in the cycle of the done pulse of
their own search. The order of the two bests (``partial_less_q``) is not found
by comparing them after the takes, which would lengthen the compare path.
Three compares run beside the takes instead: the two trees' keys against each
other, and each tree's key against the other kind's running best. The takes
select one of them, or keep the held order when neither kind takes. A kind
whose running best holds no candidate of the current search is never picked,
because the pick tests each kind's valid bit, and the first take of a kind
in a search sets the order against the other kind's running best, so a held
order always compares two keys of the same search when both are valid.

==================================  ======  =========================================
output                              bits    meaning, valid with ``coarse_ctl_done``
==================================  ======  =========================================
``coarse_ctl_done_ref``             1       reference of the finished search
``coarse_ctl_best_x``, ``_y``       2 x 10  coarse best, decimated samples
``coarse_ctl_alternate_valid``      1       an eligible candidate of each kind exists
``coarse_ctl_alternate_x``, ``_y``  2 x 10  coarse alternate, decimated samples
==================================  ======  =========================================

``fme_motion`` carries these as ``coarse_best_x``, ``coarse_best_y``,
``coarse_alternate_valid``, ``coarse_alternate_x`` and
``coarse_alternate_y``, valid in the cycle of ``coarse_done``, which the
motion unit testbench reads.

Candidate ``(0, 0)`` is always whole, so every search ends with an eligible
whole best. The coarse checker asserts this (``coarse_zero_whole_a``,
``coarse_best_found_a``), that the coarse best is the lesser of the two
running bests (``coarse_best_least_a``), and that a valid alternate is the
running best of the other kind (``coarse_alternate_valid_a``,
``coarse_alternate_kind_a``).

Refinement
^^^^^^^^^^

The predictors are formed in ``fme_motion``. P0 is the coarse best. P1 and P2
are taken from the fill list of the reference, which holds the available
spatial candidates A1, B0, B1 and B2 from the snapshot in that order, then
the coarse alternate when the search found one, then zero twice. P1 is the
first vector of the list. P2 is the centre block's co-located vector when the
co-located field is used, and otherwise the second vector of the list. The
predictors are clamped to the range and counted without duplicates. The coarse
best and the alternate are clamped as they are stored at the done pulse, in
``coarse_x_q``, ``coarse_y_q``, ``alternate_x_q``, ``alternate_y_q`` and
``alternate_valid_q``, one entry per reference.

P1 and P2 of both references are registered every cycle in ``listed_x_q`` and
``listed_y_q``, with ``listed_differ_q``, and a load reads these registers. A
load therefore only compares the coarse best with the two listed vectors. The
snapshot, the CTU head and the co-located centre do not change between the
co-located step and the end of the CTU. The alternate is written at the done
pulse, and a load can follow that pulse by one cycle, so in the cycle of the
pulse the fill list takes the alternate straight from the coarse search
instead of from ``alternate_x_q``. No load waits for the alternate. The motion
checker asserts that the fill list a load reads equals the one its own cycle
gives (``motion_fill_current_a``).

The refinement walks steps in the order group, band, predictor. A band is 16
source rows. In the large build the four engines take the four 16-column
stripes of a band at once, and in the small build the single engine takes one
stripe (group) per step.

For each step the load sequencer reads 22 reference rows (70 samples, or 22
in the small build) from the window and 16 source rows from the source
fetch into one of two patch banks. The 22 row requests go out in consecutive
cycles, and the sequencer is idle for at least one cycle before the next
run. A row request that the window does not take is offered again in the next
cycle. Its source row is read again with it, which rewrites the same samples
and keeps ``win_me_full_req_ready`` off the path to the source fetch. The
compute sequencer runs the 49 offsets of the step, one a cycle, from the other
bank. Banks alternate across steps and across jobs, so the next reference's
first patch loads during the last step of the current one.

Every read of the three predictors and of the patch stays inside its array.
Predictor code 3, which the compute sequencer holds after a job's last step,
reads the third predictor. An offset code of 7 never occurs, and a patch
index past the last row or column that it would give is clamped to that row
or column. The search vectors travel to the partition unit in their own
pipeline beside the band, group and offset fields, so the band and group
decodes never depend on the vector line buffer's RAM, whose read data is
undefined between reads.

``fme_motion_partition`` masks blocks outside the picture and turns each
offset's block SADs into candidates for all 169 partitions. 16x16 types are
formed within a stripe. 32x32 and 64x64 sums span stripes and bands, and
their partial sums are kept per offset in ``u_partial``. An offset entry is
read back no sooner than 49 cycles after it is written, so the RAM needs no
forwarding. Every partition has a tracker that keeps the least ``{SAD,
rank}`` and its vector. A partition is valid when its top-left block is
inside the picture. The key comparison and the tracker write are one cycle
apart: a win is registered in ``wins_w`` together with the candidate's sums,
key and vector, and ``tracker_q`` is written in the next cycle. The
comparison and the handoff read the tracker with that pending write and any
pending clear applied, so both see the same values, in the same cycles, as a
tracker written in the cycle of its comparison. A job starts from trackers that hold the all-ones key.
A start clears every tracker while no result handoff reads them. When the job
starts with the handoff of the job before (the second reference of a CTU), the
handoff clears each tracker in the cycle it reads it instead, so a tracker
keeps the last job's result until then. The new job's first candidate for a
partition lands eight cycles after the start at the earliest.

Result handoff
^^^^^^^^^^^^^^

The results of a CTU are written straight into the temporal classifier's
result store, so the motion search keeps no copy of them. The CTU is opened
at the classifier once its head, snapshot and co-located vectors are known
(any state after colmv) and the previous CTU's handoff has ended. The open
starts the tile handoff, eight words of two decimated tile rows each. When a
reference's refinement ends, its handoff of 37 words (the 21 node words and
the 16 block words of that reference's half) starts in the same cycle, and
the second reference's refinement starts with it. Each word is formed from
the trackers in the cycle of its step and registered onto ``me_tc_write``.

The handoff order is a constant table that puts first the ten words whose
partitions the next refinement's first band reaches (the 16x16 nodes and
block rows of band 0 and the two upper 32x32 nodes), so their trackers are
read and cleared before the new job's first candidate lands. Eight of these
words are read in the first eight cycles. The two upper 32x32 nodes come
later, and their horizontal upper halves, the only units that band 0 reaches,
are copied into ``upper_half_q`` and cleared in the start cycle. The other words are read before the
second band's first candidates, 57 cycles after the start at the earliest (204
in the small build). A CTU's first refinement waits until the previous CTU's
handoff has ended.

The handoff start also copies the reference's bottom-row, right-column and
64x64 vectors into ``line_q`` for the line buffer write-back in finish. The
second reference's handoff runs on after finish while the next CTU starts,
because the trackers and ``line_q`` hold its data. The tile words read
``tile_q``, so finish waits for them, which only delays CTUs that search no
reference.

Line buffer
^^^^^^^^^^^

``fme_motion_mv_line`` keeps one RAM word per CTU column with the bottom-row
8x8 vectors of both references, and registers for the previous CTU's right
column and 64x64 vector. The snapshot reads the word above and, where a CTU
to the right exists, the word above-right, so no read passes the last column.
The above-left vector comes from the previous CTU's above word,
copied before the new read, because the left CTU's write-back has already
replaced it in the RAM. Availability follows the CTU position, the
in-picture size and the searched references. At a row start the 64x64
register still holds the last CTU of the row above, which is the anchor
there, so it is read without an availability check.

Sizes of the small build, where they differ, are in parentheses.

=====================================  ================  =====================  =================================
storage                                kind              size                   contents
=====================================  ================  =====================  =================================
``u_line``                             ``fme_ram_sp``    60 (30) x 320          bottom-row vectors per CTU column
``u_partial``                          ``fme_ram_1r1w``  49 x 214               partial sums per offset
``window_q``                           flops             23 x 16 x 10           coarse reference window
``prefix_q``, ``tile_activity_q``      flops             16 x 16 x 15, 19       activity table and tile sum
``s1_`` to ``s3_``, ``gate_q``         flops             1,184                  coarse gate, request to arrival
``launch_meta_q.gate``                 flops             118                    gate of the launched column
``engine_meta_q``, gate fields         flops             4 x 68                 whole bits, eligibility, weights
``best_q``, ``result_q``               flops             2 x 90, 41             running bests, best and alternate
``patch_q``                            flops             2 x 22 x 70 (22) x 10  refinement patches
``source_q``                           flops             2 x 16 x 64 (16) x 10  source bands
``tracker_q``                          flops             169 x 85               best key and vector per partition
``wins_w``, ``clear_w``                flops             2 x 169                pending tracker writes and clears
other ``_w`` registers                 flops             1009                   sums, key and vector of the win
``me_tc_write``                        flops             440                    store word being handed off
``line_q``, ``upper_half_q``           flops             2 x 357, 2 x 43        write-back vectors, upper halves
``token_q``, ``tile_q``, ``colmv0_q``  flops             2601, 2560, 1344       token, tile, reference-0 field
=====================================  ================  =====================  =================================

Temporal classifier
-------------------

``fme_temporal`` holds two entries and classifies them in arrival order. An
open takes a free entry and registers the CTU's tag, searched references and
anchors beside the store, and its reference-0 neighbours and co-located
vectors into the view. The view is one set of registers with the
reference-0 vectors that the classification reads at once. It also takes the
vector of unit 0 of every node word and the four vectors of every block word
that reference 0 writes. Classification starts when the word flagged
``view`` (or ``last``) has been written, which for a CTU that searches both
references is during the second reference's refinement. The entry is stored
when the word flagged ``last`` arrives, and it is offered to the decision unit
with its 85 flag triples once it is both stored and classified. The decision
unit keeps its entry until the CTU's last beat is formed, so one entry is
normally under decision while the other is being filled or classified. No
CTU is opened while an entry waits for classification, because the view holds
one CTU.

===========  ===================================================================
store word   contents
===========  ===================================================================
0 to 20      node 0 to 20, five units of reference 0, then five of reference 1
21 to 36     raster 8x8 blocks ``4 q`` to ``4 q + 3`` (``q`` = word - 21), both
             references per block
37 to 44     decimated tile rows ``2 t`` and ``2 t + 1``
===========  ===================================================================

The store is one ``fme_ram_1r1w`` per reference, 215 bits wide (five
``part_result_t``), addressed by the entry and the word (entry 1 starts at
address 64). A node word holds the five units of one reference in each RAM,
a block word the four blocks of one reference, and a tile word row ``2 t`` in
the reference-0 RAM and row ``2 t + 1`` in the reference-1 RAM. A read
registers the word number and the entry's searched references, and the word
of the table above is put together from both RAM outputs, with the units of a
reference that is not searched read as zero.

Classification is sequenced per CTU.

=========  ==============================================================
step       work
=========  ==============================================================
sum16      sums of the sixteen 16x16 nodes' reference-0 block vectors
sum64      sums of the four 32x32 nodes and the 64x64 node
run        one chunk of four blocks a cycle, nodes 0 to 84 in order
s1         four block vectors scaled by ``M`` and the node sum
s2         ``|M v - sum|`` per lane and component
s3         lane sum of the chunk
s4         node totals ``Dx``, ``Dy``, the node vector and its A1, B1 and
           col neighbours
s5         flags, written into the entry
=========  ==============================================================

The 64x64 node takes 16 chunks, each 32x32 node four and every smaller node
one, 112 chunks a CTU, issued one a cycle. An 8x8 node uses one lane only,
so its deviation is 0 and it is always homogeneous. Scaling by ``M`` is a
left shift because ``M`` is a power of four. The limit ``thr * M^2`` is the
threshold shifted left by 12, 8, 4 or 0 bits, and ``4 D`` is ``D`` shifted
left by two.

Neighbours inside the CTU come from the entry's own 8x8 partitions.
Neighbours across the left or top CTU edge come from the neighbour snapshot
in the entry and are available when ``cx`` or ``cy`` is not 0. Because only
nodes inside the picture get flags, their A1 and B1 samples are inside the
picture whenever the neighbouring CTU exists. The col neighbour is the
co-located block at the node centre in raster order, available when the slot
uses the co-located field. Flags of nodes that are not inside, and of every
node when reference 0 is not searched, are forced to 0 in s5.

The classifier never stalls once started. The upper-node vector table is
padded to a power of two so that no index can read past its end.

==================  ================  =============  ==============================
storage             kind              size           contents
==================  ================  =============  ==============================
``u_store``         ``fme_ram_1r1w``  2 x 128 x 215  result store of two
                                                     entries, one RAM a
                                                     reference
``tc_head_q``       flops             2 x 83         tag, searched, anchors
``tc_view_q``       flops             3300           reference-0 vectors of the
                                                     21 upper nodes, 64 blocks,
                                                     16 neighbours and 64
                                                     co-located blocks
``tc_flags_q``      flops             2 x 85 x 3     temporal flags
node sums           flops             2 x (16 x 12   reference-0 vector sums of
                                      + 4 x 14       the 16x16, 32x32 and 64x64
                                      + 16)          nodes
==================  ================  =============  ==============================

Decision unit
-------------

``fme_decision`` joins the classified motion stream with the analysis stream,
decides the quadtree, and forms the CTU's 32 + 1 + leaves write beats. It
works on one CTU at a time under a state machine.

=========  =============================================================
state      work
=========  =============================================================
idle       waits for both inputs, latches per-node homogeneity,
           inside-the-picture flags, inter availability and lambda
load       one cycle
cost       ``fme_decision_cost``: leaf cost and shortlist mask of the 85
           nodes, one node a cycle through a store read and seven stages,
           started at the join so that the read overlaps the load state
tree       ``fme_decision_tree``: tree costs of the 21 inner nodes, node
           20 down to 0, four stages
emit       ``fme_decision_emit``: leaf selection, leaf count, then the
           beats
release    pops both inputs
=========  =============================================================

The analysis is buffered for two CTUs, and the temporal classifier's entry is
held in place, so both inputs stay valid until the last beat has been formed.
The analysis unit holds its result until it is taken, so the decision unit
copies it over 85 cycles, one node a cycle, into the analysis RAM (the
spatial class and intra shortlist of each node, one word a node and 85 words
an entry). The result is taken in the cycle of the last node, and its tag and
one spatial flatness bit a node (class homogeneous or flat), which the join
reads at once, enter a 2-entry FIFO in that cycle. The emitter reads the word
of each beat's node in the cycle the request is made, as it reads the result
store, and node 0 for the header. It reads only the FIFO's head entry, which
the copy never writes. The tags of the two inputs are not compared in the
RTL, because both streams carry CTUs in dispatch order. An assertion in the
decision checker compares them at release.

Cost pipeline
^^^^^^^^^^^^^

=======  ==============================================================
stage    work
=======  ==============================================================
read     store word of the node
s1       both references' results for the node's five partitions
s2       reference choice per unit (smaller valid SAD, reference 0 on a
         tie), distances to the anchor
s3       rates and summed SADs of the three partition types
s4       ``lambda * rate`` per type
s5       type costs
s6       leaf cost (2Nx2N for 8x8 or homogeneous nodes, else the least
         type, earlier type on a tie)
s7       stored leaf cost and shortlist mask
=======  ==============================================================

The mask is empty without inter data, 2Nx2N only for 8x8, 64x64 and
homogeneous nodes, and otherwise every type within ``Cmin + (Cmin >> 3)``.
An 8x8 node reads its block's word, which gives unit 0 only. The costs of
units 1 to 4 are then formed from zeros and ignored. Node tables are padded
to a power of two so that no read passes their end.

Tree and walk
^^^^^^^^^^^^^

The tree pipeline reads the four children of a node (leaf costs for 8x8
children, stored tree costs otherwise), adds them in two stages, and stores
the node's tree cost and ``leaf_ok`` (leaf cost at most the children's sum).
It drains before node 4 and before node 0 so that the 16x16 and 32x32 tree
costs have landed before their parents read them.

The walk is not sequential. A node is a leaf by rule when it is inside and
is homogeneous, is 8x8, or is a 32x32 or 16x16 node with inter data and
``leaf_ok``.
A block starts a leaf when its node at some level is a leaf by rule and no
ancestor is. This gives a 64-bit start mask in one cycle (walk state), its
population count is the leaf count (count state), and leaves are emitted by
repeatedly taking the lowest remaining start bit, which is z-order.

Beats
^^^^^

The emitter forms 16 motion-field beats, 16 decimated-tile beats, the header
and one beat per leaf, with ``last`` on the final record beat. A request
register names the next beat, and the store word that the beat needs is read
in the cycle the request is made. The beat is formed combinationally from the
held word and inputs into an ``fme_skid``, so one beat leaves a cycle while
the record writer takes them. Motion-field beat ``i`` holds raster blocks
``4 i`` to ``4 i + 3``. A block's vector is written only when its 8x8
partition is valid and its reference searched, else 0.

The decision unit stalls in emit on the record writer and in idle on either
input. Cost and tree never stall. Per CTU the cost sequencer issues 85 nodes
and the tree sequencer 21, one a cycle, each followed by its pipeline drain.
The leaf search takes two cycles, and the emitter forms 34 to 97 beats.

===================  ======================  ==========  =====================
storage              kind                    size        contents
===================  ======================  ==========  =====================
``u_analysis_fifo``  ``fme_fifo`` (flops)    2 x 124     analysis tags and
                                                         flatness bits
``u_analysis_ram``   ``fme_ram_1r1w``        170 x 26    spatial classes and
                                                         intra shortlists
``cost_leaf_q``,     flops                   85 x 32,    leaf costs, shortlist
``cost_mask_q``                              85 x 3      masks
``tree_cost_q``,     flops                   21 x 32,    inner tree costs and
``tree_leaf_ok_q``                           21 x 1      leaf tests
emit walk            flops                   64 x 4      start, level and
                                                         remaining bits
``u_beat_skid``      ``fme_skid`` (flops)    2 x 298     write beats
===================  ======================  ==========  =====================

Record writer
-------------

``fme_record_writer`` turns the decision unit's beat stream into write
bursts, matches the write responses to CTUs, acknowledges each CTU to the
job unit and sends the notify beats.

=========  ==============================================================
stage      work
=========  ==============================================================
input      ``fme_skid`` on ``dec_rw_beat``
plan       burst position, length and region offset of the beat, response
           and notify entries reserved
address    region base from the slot table plus the offset, into the
           2-entry AW FIFO, the beat into the 4-entry W FIFO
manager    AW and W skids of the AXI4 manager
=========  ==============================================================

The motion field and the decimated tile are one 16-beat burst each at
``512 k`` from their region bases. A record of ``1 + L`` beats is written at
``2560 k`` in bursts of 16 beats with a final shorter one, and the length of
every record burst is planned from the leaf count in the header beat, so no
beat has to be held back. Every burst starts on a 512-byte boundary. AWID is
the picture slot, so bursts of one slot respond in order.

Each burst pushes an entry (CTU 0 of a picture, slot, per-slot sequence
number, end of CTU) into a 16-entry burst FIFO in AW order. A B response sets
the done bit of the next sequence number of its slot (16 per slot), so
responses of different slots can come back in any order without a search.
The head of the burst FIFO retires when its done bit is set. Errors of a
CTU's bursts are merged, and the retirement of a CTU's last record burst
sends ``rw_job_ctu_done`` one cycle later with the merged error.

Each slot keeps a failed mark, loaded with the error of every acknowledged
CTU of the slot. A CTU is acknowledged with an error when one of its own
bursts failed or when the mark of its slot is set and it is not CTU 0 of a
picture. The first failed CTU of a picture therefore fails every later CTU
of that picture, even when their own writes succeed, and the job unit counts
only the CTUs before it, whatever the number of CTUs started by then. CTU 0
of the next picture on the slot clears the mark. This needs no signal from
the job unit, because a slot's CTUs are acknowledged in order and a slot is
reused only after its last CTU was acknowledged.

A notify entry (context, POC, index) is pushed into an 8-entry FIFO with the
CTU's first beat, and a counter of acknowledged CTUs releases the head. A
stalled notify port therefore lets responses be counted while notify beats
wait in order. The input stalls only when a new burst finds the burst FIFO
full or a new CTU finds the notify FIFO full, or when the plan register
cannot move into the AW and W FIFOs. One beat moves a cycle when the memory
takes them.

The burst FIFO holds a burst from its first beat until its response, so
with a write-response latency of 200 cycles it holds about two CTUs of
bursts. The depths of the burst and notify FIFOs are the parameters
``BURST_DEPTH`` (16) and ``CTU_DEPTH`` (8), which only the formal proofs
change. The record writer's testbench measured the cycles in which an input
beat waited for burst or notify room, with 155 CTUs (10,671 to 11,231 beats)
a run and a write-response latency of 200 cycles.

=====================  ==============  ======  ================  =========  ======
CTU rate               AW, W, B ready  notify  burst room        CTU room   peak
                                       ready   stalls            stalls     bursts
=====================  ==============  ======  ================  =========  ======
one per 1,400 cycles   75%, 75%, 80%   70%     0                 0          7
back to back           75%, 75%, 80%   70%     0                 0          16
back to back           100%            100%    450 to 565 of     0          16
                                               11,491 to 11,994
=====================  ==============  ======  ================  =========  ======

At one CTU per 1,400 cycles, the fastest rate of the large build, the writer
never stalls the decision unit for lack of room. Back to back CTUs stall for
burst room only against a memory that never stalls its channels, by 3 to 4
cycles a CTU, which costs no throughput at the decision unit's rate, so
the burst FIFO keeps its 16 entries. The runs are ``make -f
dv/unit/datapath/Makefile test-tb_fme_record_writer`` with
``DATAPATH_ARGS="+write_latency=200 +write_response_percent=80
+ready_percent=75 +notify_percent=70 +ctu_interval=N"``, where ``N`` is 1,400
or 1 (back to back), and 100 in every percentage for the last row, seeds 1
to 3.

A notify beat is sent for every CTU acknowledged without an error. The entry
of a CTU acknowledged with an error leaves the FIFO without a beat.

================  ======================  ==========  ==========================
storage           kind                    size        contents
================  ======================  ==========  ==========================
``u_in_skid``     ``fme_skid`` (flops)    2 x 298     input beats
plan register     flops                   289         beat and burst plan
``u_aw_fifo``     ``fme_fifo`` (flops)    2 x 48      AW commands
``u_w_fifo``      ``fme_fifo`` (flops)    4 x 257     W beats
``u_burst_fifo``  ``fme_fifo`` (flops)    16 x 8      bursts awaiting responses
response bits     flops                   4 x 16 x 2  done and error per slot
failed marks      flops                   4           last CTU of a slot failed
``u_ctu_fifo``    ``fme_fifo`` (flops)    8 x 46      notify entries
================  ======================  ==========  ==========================

Storage
-------

Every RAM of the block is an instance of ``fme_ram_sp`` (one port) or
``fme_ram_1r1w`` (one read and one write port). Both have a registered read
that holds its output until the next read, and ``fme_ram_1r1w`` returns the
old word when a read and a write meet on one address, so its users never let
that happen or forward the new word themselves. The table counts the
instances of the elaborated large build (8 contexts, 4 engines, 3840x2160)
and small build (4 contexts, 1 engine, 1920x1080) as instances x depth x
width. Flop arrays are listed with their units. The full-resolution rings
hold more than nine tenths of the bits in both builds.

=============================  ================  ===============  ===============  ==========  ==========
storage                        wrapper           large            small            large bits  small bits
=============================  ================  ===============  ===============  ==========  ==========
per-QP tables (``u_table``)    ``fme_ram_sp``    8 x 128 x 48     4 x 128 x 48     49,152      24,576
source buffer, motion copy     ``fme_ram_1r1w``  3 x 64 x 640     3 x 64 x 640     122,880     122,880
source buffer, analysis copy   ``fme_ram_1r1w``  3 x 64 x 640     3 x 64 x 640     122,880     122,880
full-resolution rings          ``fme_ram_sp``    16 x 8160 x 160  16 x 4080 x 160  20,889,600  10,444,800
full-resolution write buffers  ``fme_ram_1r1w``  2 x 64 x 177     2 x 64 x 177     22,656      22,656
decimated rings                ``fme_ram_sp``    32 x 240 x 160   32 x 120 x 160   1,228,800   614,400
direction block histograms     ``fme_ram_1r1w``  1 x 8 x 627      1 x 8 x 627      5,016       5,016
motion vector line             ``fme_ram_sp``    1 x 60 x 320     1 x 30 x 320     19,200      9,600
refinement partial sums        ``fme_ram_1r1w``  1 x 49 x 214     1 x 49 x 214     10,486      10,486
classifier result store        ``fme_ram_1r1w``  2 x 128 x 215    2 x 128 x 215    55,040      55,040
decision analysis words        ``fme_ram_1r1w``  1 x 170 x 26     1 x 170 x 26     4,420       4,420
total                                                                              22,530,130  11,436,754
=============================  ================  ===============  ===============  ==========  ==========

RAM macros
^^^^^^^^^^

An array of more than 4,096 bits is built from the ASAP7 platform's RAM macros.
Smaller arrays stay as flops, and synthesis refuses an array of more than
4,096 bits outside the wrappers. ``fme_ram_sp`` uses the single-port
``fakeram7`` cells and ``fme_ram_1r1w`` the register-file cells
(``fakeregfile``, one read and one write port). ``fme_ram_1r1w`` never takes
``fakeregfile_128x64``, whose M4 supply rails start 24 nm past the ends of its
pins, closer than the 72 nm that wide metal needs, so the router left
hundreds of spacing faults at its pins wherever several of them stood. Each wrapper tiles its array
by depth and width with the cell of least floor area for its depth and width,
taking the one with fewer tiles on a tie. The floor of a tile is its LEF
outline grown by the 2 um halo that placement keeps on every side of a macro
(``MACRO_PLACE_HALO`` in the layout config), so the two must be changed
together. Every ``fakeram7`` cell but ``fakeram7_64x256`` costs about 0.042 um2
a bit, and the register-file cells 0.034 to 0.056, so the choice weighs the bits that a tile wastes against the halo, power straps and
routing that every further macro brings. Small cells win where their depth
or width fits the array well, and tall cells win for deep arrays. A
full-resolution ring bank of the large build (8,160 x 160) takes 20
``fakeram7_2048x39`` tiles in place of 160 ``fakeram7_256x32``. Its cell area
grows by 21%, because 35 of each 195 bits are padding, while its floor shrinks
by 9%. The bank of the small build (4,080 x 160) takes 10 of the same tiles in
place of 80 ``fakeram7_256x32``, with the same gain in floor.
The row of a read is registered with the read and selects the tile output in
the next cycle. Width beyond the array is written as zero and never read, and
row selects past the last row read zero.

Neither kind of cell holds its output. ``fakeram7`` drives undefined data after
a cycle without a read or with a write, and ``fakeregfile`` after a cycle
without a read. Both wrappers therefore keep the last word read in a register
and return it until the next read, which gives the same cycle behaviour as the
flop arrays. The register-file cells state no result for a read of the word
being written in the same cycle. ``fme_ram_1r1w`` writes each word into its
macro one cycle late and returns a read of that waiting word from its own
register, so a read and a write of one word never meet in a cell and a read
still returns the old word when both are issued in the same cycle. The write
mask of the register-file cells is held at all ones.

The simulation models in ``rtl/macros`` behave as the cells do, with undefined
read data where the cells give none. The RAM checkers keep a shadow copy of
every word written and compare each read with it, for mapped and flop arrays
alike.

The table gives the cell of each array and the tiles of one instance as rows
x columns, then the macros of all its instances, as ``make synth`` counts
them.

=============================  ========================  ======  ======  ========================  ======  ======
array                          cell, large               tiles   macros  cell, small               tiles   macros
=============================  ========================  ======  ======  ========================  ======  ======
per-QP tables                  ``fakeram7_128x64``       1 x 1   8       ``fakeram7_128x64``       1 x 1   4
source buffer, both copies     ``fakeregfile_64x64``     1 x 10  60      ``fakeregfile_64x64``     1 x 10  60
full-resolution rings          ``fakeram7_2048x39``      4 x 5   320     ``fakeram7_2048x39``      2 x 5   160
full-resolution write buffers  ``fakeregfile_64x64``     1 x 3   6       ``fakeregfile_64x64``     1 x 3   6
decimated rings                ``fakeram7_256x32``       1 x 5   160     ``fakeram7_128x64``       1 x 3   96
direction block histograms     ``fakeregfile_32x46``     1 x 14  14      ``fakeregfile_32x46``     1 x 14  14
motion vector line             ``fakeram7_64x25``        1 x 13  13      ``fakeram7_64x25``        1 x 13  13
refinement partial sums        ``fakeregfile_64x64``     1 x 4   4       ``fakeregfile_64x64``     1 x 4   4
classifier result store        ``fakeregfile_64x64``     2 x 4   16      ``fakeregfile_64x64``     2 x 4   16
decision analysis words        ``fakeregfile_64x64``     3 x 1   3       ``fakeregfile_64x64``     3 x 1   3
total                                                            604                                       376
=============================  ========================  ======  ======  ========================  ======  ======
