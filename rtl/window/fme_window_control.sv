module fme_window_control
  import fme_pkg::*;
  import fme_window_pkg::*;
#(
    parameter int MAX_WIDTH  = 3840,
    parameter int MAX_HEIGHT = 2160
) (
    input logic clk,
    input logic rst_n,
    input slot_t [SLOT_COUNT-1:0] job_slot_cfg,
    input slot_state_t [SLOT_COUNT-1:0] job_slot_state,
    input logic job_win_pic_valid,
    output logic job_win_pic_ready,
    input logic [SLOT_W-1:0] job_win_pic_slot,
    output logic [REF_COUNT-1:0] win_me_coarse_ready,
    output logic [REF_COUNT-1:0] win_me_fine_ready,
    output logic win_me_colmv_ready,
    output mv_t [REF_COUNT-1:0][BLOCK_COUNT-1:0] win_me_colmv,
    input logic me_win_ctu_done,
    input logic me_win_full_req_valid,
    output logic win_me_full_req_ready,
    input win_full_req_t me_win_full_req,
    output win_full_row_t win_me_full_row,
    input logic me_win_dec_req_valid,
    output logic win_me_dec_req_ready,
    input win_dec_req_t me_win_dec_req,
    output win_dec_column_t win_me_dec_column,
    output logic win_rd_full_req_valid,
    input logic win_rd_full_req_ready,
    output rd_req_t win_rd_full_req,
    input logic win_rd_full_beat_valid,
    input rd_beat_t win_rd_full_beat,
    output logic win_rd_dec_req_valid,
    input logic win_rd_dec_req_ready,
    output rd_req_t win_rd_dec_req,
    input logic win_rd_dec_beat_valid,
    input rd_beat_t win_rd_dec_beat,
    output logic win_job_err_valid,
    output logic [SLOT_W-1:0] win_job_err_slot,
    output logic [SLOT_COUNT-1:0] win_job_slot_reading,
    output full_bank_cmd_t [REF_COUNT-1:0][FULL_BANKS-1:0] control_ring_full_cmd,
    output word_t [REF_COUNT-1:0] control_ring_full_wdata,
    output logic [REF_COUNT-1:0] control_ring_full_read,
    output logic [REF_COUNT-1:0][FULL_BANK_W-1:0] control_ring_full_rotate,
    output dec_bank_cmd_t [REF_COUNT-1:0][DEC_BANKS-1:0] control_ring_dec_cmd,
    output word_t [REF_COUNT-1:0][DEC_GROUPS-1:0] control_ring_dec_wdata,
    output logic [REF_COUNT-1:0] control_ring_dec_read,
    output logic [REF_COUNT-1:0][DEC_BANK_W-1:0] control_ring_dec_first,
    output logic [REF_COUNT-1:0][1:0] control_ring_dec_col,
    input word_t [REF_COUNT-1:0][FULL_READ_WORDS-1:0] ring_control_full_words,
    input  logic            [ REF_COUNT-1:0][DEC_READ_GROUPS-1:0][DEC_GROUP_ROWS-1:0][SAMPLE_W-1:0]
        ring_control_dec_span
);

  localparam int DEC_CLIENTS = REF_COUNT + 1;
  localparam int INFLIGHT_W = $clog2(READS_OUTSTANDING_MAX + 1);

  // slot table at the inputs
  // Configuration is written at dispatch, a cycle or more before the picture beat that
  // names the slot, so the copy holds it by the time the slot is queued. The head's
  // ctu_limit is read from the port, because the head must leave a picture cut short in
  // the cycle the limit drops.
  win_slot_t  [SLOT_COUNT-1:0] slot_cfg_q;
  win_state_t [SLOT_COUNT-1:0] slot_state_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_cfg_q   <= '0;
      slot_state_q <= '0;
    end else begin
      for (int slot = 0; slot < SLOT_COUNT; slot++) begin
        slot_cfg_q[slot]   <= slot_fields(job_slot_cfg[slot]);
        slot_state_q[slot] <= state_fields(job_slot_state[slot]);
      end
    end
  end

  // picture queue
  logic [QUEUE_DEPTH-1:0][SLOT_W-1:0] queue_slot_q;
  logic [QUEUE_DEPTH-1:0] queue_dep_ended_q;
  seq_t head_seq_q;
  seq_t tail_seq_q;
  seq_t queue_count;
  logic queue_push;

  // head CTU
  logic head_loaded_q;
  logic [SLOT_W-1:0] head_slot_q;
  logic [CTU_COUNT_W-1:0] head_idx_q;
  coord_t head_cx_q;
  coord_t head_cy_q;
  coord_t head_cols_q;
  logic [PIC_DIM_W-1:0] head_width_q;
  logic [PIC_DIM_W-1:0] head_height_q;
  logic [REF_COUNT-1:0] head_ref_use_q;
  logic head_colmv_use_q;
  logic head_valid;
  logic head_at_limit;
  logic head_leave;
  // the slot is read a few fields at a time
  /* verilator lint_off UNUSEDSIGNAL */
  win_slot_t head_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  // picture beat, entered one cycle after it is taken
  logic pic_valid_q;
  logic pic_ready_q;
  logic [SLOT_W-1:0] pic_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pic_valid_q <= 1'b0;
      pic_ready_q <= 1'b0;
      pic_slot_q  <= '0;
    end else begin
      pic_valid_q <= job_win_pic_valid;
      pic_ready_q <= job_win_pic_ready;
      pic_slot_q  <= job_win_pic_slot;
    end
  end

  assign queue_count = tail_seq_q - head_seq_q;
  assign queue_push = pic_valid_q && pic_ready_q;
  assign job_win_pic_ready = (queue_count + seq_t'(queue_push) < seq_t'(QUEUE_DEPTH));

  assign head_valid = (head_seq_q != tail_seq_q);
  assign head_cfg = slot_cfg_q[queue_slot_q[head_seq_q[QUEUE_INDEX_W-1:0]]];
  assign head_at_limit = head_loaded_q && (head_idx_q >= job_slot_state[head_slot_q].ctu_limit);
  assign head_leave = head_at_limit;

  // the predecessor's end is kept, because its slot can be reused after release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_slot_q <= '0;
      queue_dep_ended_q <= '0;
      tail_seq_q <= '0;
    end else begin
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        // only the end of the predecessor matters here
        /* verilator lint_off UNUSEDSIGNAL */
        win_state_t dep_state;
        /* verilator lint_on UNUSEDSIGNAL */
        dep_state = slot_state_q[slot_cfg_q[queue_slot_q[entry]].dep_slot];
        if (dep_state.ended || !dep_state.busy) begin
          queue_dep_ended_q[entry] <= 1'b1;
        end
      end
      if (queue_push) begin
        queue_slot_q[tail_seq_q[QUEUE_INDEX_W-1:0]] <= pic_slot_q;
        queue_dep_ended_q[tail_seq_q[QUEUE_INDEX_W-1:0]] <=
            slot_state_q[slot_cfg_q[pic_slot_q].dep_slot].ended ||
            !slot_state_q[slot_cfg_q[pic_slot_q].dep_slot].busy;
        tail_seq_q <= tail_seq_q + 1'b1;
      end
    end
  end

  // head walk over CTUs in raster order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_seq_q <= '0;
      head_loaded_q <= 1'b0;
      head_slot_q <= '0;
      head_idx_q <= '0;
      head_cx_q <= '0;
      head_cy_q <= '0;
      head_cols_q <= '0;
      head_width_q <= '0;
      head_height_q <= '0;
      head_ref_use_q <= '0;
      head_colmv_use_q <= 1'b0;
    end else if (!head_loaded_q) begin
      if (head_valid) begin
        head_loaded_q <= 1'b1;
        head_slot_q <= queue_slot_q[head_seq_q[QUEUE_INDEX_W-1:0]];
        head_idx_q <= '0;
        head_cx_q <= '0;
        head_cy_q <= '0;
        head_cols_q <= head_cfg.ctu_cols;
        head_width_q <= head_cfg.width;
        head_height_q <= head_cfg.height;
        head_ref_use_q <= head_cfg.ref_use;
        head_colmv_use_q <= head_cfg.colmv_use;
      end
    end else if (head_leave) begin
      head_loaded_q <= 1'b0;
      head_seq_q <= head_seq_q + 1'b1;
      head_idx_q <= '0;
      head_cx_q <= '0;
      head_cy_q <= '0;
    end else if (me_win_ctu_done) begin
      head_idx_q <= head_idx_q + 1'b1;
      if (head_cx_q + 1'b1 == head_cols_q) begin
        head_cx_q <= '0;
        head_cy_q <= head_cy_q + 1'b1;
      end else begin
        head_cx_q <= head_cx_q + 1'b1;
      end
    end
  end

  logic head_colmv_use_next;

  assign head_colmv_use_next = (!head_loaded_q && head_valid) ? head_cfg.colmv_use :
      head_colmv_use_q;

  // fill walkers and read clients
  logic [REF_COUNT-1:0] full_walk_valid;
  logic [REF_COUNT-1:0] full_walk_taken;
  rd_req_t [REF_COUNT-1:0] full_walk_req;
  fill_burst_t [REF_COUNT-1:0] full_walk_burst;
  logic [REF_COUNT-1:0][1:0] full_release;
  logic [REF_COUNT-1:0] full_item_landed;
  fill_pos_t [REF_COUNT-1:0] full_landed;

  logic [DEC_CLIENTS-1:0] dec_walk_valid;
  logic [DEC_CLIENTS-1:0] dec_walk_taken;
  rd_req_t [DEC_CLIENTS-1:0] dec_walk_req;
  fill_burst_t [DEC_CLIENTS-1:0] dec_walk_burst;
  logic [REF_COUNT-1:0] dec_tile_done;
  logic [REF_COUNT-1:0] dec_tile_written;
  logic [REF_COUNT-1:0] dec_item_landed;
  logic [REF_COUNT-1:0] dec_read_hold;
  fill_pos_t [REF_COUNT-1:0] dec_landed;
  logic [REF_COUNT-1:0] full_place;
  seq_t [REF_COUNT-1:0] full_place_seq;
  logic [REF_COUNT-1:0][RING_POS_W-1:0] full_base;
  logic [REF_COUNT-1:0] dec_place;
  seq_t [REF_COUNT-1:0] dec_place_seq;
  logic [REF_COUNT-1:0][RING_POS_W-1:0] dec_base;
  logic [REF_COUNT-1:0][FULL_BASE_W-1:0] head_full_base;
  logic [REF_COUNT-1:0][DEC_BASE_W-1:0] head_dec_base;

  for (genvar ref_index = 0; ref_index < REF_COUNT; ref_index++) begin : g_walk
    fme_window_walker #(
        .DECIMATED  (1'b0),
        .REF_INDEX  (ref_index[0]),
        .CREDIT_MAX (FULL_BUFFER_BEATS),
        .CREDIT_COST(BURST_BEATS_MAX)
    ) u_full_walker (
        .clk(clk),
        .rst_n(rst_n),
        .slot_cfg(slot_cfg_q),
        .slot_state(slot_state_q),
        .queue_slot(queue_slot_q),
        .queue_dep_ended(queue_dep_ended_q),
        .head_seq(head_seq_q),
        .head_idx(head_idx_q),
        .tail_seq(tail_seq_q),
        .head_leave(head_leave),
        .head_leave_seq(head_seq_q),
        .walk_req_valid(full_walk_valid[ref_index]),
        .walk_req_taken(full_walk_taken[ref_index]),
        .walk_req(full_walk_req[ref_index]),
        .walk_burst(full_walk_burst[ref_index]),
        .walk_credit_release(full_release[ref_index]),
        .walk_item_landed(full_item_landed[ref_index]),
        .walk_landed(full_landed[ref_index]),
        .walk_place(full_place[ref_index]),
        .walk_place_seq(full_place_seq[ref_index]),
        .walk_base(full_base[ref_index])
    );

    fme_window_walker #(
        .DECIMATED  (1'b1),
        .REF_INDEX  (ref_index[0]),
        .CREDIT_MAX (DEC_BUFFER_TILES),
        .CREDIT_COST(1)
    ) u_dec_walker (
        .clk(clk),
        .rst_n(rst_n),
        .slot_cfg(slot_cfg_q),
        .slot_state(slot_state_q),
        .queue_slot(queue_slot_q),
        .queue_dep_ended(queue_dep_ended_q),
        .head_seq(head_seq_q),
        .head_idx(head_idx_q),
        .tail_seq(tail_seq_q),
        .head_leave(head_leave),
        .head_leave_seq(head_seq_q),
        .walk_req_valid(dec_walk_valid[ref_index]),
        .walk_req_taken(dec_walk_taken[ref_index]),
        .walk_req(dec_walk_req[ref_index]),
        .walk_burst(dec_walk_burst[ref_index]),
        .walk_credit_release({1'b0, dec_tile_written[ref_index]}),
        .walk_item_landed(dec_item_landed[ref_index]),
        .walk_landed(dec_landed[ref_index]),
        .walk_place(dec_place[ref_index]),
        .walk_place_seq(dec_place_seq[ref_index]),
        .walk_base(dec_base[ref_index])
    );
  end

  // ring bases of the queued pictures
  // A walker places its picture long before the head's first ready bit for that ring, so
  // the read pipelines can register the head's bases one cycle behind the head.
  logic [QUEUE_DEPTH-1:0][REF_COUNT-1:0][FULL_BASE_W-1:0] queue_full_base_q;
  logic [QUEUE_DEPTH-1:0][REF_COUNT-1:0][DEC_BASE_W-1:0] queue_dec_base_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_full_base_q <= '0;
      queue_dec_base_q  <= '0;
    end else begin
      for (int ref_index = 0; ref_index < REF_COUNT; ref_index++) begin
        if (full_place[ref_index]) begin
          queue_full_base_q[full_place_seq[ref_index][QUEUE_INDEX_W-1:0]][ref_index] <=
              full_base[ref_index][FULL_BASE_W:1];
        end
        if (dec_place[ref_index]) begin
          queue_dec_base_q[dec_place_seq[ref_index][QUEUE_INDEX_W-1:0]][ref_index] <=
              dec_base[ref_index][DEC_BASE_W-1:0];
        end
      end
    end
  end

  assign head_full_base = queue_full_base_q[head_seq_q[QUEUE_INDEX_W-1:0]];
  assign head_dec_base  = queue_dec_base_q[head_seq_q[QUEUE_INDEX_W-1:0]];

  // co-located field
  logic colmv_beat_valid;
  logic colmv_head_ready;
  logic colmv_next_ready;
  mv_t [REF_COUNT-1:0][BLOCK_COUNT-1:0] colmv_head;
  logic [3:0] dec_land_index;
  logic [AXI_DATA_W-1:0] dec_land_data;
  fill_burst_t dec_land_head;

  fme_window_colmv u_colmv (
      .clk(clk),
      .rst_n(rst_n),
      .slot_cfg(slot_cfg_q),
      .slot_state(slot_state_q),
      .queue_slot(queue_slot_q),
      .queue_dep_ended(queue_dep_ended_q),
      .head_seq(head_seq_q),
      .head_idx(head_idx_q),
      .tail_seq(tail_seq_q),
      .head_leave(head_leave),
      .head_leave_seq(head_seq_q),
      .head_colmv_use(head_colmv_use_q),
      .head_colmv_use_next(head_colmv_use_next),
      .head_done(me_win_ctu_done && head_loaded_q && !head_at_limit),
      .colmv_req_valid(dec_walk_valid[REF_COUNT]),
      .colmv_req_taken(dec_walk_taken[REF_COUNT]),
      .colmv_req(dec_walk_req[REF_COUNT]),
      .colmv_burst(dec_walk_burst[REF_COUNT]),
      .colmv_beat_valid(colmv_beat_valid),
      .colmv_beat_entry(dec_land_head.entry),
      .colmv_beat_index(dec_land_index),
      .colmv_beat_data(dec_land_data),
      .colmv_head_ready(colmv_head_ready),
      .colmv_next_ready(colmv_next_ready),
      .colmv_head(colmv_head)
  );

  // full-resolution client
  logic full_fire;
  fill_burst_t full_fire_burst;
  logic [ARB_ENTRIES-1:0] full_held_valid;
  fill_burst_t [ARB_ENTRIES-1:0] full_held_burst;
  logic [REF_COUNT-1:0] full_push_valid;
  full_write_t full_push;
  logic [REF_COUNT-1:0] full_discard;
  logic [REF_COUNT-1:0] full_drain;
  logic [REF_COUNT-1:0] full_push_room;
  logic [REF_COUNT-1:0] full_read_hold;
  logic full_err_valid;
  logic [SLOT_W-1:0] full_err_slot;
  logic full_burst_done;

  fme_window_arbiter #(
      .CLIENTS(REF_COUNT)
  ) u_full_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .arb_req_valid(full_walk_valid),
      .arb_req_taken(full_walk_taken),
      .arb_req(full_walk_req),
      .arb_burst(full_walk_burst),
      .arb_out_valid(win_rd_full_req_valid),
      .arb_out_ready(win_rd_full_req_ready),
      .arb_out_req(win_rd_full_req),
      .arb_fire(full_fire),
      .arb_fire_burst(full_fire_burst),
      .arb_held_valid(full_held_valid),
      .arb_held_burst(full_held_burst)
  );

  fme_window_full_land #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_full_land (
      .clk(clk),
      .rst_n(rst_n),
      .land_burst_valid(full_fire),
      .land_burst(full_fire_burst),
      .land_beat_valid(win_rd_full_beat_valid),
      .land_beat(win_rd_full_beat),
      .land_push_valid(full_push_valid),
      .land_push(full_push),
      .land_discard(full_discard),
      .land_burst_done(full_burst_done),
      .land_err_valid(full_err_valid),
      .land_err_slot(full_err_slot)
  );

  // decimated and co-located client
  logic dec_fire;
  fill_burst_t dec_fire_burst;
  logic [ARB_ENTRIES-1:0] dec_held_valid;
  fill_burst_t [ARB_ENTRIES-1:0] dec_held_burst;
  logic [REF_COUNT-1:0] dec_tile_valid;
  logic [REF_COUNT-1:0] dec_tile_room;
  logic dec_err_valid;
  logic [SLOT_W-1:0] dec_err_slot;
  logic dec_burst_done;

  fme_window_arbiter #(
      .CLIENTS(DEC_CLIENTS)
  ) u_dec_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .arb_req_valid(dec_walk_valid),
      .arb_req_taken(dec_walk_taken),
      .arb_req(dec_walk_req),
      .arb_burst(dec_walk_burst),
      .arb_out_valid(win_rd_dec_req_valid),
      .arb_out_ready(win_rd_dec_req_ready),
      .arb_out_req(win_rd_dec_req),
      .arb_fire(dec_fire),
      .arb_fire_burst(dec_fire_burst),
      .arb_held_valid(dec_held_valid),
      .arb_held_burst(dec_held_burst)
  );

  fme_window_dec_land u_dec_land (
      .clk(clk),
      .rst_n(rst_n),
      .land_burst_valid(dec_fire),
      .land_burst(dec_fire_burst),
      .land_beat_valid(win_rd_dec_beat_valid),
      .land_beat(win_rd_dec_beat),
      .land_tile_valid(dec_tile_valid),
      .land_colmv_valid(colmv_beat_valid),
      .land_index(dec_land_index),
      .land_data(dec_land_data),
      .land_head(dec_land_head),
      .land_burst_done(dec_burst_done),
      .land_err_valid(dec_err_valid),
      .land_err_slot(dec_err_slot)
  );

  // write sides of the rings and read pipelines
  logic [REF_COUNT-1:0][FULL_BANKS-1:0] full_read_en;
  logic [FULL_BANKS-1:0][FULL_ADDR_W-1:0] full_read_addr;
  logic [REF_COUNT-1:0] full_written;
  logic [REF_COUNT-1:0][DEC_BANKS-1:0] dec_read_en;
  logic [DEC_ADDR_W-1:0] dec_read_addr;

  for (genvar ref_index = 0; ref_index < REF_COUNT; ref_index++) begin : g_ring
    fme_window_full_write #(
        .MAX_WIDTH(MAX_WIDTH)
    ) u_full_write (
        .clk(clk),
        .rst_n(rst_n),
        .ring_push_valid(full_push_valid[ref_index]),
        .ring_push(full_push),
        .ring_rd_en(full_read_en[ref_index]),
        .ring_rd_addr(full_read_addr),
        .ring_cmd(control_ring_full_cmd[ref_index]),
        .ring_wdata(control_ring_full_wdata[ref_index]),
        .ring_push_room(full_push_room[ref_index]),
        .ring_written(full_written[ref_index]),
        .ring_drain(full_drain[ref_index]),
        .ring_item_landed(full_item_landed[ref_index]),
        .ring_read_hold(full_read_hold[ref_index])
    );

    assign full_release[ref_index] = 2'(full_written[ref_index]) + 2'(full_discard[ref_index]);

    fme_window_dec_write u_dec_write (
        .clk(clk),
        .rst_n(rst_n),
        .ring_beat_valid(dec_tile_valid[ref_index]),
        .ring_beat_index(dec_land_index),
        .ring_beat(beat_samples(dec_land_data)),
        .ring_burst(dec_land_head),
        .ring_rd_en(dec_read_en[ref_index]),
        .ring_rd_addr(dec_read_addr),
        .ring_cmd(control_ring_dec_cmd[ref_index]),
        .ring_wdata(control_ring_dec_wdata[ref_index]),
        .ring_room(dec_tile_room[ref_index]),
        .ring_tile_written(dec_tile_written[ref_index]),
        .ring_tile_done(dec_tile_done[ref_index]),
        .ring_item_landed(dec_item_landed[ref_index]),
        .ring_read_hold(dec_read_hold[ref_index])
    );
  end

  // both references share each read pipeline, so either ring's hold stops it
  assign win_me_full_req_ready = !(|full_read_hold);
  assign win_me_dec_req_ready  = !(|dec_read_hold);

  // Read requests go straight into flops at the port, with the ready they met, and
  // the clamp and bank addresses of the first pipeline cycle are computed from these.
  logic full_req_valid_q;
  logic full_req_ready_q;
  win_full_req_t full_req_q;
  logic dec_req_valid_q;
  logic dec_req_ready_q;
  win_dec_req_t dec_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_req_valid_q <= 1'b0;
      full_req_ready_q <= 1'b0;
      full_req_q <= '0;
      dec_req_valid_q <= 1'b0;
      dec_req_ready_q <= 1'b0;
      dec_req_q <= '0;
    end else begin
      full_req_valid_q <= me_win_full_req_valid;
      full_req_ready_q <= win_me_full_req_ready;
      full_req_q <= me_win_full_req;
      dec_req_valid_q <= me_win_dec_req_valid;
      dec_req_ready_q <= win_me_dec_req_ready;
      dec_req_q <= me_win_dec_req;
    end
  end

  fme_window_full_read #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_full_read (
      .clk(clk),
      .rst_n(rst_n),
      .pic_width(head_width_q),
      .pic_height(head_height_q),
      .pic_base(head_full_base),
      .me_win_full_req_valid(full_req_valid_q && full_req_ready_q),
      .me_win_full_req(full_req_q),
      .read_en(full_read_en),
      .read_addr(full_read_addr),
      .ring_read(control_ring_full_read),
      .ring_rotate(control_ring_full_rotate),
      .ring_words(ring_control_full_words),
      .win_me_full_row(win_me_full_row)
  );

  fme_window_dec_read u_dec_read (
      .clk(clk),
      .rst_n(rst_n),
      .pic_width(head_width_q),
      .pic_height(head_height_q),
      .pic_base(head_dec_base),
      .me_win_dec_req_valid(dec_req_valid_q && dec_req_ready_q),
      .me_win_dec_req(dec_req_q),
      .read_en(dec_read_en),
      .read_addr(dec_read_addr),
      .ring_read(control_ring_dec_read),
      .ring_first(control_ring_dec_first),
      .ring_col(control_ring_dec_col),
      .ring_span(ring_control_dec_span),
      .win_me_dec_column(win_me_dec_column)
  );

  // ready bits of the head CTU, and of the next one for the cycle after a done
  fill_pos_t need_full;
  fill_pos_t need_dec;
  fill_pos_t need_full_next;
  fill_pos_t need_dec_next;
  coord_t head_last_col;
  coord_t head_next_cx;
  coord_t head_next_cy;
  logic head_ready_ok;
  logic head_next_ok;
  logic [REF_COUNT-1:0] coarse_ready_q;
  logic [REF_COUNT-1:0] fine_ready_q;
  logic colmv_ready_q;

  assign head_last_col = head_cols_q - 1'b1;
  assign head_ready_ok = head_loaded_q && !head_at_limit;
  assign head_next_ok = head_ready_ok &&
      (head_idx_q + 1'b1 < job_slot_state[head_slot_q].ctu_limit);
  assign head_next_cx = (head_cx_q == head_last_col) ? '0 : head_cx_q + 1'b1;
  assign head_next_cy = (head_cx_q == head_last_col) ? head_cy_q + 1'b1 : head_cy_q;

  // the last item a CTU needs, its column reach clipped to the picture
  function automatic fill_pos_t need_of(seq_t seq, coord_t cx, coord_t cy, coord_t last_col,
                                        coord_t reach);
    fill_pos_t need;
    need = '{valid: 1'b1, seq: seq, step: cy, col: cx};
    if (CTU_COUNT_W'(cx) + CTU_COUNT_W'(reach) > CTU_COUNT_W'(last_col)) begin
      need.col = last_col;
    end else begin
      need.col = cx + reach;
    end
    return need;
  endfunction

  assign need_full = need_of(
      head_seq_q, head_cx_q, head_cy_q, head_last_col, coord_t'(FULL_GATE_REACH)
  );
  assign need_dec = need_of(
      head_seq_q, head_cx_q, head_cy_q, head_last_col, coord_t'(DEC_GATE_REACH)
  );
  assign need_full_next = need_of(
      head_seq_q, head_next_cx, head_next_cy, head_last_col, coord_t'(FULL_GATE_REACH)
  );
  assign need_dec_next = need_of(
      head_seq_q, head_next_cx, head_next_cy, head_last_col, coord_t'(DEC_GATE_REACH)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coarse_ready_q <= '0;
      fine_ready_q   <= '0;
      colmv_ready_q  <= 1'b0;
    end else if (me_win_ctu_done) begin
      for (int ref_index = 0; ref_index < REF_COUNT; ref_index++) begin
        coarse_ready_q[ref_index] <= head_next_ok && (!head_ref_use_q[ref_index] || pos_covers(
            dec_landed[ref_index], need_dec_next
        ));
        fine_ready_q[ref_index] <= head_next_ok && (!head_ref_use_q[ref_index] || pos_covers(
            full_landed[ref_index], need_full_next
        ));
      end
      colmv_ready_q <= head_next_ok && colmv_next_ready;
    end else begin
      for (int ref_index = 0; ref_index < REF_COUNT; ref_index++) begin
        coarse_ready_q[ref_index] <= head_ready_ok && (!head_ref_use_q[ref_index] || pos_covers(
            dec_landed[ref_index], need_dec
        ));
        fine_ready_q[ref_index] <= head_ready_ok && (!head_ref_use_q[ref_index] || pos_covers(
            full_landed[ref_index], need_full
        ));
      end
      colmv_ready_q <= head_ready_ok && colmv_head_ready;
    end
  end

  assign win_me_coarse_ready = coarse_ready_q;
  assign win_me_fine_ready = fine_ready_q;
  assign win_me_colmv_ready = colmv_ready_q;
  assign win_me_colmv = colmv_head;

  // read errors, one pulse a burst, the two clients taking turns
  logic full_err_pending_q;
  logic dec_err_pending_q;
  logic [SLOT_W-1:0] full_err_slot_q;
  logic [SLOT_W-1:0] dec_err_slot_q;
  logic err_valid_q;
  logic [SLOT_W-1:0] err_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_err_pending_q <= 1'b0;
      dec_err_pending_q <= 1'b0;
      full_err_slot_q <= '0;
      dec_err_slot_q <= '0;
      err_valid_q <= 1'b0;
      err_slot_q <= '0;
    end else begin
      err_valid_q <= full_err_pending_q || dec_err_pending_q;
      if (full_err_pending_q) begin
        err_slot_q <= full_err_slot_q;
        full_err_pending_q <= 1'b0;
      end else if (dec_err_pending_q) begin
        err_slot_q <= dec_err_slot_q;
        dec_err_pending_q <= 1'b0;
      end
      if (full_err_valid) begin
        full_err_pending_q <= 1'b1;
        full_err_slot_q <= full_err_slot;
      end
      if (dec_err_valid) begin
        dec_err_pending_q <= 1'b1;
        dec_err_slot_q <= dec_err_slot;
      end
    end
  end

  assign win_job_err_valid = err_valid_q;
  assign win_job_err_slot  = err_slot_q;

  // slots with fills queued, bursts raised or bursts in flight
  logic [SLOT_COUNT-1:0][INFLIGHT_W-1:0] full_inflight_q;
  logic [SLOT_COUNT-1:0][INFLIGHT_W-1:0] dec_inflight_q;
  logic [SLOT_COUNT-1:0] slot_queued;
  logic [SLOT_COUNT-1:0] slot_reading_q;

  always_comb begin
    slot_queued = '0;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      logic [QUEUE_INDEX_W-1:0] depth;
      depth = QUEUE_INDEX_W'(entry) - head_seq_q[QUEUE_INDEX_W-1:0];
      if (seq_t'(depth) < queue_count) begin
        slot_queued[queue_slot_q[entry]] = 1'b1;
      end
    end
    if (queue_push) begin
      slot_queued[pic_slot_q] = 1'b1;
    end
  end

  // The burst slot is taken from the head of each landing queue, because a burst ends in
  // request order.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_inflight_q <= '0;
      dec_inflight_q  <= '0;
    end else begin
      for (int slot = 0; slot < SLOT_COUNT; slot++) begin
        full_inflight_q[slot] <= full_inflight_q[slot] +
            INFLIGHT_W'(full_fire && (full_fire_burst.slot == SLOT_W'(slot))) -
            INFLIGHT_W'(full_burst_done && (full_err_slot == SLOT_W'(slot)));
        dec_inflight_q[slot] <= dec_inflight_q[slot] +
            INFLIGHT_W'(dec_fire && (dec_fire_burst.slot == SLOT_W'(slot))) -
            INFLIGHT_W'(dec_burst_done && (dec_err_slot == SLOT_W'(slot)));
      end
    end
  end

  // A raised request is never withdrawn, so it is issued even after the head has left its
  // picture. Its slot is held from the raise on, because the slot may leave the queue first.
  // An arbiter keeps a request in its entries until the cycle after the transfer, when
  // the fire starts its count of bursts in flight.
  logic [SLOT_COUNT-1:0] slot_held;

  always_comb begin
    slot_held = '0;
    for (int ref_index = 0; ref_index < REF_COUNT; ref_index++) begin
      if (full_walk_valid[ref_index]) begin
        slot_held[full_walk_burst[ref_index].slot] = 1'b1;
      end
    end
    for (int client = 0; client < DEC_CLIENTS; client++) begin
      if (dec_walk_valid[client]) begin
        slot_held[dec_walk_burst[client].slot] = 1'b1;
      end
    end
    for (int entry = 0; entry < ARB_ENTRIES; entry++) begin
      if (full_held_valid[entry]) begin
        slot_held[full_held_burst[entry].slot] = 1'b1;
      end
      if (dec_held_valid[entry]) begin
        slot_held[dec_held_burst[entry].slot] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_reading_q <= '0;
    end else begin
      for (int slot = 0; slot < SLOT_COUNT; slot++) begin
        slot_reading_q[slot] <= slot_queued[slot] || slot_held[slot] ||
            (full_inflight_q[slot] != '0) || (dec_inflight_q[slot] != '0);
      end
    end
  end

  assign win_job_slot_reading = slot_reading_q;

  logic unused_window;
  assign unused_window = ^{
    dec_land_head, full_push_room, dec_tile_room, full_drain, dec_tile_done, MAX_HEIGHT
  };

endmodule
