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
error response reports it with ``*_job_err`` and the slot.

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

``me_win_full_req`` (``win_full_req_t``, with a valid) returns
``win_full_row_t`` (70 samples from column ``x``, row ``y``, clamped to the
picture) exactly ``WIN_FULL_LATENCY`` cycles later. ``me_win_dec_req``
(``win_dec_req_t``) returns ``win_dec_column_t`` (19 decimated samples of
column ``x`` from row ``y`` down, clamped) exactly ``WIN_DEC_LATENCY`` cycles
later. Neither request ever stalls, so the window schedules its fill writes
around them. One request of each kind may be made every cycle.

Motion search to temporal classifier to decision
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``me_tc_result`` (``motion_result_t``) carries every CTU's results,
including CTUs of pictures that search no reference. ``tc_dec_result``
(``classified_t``) adds the temporal classes. ``ana_dec_result``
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
request only when it has room for every beat. The manager grants requests
round-robin while fewer than 16 bursts are outstanding. The record writer
drives the write channels through the manager, which checks and counts them.
