module fme_decision_tb;

  import fme_pkg::*;
  import fme_decision_model_pkg::*;

  localparam int WATCHDOG_CYCLES = 20000;

  logic                            clk;
  logic                            rst_n;
  slot_t          [SLOT_COUNT-1:0] job_slot_cfg;
  logic                            me_tc_open_valid;
  logic                            tc_me_open_ready;
  motion_open_t                    me_tc_open;
  logic                            me_tc_write_valid;
  result_write_t                   me_tc_write;
  logic                            tc_dec_result_valid;
  logic                            tc_dec_result_ready;
  classified_t                     tc_dec_result;
  logic                            ana_dec_result_valid;
  logic                            ana_dec_result_ready;
  analysis_t                       ana_dec_result;
  logic                            dec_rw_beat_valid;
  logic                            dec_rw_beat_ready;
  wr_beat_t                        dec_rw_beat;

  // pictures and their CTUs
  typedef struct {
    slot_t slot;
    int    first_ctu;
    int    ctu_count;
    bit    free_run;
  } picture_t;

  picture_t                         pictures          [$];
  model_ctu_t                       ctus              [$];
  int                               ctu_picture       [$];
  model_beat_t                      expected_stream   [$];
  temporal_class_t [NODE_COUNT-1:0] expected_flags    [$];
  motion_result_t                   expected_motion   [$];

  int unsigned                      cycle;
  int unsigned                      last_progress;
  int                               ctus_done;
  int                               errors;
  int                               beats_checked;
  int                               flags_checked;
  int                               ready_percent;
  int                               gap_limit;
  bit                               free_run_active;
  int unsigned                      free_run_last     [$];
  int                               homogeneous_nodes;
  int                               skip_nodes;
  int                               early_nodes;
  int                               leaf_sizes        [4];
  int                               record_beat;
  int unsigned                      classifier_busy;

  fme_mode_decision u_mode_decision (
      .clk(clk),
      .rst_n(rst_n),
      .job_slot_cfg(job_slot_cfg),
      .me_tc_open_valid(me_tc_open_valid),
      .tc_me_open_ready(tc_me_open_ready),
      .me_tc_open(me_tc_open),
      .me_tc_write_valid(me_tc_write_valid),
      .me_tc_write(me_tc_write),
      .ana_dec_result_valid(ana_dec_result_valid),
      .ana_dec_result_ready(ana_dec_result_ready),
      .ana_dec_result(ana_dec_result),
      .dec_rw_beat_valid(dec_rw_beat_valid),
      .dec_rw_beat_ready(dec_rw_beat_ready),
      .dec_rw_beat(dec_rw_beat)
  );

  // classified results inside the block, checked against the model
  assign tc_dec_result_valid = u_mode_decision.tc_dec_result_valid;
  assign tc_dec_result_ready = u_mode_decision.tc_dec_result_ready;
  assign tc_dec_result       = u_mode_decision.tc_dec_result;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // random helpers
  function automatic int random_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic mv_component_t clip(int value);
    if (value > 511) return mv_component_t'(511);
    if (value < -512) return mv_component_t'(-512);
    return mv_component_t'(value);
  endfunction

  function automatic int jitter(int spread);
    if (spread == 0) return 0;
    if ($urandom % 2 == 0) return 0;
    return random_range(-spread, spread);
  endfunction

  // partition rectangle, in samples
  function automatic void part_rect(int size, int ox, int oy, int kind, output int rx,
                                    output int ry, output int rw, output int rh);
    rx = ox;
    ry = oy;
    rw = size;
    rh = size;
    case (kind)
      1: rh = size / 2;
      2: begin
        ry = oy + size / 2;
        rh = size / 2;
      end
      3: rw = size / 2;
      4: begin
        rx = ox + size / 2;
        rw = size / 2;
      end
      default: ;
    endcase
  endfunction

  // one picture of random but consistent results
  task automatic make_picture(int width, int height, logic [1:0] ref_use, bit colmv_use, int spread,
                              bit free_run, bit ties = 1'b0, bit still = 1'b0);
    picture_t picture;
    int cols = (width + 63) / 64;
    int rows = (height + 63) / 64;
    int global_x[2];
    int global_y[2];
    int first = ctus.size();

    picture.slot = '0;
    picture.slot.ctx = CTX_W'($urandom);
    picture.slot.poc = $urandom;
    picture.slot.epoch = EPOCH_W'($urandom);
    picture.slot.qp = QP_W'(random_range(0, 51));
    picture.slot.cfg.width = PIC_DIM_W'(width);
    picture.slot.cfg.height = PIC_DIM_W'(height);
    picture.slot.cfg.refs = REFS_W'(ref_use[0] + ref_use[1]);
    picture.slot.cfg.temporal_thr_h =
        TEMPORAL_THR_W'(($urandom % 4 == 0) ? random_range(0, 4) : random_range(4, 255));
    picture.slot.cfg.temporal_thr_v =
        TEMPORAL_THR_W'(($urandom % 4 == 0) ? random_range(0, 4) : random_range(4, 255));
    picture.slot.qp_row.lambda = LAMBDA_W'(($urandom % 8 == 0) ? $urandom : random_range(0, 4000));
    if (ties) picture.slot.qp_row.lambda = '0;
    if (still) begin
      picture.slot.cfg.temporal_thr_h = '0;
      picture.slot.cfg.temporal_thr_v = '0;
    end
    picture.slot.ref_use = ref_use;
    picture.slot.colmv_use = colmv_use;
    picture.slot.ctu_cols = CTU_COORD_W'(cols);
    picture.slot.ctu_rows = CTU_COORD_W'(rows);
    picture.slot.ctu_count = CTU_COUNT_W'(cols * rows);
    picture.first_ctu = first;
    picture.ctu_count = cols * rows;
    picture.free_run = free_run;
    for (int reference = 0; reference < 2; reference++) begin
      global_x[reference] = ($urandom % 8 == 0) ? random_range(-512, 511) : random_range(-40, 40);
      global_y[reference] = ($urandom % 8 == 0) ? random_range(-512, 511) : random_range(-20, 20);
    end

    for (int cy = 0; cy < rows; cy++) begin
      for (int cx = 0; cx < cols; cx++) begin
        model_ctu_t ctu;
        int w = (width - 64 * cx < 64) ? width - 64 * cx : 64;
        int h = (height - 64 * cy < 64) ? height - 64 * cy : 64;
        int sad8[2][8][8];
        int local_spread = (!still && $urandom % 6 == 0) ? 60 : spread;
        int base_x[2];
        int base_y[2];

        ctu.slot = picture.slot;
        ctu.motion = '0;
        ctu.motion.tag.slot = SLOT_W'((pictures.size()) % SLOT_COUNT);
        ctu.motion.tag.index = CTU_INDEX_W'(cy * cols + cx);
        ctu.motion.tag.cx = CTU_COORD_W'(cx);
        ctu.motion.tag.cy = CTU_COORD_W'(cy);
        ctu.motion.tag.width_in = IN_CTU_W'(w);
        ctu.motion.tag.height_in = IN_CTU_W'(h);
        ctu.motion.searched = ref_use;

        for (int reference = 0; reference < 2; reference++) begin
          base_x[reference] = global_x[reference] + (still ? 0 : jitter(3));
          base_y[reference] = global_y[reference] + (still ? 0 : jitter(3));

          // 8x8 blocks
          for (int by = 0; by < 8; by++) begin
            for (int bx = 0; bx < 8; bx++) begin
              part_result_t result;
              bit in_picture = (8 * bx < w) && (8 * by < h);
              result.valid = ref_use[reference] && in_picture;
              result.mvx = clip(base_x[reference] + jitter(local_spread));
              result.mvy = clip(base_y[reference] + jitter(local_spread));
              sad8[reference][by][bx] = ($urandom % 16 == 0) ? random_range(0, 65535) :
                  random_range(0, 3000);
              if (reference == 1 && ($urandom % (ties ? 2 : 8) == 0)) begin
                sad8[1][by][bx] = sad8[0][by][bx];
              end
              result.sad = SAD_W'(sad8[reference][by][bx]);
              if (!result.valid) result = part_result_t'({$urandom, $urandom});
              ctu.motion.part[reference][105+z_index(bx, by)] = result;
            end
          end

          // larger partitions
          for (int size = 64; size >= 16; size /= 2) begin
            for (int oy = 0; oy < 64; oy += size) begin
              for (int ox = 0; ox < 64; ox += size) begin
                for (int kind = 0; kind < 5; kind++) begin
                  part_result_t result;
                  int rx, ry, rw, rh;
                  longint sum = 0;
                  part_rect(size, ox, oy, kind, rx, ry, rw, rh);
                  for (int by = ry / 8; by < (ry + rh) / 8; by++) begin
                    for (int bx = rx / 8; bx < (rx + rw) / 8; bx++) begin
                      if (8 * bx < w && 8 * by < h) sum += sad8[reference][by][bx];
                    end
                  end
                  result.valid = ref_use[reference] && rx < w && ry < h;
                  if (!ties) sum = sum * random_range(80, 110) / 100;
                  // costs that meet the shortlist limit exactly
                  if (ties && kind == 2 && $urandom % 2 == 0) begin
                    longint whole = longint'(ctu.motion.part[reference][part_number(
                        size, ox, oy, 0
                    )].sad);
                    sum += whole >> 3;
                  end
                  if (reference == 1 && ($urandom % (ties ? 2 : 8) == 0)) begin
                    sum = longint'(ctu.motion.part[0][part_number(size, ox, oy, kind)].sad);
                  end
                  if (sum > (1 << SAD_W) - 1) sum = (1 << SAD_W) - 1;
                  result.sad = SAD_W'(sum);
                  if ($urandom % 3 == 0) begin
                    result.mvx = ctu.motion.part[reference][105+z_index(rx/8, ry/8)].mvx;
                    result.mvy = ctu.motion.part[reference][105+z_index(rx/8, ry/8)].mvy;
                  end else begin
                    result.mvx = clip(base_x[reference] + jitter(local_spread));
                    result.mvy = clip(base_y[reference] + jitter(local_spread));
                  end
                  if (!result.valid) result = part_result_t'({$urandom, $urandom});
                  ctu.motion.part[reference][part_number(size, ox, oy, kind)] = result;
                end
              end
            end
          end

          // anchor
          if (cx > 0 && ($urandom % 4 != 0)) begin
            ctu.motion.anchor[reference].mvx = ctus[ctus.size()-1].motion.part[reference][0].mvx;
            ctu.motion.anchor[reference].mvy = ctus[ctus.size()-1].motion.part[reference][0].mvy;
          end else begin
            ctu.motion.anchor[reference].mvx = clip(base_x[reference] + jitter(8));
            ctu.motion.anchor[reference].mvy = clip(base_y[reference] + jitter(8));
          end
          ctu.motion.anchor[reference].valid = ref_use[reference];
          if (!ref_use[reference]) ctu.motion.anchor[reference] = mv_t'($urandom);

          // neighbour snapshot, from the stored left and above CTUs
          for (int index = 0; index < 8; index++) begin
            part_result_t result;
            if (cx > 0) begin
              result = ctus[ctus.size()-1].motion.part[reference][105+z_index(7, index)];
              ctu.motion.nbr.left[reference][index] = '{result.valid, result.mvx, result.mvy};
            end else begin
              ctu.motion.nbr.left[reference][index] = mv_t'({1'b0, 20'($urandom)});
            end
            if (cy > 0) begin
              result = ctus[first+(cy-1)*cols+cx].motion.part[reference][105+z_index(index, 7)];
              ctu.motion.nbr.above[reference][index] = '{result.valid, result.mvx, result.mvy};
            end else begin
              ctu.motion.nbr.above[reference][index] = mv_t'({1'b0, 20'($urandom)});
            end
          end
          ctu.motion.nbr.above_left[reference]  = mv_t'($urandom);
          ctu.motion.nbr.above_right[reference] = mv_t'($urandom);
        end

        // co-located field, near the block vectors
        for (int block = 0; block < BLOCK_COUNT; block++) begin
          part_result_t own = ctu.motion.part[0][105+z_index(block%8, block/8)];
          if (colmv_use) begin
            ctu.motion.colmv0[block].valid = 1'b1;
            ctu.motion.colmv0[block].mvx   = clip(int'(own.mvx) + jitter(2));
            ctu.motion.colmv0[block].mvy   = clip(int'(own.mvy) + jitter(2));
          end else begin
            ctu.motion.colmv0[block] = mv_t'({1'b0, 20'($urandom)});
          end
        end
        for (int row = 0; row < DEC_TILE; row++) begin
          for (int column = 0; column < DEC_TILE; column++) begin
            ctu.motion.dec_tile[row][column] = SAMPLE_W'($urandom);
          end
        end

        // analysis
        ctu.analysis_result.tag = ctu.motion.tag;
        for (int node = 0; node < NODE_COUNT; node++) begin
          int pick = random_range(0, 99);
          ctu.analysis_result.spatial[node] = (pick < 70) ? SPATIAL_TEXTURED :
              (pick < 85) ? SPATIAL_HOMOGENEOUS : SPATIAL_FLAT;
          for (int mode = 0; mode < INTRA_LIST; mode++) begin
            ctu.analysis_result.intra[node][mode] = MODE_W'(random_range(0, 34));
          end
        end

        ctus.push_back(ctu);
        ctu_picture.push_back(pictures.size());
        expected_flags.push_back(temporal_all(ctu));
        expected_motion.push_back(ctu.motion);
        expected_beats(ctu, expected_stream);
      end
    end
    picture.slot.ctx = ctus[first].slot.ctx;
    pictures.push_back(picture);
  endtask

  // random idle cycles between transfers
  // Drivers change their outputs at the falling edge and read ready there, so the transfer
  // at the next rising edge is known without racing the design's flops.
  task automatic idle_gap();
    int gap = free_run_active ? 0 : random_range(0, gap_limit);
    repeat (gap) @(negedge clk);
  endtask

  // motion results, with the slot written as a picture starts
  task automatic drive_motion();
    for (int index = 0; index < ctus.size(); index++) begin
      int picture = ctu_picture[index];
      if (pictures[picture].first_ctu == index) begin
        if (picture >= SLOT_COUNT) begin
          while (ctus_done < pictures[picture-SLOT_COUNT].first_ctu +
                             pictures[picture-SLOT_COUNT].ctu_count) begin
            @(negedge clk);
          end
        end
        if (pictures[picture].free_run) begin
          while (ctus_done < index) @(negedge clk);
          free_run_active = 1'b1;
        end
        job_slot_cfg[picture%SLOT_COUNT] = pictures[picture].slot;
      end
      idle_gap();
      send_motion(ctus[index].motion);
    end
  endtask

  // One CTU as the motion search hands it over: the open, the tile words, then the words
  // of each searched reference, with random gaps between the writes.
  task automatic send_motion(motion_result_t motion);
    localparam int QUAD_BASE = 21;
    localparam int TILE_BASE = 37;
    result_write_t writes[$];
    result_write_t write;
    me_tc_open_valid = 1'b1;
    me_tc_open = '{
        head: '{tag: motion.tag, searched: motion.searched, anchor: motion.anchor},
        nbr: motion.nbr,
        colmv0: motion.colmv0
    };
    #1;
    while (!tc_me_open_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    me_tc_open_valid = 1'b0;
    me_tc_open = motion_open_t'({$urandom, $urandom});

    for (int pair = 0; pair < DEC_TILE / 2; pair++) begin
      write = '0;
      write.word = result_addr_t'(TILE_BASE + pair);
      write.half = '1;
      write.data[0] = result_half_t'(motion.dec_tile[2*pair]);
      write.data[1] = result_half_t'(motion.dec_tile[2*pair+1]);
      writes.push_back(write);
    end
    if (!motion.searched[0]) writes[writes.size()-1].view = 1'b1;
    for (int reference = 0; reference < REF_COUNT; reference++) begin
      if (!motion.searched[reference]) continue;
      for (int word = 0; word < TILE_BASE; word++) begin
        write = '0;
        write.word = result_addr_t'(word);
        write.half[reference] = 1'b1;
        if (word < QUAD_BASE) begin
          for (int unit = 0; unit < 5; unit++) begin
            write.data[reference][unit] = motion.part[reference][5*word+unit];
          end
        end else begin
          for (int position = 0; position < 4; position++) begin
            write.data[reference][position] = motion.part[reference][105+z_index(
                4 * ((word - QUAD_BASE) % 2) + position, (word - QUAD_BASE) / 2)];
          end
        end
        writes.push_back(write);
      end
      if (reference == 0) writes[writes.size()-1].view = 1'b1;
    end
    writes[writes.size()-1].last = 1'b1;

    foreach (writes[k]) begin
      if (!free_run_active && $urandom % 4 == 0) @(negedge clk);
      me_tc_write_valid = 1'b1;
      me_tc_write = writes[k];
      @(negedge clk);
      me_tc_write_valid = 1'b0;
      me_tc_write = result_write_t'({$urandom, $urandom});
    end
  endtask

  task automatic drive_analysis();
    for (int index = 0; index < ctus.size(); index++) begin
      idle_gap();
      ana_dec_result_valid = 1'b1;
      ana_dec_result = ctus[index].analysis_result;
      #1;
      while (!ana_dec_result_ready) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      ana_dec_result_valid = 1'b0;
    end
  endtask

  // output backpressure, its rate changed now and then
  always @(posedge clk) begin
    if (cycle % 700 == 0) begin
      case ($urandom % 4)
        0: ready_percent = 100;
        1: ready_percent = 80;
        2: ready_percent = 50;
        default: ready_percent = 15;
      endcase
    end
    dec_rw_beat_ready <= free_run_active || (random_range(0, 99) < ready_percent);
  end

  // temporal flags and pass-through
  always @(posedge clk) begin
    if (rst_n && tc_dec_result_valid && tc_dec_result_ready) begin
      if (expected_flags.size() == 0) begin
        $error("unexpected classified result");
        errors++;
      end else begin
        automatic temporal_class_t [NODE_COUNT-1:0] flags = expected_flags.pop_front();
        automatic motion_result_t motion = expected_motion.pop_front();
        if (tc_dec_result.motion.tag != motion.tag ||
            tc_dec_result.motion.searched != motion.searched ||
            tc_dec_result.motion.anchor != motion.anchor) begin
          $error("classified CTU %0d: motion result changed on the way",
                 tc_dec_result.motion.tag.index);
          errors++;
        end
        for (int node = 0; node < NODE_COUNT; node++) begin
          if (tc_dec_result.temporal[node] != flags[node]) begin
            if (errors < 20) begin
              $error("CTU %0d node %0d: flags %b, expected %b", tc_dec_result.motion.tag.index,
                     node, tc_dec_result.temporal[node], flags[node]);
            end
            errors++;
          end
          homogeneous_nodes += int'(flags[node].homogeneous && node < 21);
          skip_nodes += int'(flags[node].skip_candidate);
          early_nodes += int'(flags[node].early_termination && node < 21);
        end
        flags_checked++;
      end
    end
  end

  // classifier occupancy, read from inside the unit for the cycle figure only
  always @(posedge clk) begin
    if (rst_n && u_mode_decision.u_temporal.tc_state_q !=
        u_mode_decision.u_temporal.CLASSIFY_IDLE) begin
      classifier_busy++;
    end
  end

  // write stream
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && dec_rw_beat_valid && dec_rw_beat_ready) begin
      last_progress <= cycle;
      if (expected_stream.size() == 0) begin
        $error("unexpected beat");
        errors++;
      end else begin
        automatic model_beat_t expected = expected_stream.pop_front();
        if (dec_rw_beat.kind != expected.kind || dec_rw_beat.last != expected.last ||
            dec_rw_beat.data != expected.data || dec_rw_beat.tag != ctus[ctus_done].motion.tag) begin
          if (errors < 20) begin
            $error("CTU %0d beat: kind %0d last %0d data %h, expected kind %0d last %0d data %h",
                   ctus_done, dec_rw_beat.kind, dec_rw_beat.last, dec_rw_beat.data, expected.kind,
                   expected.last, expected.data);
          end
          errors++;
        end
        if (dec_rw_beat.kind == BEAT_RECORD) begin
          if (record_beat != 0) leaf_sizes[dec_rw_beat.data[7:6]]++;
          record_beat = dec_rw_beat.last ? 0 : record_beat + 1;
        end
        beats_checked++;
        if (dec_rw_beat.last) begin
          if (pictures[ctu_picture[ctus_done]].free_run) free_run_last.push_back(cycle);
          ctus_done <= ctus_done + 1;
        end
      end
    end
    if (rst_n && cycle - last_progress > WATCHDOG_CYCLES) begin
      $error("watchdog: no beat for %0d cycles, %0d CTUs done", WATCHDOG_CYCLES, ctus_done);
      $fatal(1, "FAIL");
    end
  end

  initial begin
    int picture_count;
    int width;
    int height;
    int longest;

    if (!$value$plusargs("pictures=%d", picture_count)) picture_count = 12;
    if (!$value$plusargs("gap=%d", gap_limit)) gap_limit = 6;
    errors = 0;
    cycle = 0;
    last_progress = 0;
    ctus_done = 0;
    ready_percent = 100;
    free_run_active = 1'b0;
    job_slot_cfg = '0;
    me_tc_open_valid = 1'b0;
    me_tc_open = '0;
    me_tc_write_valid = 1'b0;
    me_tc_write = '0;
    ana_dec_result_valid = 1'b0;
    ana_dec_result = '0;
    dec_rw_beat_ready = 1'b0;
    homogeneous_nodes = 0;
    skip_nodes = 0;
    early_nodes = 0;
    leaf_sizes = '{default: 0};
    record_beat = 0;
    classifier_busy = 0;

    // directed corners, then random pictures, then a free-running picture
    make_picture(64, 64, 2'b01, 1'b1, 2, 1'b0);
    make_picture(200, 136, 2'b11, 1'b1, 3, 1'b0);
    make_picture(136, 72, 2'b00, 1'b0, 3, 1'b0);
    make_picture(128, 128, 2'b01, 1'b0, 0, 1'b0);
    make_picture(72, 200, 2'b10, 1'b1, 2, 1'b0);
    make_picture(120, 64, 2'b11, 1'b0, 200, 1'b0);
    make_picture(192, 128, 2'b01, 1'b0, 2, 1'b0, 1'b1);
    make_picture(128, 136, 2'b11, 1'b1, 2, 1'b0, 1'b1);
    make_picture(128, 64, 2'b11, 1'b1, 0, 1'b0, 1'b0, 1'b1);
    for (int index = 0; index < picture_count; index++) begin
      width  = 8 * random_range(8, 32);
      height = 8 * random_range(8, 24);
      make_picture(width, height, 2'($urandom), 1'($urandom), random_range(0, 8), 1'b0,
                   ($urandom % 4 == 0));
    end
    make_picture(256, 128, 2'b11, 1'b1, 2, 1'b1);
    $display("testbench: %0d pictures, %0d CTUs, %0d beats expected", pictures.size(), ctus.size(),
             expected_stream.size());

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);

    fork
      drive_motion();
      drive_analysis();
    join
    while (ctus_done < ctus.size()) @(posedge clk);
    repeat (10) @(posedge clk);

    if (expected_stream.size() != 0 || expected_flags.size() != 0) begin
      $error("%0d beats and %0d classified results never came", expected_stream.size(),
             expected_flags.size());
      errors++;
    end
    longest = 0;
    for (int index = 1; index < free_run_last.size(); index++) begin
      if (free_run_last[index] - free_run_last[index-1] > longest) begin
        longest = free_run_last[index] - free_run_last[index-1];
      end
    end
    $display("testbench: %0d CTUs, %0d beats and %0d classified results checked", ctus_done,
             beats_checked, flags_checked);
    $display("testbench: inner nodes homogeneous %0d, early termination %0d, skip candidates %0d",
             homogeneous_nodes, early_nodes, skip_nodes);
    $display("testbench: leaves of 8, 16, 32, 64: %0d %0d %0d %0d", leaf_sizes[0], leaf_sizes[1],
             leaf_sizes[2], leaf_sizes[3]);
    $display("testbench: free-running CTU interval %0d cycles (longest of %0d)", longest,
             free_run_last.size() - 1);
    $display("testbench: classifier busy %0d cycles for %0d CTUs", classifier_busy, flags_checked);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
