`timescale 1ns / 1ps

module tb_fme_window #(
    parameter int MAX_WIDTH  = 1920,
    parameter int MAX_HEIGHT = 1080
);

  import fme_pkg::*;

  localparam int NARROW_W = 640;
  localparam int PLANE_W = (MAX_WIDTH > NARROW_W) ? MAX_WIDTH : NARROW_W;
  localparam int PLANE_H = 336;
  localparam int LUMA_PLANES = 14;
  localparam int FIELDS = 6;
  localparam int FIELD_CTUS = 128;
  localparam int PICTURES = 32;
  localparam int MIXED_PICTURES = 16;
  localparam int CLIENTS = 2;
  localparam longint LUMA_BASE = 64'h01_0000_0000;
  localparam longint DEC_BASE = 64'h02_0000_0000;
  localparam longint FIELD_BASE = 64'h03_0000_0000;
  localparam int WATCHDOG_CYCLES = 200000;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // design under test
  slot_t [SLOT_COUNT-1:0] job_slot_cfg;
  slot_state_t [SLOT_COUNT-1:0] job_slot_state;
  logic job_win_pic_valid;
  logic job_win_pic_ready;
  logic [SLOT_W-1:0] job_win_pic_slot;
  logic [REF_COUNT-1:0] win_me_coarse_ready;
  logic [REF_COUNT-1:0] win_me_fine_ready;
  logic win_me_colmv_ready;
  mv_t [REF_COUNT-1:0][BLOCK_COUNT-1:0] win_me_colmv;
  logic me_win_ctu_done;
  logic me_win_full_req_valid;
  logic win_me_full_req_ready;
  win_full_req_t me_win_full_req;
  win_full_row_t win_me_full_row;
  logic me_win_dec_req_valid;
  logic win_me_dec_req_ready;
  win_dec_req_t me_win_dec_req;
  win_dec_column_t win_me_dec_column;
  logic [CLIENTS-1:0] rd_req_valid;
  logic [CLIENTS-1:0] rd_req_ready;
  rd_req_t [CLIENTS-1:0] rd_req;
  logic [CLIENTS-1:0] rd_beat_valid;
  rd_beat_t [CLIENTS-1:0] rd_beat;
  logic win_job_err_valid;
  logic [SLOT_W-1:0] win_job_err_slot;
  logic [SLOT_COUNT-1:0] win_job_slot_reading;

  fme_window #(
      .MAX_WIDTH (MAX_WIDTH),
      .MAX_HEIGHT(MAX_HEIGHT)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .job_slot_cfg(job_slot_cfg),
      .job_slot_state(job_slot_state),
      .job_win_pic_valid(job_win_pic_valid),
      .job_win_pic_ready(job_win_pic_ready),
      .job_win_pic_slot(job_win_pic_slot),
      .win_me_coarse_ready(win_me_coarse_ready),
      .win_me_fine_ready(win_me_fine_ready),
      .win_me_colmv_ready(win_me_colmv_ready),
      .win_me_colmv(win_me_colmv),
      .me_win_ctu_done(me_win_ctu_done),
      .me_win_full_req_valid(me_win_full_req_valid),
      .win_me_full_req_ready(win_me_full_req_ready),
      .me_win_full_req(me_win_full_req),
      .win_me_full_row(win_me_full_row),
      .me_win_dec_req_valid(me_win_dec_req_valid),
      .win_me_dec_req_ready(win_me_dec_req_ready),
      .me_win_dec_req(me_win_dec_req),
      .win_me_dec_column(win_me_dec_column),
      .win_rd_full_req_valid(rd_req_valid[0]),
      .win_rd_full_req_ready(rd_req_ready[0]),
      .win_rd_full_req(rd_req[0]),
      .win_rd_full_beat_valid(rd_beat_valid[0]),
      .win_rd_full_beat(rd_beat[0]),
      .win_rd_dec_req_valid(rd_req_valid[1]),
      .win_rd_dec_req_ready(rd_req_ready[1]),
      .win_rd_dec_req(rd_req[1]),
      .win_rd_dec_beat_valid(rd_beat_valid[1]),
      .win_rd_dec_beat(rd_beat[1]),
      .win_job_err_valid(win_job_err_valid),
      .win_job_err_slot(win_job_err_slot),
      .win_job_slot_reading(win_job_slot_reading)
  );

  // test pictures
  typedef struct {
    int width;
    int height;
    bit [1:0] ref_use;
    bit colmv_use;
    int luma_plane[2];
    int field;
    int limit_at;
    int limit_to;
    int dep_on;
  } picture_t;

  picture_t pictures[PICTURES];
  int picture_count;
  int error_count = 0;
  int ctu_cycles = 300;
  int latency_min = 200;
  int latency_max = 200;
  int ready_percent = 70;
  int err_percent = 0;
  int steady_limit = -1;
  int ack_delay = 300;
  int err_bursts = 0;
  int err_pulses = 0;
  int hold_picture = -1;
  int hold_cycles = 0;
  bit ready_hold = 1'b0;
  bit full_busy = 1'b0;
  longint full_held = 0;
  bit dec_busy = 1'b0;
  longint dec_held = 0;
  // each picture dispatched only once the head has left the one before
  bit dispatch_alone = 1'b0;

  // reference content, the decimated planes share the luma plane numbers
  logic [9:0] luma[LUMA_PLANES][PLANE_H][PLANE_W];
  logic [9:0] dec[LUMA_PLANES][PLANE_H/4][PLANE_W/4];
  logic signed [15:0] field[FIELDS][FIELD_CTUS][BLOCK_COUNT][4];
  int plane_width[LUMA_PLANES];
  int plane_height[LUMA_PLANES];
  logic [255:0] memory[longint];

  // picture progress seen by the job model
  int pic_slot[PICTURES];
  bit pic_dispatched[PICTURES];
  int pic_done_count[PICTURES];
  int pic_acked[PICTURES];
  bit pic_ended[PICTURES];
  int pic_wait[PICTURES];
  bit pic_left[PICTURES];

  function automatic int cols_of(int width);
    return (width + 63) / 64;
  endfunction

  function automatic int clamp(int value, int low, int high);
    return (value < low) ? low : ((value > high) ? high : value);
  endfunction

  function automatic longint luma_addr(int plane);
    return LUMA_BASE + longint'(plane) * 64'h100_0000;
  endfunction

  function automatic longint dec_addr(int plane);
    return DEC_BASE + longint'(plane) * 64'h10_0000;
  endfunction

  function automatic longint field_addr(int index);
    return FIELD_BASE + longint'(index) * 64'h10_0000;
  endfunction

  // planes in the tiled layouts
  // The setup tasks stay out of line, because inlined at every call they made one C++
  // function of 40 MB whose compile took most of the coverage build.
  task automatic fill_plane(int plane, int width, int height);
    /* verilator no_inline_task */
    int cols = cols_of(width);
    int rows = (height + 63) / 64;
    plane_width[plane]  = width;
    plane_height[plane] = height;
    for (int y = 0; y < PLANE_H; y++) begin
      for (int x = 0; x < NARROW_W; x++) begin
        luma[plane][y][x] = 10'($urandom);
      end
    end
    for (int y = 0; y < PLANE_H / 4; y++) begin
      for (int x = 0; x < NARROW_W / 4; x++) begin
        dec[plane][y][x] = 10'($urandom);
      end
    end
    // columns of the wide planes come last, so the narrow planes draw the same samples
    for (int y = 0; y < PLANE_H; y++) begin
      for (int x = NARROW_W; x < width; x++) begin
        luma[plane][y][x] = 10'($urandom);
      end
    end
    for (int y = 0; y < PLANE_H / 4; y++) begin
      for (int x = NARROW_W / 4; x < width / 4; x++) begin
        dec[plane][y][x] = 10'($urandom);
      end
    end
    for (int ty = 0; ty < rows; ty++) begin
      for (int tx = 0; tx < cols; tx++) begin
        for (int row = 0; row < 64; row++) begin
          for (int word = 0; word < 4; word++) begin
            logic [255:0] beat;
            for (int s = 0; s < 16; s++) begin
              int x = tx * 64 + word * 16 + s;
              int y = ty * 64 + row;
              beat[s*16+:16] = (x < width && y < height) ? {6'd0, luma[plane][y][x]} :
                  16'($urandom);
            end
            memory[(luma_addr(plane)+8192*(ty*cols+tx)+128*row+32*word)>>5] = beat;
          end
        end
        for (int row = 0; row < 16; row++) begin
          logic [255:0] beat;
          for (int s = 0; s < 16; s++) begin
            int x = tx * 16 + s;
            int y = ty * 16 + row;
            beat[s*16+:16] = (x < width / 4 && y < height / 4) ? {6'd0, dec[plane][y][x]} :
                16'($urandom);
          end
          memory[(dec_addr(plane)+512*(ty*cols+tx)+32*row)>>5] = beat;
        end
      end
    end
  endtask

  task automatic fill_field(int index, int ctus);
    /* verilator no_inline_task */
    for (int ctu = 0; ctu < ctus; ctu++) begin
      for (int beat_index = 0; beat_index < 16; beat_index++) begin
        logic [255:0] beat;
        for (int block = 0; block < 4; block++) begin
          for (int value = 0; value < 4; value++) begin
            logic signed [15:0] component;
            component = ($urandom_range(0, 3) == 0) ? 16'($urandom) :
                16'(int'($urandom_range(0, 1200)) - 600);
            field[index][ctu][beat_index*4+block][value] = component;
            beat[(block*4+value)*16+:16] = component;
          end
        end
        memory[(field_addr(index)+512*ctu+32*beat_index)>>5] = beat;
      end
    end
  endtask

  function automatic logic signed [9:0] saturate(logic signed [15:0] value);
    if (value > 16'sd511) return 10'sd511;
    if (value < -16'sd512) return -10'sd512;
    return value[9:0];
  endfunction

  // memory model, beats of a client in request order
  typedef struct {
    longint addr;
    int len;
    longint due;
    int err_beat;
  } burst_t;

  burst_t pending[CLIENTS][$];
  int beat_count[CLIENTS];
  int outstanding = 0;
  int outstanding_peak = 0;

  for (genvar client = 0; client < CLIENTS; client++) begin : g_memory
    always @(posedge clk) begin
      if (!rst_n) begin
        rd_req_ready[client]  <= 1'b0;
        rd_beat_valid[client] <= 1'b0;
        beat_count[client] = 0;
      end else begin
        if (rd_req_valid[client] && rd_req_ready[client]) begin
          burst_t burst;
          burst.addr = longint'(rd_req[client].addr);
          burst.len = int'(rd_req[client].len);
          burst.due = cycle + longint'($urandom_range(latency_min, latency_max));
          burst.err_beat = -1;
          if ($urandom_range(0, 99) < err_percent) begin
            burst.err_beat = int'($urandom_range(0, 15));
            err_bursts++;
          end
          if (burst.addr[8:0] + 32 * (burst.len + 1) > 512) begin
            $error("client %0d burst at %h leaves its 512-byte block", client, burst.addr);
            error_count++;
          end
          check_dependency(client, burst.addr);
          pending[client].push_back(burst);
          outstanding++;
          if (outstanding > outstanding_peak) outstanding_peak = outstanding;
        end
        rd_req_ready[client]  <= ($urandom_range(0, 99) < ready_percent) && !ready_hold;
        rd_beat_valid[client] <= 1'b0;
        if (pending[client].size() != 0 && pending[client][0].due <= cycle && $urandom_range(
                0, 3
            ) != 0) begin
          longint key;
          key = (pending[client][0].addr >> 5) + beat_count[client];
          if (!memory.exists(key)) begin
            $error("client %0d reads unmapped address %h", client, key << 5);
            error_count++;
          end
          rd_beat_valid[client] <= 1'b1;
          rd_beat[client].data  <= memory.exists(key) ? memory[key] : '0;
          rd_beat[client].err   <= (beat_count[client] == pending[client][0].err_beat);
          rd_beat[client].last  <= (beat_count[client] == pending[client][0].len);
          if (beat_count[client] == pending[client][0].len) begin
            beat_count[client] = 0;
            void'(pending[client].pop_front());
            outstanding--;
          end else begin
            beat_count[client]++;
          end
        end
      end
    end
  end

  // The picture of a burst is known from its address when exactly one dispatched picture
  // reads that range. Such a burst must keep its slot reading from the request until the
  // last beat is returned.
  function automatic int burst_owner(int client, longint addr);
    int owner = -1;
    int owners = 0;
    for (int p = 0; p < picture_count; p++) begin
      bit hit = 1'b0;
      longint base;
      if (!pic_dispatched[p]) continue;
      for (int r = 0; r < 2; r++) begin
        int plane = pictures[p].luma_plane[r];
        if (!pictures[p].ref_use[r]) continue;
        if (client == 0) begin
          base = luma_addr(plane);
          if (addr >= base && addr < base + 64'h100_0000) hit = 1'b1;
        end else begin
          base = dec_addr(plane);
          if (addr >= base && addr < base + 64'h10_0000) hit = 1'b1;
        end
      end
      base = field_addr(pictures[p].field);
      if (client == 1 && pictures[p].colmv_use && addr >= base && addr < base + 64'h10_0000) begin
        hit = 1'b1;
      end
      if (hit) begin
        owner = p;
        owners++;
      end
    end
    return (owners == 1) ? owner : -1;
  endfunction

  int owner_pending[CLIENTS][$];
  int owned_bursts = 0;
  int late_bursts = 0;
  int reading_errors = 0;

  for (genvar client = 0; client < CLIENTS; client++) begin : g_owner
    always @(posedge clk) begin
      if (rst_n) begin
        if (rd_req_valid[client] && rd_req_ready[client]) begin
          int owner;
          owner = burst_owner(client, longint'(rd_req[client].addr));
          owner_pending[client].push_back(owner);
          if (owner >= 0) begin
            owned_bursts++;
            if (pic_left[owner]) late_bursts++;
          end
        end
        if (rd_beat_valid[client] && rd_beat[client].last) begin
          void'(owner_pending[client].pop_front());
        end
      end
    end
  end

  task automatic check_owner(int client, int owner, string where);
    if (owner < 0) return;
    if (!pic_ended[owner] && win_job_slot_reading[pic_slot[owner]]) return;
    reading_errors++;
    if (reading_errors <= 10) begin
      $error("client %0d: burst of picture %0d %s while slot %0d reads %b, picture %s", client,
             owner, where, pic_slot[owner], win_job_slot_reading[pic_slot[owner]],
             pic_ended[owner] ? "ended" : "open");
    end
    error_count++;
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      for (int client = 0; client < CLIENTS; client++) begin
        if (rd_req_valid[client]) begin
          check_owner(client, burst_owner(client, longint'(rd_req[client].addr)), "requested");
        end
        for (int index = 0; index < owner_pending[client].size(); index++) begin
          check_owner(client, owner_pending[client][index], "in flight");
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && win_job_err_valid) begin
      err_pulses++;
      if (!job_slot_state[win_job_err_slot].busy) begin
        $error("error pulse for idle slot %0d", win_job_err_slot);
        error_count++;
      end
    end
  end

  // A read is told apart only by its address, so a plane or field that another picture in
  // flight also reads, with no dependency, leaves the read unattributed and unchecked.
  function automatic bit read_shared(int p, int plane, bit is_field);
    for (int q = 0; q < picture_count; q++) begin
      if (q != p && pic_dispatched[q] && !pic_ended[q]) begin
        if (is_field ? (pictures[q].colmv_use && pictures[q].field == pictures[p].field) :
            ((pictures[q].ref_use[0] && pictures[q].luma_plane[0] == plane) ||
             (pictures[q].ref_use[1] && pictures[q].luma_plane[1] == plane))) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // reads that depend on a predecessor's output must wait for its acknowledgement
  task automatic check_dependency(int client, longint addr);
    for (int p = 0; p < picture_count; p++) begin
      int d = pictures[p].dep_on;
      if (d >= 0 && pic_dispatched[p]) begin
        longint offset;
        if (client == 1) begin
          offset = addr - dec_addr(pictures[p].luma_plane[1]);
          if (pictures[p].ref_use[1] && offset >= 0 && offset < 64'h10_0000) begin
            if (!(pic_acked[d] > offset / 512 || pic_ended[d]) &&
                !read_shared(p, pictures[p].luma_plane[1], 1'b0)) begin
              $error("decimated tile %0d of picture %0d read before its predecessor wrote it",
                     offset / 512, p);
              error_count++;
            end
          end
          offset = addr - field_addr(pictures[p].field);
          if (pictures[p].colmv_use && offset >= 0 && offset < 64'h10_0000) begin
            if (!(pic_acked[d] > offset / 512 || pic_ended[d]) && !read_shared(p, 0, 1'b1)) begin
              $error("field entry %0d of picture %0d read before its predecessor wrote it",
                     offset / 512, p);
              error_count++;
            end
          end
        end
      end
    end
  endtask

  // job model: one slot a picture, released after the picture ends
  task automatic dispatch(int p);
    int slot = p % SLOT_COUNT;
    slot_t cfg;
    picture_t pic = pictures[p];
    @(negedge clk);
    while (job_slot_state[slot].busy) @(negedge clk);
    cfg = '0;
    cfg.cfg.width = 12'(pic.width);
    cfg.cfg.height = 12'(pic.height);
    cfg.ref_use = pic.ref_use;
    cfg.colmv_use = pic.colmv_use;
    for (int r = 0; r < 2; r++) begin
      cfg.ref_luma_addr[r] = luma_addr(pic.luma_plane[r]);
      cfg.ref_dec_addr[r]  = dec_addr(pic.luma_plane[r]);
    end
    cfg.colmv_addr = field_addr(pic.field);
    cfg.ctu_cols   = 6'(cols_of(pic.width));
    cfg.ctu_rows   = 6'((pic.height + 63) / 64);
    cfg.ctu_count  = 12'(cols_of(pic.width) * ((pic.height + 63) / 64));
    if (pic.dep_on >= 0) begin
      cfg.dep_valid = 1'b1;
      cfg.dep_slot = 2'(pic_slot[pic.dep_on]);
      cfg.dep_ref_dec = 2'b10;
      cfg.dep_colmv = 1'b1;
    end
    job_slot_cfg[slot] = cfg;
    job_slot_state[slot] = '{
        busy: 1'b1,
        ctu_limit: (pic.limit_at == 0) ? 12'(pic.limit_to) : cfg.ctu_count,
        ctus_acked: '0,
        ended: 1'b0,
        failed: 1'b0
    };
    pic_slot[p] = slot;
    job_win_pic_valid = 1'b1;
    job_win_pic_slot = 2'(slot);
    while (!job_win_pic_ready) @(negedge clk);
    pic_dispatched[p] = 1'b1;
    @(negedge clk);
    job_win_pic_valid = 1'b0;
  endtask

  // the slot is freed only once the window has no reads left for it, as the job unit does
  task automatic retire(int p);
    int slot = pic_slot[p];
    int waited = 0;
    repeat (ack_delay + 100) @(negedge clk);
    while (win_job_slot_reading[slot]) begin
      @(negedge clk);
      waited++;
      if (waited > WATCHDOG_CYCLES) begin
        $error("picture %0d: slot %0d still reading after %0d cycles", p, slot, waited);
        error_count++;
        break;
      end
    end
    pic_acked[p] = pic_done_count[p];
    job_slot_state[slot].ctus_acked = 12'(pic_done_count[p]);
    job_slot_state[slot].ended = 1'b1;
    pic_ended[p] = 1'b1;
    @(negedge clk);
    job_slot_state[slot] = '0;
  endtask

  task automatic acknowledge(int p, int count);
    repeat (ack_delay) @(negedge clk);
    if (!pic_ended[p] && pic_acked[p] < count) begin
      pic_acked[p] = count;
      job_slot_state[pic_slot[p]].ctus_acked = 12'(count);
    end
  endtask

  // read checks, WIN_FULL_LATENCY and WIN_DEC_LATENCY cycles after each request
  typedef struct {
    bit valid;
    int picture;
    int ref_sel;
    int x;
    int y;
    int last_row;
  } read_t;

  read_t full_history[WIN_FULL_LATENCY];
  read_t dec_history[WIN_DEC_LATENCY];
  read_t full_now;
  read_t dec_now;
  int current_picture = 0;
  longint full_reads = 0;
  longint dec_reads = 0;

  // held requests, offered again by the reader
  bit full_refused = 1'b0;
  bit dec_refused = 1'b0;

  always @(posedge clk) begin
    full_refused <= me_win_full_req_valid && !win_me_full_req_ready;
    if (me_win_full_req_valid && !win_me_full_req_ready) begin
      full_held++;
    end
    dec_refused <= me_win_dec_req_valid && !win_me_dec_req_ready;
    if (me_win_dec_req_valid && !win_me_dec_req_ready) begin
      dec_held++;
    end
  end

  always @(posedge clk) begin : check_reads
    if (full_history[WIN_FULL_LATENCY-1].valid) begin
      read_t r;
      picture_t pic;
      int plane;
      r = full_history[WIN_FULL_LATENCY-1];
      pic = pictures[r.picture];
      plane = pic.luma_plane[r.ref_sel];
      for (int i = 0; i < FULL_ROW_SAMPLES; i++) begin
        logic [9:0] expected;
        expected = luma[plane][clamp(r.y, 0, pic.height-1)][clamp(r.x+i, 0, pic.width-1)];
        if (win_me_full_row[i] !== expected) begin
          $error("full row ref %0d x %0d y %0d sample %0d: got %0d expected %0d", r.ref_sel, r.x,
                 r.y, i, win_me_full_row[i], expected);
          error_count++;
          break;
        end
      end
      full_reads++;
    end
    if (dec_history[WIN_DEC_LATENCY-1].valid) begin
      read_t r;
      picture_t pic;
      int plane;
      r = dec_history[WIN_DEC_LATENCY-1];
      pic = pictures[r.picture];
      plane = pic.luma_plane[r.ref_sel];
      // rows below the three resident tile rows are left unchecked
      for (int i = 0; i < DEC_COLUMN_SAMPLES; i++) begin
        logic [9:0] expected;
        if (clamp(r.y + i, 0, pic.height / 4 - 1) > r.last_row) break;
        expected = dec[plane][clamp(r.y+i, 0, pic.height/4-1)][clamp(r.x, 0, pic.width/4-1)];
        if (win_me_dec_column[i] !== expected) begin
          $error("dec column ref %0d x %0d y %0d sample %0d: got %0d expected %0d", r.ref_sel, r.x,
                 r.y, i, win_me_dec_column[i], expected);
          error_count++;
          break;
        end
      end
      dec_reads++;
    end
    for (int stage = WIN_FULL_LATENCY - 1; stage > 0; stage--) begin
      full_history[stage] <= full_history[stage-1];
    end
    full_history[0] <= full_now;
    full_history[0].valid <= full_now.valid && win_me_full_req_ready;
    for (int stage = WIN_DEC_LATENCY - 1; stage > 0; stage--) begin
      dec_history[stage] <= dec_history[stage-1];
    end
    dec_history[0]  <= dec_now;
    dec_history[0].valid <= dec_now.valid && win_me_dec_req_ready;
  end

  // co-located outputs of a CTU, all invalid when its picture uses no field
  function automatic bit field_matches(int p, int index);
    picture_t pic = pictures[p];
    for (int r = 0; r < REF_COUNT; r++) begin
      for (int block = 0; block < BLOCK_COUNT; block++) begin
        mv_t got = win_me_colmv[r][block];
        if (pic.colmv_use) begin
          if (!got.valid || got.mvx !== saturate(
                  field[pic.field][index][block][2*r]
              ) || got.mvy !== saturate(
                  field[pic.field][index][block][2*r+1]
              )) begin
            return 1'b0;
          end
        end else if (got.valid) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // The head is followed here from the done pulses and the slot limits, not from the
  // window, and the field outputs are compared with it in every cycle the ready bit is high.
  int head_picture = 0;
  int head_index = 0;
  longint field_checks = 0;

  always @(posedge clk) begin : check_field
    if (rst_n && win_me_colmv_ready) begin
      if (head_picture >= picture_count || !pic_dispatched[head_picture]) begin
        $error("co-located ready with no picture at the head");
        error_count++;
      end else if (!field_matches(head_picture, head_index)) begin
        $error("picture %0d CTU %0d: co-located ready with another CTU's field", head_picture,
               head_index);
        error_count++;
      end
      field_checks++;
    end
    if (me_win_ctu_done) begin
      head_index++;
    end
    while (head_picture < picture_count && pic_dispatched[head_picture] &&
           head_index >= int'(job_slot_state[pic_slot[head_picture]].ctu_limit)) begin
      head_picture++;
      head_index = 0;
    end
  end

  // one of the searched references, or none
  function automatic int pick_ref(bit [1:0] ref_use);
    if (ref_use == 2'b11) return int'($urandom_range(0, 1));
    if (ref_use == 2'b10) return 1;
    return 0;
  endfunction

  function automatic int pick(int low, int high);
    int choice = int'($urandom_range(0, 9));
    if (choice == 0) return low;
    if (choice == 1) return high;
    return low + int'($urandom_range(0, high - low));
  endfunction

  // motion search model
  task automatic search_ctu(int p, int index);
    picture_t pic = pictures[p];
    int cols = cols_of(pic.width);
    int cx = index % cols;
    int cy = index / cols;
    int waited = 0;
    int busy_ref;
    int dec_busy_ref;
    int dec_busy_y;

    while (!((&win_me_coarse_ready) && (&win_me_fine_ready) && win_me_colmv_ready)) begin
      @(negedge clk);
      waited++;
      if (waited > WATCHDOG_CYCLES) begin
        $error(
            "picture %0d CTU %0d: window not ready after %0d cycles (coarse %b fine %b field %b)",
            p, index, waited, win_me_coarse_ready, win_me_fine_ready, win_me_colmv_ready);
        $display(
            "colmv state %0d seq %0d idx %0d valid %b done %b rd %0d wr %0d tag0 %0d/%0d tag1 %0d/%0d head %0d/%0d use %b",
            dut.u_control.u_colmv.colmv_state_q, dut.u_control.u_colmv.colmv_seq_q, dut.u_control.u_colmv.colmv_index_q,
            dut.u_control.u_colmv.entry_valid_q, dut.u_control.u_colmv.entry_done_q, dut.u_control.u_colmv.entry_read_q,
            dut.u_control.u_colmv.entry_write_q, dut.u_control.u_colmv.entry_tag_q[0].seq,
            dut.u_control.u_colmv.entry_tag_q[0].index, dut.u_control.u_colmv.entry_tag_q[1].seq,
            dut.u_control.u_colmv.entry_tag_q[1].index, dut.u_control.head_seq_q, dut.u_control.head_idx_q, dut.u_control.head_colmv_use_q);
        error_count++;
        $finish;
      end
    end
    pic_wait[p] += waited;
    if (p == hold_picture && index == last_ctu(p)) begin
      fork
        hold_ready();
      join_none
    end
    if (!win_job_slot_reading[pic_slot[p]]) begin
      $error("picture %0d CTU %0d: slot %0d not reading while the picture is in the window", p,
             index, pic_slot[p]);
      error_count++;
    end

    // co-located field of the head CTU
    if (!field_matches(p, index)) begin
      $error("picture %0d CTU %0d: co-located field differs from the picture's field", p, index);
      error_count++;
    end

    // A full-resolution request that the window holds is offered again until it is
    // taken. The busy reader reads one ring every cycle, rows four apart, so it keeps
    // the same six banks of that ring busy.
    busy_ref = full_busy ? pick_ref(pic.ref_use) : 0;
    // The busy decimated reader reads one ring every cycle at one row, so it keeps the same
    // seven banks busy, those of the tile row below the CTU or of the one above it.
    dec_busy_ref = dec_busy ? pick_ref(pic.ref_use) : 0;
    dec_busy_y = (dec_busy && $urandom_range(0, 1) == 0) ? cy * 16 + 16 : cy * 16 - 16;
    for (int step = 0; step < ctu_cycles || full_refused || dec_refused; step++) begin
      read_t full;
      read_t column;
      full   = '{valid: 1'b0, picture: p, ref_sel: 0, x: 0, y: 0, last_row: 16 * cy + 31};
      column = full;
      if (full_refused) begin
        full = full_now;
      end else if (pic.ref_use != 2'b00 && full_busy) begin
        full.valid = 1'b1;
        full.ref_sel = busy_ref;
        full.x = cx * 64;
        full.y = cy * 64 + 4 * (step % 16);
      end else if (step < ctu_cycles && pic.ref_use != 2'b00 && $urandom_range(0, 3) != 0) begin
        full.valid = 1'b1;
        full.ref_sel = pick_ref(pic.ref_use);
        full.x = pick(cx * 64 - 131, cx * 64 + 194 - (FULL_ROW_SAMPLES - 1));
        full.y = pick(cy * 64 - 67, cy * 64 + 130);
      end
      if (dec_refused) begin
        column = dec_now;
      end else if (pic.ref_use != 2'b00 && dec_busy) begin
        if (step < ctu_cycles) begin
          column.valid = 1'b1;
          column.ref_sel = dec_busy_ref;
          column.x = cx * 16 - 32 + step % 80;
          column.y = dec_busy_y;
        end
      end else if (pic.ref_use != 2'b00 && $urandom_range(0, 3) != 0) begin
        column.valid = 1'b1;
        column.ref_sel = pick_ref(pic.ref_use);
        column.x = pick(cx * 16 - 32, cx * 16 + 47);
        column.y = pick(cy * 16 - 16, cy * 16 + 16);
      end
      full_now = full;
      dec_now = column;
      me_win_full_req_valid = full.valid;
      me_win_full_req = '{ref_sel: full.ref_sel[0], x: 13'(full.x), y: 13'(full.y)};
      me_win_dec_req_valid = column.valid;
      me_win_dec_req = '{ref_sel: column.ref_sel[0], x: 11'(column.x), y: 11'(column.y)};
      @(negedge clk);
    end
    full_now = '{valid: 1'b0, picture: 0, ref_sel: 0, x: 0, y: 0, last_row: 0};
    dec_now = '{valid: 1'b0, picture: 0, ref_sel: 0, x: 0, y: 0, last_row: 0};
    me_win_full_req_valid = 1'b0;
    me_win_dec_req_valid = 1'b0;
    me_win_ctu_done = 1'b1;
    @(negedge clk);
    me_win_ctu_done   = 1'b0;
    pic_done_count[p] = index + 1;
    fork
      acknowledge(p, index + 1);
    join_none
  endtask

  function automatic int last_ctu(int p);
    int count = cols_of(pictures[p].width) * ((pictures[p].height + 63) / 64);
    return ((pictures[p].limit_at >= 0) ? pictures[p].limit_to : count) - 1;
  endfunction

  // the manager takes no read request for a while, across the head leaving the picture
  task automatic hold_ready();
    ready_hold = 1'b1;
    repeat (hold_cycles) @(negedge clk);
    ready_hold = 1'b0;
  endtask

  task automatic search_picture(int p);
    int count = cols_of(pictures[p].width) * ((pictures[p].height + 63) / 64);
    @(negedge clk);
    while (!pic_dispatched[p]) @(negedge clk);
    for (int index = 0; index < count; index++) begin
      if (pictures[p].limit_at == index) begin
        job_slot_state[pic_slot[p]].ctu_limit = 12'(pictures[p].limit_to);
        @(negedge clk);
      end
      if (index >= int'(job_slot_state[pic_slot[p]].ctu_limit)) break;
      search_ctu(p, index);
    end
    pic_left[p] = 1'b1;
    fork
      retire(p);
    join_none
  endtask

  task automatic add_picture(int width, int height, bit [1:0] ref_use, bit colmv_use, int plane0,
                             int plane1, int field_index, int dep_on = -1, int limit_at = -1,
                             int limit_to = 0);
    /* verilator no_inline_task */
    picture_t pic;
    pic.width = width;
    pic.height = height;
    pic.ref_use = ref_use;
    pic.colmv_use = colmv_use;
    pic.luma_plane[0] = plane0;
    pic.luma_plane[1] = plane1;
    pic.field = field_index;
    pic.dep_on = dep_on;
    pic.limit_at = limit_at;
    pic.limit_to = limit_to;
    pictures[picture_count] = pic;
    picture_count++;
  endtask

  // pictures drawn from the seed: two sizes with two planes each, one field
  task automatic add_seeded_pictures(int count);
    int width [2];
    int height[2];
    for (int size = 0; size < 2; size++) begin
      int cols = int'($urandom_range(1, 5));
      int rows = int'($urandom_range(1, 4));
      width[size] = ($urandom_range(0, 1) == 0) ? 64 * cols :
          64 * (cols - 1) + 8 * int'($urandom_range(1, 8));
      height[size] = ($urandom_range(0, 1) == 0) ? 64 * rows :
          64 * (rows - 1) + 8 * int'($urandom_range(1, 8));
      if (width[size] < 64) width[size] = 64;
      if (height[size] < 64) height[size] = 64;
      fill_plane(10 + 2 * size, width[size], height[size]);
      fill_plane(11 + 2 * size, width[size], height[size]);
    end
    fill_field(5, FIELD_CTUS);

    for (int index = 0; index < count; index++) begin
      int size = int'($urandom_range(0, 1));
      int first = 10 + 2 * size + int'($urandom_range(0, 1));
      int second = 10 + 2 * size + int'($urandom_range(0, 1));
      int ctus = cols_of(width[size]) * ((height[size] + 63) / 64);
      bit [1:0] ref_use = 2'($urandom_range(0, 3));
      bit colmv_use = ref_use != 2'b00 && $urandom_range(0, 1) == 1;
      int dep_on = -1;
      int limit_at = -1;
      int limit_to = 0;
      if (ctus > 2 && $urandom_range(0, 3) == 0) begin
        limit_at = int'($urandom_range(1, ctus - 1));
        limit_to = int'($urandom_range(limit_at, ctus - 1));
      end else if ($urandom_range(0, 2) == 0) begin
        dep_on = picture_count - 1;
      end
      $display(
          "seeded picture %0d: %0dx%0d, references %b, field %0d, planes %0d and %0d, after %0d, limit %0d at %0d",
          picture_count, width[size], height[size], ref_use, colmv_use, first, second, dep_on,
          limit_to, limit_at);
      add_picture(width[size], height[size], ref_use, colmv_use, first, second, 5, dep_on, limit_at,
                  limit_to);
    end
  endtask

  initial begin
    string scenario = "mixed";
    void'($value$plusargs("ctu_cycles=%d", ctu_cycles));
    void'($value$plusargs("latency_min=%d", latency_min));
    void'($value$plusargs("latency_max=%d", latency_max));
    void'($value$plusargs("ready_percent=%d", ready_percent));
    void'($value$plusargs("scenario=%s", scenario));
    void'($value$plusargs("err_percent=%d", err_percent));
    void'($value$plusargs("steady_limit=%d", steady_limit));
    void'($value$plusargs("ack_delay=%d", ack_delay));
    void'($value$plusargs("hold_cycles=%d", hold_cycles));
    full_busy = $test$plusargs("full_busy");
    dec_busy = $test$plusargs("dec_busy");
    $display(
        "window testbench: %0d by %0d build, scenario %s, %0d cycles a CTU, latency %0d to %0d, acknowledgements after %0d",
        MAX_WIDTH, MAX_HEIGHT, scenario, ctu_cycles, latency_min, latency_max, ack_delay);

    job_slot_cfg = '0;
    job_slot_state = '0;
    job_win_pic_valid = 1'b0;
    job_win_pic_slot = '0;
    me_win_ctu_done = 1'b0;
    me_win_full_req_valid = 1'b0;
    me_win_full_req = '0;
    me_win_dec_req_valid = 1'b0;
    me_win_dec_req = '0;
    full_now = '{valid: 1'b0, picture: 0, ref_sel: 0, x: 0, y: 0, last_row: 0};
    dec_now = full_now;
    for (int i = 0; i < WIN_FULL_LATENCY; i++) begin
      full_history[i] = full_now;
    end
    for (int i = 0; i < WIN_DEC_LATENCY; i++) begin
      dec_history[i] = full_now;
    end
    picture_count = 0;

    if (scenario == "held") begin
      // The first picture is cut short in its third CTU row while its rows further down are
      // being filled. The request ready is held low from its last CTU. Every picture reads
      // planes of its own, so each burst has one owner, and the fifth reuses the first slot.
      fill_plane(3, 640, 328);
      fill_plane(4, 640, 328);
      fill_plane(0, 192, 128);
      fill_plane(1, 192, 128);
      fill_plane(5, 192, 128);
      fill_plane(8, 192, 128);
      fill_plane(2, 256, 120);
      fill_plane(6, 256, 120);
      fill_plane(7, 64, 64);
      fill_field(0, 12);
      fill_field(1, 60);
      fill_field(2, 6);
      fill_field(3, 8);
      add_picture(640, 328, 2'b11, 1'b1, 3, 4, 1, -1, 25, 25);
      add_picture(192, 128, 2'b11, 1'b1, 0, 1, 0);
      add_picture(192, 128, 2'b11, 1'b1, 5, 8, 2);
      add_picture(256, 120, 2'b11, 1'b1, 2, 6, 3);
      add_picture(64, 64, 2'b11, 1'b0, 7, 7, 0);
      hold_picture = 0;
    end else if (scenario == "widest") begin
      // Two pictures as wide as the build allows, and between them one whose last CTU
      // column is part filled and whose last CTU row is eight rows high.
      fill_plane(0, MAX_WIDTH, 128);
      fill_plane(1, MAX_WIDTH, 128);
      fill_plane(2, MAX_WIDTH - 216, 72);
      fill_plane(3, MAX_WIDTH - 216, 72);
      fill_field(0, cols_of(MAX_WIDTH) * 2);
      add_picture(MAX_WIDTH, 128, 2'b11, 1'b1, 0, 1, 0);
      add_picture(MAX_WIDTH - 216, 72, 2'b11, 1'b0, 2, 3, 0);
      add_picture(MAX_WIDTH, 128, 2'b11, 1'b1, 1, 0, 0);
    end else if (scenario == "zero_limit") begin
      // Pictures cut to no CTU before the head reaches them, two of them back to back,
      // stand between pictures that use their own fields.
      fill_plane(0, 192, 128);
      fill_plane(1, 192, 128);
      fill_plane(2, 256, 120);
      fill_field(0, 12);
      fill_field(1, 12);
      fill_field(2, 8);
      add_picture(192, 128, 2'b11, 1'b1, 0, 1, 0);
      add_picture(256, 120, 2'b11, 1'b1, 2, 2, 2, -1, 0, 0);
      add_picture(192, 128, 2'b00, 1'b0, 0, 0, 0, -1, 0, 0);
      add_picture(192, 128, 2'b11, 1'b1, 1, 0, 1);
      add_picture(256, 120, 2'b01, 1'b0, 2, 2, 0, -1, 0, 0);
      add_picture(192, 128, 2'b10, 1'b1, 0, 1, 0, -1, 0, 0);
      add_picture(256, 120, 2'b11, 1'b1, 2, 2, 2);
      add_picture(192, 128, 2'b11, 1'b0, 1, 0, 0, -1, 0, 0);
      add_picture(192, 128, 2'b11, 1'b1, 0, 1, 1);
    end else if (scenario == "seq_wrap") begin
      // Ten pictures cut to no CTU at dispatch pass through the queue at once, one at a
      // time, as pictures that end with DEPENDENCY do, so the last picture walked to its
      // end falls eleven behind the head, more than half the sequence range. The pictures
      // after them read planes and a field that no picture before them reads, so a ready
      // bit that rose on the old landed position would give reads of the old planes.
      dispatch_alone = 1'b1;
      fill_plane(0, 192, 128);
      fill_plane(1, 192, 128);
      fill_plane(2, 192, 128);
      fill_plane(3, 192, 128);
      fill_field(0, 6);
      fill_field(1, 6);
      add_picture(192, 128, 2'b11, 1'b1, 0, 1, 0);
      add_picture(192, 128, 2'b11, 1'b1, 1, 0, 0);
      for (int index = 0; index < 10; index++) begin
        add_picture(192, 128, 2'b11, 1'b1, 0, 1, 0, -1, 0, 0);
      end
      add_picture(192, 128, 2'b11, 1'b1, 2, 3, 1);
      add_picture(192, 128, 2'b11, 1'b1, 3, 2, 1);
    end else if (scenario == "placement") begin
      // Pictures of one CTU row and varied widths, so that the bases wrap around each ring
      // many times, between pictures of two and three rows and one taller than the
      // full-resolution ring. Some search one reference only, and the other reference's
      // walkers skip them.
      fill_plane(0, 64, 128);
      fill_plane(1, 128, 328);
      fill_plane(2, 192, 192);
      fill_plane(3, 320, 128);
      fill_plane(4, 448, 64);
      fill_plane(5, 640, 64);
      fill_plane(6, 256, 192);
      fill_plane(7, 128, 328);
      fill_plane(8, 64, 128);
      fill_field(0, 40);
      add_picture(64, 64, 2'b11, 1'b0, 0, 8, 0);
      add_picture(192, 64, 2'b11, 1'b1, 2, 2, 0);
      add_picture(128, 64, 2'b11, 1'b0, 1, 7, 0);
      add_picture(448, 64, 2'b01, 1'b0, 4, 4, 0);
      add_picture(64, 64, 2'b11, 1'b1, 8, 0, 0);
      add_picture(320, 64, 2'b10, 1'b0, 3, 3, 0);
      add_picture(640, 64, 2'b11, 1'b0, 5, 5, 0);
      add_picture(128, 128, 2'b11, 1'b1, 7, 1, 0);
      add_picture(64, 64, 2'b11, 1'b0, 0, 8, 0);
      add_picture(192, 64, 2'b11, 1'b1, 2, 2, 0);
      add_picture(256, 192, 2'b11, 1'b0, 6, 6, 0);
      add_picture(64, 64, 2'b11, 1'b0, 8, 0, 0);
      add_picture(128, 64, 2'b11, 1'b1, 1, 7, 0);
      add_picture(128, 328, 2'b11, 1'b0, 1, 7, 0);
      add_picture(64, 64, 2'b11, 1'b0, 0, 8, 0);
      add_picture(320, 64, 2'b11, 1'b1, 3, 3, 0);
      add_picture(192, 136, 2'b11, 1'b0, 2, 2, 0);
      add_picture(64, 64, 2'b10, 1'b0, 8, 8, 0);
      add_picture(448, 64, 2'b11, 1'b0, 4, 4, 0);
      add_picture(128, 64, 2'b10, 1'b1, 7, 7, 0);
      add_picture(64, 128, 2'b11, 1'b0, 0, 8, 0);
      add_picture(640, 64, 2'b11, 1'b0, 5, 5, 0);
      add_picture(192, 64, 2'b11, 1'b1, 2, 2, 0);
      add_picture(64, 64, 2'b01, 1'b0, 0, 0, 0);
      add_picture(128, 64, 2'b11, 1'b0, 7, 1, 0);
      add_picture(320, 128, 2'b11, 1'b1, 3, 3, 0);
      add_picture(64, 64, 2'b11, 1'b0, 8, 0, 0);
      add_picture(192, 64, 2'b11, 1'b0, 2, 2, 0);
    end else if (scenario == "wide") begin
      fill_plane(0, 640, 328);
      fill_plane(1, 640, 328);
      fill_field(0, 60);
      add_picture(640, 328, 2'b11, 1'b1, 0, 1, 0);
      add_picture(640, 328, 2'b11, 1'b1, 1, 0, 0);
    end else begin
      fill_plane(0, 192, 128);
      fill_plane(1, 192, 128);
      fill_plane(2, 256, 120);
      fill_plane(3, 640, 328);
      fill_plane(4, 640, 328);
      fill_plane(5, 192, 128);
      fill_plane(6, 256, 120);
      fill_plane(7, 64, 64);
      fill_plane(8, 192, 128);
      fill_plane(9, 200, 136);
      fill_field(0, 12);
      fill_field(1, 60);
      fill_field(2, 6);
      fill_field(3, 8);
      fill_field(4, 6);
      add_picture(192, 128, 2'b11, 1'b1, 0, 1, 0);
      add_picture(256, 120, 2'b01, 1'b0, 2, 2, 0);
      add_picture(640, 328, 2'b11, 1'b1, 3, 4, 1);
      add_picture(192, 128, 2'b10, 1'b1, 0, 5, 2, 2);
      add_picture(64, 64, 2'b11, 1'b0, 7, 7, 0);
      add_picture(256, 120, 2'b11, 1'b1, 6, 2, 3, -1, 3, 5);
      add_picture(192, 128, 2'b00, 1'b0, 0, 0, 0);
      add_picture(192, 128, 2'b11, 1'b1, 1, 8, 4, 6);
      add_picture(200, 136, 2'b11, 1'b0, 9, 9, 0);
      add_picture(200, 136, 2'b01, 1'b1, 9, 0, 0);
      add_picture(640, 328, 2'b11, 1'b1, 3, 4, 1, -1, 5, 12);
      add_picture(640, 328, 2'b11, 1'b1, 4, 3, 1);
      add_seeded_pictures(MIXED_PICTURES - picture_count);
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    fork
      begin
        for (int p = 0; p < picture_count; p++) begin
          if (dispatch_alone && p > 0) begin
            wait (pic_left[p-1]);
            repeat (20) @(negedge clk);
          end
          dispatch(p);
        end
      end
      begin
        for (int p = 0; p < picture_count; p++) begin
          search_picture(p);
        end
      end
    join
    repeat (600) @(posedge clk);

    for (int p = 0; p < picture_count; p++) begin
      $display("picture %0d %0dx%0d: %0d CTUs searched, %0d cycles waiting for the window", p,
               pictures[p].width, pictures[p].height, pic_done_count[p], pic_wait[p]);
    end
    $display("reads checked: %0d full rows, %0d decimated columns, peak %0d bursts outstanding",
             full_reads, dec_reads, outstanding_peak);
    $display("co-located outputs checked in %0d cycles of the ready bit", field_checks);
    if (field_checks == 0) begin
      $error("the co-located outputs were never checked");
      error_count++;
    end
    $display("full-resolution requests held: %0d cycles", full_held);
    if (full_busy && full_held == 0) begin
      $error("the busy reader was never held");
      error_count++;
    end
    $display("decimated requests held: %0d cycles", dec_held);
    if (dec_busy && dec_held == 0) begin
      $error("the busy decimated reader was never held");
      error_count++;
    end
    $display("error bursts: %0d injected, %0d reported", err_bursts, err_pulses);
    $display("bursts with one owner: %0d, %0d of them issued after the head left the picture",
             owned_bursts, late_bursts);
    if (hold_picture >= 0 && late_bursts == 0) begin
      $error("no burst was held past the head leaving picture %0d", hold_picture);
      error_count++;
    end
    if (err_pulses != err_bursts) begin
      $error("error pulses %0d differ from error bursts %0d", err_pulses, err_bursts);
      error_count++;
    end
    // every picture after the first must find the window resident, within the limit
    if (steady_limit >= 0) begin
      for (int p = 1; p < picture_count; p++) begin
        if (pic_wait[p] > steady_limit) begin
          $error("picture %0d waited %0d cycles for the window, limit %0d", p, pic_wait[p],
                 steady_limit);
          error_count++;
        end
      end
    end
    if (win_job_slot_reading != '0) begin
      $error("slots %b still reading at the end", win_job_slot_reading);
      error_count++;
    end
    if (error_count != 0 || full_reads == 0 || dec_reads == 0) begin
      $error("FAIL: %0d errors", error_count);
    end else begin
      $display("PASS");
    end
    $finish;
  end

  // cycle watchdog
  initial begin
    #(64'd20_000_000);
    $error("FAIL: cycle watchdog");
    $finish;
  end

endmodule
