`ifndef SYNTHESIS
module fme_window_checker
  import fme_pkg::*;
  import fme_window_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            job_win_pic_valid,
    input logic                                            job_win_pic_ready,
    input logic          [    SLOT_W-1:0]                  job_win_pic_slot,
    input logic          [ REF_COUNT-1:0]                  win_me_coarse_ready,
    input logic          [ REF_COUNT-1:0]                  win_me_fine_ready,
    input logic                                            win_me_colmv_ready,
    input mv_t           [ REF_COUNT-1:0][BLOCK_COUNT-1:0] win_me_colmv,
    input logic                                            me_win_ctu_done,
    input logic                                            me_win_full_req_valid,
    // requests and beats are watched a few fields at a time
    /* verilator lint_off UNUSEDSIGNAL */
    input win_full_req_t                                   me_win_full_req,
    input logic                                            me_win_dec_req_valid,
    input win_dec_req_t                                    me_win_dec_req,
    input logic                                            win_rd_full_req_valid,
    input logic                                            win_rd_full_req_ready,
    input rd_req_t                                         win_rd_full_req,
    input logic                                            win_rd_full_beat_valid,
    input rd_beat_t                                        win_rd_full_beat,
    input logic                                            win_rd_dec_req_valid,
    input logic                                            win_rd_dec_req_ready,
    input rd_req_t                                         win_rd_dec_req,
    input logic                                            win_rd_dec_beat_valid,
    input rd_beat_t                                        win_rd_dec_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                            win_job_err_valid,
    input logic          [SLOT_COUNT-1:0]                  win_job_slot_reading,
    input logic                                            head_loaded_q,
    input logic                                            head_at_limit,
    input logic                                            head_colmv_use_q,
    input logic          [ REF_COUNT-1:0]                  head_ref_use_q,
    input seq_t                                            head_seq_q,
    input seq_t                                            tail_seq_q,
    // landed positions are watched for their picture only
    /* verilator lint_off UNUSEDSIGNAL */
    input fill_pos_t     [ REF_COUNT-1:0]                  full_landed,
    input fill_pos_t     [ REF_COUNT-1:0]                  dec_landed,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                            colmv_left_q,
    input seq_t                                            colmv_seq_q,
    input logic          [           1:0]                  colmv_entry_valid_q,
    input logic          [           1:0]                  colmv_entry_left_q,
    input seq_t          [           1:0]                  colmv_entry_seq_q,
    input logic          [ REF_COUNT-1:0]                  full_place,
    input seq_t          [ REF_COUNT-1:0]                  full_place_seq,
    input logic          [ REF_COUNT-1:0][RING_POS_W-1:0]  full_base,
    input logic          [ REF_COUNT-1:0]                  dec_place,
    input seq_t          [ REF_COUNT-1:0]                  dec_place_seq,
    input logic          [ REF_COUNT-1:0][RING_POS_W-1:0]  dec_base,
    input logic          [ REF_COUNT-1:0][FULL_BASE_W-1:0] full_read_base,
    input logic          [ REF_COUNT-1:0][DEC_BASE_W-1:0]  dec_read_base,
    input logic                                            full_req_ref,
    input logic                                            dec_req_ref,
    input logic                                            full_req_valid_q,
    input logic                                            full_req_ready_q,
    input logic                                            dec_req_valid_q,
    input logic                                            dec_req_ready_q,
    input logic          [ REF_COUNT-1:0]                  full_push_valid,
    input logic          [ REF_COUNT-1:0]                  full_push_room,
    input logic          [ REF_COUNT-1:0]                  dec_tile_valid,
    input logic          [ REF_COUNT-1:0]                  dec_tile_room,
    input logic          [ REF_COUNT-1:0]                  full_walk_valid,
    input logic          [   REF_COUNT:0]                  dec_walk_valid,
    input logic                                            full_fire,
    input logic                                            dec_fire,
    input logic          [ARB_ENTRIES-1:0]                 full_held_valid,
    input logic          [ARB_ENTRIES-1:0]                 dec_held_valid,
    // bursts are watched for their slot only
    /* verilator lint_off UNUSEDSIGNAL */
    input fill_burst_t   [ REF_COUNT-1:0]                  full_walk_burst,
    input fill_burst_t   [   REF_COUNT:0]                  dec_walk_burst,
    input fill_burst_t                                     full_fire_burst,
    input fill_burst_t                                     dec_fire_burst,
    input fill_burst_t   [ARB_ENTRIES-1:0]                 full_held_burst,
    input fill_burst_t   [ARB_ENTRIES-1:0]                 dec_held_burst
    /* verilator lint_on UNUSEDSIGNAL */
);

  // a picture in the queue, at or after the head
  // The head and tail are arguments, so that a property samples them with the position.
  function automatic logic queued(seq_t seq, seq_t head, seq_t tail);
    return seq_t'(seq - head) < seq_t'(tail - head);
  endfunction

  // bursts of this unit, the most that the buffer credits allow on each client
  localparam int FULL_BURSTS_MAX = REF_COUNT * FULL_BUFFER_BEATS / BURST_BEATS_MAX;
  localparam int DEC_BURSTS_MAX = REF_COUNT * DEC_BUFFER_TILES + 2;

  int unsigned full_outstanding_q;
  int unsigned dec_outstanding_q;
  int unsigned full_beat_q;
  int unsigned dec_beat_q;
  logic full_port_fire;
  logic dec_port_fire;
  logic colmv_any_valid;

  assign full_port_fire = win_rd_full_req_valid && win_rd_full_req_ready;
  assign dec_port_fire  = win_rd_dec_req_valid && win_rd_dec_req_ready;

  always_comb begin
    colmv_any_valid = 1'b0;
    for (int ref_index = 0; ref_index < REF_COUNT; ref_index++) begin
      for (int block = 0; block < BLOCK_COUNT; block++) begin
        colmv_any_valid |= win_me_colmv[ref_index][block].valid;
      end
    end
  end

  // slots of issued bursts in request order, until the last beat returns
  // The arbiter learns of a transfer one cycle late, and its fire names the burst then.
  localparam int ISSUED_DEPTH = 16;
  localparam int ISSUED_W = $clog2(ISSUED_DEPTH);

  logic [ISSUED_DEPTH-1:0][SLOT_W-1:0] full_issued_slot_q;
  logic [ISSUED_DEPTH-1:0][SLOT_W-1:0] dec_issued_slot_q;
  logic [ISSUED_W-1:0] full_issued_read_q;
  logic [ISSUED_W-1:0] full_issued_write_q;
  logic [ISSUED_W-1:0] dec_issued_read_q;
  logic [ISSUED_W-1:0] dec_issued_write_q;
  logic [SLOT_COUNT-1:0] slot_burst_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_issued_slot_q  <= '0;
      dec_issued_slot_q   <= '0;
      full_issued_read_q  <= '0;
      full_issued_write_q <= '0;
      dec_issued_read_q   <= '0;
      dec_issued_write_q  <= '0;
    end else begin
      if (full_fire) begin
        full_issued_slot_q[full_issued_write_q] <= full_fire_burst.slot;
        full_issued_write_q <= full_issued_write_q + 1'b1;
      end
      if (win_rd_full_beat_valid && win_rd_full_beat.last) begin
        full_issued_read_q <= full_issued_read_q + 1'b1;
      end
      if (dec_fire) begin
        dec_issued_slot_q[dec_issued_write_q] <= dec_fire_burst.slot;
        dec_issued_write_q <= dec_issued_write_q + 1'b1;
      end
      if (win_rd_dec_beat_valid && win_rd_dec_beat.last) begin
        dec_issued_read_q <= dec_issued_read_q + 1'b1;
      end
    end
  end

  // slots with a burst raised by a walker, in an arbiter entry or not fully returned
  always_comb begin
    slot_burst_held = '0;
    for (int ref_index = 0; ref_index < REF_COUNT; ref_index++) begin
      if (full_walk_valid[ref_index]) begin
        slot_burst_held[full_walk_burst[ref_index].slot] = 1'b1;
      end
    end
    for (int client = 0; client <= REF_COUNT; client++) begin
      if (dec_walk_valid[client]) begin
        slot_burst_held[dec_walk_burst[client].slot] = 1'b1;
      end
    end
    for (int entry = 0; entry < ARB_ENTRIES; entry++) begin
      if (full_held_valid[entry]) begin
        slot_burst_held[full_held_burst[entry].slot] = 1'b1;
      end
      if (dec_held_valid[entry]) begin
        slot_burst_held[dec_held_burst[entry].slot] = 1'b1;
      end
    end
    for (int index = 0; index < ISSUED_DEPTH; index++) begin
      if (ISSUED_W'(ISSUED_W'(index) - full_issued_read_q) <
          ISSUED_W'(full_issued_write_q - full_issued_read_q)) begin
        slot_burst_held[full_issued_slot_q[index]] = 1'b1;
      end
      if (ISSUED_W'(ISSUED_W'(index) - dec_issued_read_q) <
          ISSUED_W'(dec_issued_write_q - dec_issued_read_q)) begin
        slot_burst_held[dec_issued_slot_q[index]] = 1'b1;
      end
    end
  end

  // ring bases of the queued pictures, as the walkers placed them
  logic [QUEUE_DEPTH-1:0][REF_COUNT-1:0][RING_POS_W-1:0] placed_full_q;
  logic [QUEUE_DEPTH-1:0][REF_COUNT-1:0][RING_POS_W-1:0] placed_dec_q;
  logic [QUEUE_INDEX_W-1:0] head_entry_last_q;
  logic [REF_COUNT-1:0] head_ref_use_last_q;
  logic full_base_ok;
  logic dec_base_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      placed_full_q <= '0;
      placed_dec_q <= '0;
      head_entry_last_q <= '0;
      head_ref_use_last_q <= '0;
    end else begin
      head_entry_last_q <= head_seq_q[QUEUE_INDEX_W-1:0];
      head_ref_use_last_q <= head_ref_use_q;
      for (int ref_index = 0; ref_index < REF_COUNT; ref_index++) begin
        if (full_place[ref_index]) begin
          placed_full_q[full_place_seq[ref_index][QUEUE_INDEX_W-1:0]][ref_index] <=
              full_base[ref_index];
        end
        if (dec_place[ref_index]) begin
          placed_dec_q[dec_place_seq[ref_index][QUEUE_INDEX_W-1:0]][ref_index] <=
              dec_base[ref_index];
        end
      end
    end
  end

  // the read pipelines register the head's bases a cycle behind the head
  assign full_base_ok = !head_ref_use_last_q[full_req_ref] ||
      (RING_POS_W'({full_read_base[full_req_ref], 1'b0}) ==
       placed_full_q[head_entry_last_q][full_req_ref]);
  assign dec_base_ok = !head_ref_use_last_q[dec_req_ref] ||
      (RING_POS_W'(dec_read_base[dec_req_ref]) ==
       placed_dec_q[head_entry_last_q][dec_req_ref]);

  // own count of bursts and beats on each client
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_outstanding_q <= 0;
      dec_outstanding_q <= 0;
      full_beat_q <= 0;
      dec_beat_q <= 0;
    end else begin
      full_outstanding_q <= full_outstanding_q + 32'(full_port_fire) -
          32'(win_rd_full_beat_valid && win_rd_full_beat.last);
      dec_outstanding_q <= dec_outstanding_q + 32'(dec_port_fire) -
          32'(win_rd_dec_beat_valid && win_rd_dec_beat.last);
      if (win_rd_full_beat_valid) begin
        full_beat_q <= win_rd_full_beat.last ? 0 : full_beat_q + 1;
      end
      if (win_rd_dec_beat_valid) begin
        dec_beat_q <= win_rd_dec_beat.last ? 0 : dec_beat_q + 1;
      end
    end
  end

  // The lint tool takes the reset in disable iff for a synchronous use of an asynchronous
  // reset. The warning is waived here because checkers are never synthesized.
  // verilator lint_off SYNCASYNCNET

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // read requests to the manager
  window_full_req_held_a :
  assert property (win_rd_full_req_valid && !win_rd_full_req_ready |=>
                   win_rd_full_req_valid && $stable(
      win_rd_full_req
  ))
  else $error("window: full-resolution request changed while stalled");

  window_dec_req_held_a :
  assert property (win_rd_dec_req_valid && !win_rd_dec_req_ready |=>
                   win_rd_dec_req_valid && $stable(
      win_rd_dec_req
  ))
  else $error("window: decimated request changed while stalled");

  window_full_req_shape_a :
  assert property (win_rd_full_req_valid |->
                   win_rd_full_req.len == BURST_LEN_W'(BURST_BEATS_MAX - 1) &&
                   win_rd_full_req.addr[8:0] == '0)
  else $error("window: full-resolution burst not one aligned 512-byte block");

  window_dec_req_shape_a :
  assert property (win_rd_dec_req_valid |->
                   win_rd_dec_req.len == BURST_LEN_W'(BURST_BEATS_MAX - 1) &&
                   win_rd_dec_req.addr[8:0] == '0)
  else $error("window: decimated burst not one aligned 512-byte block");

  // returned beats
  window_full_beat_expected_a :
  assert property (win_rd_full_beat_valid |-> full_outstanding_q != 0 || full_port_fire)
  else $error("window: full-resolution beat without a request");

  window_dec_beat_expected_a :
  assert property (win_rd_dec_beat_valid |-> dec_outstanding_q != 0 || dec_port_fire)
  else $error("window: decimated beat without a request");

  // The landing queues take a burst in the cycle after its transfer, so its first beat must
  // come later. A beat in that cycle with only the new burst open would be its first.
  window_full_beat_after_request_a :
  assert property (full_port_fire |=> !(win_rd_full_beat_valid && full_outstanding_q == 1))
  else $error("window: full-resolution beat in the cycle after its request transfer");

  window_dec_beat_after_request_a :
  assert property (dec_port_fire |=> !(win_rd_dec_beat_valid && dec_outstanding_q == 1))
  else $error("window: decimated beat in the cycle after its request transfer");

  window_full_beat_last_a :
  assert property (win_rd_full_beat_valid |->
                   win_rd_full_beat.last == (full_beat_q == BURST_BEATS_MAX - 1))
  else $error("window: full-resolution burst not 16 beats");

  window_dec_beat_last_a :
  assert property (win_rd_dec_beat_valid |->
                   win_rd_dec_beat.last == (dec_beat_q == BURST_BEATS_MAX - 1))
  else $error("window: decimated burst not 16 beats");

  window_full_outstanding_a :
  assert property (full_outstanding_q <= FULL_BURSTS_MAX)
  else $error("window: %0d full-resolution bursts outstanding", full_outstanding_q);

  window_dec_outstanding_a :
  assert property (dec_outstanding_q <= DEC_BURSTS_MAX)
  else $error("window: %0d decimated bursts outstanding", dec_outstanding_q);

  // landing room reserved before issue
  window_full_room_a :
  assert property ((full_push_valid & ~full_push_room) == '0)
  else $error("window: full-resolution beat landed on a full write buffer");

  window_dec_room_a :
  assert property ((dec_tile_valid & ~dec_tile_room) == '0)
  else $error("window: decimated beat landed on a tile still being written");

  // picture queue
  window_pic_held_a :
  assert property (job_win_pic_valid && !job_win_pic_ready |=> job_win_pic_valid && $stable(
      job_win_pic_slot
  ))
  else $error("window: picture beat changed while stalled");

  window_queue_depth_a :
  assert property (seq_t'(tail_seq_q - head_seq_q) <= seq_t'(QUEUE_DEPTH))
  else $error("window: picture queue past its depth");

  // head CTU
  window_ready_head_a :
  assert property ((|win_me_coarse_ready || |win_me_fine_ready || win_me_colmv_ready) |->
                   head_loaded_q)
  else $error("window: ready without a head CTU");

  window_colmv_valid_a :
  assert property (colmv_any_valid |-> head_colmv_use_q)
  else $error("window: co-located vector valid for a picture without the field");

  window_done_head_a :
  assert property (me_win_ctu_done |-> head_loaded_q && !head_at_limit)
  else $error("window: CTU done without a head CTU");

  window_full_read_ready_a :
  assert property (me_win_full_req_valid |-> win_me_fine_ready[me_win_full_req.ref_sel])
  else $error("window: full-resolution read before the window is resident");

  // A read in stage 1 uses the picture edges registered from the head a cycle before, so
  // the head must have stayed on the read's picture since the ready bit it met was formed.
  window_read_picture_a :
  assert property ((full_req_valid_q && full_req_ready_q) || (dec_req_valid_q && dec_req_ready_q)
                   |-> $past(head_loaded_q) && ($past(head_seq_q) == $past(head_seq_q, 2)))
  else $error("window: read in stage 1 after the head left its picture");

  // A read in stage 1 finds its ring at the base its picture was placed at, in 8-row groups
  // on the full-resolution ring and in tiles on the decimated one.
  window_full_read_base_a :
  assert property (full_req_valid_q && full_req_ready_q |-> full_base_ok)
  else $error("window: full-resolution read of reference %0d at ring base %0d", full_req_ref,
              {full_read_base[full_req_ref], 1'b0});

  window_dec_read_base_a :
  assert property (dec_req_valid_q && dec_req_ready_q |-> dec_base_ok)
  else $error("window: decimated read of reference %0d at ring base %0d", dec_req_ref,
              dec_read_base[dec_req_ref]);

  window_dec_read_ready_a :
  assert property (me_win_dec_req_valid |-> win_me_coarse_ready[me_win_dec_req.ref_sel])
  else $error("window: decimated read before the window is resident");

  // A ready bit of a searched reference rises only on a landed position of a queued picture,
  // at or after the head, never on one of a picture the head has left, whatever the distance.
  for (genvar ref_index = 0; ref_index < REF_COUNT; ref_index++) begin : g_landed
    window_coarse_landed_a :
    assert property (win_me_coarse_ready[ref_index] |-> $past(
        !head_ref_use_q[ref_index] || (dec_landed[ref_index].valid &&
                                       queued(dec_landed[ref_index].seq, head_seq_q, tail_seq_q))
    ))
    else $error("window: coarse ready %0d on the landed position of a picture left", ref_index);

    window_fine_landed_a :
    assert property (win_me_fine_ready[ref_index] |-> $past(
        !head_ref_use_q[ref_index] || (full_landed[ref_index].valid &&
                                       queued(full_landed[ref_index].seq, head_seq_q, tail_seq_q))
    ))
    else $error("window: fine ready %0d on the landed position of a picture left", ref_index);
  end

  // The co-located reader's picture, unless the head has left it, and each of its entries
  // not left, are queued pictures, so an entry's number is matched only within the queue.
  window_colmv_seq_queued_a :
  assert property (!colmv_left_q |->
                   seq_t'(colmv_seq_q - head_seq_q) <= seq_t'(tail_seq_q - head_seq_q))
  else $error("window: co-located reader on picture %0d, not left and not queued", colmv_seq_q);

  for (genvar entry = 0; entry < 2; entry++) begin : g_colmv_entry
    window_colmv_entry_queued_a :
    assert property (colmv_entry_valid_q[entry] && !colmv_entry_left_q[entry] |->
                     queued(colmv_entry_seq_q[entry], head_seq_q, tail_seq_q))
    else $error("window: co-located entry %0d of picture %0d, not left and not queued", entry,
                colmv_entry_seq_q[entry]);
  end

  // landed data stays landed, so a ready bit holds until the CTU is done
  window_coarse_held_a :
  assert property ((|win_me_coarse_ready) && !me_win_ctu_done && !head_at_limit |=>
                   (win_me_coarse_ready & $past(
      win_me_coarse_ready
  )) == $past(
      win_me_coarse_ready
  ))
  else $error("window: coarse ready dropped before the CTU was done");

  window_fine_held_a :
  assert property ((|win_me_fine_ready) && !me_win_ctu_done && !head_at_limit |=>
                   (win_me_fine_ready & $past(
      win_me_fine_ready
  )) == $past(
      win_me_fine_ready
  ))
  else $error("window: fine ready dropped before the CTU was done");

  window_colmv_held_a :
  assert property (win_me_colmv_ready && !me_win_ctu_done && !head_at_limit |=>
                   win_me_colmv_ready && $stable(
      win_me_colmv
  ))
  else $error("window: co-located field changed before the CTU was done");

  // the job unit may release a slot once this level is low
  window_slot_reading_held_a :
  assert property ((slot_burst_held & ~win_job_slot_reading) == '0)
  else
    $error(
        "window: slots %b hold a burst but are not reported reading",
        slot_burst_held & ~win_job_slot_reading
    );

  window_err_known_a :
  assert property (!$isunknown(win_job_err_valid))
  else $error("window: unknown error pulse");

  window_full_stall_c :
  cover property (win_rd_full_req_valid && !win_rd_full_req_ready);

  window_ready_after_done_c :
  cover property (me_win_ctu_done ##1 (&win_me_fine_ready));

  // verilator lint_on SYNCASYNCNET

endmodule

bind fme_window_control fme_window_checker u_fme_window_checker (
    .clk(clk),
    .rst_n(rst_n),
    .job_win_pic_valid(job_win_pic_valid),
    .job_win_pic_ready(job_win_pic_ready),
    .job_win_pic_slot(job_win_pic_slot),
    .win_me_coarse_ready(win_me_coarse_ready),
    .win_me_fine_ready(win_me_fine_ready),
    .win_me_colmv_ready(win_me_colmv_ready),
    .win_me_colmv(win_me_colmv),
    .me_win_ctu_done(me_win_ctu_done),
    .me_win_full_req_valid(me_win_full_req_valid),
    .me_win_full_req(me_win_full_req),
    .me_win_dec_req_valid(me_win_dec_req_valid),
    .me_win_dec_req(me_win_dec_req),
    .win_rd_full_req_valid(win_rd_full_req_valid),
    .win_rd_full_req_ready(win_rd_full_req_ready),
    .win_rd_full_req(win_rd_full_req),
    .win_rd_full_beat_valid(win_rd_full_beat_valid),
    .win_rd_full_beat(win_rd_full_beat),
    .win_rd_dec_req_valid(win_rd_dec_req_valid),
    .win_rd_dec_req_ready(win_rd_dec_req_ready),
    .win_rd_dec_req(win_rd_dec_req),
    .win_rd_dec_beat_valid(win_rd_dec_beat_valid),
    .win_rd_dec_beat(win_rd_dec_beat),
    .win_job_err_valid(win_job_err_valid),
    .win_job_slot_reading(win_job_slot_reading),
    .head_loaded_q(head_loaded_q),
    .head_at_limit(head_at_limit),
    .head_colmv_use_q(head_colmv_use_q),
    .head_ref_use_q(head_ref_use_q),
    .head_seq_q(head_seq_q),
    .tail_seq_q(tail_seq_q),
    .full_landed(full_landed),
    .dec_landed(dec_landed),
    .colmv_left_q(u_colmv.colmv_left_q),
    .colmv_seq_q(u_colmv.colmv_seq_q),
    .colmv_entry_valid_q(u_colmv.entry_valid_q),
    .colmv_entry_left_q(u_colmv.entry_left_q),
    .colmv_entry_seq_q({u_colmv.entry_tag_q[1].seq, u_colmv.entry_tag_q[0].seq}),
    .full_place(full_place),
    .full_place_seq(full_place_seq),
    .full_base(full_base),
    .dec_place(dec_place),
    .dec_place_seq(dec_place_seq),
    .dec_base(dec_base),
    .full_read_base(u_full_read.base_q),
    .dec_read_base(u_dec_read.base_q),
    .full_req_ref(full_req_q.ref_sel),
    .dec_req_ref(dec_req_q.ref_sel),
    .full_req_valid_q(full_req_valid_q),
    .full_req_ready_q(full_req_ready_q),
    .dec_req_valid_q(dec_req_valid_q),
    .dec_req_ready_q(dec_req_ready_q),
    .full_push_valid(full_push_valid),
    .full_push_room(full_push_room),
    .dec_tile_valid(dec_tile_valid),
    .dec_tile_room(dec_tile_room),
    .full_walk_valid(full_walk_valid),
    .dec_walk_valid(dec_walk_valid),
    .full_walk_burst(full_walk_burst),
    .dec_walk_burst(dec_walk_burst),
    .full_fire(full_fire),
    .dec_fire(dec_fire),
    .full_held_valid(full_held_valid),
    .dec_held_valid(dec_held_valid),
    .full_fire_burst(full_fire_burst),
    .dec_fire_burst(dec_fire_burst),
    .full_held_burst(full_held_burst),
    .dec_held_burst(dec_held_burst)
);
`endif
