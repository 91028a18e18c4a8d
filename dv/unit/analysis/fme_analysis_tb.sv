`timescale 1ps / 1ps

module fme_analysis_tb;

  import fme_pkg::*;

  localparam time ClockPeriod = 3125ps;
  localparam int Size = CTU_SIZE;
  localparam int WatchdogCycles = 50_000;
  localparam int BoundaryCount = 16;
  localparam int Boundary[BoundaryCount] = '{
      -58,
      -47,
      -38,
      -30,
      -22,
      -14,
      -7,
      -2,
      2,
      7,
      14,
      22,
      30,
      38,
      47,
      58
  };

  typedef int sample_array_t[Size][Size];

  // expected results of one CTU
  typedef struct {
    ctu_tag_t tag;
    int       spatial[NODE_COUNT];
    int       direction[NODE_COUNT][INTRA_LIST];
    int       final_list[NODE_COUNT][INTRA_LIST];
  } expected_t;

  logic                       clk;
  logic                       rst_n;
  slot_t     [SLOT_COUNT-1:0] job_slot_cfg;
  logic                       sf_ana_row_valid;
  logic                       sf_ana_row_ready;
  src_row_t                   sf_ana_row;
  logic                       ana_dec_result_valid;
  logic                       ana_dec_result_ready;
  analysis_t                  ana_dec_result;

  fme_analysis dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_slot_cfg        (job_slot_cfg),
      .sf_ana_row_valid    (sf_ana_row_valid),
      .sf_ana_row_ready    (sf_ana_row_ready),
      .sf_ana_row          (sf_ana_row),
      .ana_dec_result_valid(ana_dec_result_valid),
      .ana_dec_result_ready(ana_dec_result_ready),
      .ana_dec_result      (ana_dec_result)
  );

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = !clk;
  end

  // test state
  sample_array_t stimulus_q             [   $];
  ctu_tag_t      stimulus_tag_q         [   $];
  expected_t     expected_final_q       [   $];
  expected_t     expected_direction_q   [   $];
  int            errors;
  longint        cycle;
  longint        progress_cycle;
  int            ctus_sent;
  int            ctus_checked;
  int            directions_checked;
  int            input_gap_percent;
  int            output_stall_percent;
  int            burst_max;
  int            input_gap_left;
  int            output_stall_left;
  int            next_index;
  int            drive_row;
  longint        result_cycles          [   $];
  longint        first_row_cycle        [   $];
  longint        latency_sum;
  int            latency_count;

  // coverage of the reference
  int            best_mode_hits         [2:34];
  int            sample_mode_hits       [2:34];
  int            flat_equal_hits;
  int            homogeneous_equal_hits;
  int            class_hits             [   3];
  int            list_kind_hits         [   4];
  int            best_tie_hits;
  int            second_tie_hits;
  int            partial_ctus;

  // reference model
  function automatic int z_order(int x, int y);
    int z;
    z = 0;
    for (int bit_index = 0; bit_index < 3; bit_index++) begin
      z |= ((x >> bit_index) & 1) << (2 * bit_index);
      z |= ((y >> bit_index) & 1) << (2 * bit_index + 1);
    end
    return z;
  endfunction

  function automatic int node_base(int node_size);
    case (node_size)
      64: return 0;
      32: return 1;
      16: return 5;
      default: return 21;
    endcase
  endfunction

  function automatic int clamp_index(int value);
    if (value < 0) return 0;
    if (value > Size - 1) return Size - 1;
    return value;
  endfunction

  function automatic int sample_mode(int gx, int gy);
    int q;
    int d;
    int k;
    int ax;
    int ay;
    ax = (gx < 0) ? -gx : gx;
    ay = (gy < 0) ? -gy : gy;
    k  = 0;
    if (ay >= ax) begin
      q = (gy > 0) ? gx : -gx;
      d = ay;
    end else begin
      q = (gx > 0) ? gy : -gy;
      d = ax;
    end
    for (int index = 0; index < BoundaryCount; index++) begin
      if (64 * q > Boundary[index] * d) k++;
    end
    return (ay >= ax) ? 18 - k : 18 + k;
  endfunction

  function automatic void reference_ctu(input sample_array_t samples, input ctu_tag_t tag,
                                        output expected_t expected);
    int     gradient_mode     [      Size]                   [Size];
    int     gradient_magnitude[      Size]                   [Size];
    longint histogram         [      2:34];
    longint sum;
    longint square_sum;
    longint a_value;
    longint b_flat;
    longint b_homogeneous;
    longint total;
    longint run;
    int     node;
    int     best;
    int     second;
    int     previous_mode;
    int     next_mode;
    int     thr_flat;
    int     thr_homogeneous;
    int     list              [INTRA_LIST];
    int     smooth_list       [INTRA_LIST] = '{0, 1, 10, 26};

    expected.tag = tag;
    thr_flat = int'(job_slot_cfg[tag.slot].qp_row.thr_flat);
    thr_homogeneous = int'(job_slot_cfg[tag.slot].qp_row.thr_homogeneous);

    // gradients with the border repeated
    for (int i = 0; i < Size; i++) begin
      for (int j = 0; j < Size; j++) begin
        int gx;
        int gy;
        gx = samples[clamp_index(i-1)][clamp_index(j+1)] + 2 * samples[i][clamp_index(j+1)] +
            samples[clamp_index(i+1)][clamp_index(j+1)] - samples[clamp_index(i-1)][clamp_index(j-1)
            ] - 2 * samples[i][clamp_index(j-1)] - samples[clamp_index(i+1)][clamp_index(j-1)];
        gy = samples[clamp_index(i+1)][clamp_index(j-1)] + 2 * samples[clamp_index(i+1)][j] +
            samples[clamp_index(i+1)][clamp_index(j+1)] - samples[clamp_index(i-1)][clamp_index(j-1)
            ] - 2 * samples[clamp_index(i-1)][j] - samples[clamp_index(i-1)][clamp_index(j+1)];
        gradient_magnitude[i][j] = ((gx < 0) ? -gx : gx) + ((gy < 0) ? -gy : gy);
        gradient_mode[i][j] = sample_mode(gx, gy);
        if (gradient_magnitude[i][j] != 0) sample_mode_hits[gradient_mode[i][j]]++;
      end
    end

    for (int node_size = 64; node_size >= 8; node_size /= 2) begin
      for (int oy = 0; oy < Size; oy += node_size) begin
        for (int ox = 0; ox < Size; ox += node_size) begin
          node = node_base(node_size) + z_order(ox / node_size, oy / node_size);

          // spatial class
          sum = 0;
          square_sum = 0;
          for (int mode = 2; mode <= 34; mode++) histogram[mode] = 0;
          for (int i = oy; i < oy + node_size; i++) begin
            for (int j = ox; j < ox + node_size; j++) begin
              sum += longint'(samples[i][j]);
              square_sum += longint'(samples[i][j]) * samples[i][j];
              if (gradient_magnitude[i][j] != 0) begin
                histogram[gradient_mode[i][j]] += longint'(gradient_magnitude[i][j]);
              end
            end
          end
          a_value = sum * sum * 65536;
          b_flat = longint'(thr_flat) * node_size * node_size * square_sum;
          b_homogeneous = longint'(thr_homogeneous) * node_size * node_size * square_sum;
          if (a_value >= b_flat) expected.spatial[node] = int'(SPATIAL_FLAT);
          else if (a_value >= b_homogeneous) expected.spatial[node] = int'(SPATIAL_HOMOGENEOUS);
          else expected.spatial[node] = int'(SPATIAL_TEXTURED);
          if (a_value == b_flat) flat_equal_hits++;
          if (a_value == b_homogeneous && a_value < b_flat) homogeneous_equal_hits++;
          class_hits[expected.spatial[node]]++;

          // shortlist
          total = 0;
          best  = 2;
          for (int mode = 2; mode <= 34; mode++) begin
            total += histogram[mode];
            if (histogram[mode] > histogram[best]) best = mode;
          end
          second = (best == 2) ? 3 : 2;
          for (int mode = 2; mode <= 34; mode++) begin
            if (mode != best && histogram[mode] > histogram[second]) second = mode;
          end
          previous_mode = (best == 2) ? 34 : best - 1;
          next_mode = (best == 34) ? 2 : best + 1;
          run = histogram[previous_mode] + histogram[best] + histogram[next_mode];
          if (histogram[best] == 0) begin
            list = '{0, 1, 10, 26};
            list_kind_hits[0]++;
          end else if (2 * run >= total) begin
            list = '{best, previous_mode, next_mode, 0};
            list_kind_hits[1]++;
            best_mode_hits[best]++;
            if (2 * run == total) list_kind_hits[3]++;
          end else begin
            list = '{0, 1, best, second};
            list_kind_hits[2]++;
            best_mode_hits[best]++;
          end
          if (histogram[best] != 0) begin
            for (int mode = 2; mode <= 34; mode++) begin
              if (mode != best && histogram[mode] == histogram[best]) begin
                best_tie_hits++;
                break;
              end
            end
            for (int mode = 2; mode <= 34; mode++) begin
              if (mode != best && mode != second && histogram[mode] == histogram[second]
                  && 2 * run < total) begin
                second_tie_hits++;
                break;
              end
            end
          end
          for (int k = 0; k < INTRA_LIST; k++) begin
            expected.direction[node][k] = list[k];
            expected.final_list[node][k] =
                (expected.spatial[node] == int'(SPATIAL_TEXTURED)) ? list[k] : smooth_list[k];
          end
        end
      end
    end
  endfunction

  // stimulus
  function automatic int clip(int value);
    if (value < 0) return 0;
    if (value > 1023) return 1023;
    return value;
  endfunction

  function automatic void make_block_pattern(ref sample_array_t samples, input int ox, input int oy,
                                             input int kind);
    int level;
    int count;
    int slope_x;
    int slope_y;
    level = $urandom_range(1023, 1);
    case (kind)
      0: begin
        for (int i = 0; i < 8; i++) for (int j = 0; j < 8; j++) samples[oy+i][ox+j] = level;
      end
      1: begin
        // a whole number of nonzero samples of one level puts the ratio on a multiple of 1/64
        count = $urandom_range(64, 0);
        for (int index = 0; index < 64; index++) begin
          samples[oy+index/8][ox+index%8] = (index < count) ? level : 0;
        end
      end
      2: begin
        for (int i = 0; i < 8; i++)
        for (int j = 0; j < 8; j++) samples[oy+i][ox+j] = $urandom_range(1023, 0);
      end
      default: begin
        slope_x = $urandom_range(60, 0) - 30;
        slope_y = $urandom_range(60, 0) - 30;
        for (int i = 0; i < 8; i++)
        for (int j = 0; j < 8; j++) samples[oy+i][ox+j] = clip(level + slope_x * j + slope_y * i);
      end
    endcase
  endfunction

  function automatic void make_ctu(output sample_array_t samples, input int kind, output int width,
                                   output int height);
    int level;
    int low;
    int high;
    int slope_x;
    int slope_y;
    int scale;
    int offset;
    int amplitude;
    width  = Size;
    height = Size;
    level  = $urandom_range(1023, 0);
    case (kind)
      0: begin
        if ($urandom_range(3, 0) == 0) level = ($urandom_range(1, 0) == 0) ? 0 : 1023;
        for (int i = 0; i < Size; i++) for (int j = 0; j < Size; j++) samples[i][j] = level;
      end
      1: begin
        for (int i = 0; i < Size; i++)
        for (int j = 0; j < Size; j++) samples[i][j] = $urandom_range(1023, 0);
      end
      2: begin
        amplitude = $urandom_range(3, 1);
        for (int i = 0; i < Size; i++)
        for (int j = 0; j < Size; j++) samples[i][j] = clip(level + $urandom_range(amplitude, 0));
      end
      3: begin
        // ramp in any direction
        slope_x = $urandom_range(400, 0) - 200;
        slope_y = $urandom_range(400, 0) - 200;
        scale   = $urandom_range(16, 1);
        for (int i = 0; i < Size; i++)
        for (int j = 0; j < Size; j++)
        samples[i][j] = clip(512 + (slope_x * j + slope_y * i) / scale);
      end
      4: begin
        // straight edge at any angle
        slope_x = $urandom_range(200, 0) - 100;
        slope_y = $urandom_range(200, 0) - 100;
        offset  = $urandom_range(6400, 0) - 3200;
        low     = $urandom_range(1023, 0);
        high    = $urandom_range(1023, 0);
        for (int i = 0; i < Size; i++)
        for (int j = 0; j < Size; j++)
        samples[i][j] = (slope_x * (j - 32) + slope_y * (i - 32) + offset / 50 > 0) ? high : low;
      end
      5: begin
        // checkerboard, no gradient away from the border
        low  = $urandom_range(1023, 0);
        high = $urandom_range(1023, 0);
        for (int i = 0; i < Size; i++)
        for (int j = 0; j < Size; j++) samples[i][j] = ((i + j) % 2 == 0) ? high : low;
      end
      6: begin
        for (int by = 0; by < 8; by++)
        for (int bx = 0; bx < 8; bx++)
        make_block_pattern(samples, 8 * bx, 8 * by, $urandom_range(3, 0));
      end
      7: begin
        amplitude = $urandom_range(1023, 1);
        for (int i = 0; i < Size; i++)
        for (int j = 0; j < Size; j++) samples[i][j] = $urandom_range(1, 0) * amplitude;
      end
      8: begin
        // equal-weight strokes in two directions to force ties in the ranking
        low  = $urandom_range(511, 0);
        high = low + $urandom_range(512, 1);
        for (int i = 0; i < Size; i++)
        for (int j = 0; j < Size; j++) samples[i][j] = ((i / 4 + j / 4) % 2 == 0) ? high : low;
      end
      default: begin
        for (int i = 0; i < Size; i++)
        for (int j = 0; j < Size; j++)
        samples[i][j] = clip(level + (i % 8) * $urandom_range(20, 0));
      end
    endcase

    // partial CTU, the picture edge repeats the last column and row
    if ($urandom_range(5, 0) == 0) begin
      width  = 8 * $urandom_range(8, 1);
      height = 8 * $urandom_range(8, 1);
      for (int i = 0; i < Size; i++)
      for (int j = 0; j < Size; j++)
      samples[i][j] = samples[i<height?i : height-1][j<width?j : width-1];
      if (width < Size || height < Size) partial_ctus++;
    end
  endfunction

  task automatic queue_ctu(input int kind);
    sample_array_t samples;
    ctu_tag_t      tag;
    expected_t     expected;
    int            width;
    int            height;
    make_ctu(samples, kind, width, height);
    tag.slot      = SLOT_W'($urandom_range(SLOT_COUNT - 1, 0));
    tag.index     = CTU_INDEX_W'(next_index);
    tag.cx        = CTU_COORD_W'(next_index % 30);
    tag.cy        = CTU_COORD_W'(next_index / 30);
    tag.width_in  = IN_CTU_W'(width);
    tag.height_in = IN_CTU_W'(height);
    next_index++;
    reference_ctu(samples, tag, expected);
    stimulus_q.push_back(samples);
    stimulus_tag_q.push_back(tag);
    expected_final_q.push_back(expected);
    expected_direction_q.push_back(expected);
  endtask

  // row driver
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_ana_row_valid <= 1'b0;
      drive_row = 0;
    end else begin
      if (sf_ana_row_valid && sf_ana_row_ready) begin
        if (sf_ana_row.row == 6'd63) begin
          void'(stimulus_q.pop_front());
          void'(stimulus_tag_q.pop_front());
          ctus_sent++;
        end
        drive_row = (int'(sf_ana_row.row) + 1) % Size;
      end
      if (input_gap_left > 0) begin
        input_gap_left--;
      end else if ($urandom_range(99, 0) < input_gap_percent) begin
        input_gap_left = $urandom_range(burst_max, 1);
      end
      if (sf_ana_row_valid && !sf_ana_row_ready) begin
        sf_ana_row_valid <= 1'b1;
      end else if (stimulus_q.size() > 0 && input_gap_left == 0) begin
        src_row_t row;
        row.tag = stimulus_tag_q[0];
        row.row = 6'(drive_row);
        for (int j = 0; j < Size; j++) row.samples[j] = SAMPLE_W'(stimulus_q[0][drive_row][j]);
        if (drive_row == 0) first_row_cycle.push_back(cycle);
        sf_ana_row       <= row;
        sf_ana_row_valid <= 1'b1;
      end else begin
        sf_ana_row_valid <= 1'b0;
      end
    end
  end

  // result monitors
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (output_stall_left > 0) begin
        output_stall_left--;
      end else if ($urandom_range(99, 0) < output_stall_percent) begin
        output_stall_left = $urandom_range(burst_max, 1);
      end
      ana_dec_result_ready <= (output_stall_left == 0);
      if (ctus_checked < next_index && cycle - progress_cycle > WatchdogCycles) begin
        $error("watchdog: no result for %0d cycles, %0d of %0d CTUs checked", WatchdogCycles,
               ctus_checked, next_index);
        $finish;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && ana_dec_result_valid && ana_dec_result_ready) begin
      expected_t expected;
      if (expected_final_q.size() == 0) begin
        $error("result with nothing expected");
        errors++;
      end else begin
        expected = expected_final_q.pop_front();
        result_cycles.push_back(cycle);
        progress_cycle = cycle;
        if (first_row_cycle.size() > 0) begin
          latency_sum += cycle - first_row_cycle.pop_front();
          latency_count++;
        end
        if (ana_dec_result.tag != expected.tag) begin
          $error("CTU %0d: tag %p, expected %p", expected.tag.index, ana_dec_result.tag,
                 expected.tag);
          errors++;
        end
        for (int node = 0; node < NODE_COUNT; node++) begin
          if (int'(ana_dec_result.spatial[node]) != expected.spatial[node]) begin
            if (errors < 20)
              $error(
                  "CTU %0d node %0d: class %0d, expected %0d",
                  expected.tag.index,
                  node,
                  ana_dec_result.spatial[node],
                  expected.spatial[node]
              );
            errors++;
          end
          for (int k = 0; k < INTRA_LIST; k++) begin
            if (int'(ana_dec_result.intra[node][k]) != expected.final_list[node][k]) begin
              if (errors < 20)
                $error(
                    "CTU %0d node %0d: intra[%0d] %0d, expected %0d",
                    expected.tag.index,
                    node,
                    k,
                    ana_dec_result.intra[node][k],
                    expected.final_list[node][k]
                );
              errors++;
            end
          end
        end
        ctus_checked++;
      end
    end
  end

  // the direction unit alone, every node with the textured rule
  always @(posedge clk) begin
    if (rst_n && dut.dir_ana_result_valid && dut.dir_ana_result_ready) begin
      expected_t expected;
      if (expected_direction_q.size() == 0) begin
        $error("direction result with nothing expected");
        errors++;
      end else begin
        expected = expected_direction_q.pop_front();
        for (int node = 0; node < NODE_COUNT; node++) begin
          for (int k = 0; k < INTRA_LIST; k++) begin
            if (int'(dut.dir_ana_result.intra[node][k]) != expected.direction[node][k]) begin
              if (errors < 20)
                $error(
                    "CTU %0d node %0d: direction intra[%0d] %0d, expected %0d",
                    expected.tag.index,
                    node,
                    k,
                    dut.dir_ana_result.intra[node][k],
                    expected.direction[node][k]
                );
              errors++;
            end
          end
        end
        directions_checked++;
      end
    end
  end

  task automatic set_slots(input bit boundary_values);
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      job_slot_cfg[slot] = '0;
      job_slot_cfg[slot].qp_row.lambda = DC_THR_W'($urandom());
      if (boundary_values) begin
        // multiples of 1024 meet the ratios of whole sample counts exactly
        job_slot_cfg[slot].qp_row.thr_flat = DC_THR_W'(1024 * $urandom_range(63, 1));
        job_slot_cfg[slot].qp_row.thr_homogeneous = DC_THR_W'(1024 * $urandom_range(63, 1));
      end else begin
        job_slot_cfg[slot].qp_row.thr_flat = DC_THR_W'($urandom_range(65535, 20000));
        job_slot_cfg[slot].qp_row.thr_homogeneous = DC_THR_W'($urandom_range(40000, 0));
      end
    end
    if (!boundary_values) job_slot_cfg[0].qp_row.thr_flat = '1;
  endtask

  task automatic drain();
    while (ctus_checked < next_index) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  task automatic run_phase(input string name, input int count, input int gap, input int stall,
                           input int burst, input int kind_low, input int kind_high,
                           input bit boundary_values);
    int checked_before;
    longint start_cycle;
    checked_before = ctus_checked;
    input_gap_percent = gap;
    output_stall_percent = stall;
    burst_max = burst;
    set_slots(boundary_values);
    result_cycles.delete();
    start_cycle = cycle;
    progress_cycle = cycle;
    for (int index = 0; index < count; index++) begin
      queue_ctu($urandom_range(kind_high, kind_low));
    end
    drain();
    $display("phase %s: %0d CTUs checked in %0d cycles, %0d errors so far", name,
             ctus_checked - checked_before, cycle - start_cycle, errors);
  endtask

  task automatic measure_throughput();
    int count;
    longint spacing;
    input_gap_percent = 0;
    output_stall_percent = 0;
    burst_max = 1;
    set_slots(1'b0);
    result_cycles.delete();
    latency_sum   = 0;
    latency_count = 0;
    first_row_cycle.delete();
    count = 40;
    progress_cycle = cycle;
    for (int index = 0; index < count; index++) queue_ctu(1);
    drain();
    spacing = (result_cycles[count-1] - result_cycles[9]) / longint'(count - 10);
    $display("throughput: %0d cycles per CTU in steady state, first row to result %0d cycles",
             spacing, latency_sum / longint'(latency_count));
    if (spacing > 1500) begin
      $error("throughput: %0d cycles per CTU is above 1500", spacing);
      errors++;
    end
  endtask

  initial begin
    int seed;
    int missing_modes;
    errors = 0;
    cycle = 0;
    progress_cycle = 0;
    next_index = 0;
    input_gap_percent = 0;
    output_stall_percent = 0;
    burst_max = 1;
    input_gap_left = 0;
    output_stall_left = 0;
    ana_dec_result_ready = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    set_slots(1'b0);
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    measure_throughput();
    run_phase("structured", 150, 20, 20, 1, 0, 9, 1'b0);
    run_phase("boundary", 120, 10, 30, 1, 6, 6, 1'b1);
    run_phase("mixed", 150, 5, 5, 40, 0, 9, 1'b1);
    run_phase("backpressure", 60, 0, 2, 2000, 0, 9, 1'b0);
    run_phase("starved", 40, 30, 0, 50, 0, 9, 1'b0);
    run_phase("both", 80, 3, 1, 1500, 0, 9, 1'b1);
    run_phase("ramps", 200, 0, 0, 1, 3, 4, 1'b0);

    // coverage of the reference
    missing_modes = 0;
    for (int mode = 2; mode <= 34; mode++) begin
      if (best_mode_hits[mode] == 0) begin
        $error("coverage: mode %0d never won a node", mode);
        missing_modes++;
      end
    end
    $display("coverage: classes textured %0d homogeneous %0d flat %0d", class_hits[0],
             class_hits[1], class_hits[2]);
    $display("coverage: A == B(flat) %0d, A == B(homogeneous) below flat %0d", flat_equal_hits,
             homogeneous_equal_hits);
    $display("coverage: lists no-gradient %0d directional %0d other %0d (2R == T %0d)",
             list_kind_hits[0], list_kind_hits[1], list_kind_hits[2], list_kind_hits[3]);
    $display("coverage: best-bin ties %0d, second-bin ties %0d, partial CTUs %0d", best_tie_hits,
             second_tie_hits, partial_ctus);
    if (flat_equal_hits == 0 || homogeneous_equal_hits == 0) begin
      $error("coverage: a class boundary was never met at equality");
      errors++;
    end
    if (best_tie_hits == 0 || second_tie_hits == 0 || list_kind_hits[3] == 0) begin
      $error("coverage: ties or 2R == T never seen");
      errors++;
    end
    for (int kind = 0; kind < 3; kind++) begin
      if (class_hits[kind] == 0 || list_kind_hits[kind] == 0) begin
        $error("coverage: class or list kind %0d never seen", kind);
        errors++;
      end
    end
    errors += missing_modes;
    if (ctus_checked != next_index || directions_checked != next_index) begin
      $error("%0d CTUs sent, %0d results and %0d direction results checked", next_index,
             ctus_checked, directions_checked);
      errors++;
    end
    if (errors == 0) $display("PASS: %0d CTUs, seed %0d", ctus_checked, seed);
    else $error("FAIL: %0d errors, seed %0d", errors, seed);
    $finish;
  end

endmodule
