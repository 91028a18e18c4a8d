module fme_direction
  import fme_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              ana_dir_row_valid,
    output logic              ana_dir_row_ready,
    input  src_row_t          ana_dir_row,
    output logic              dir_ana_result_valid,
    input  logic              dir_ana_result_ready,
    output direction_result_t dir_ana_result
);

  localparam int Lanes = 8;
  localparam int Segments = CTU_SIZE / Lanes;
  localparam int WindowColumns = Lanes + 2;
  localparam int MagnitudeWidth = SAMPLE_W + 3;
  localparam int LaneSumWidth = MagnitudeWidth + 3;
  localparam int BlockBinWidth = MagnitudeWidth + 6;
  localparam int NodeBinWidth = MagnitudeWidth + 12;
  localparam int Bins = ANGULAR_BINS;
  localparam int SideWidth = 6 + 3;

  typedef enum logic [1:0] {
    NODE_SIZE_8  = 2'd0,
    NODE_SIZE_16 = 2'd1,
    NODE_SIZE_32 = 2'd2,
    NODE_SIZE_64 = 2'd3
  } node_size_e;

  typedef logic [Bins-1:0][NodeBinWidth-1:0] histogram_t;
  typedef logic [Bins-1:0][BlockBinWidth-1:0] block_histogram_t;
  typedef logic [CTU_SIZE-1:0][SAMPLE_W-1:0] row_samples_t;

  function automatic logic [6:0] node_number(node_size_e size, logic [2:0] x, logic [2:0] y);
    unique case (size)
      NODE_SIZE_8:  node_number = 7'(NODE_BASE_8) + {1'b0, y[2], x[2], y[1], x[1], y[0], x[0]};
      NODE_SIZE_16: node_number = 7'(NODE_BASE_16) + {3'b000, y[1], x[1], y[0], x[0]};
      NODE_SIZE_32: node_number = 7'(NODE_BASE_32) + {5'b00000, y[0], x[0]};
      default:      node_number = 7'(NODE_BASE_64);
    endcase
  endfunction

  function automatic int window_source(int segment, int column);
    int source;
    source = segment * Lanes + column - 1;
    if (source < 0) begin
      source = 0;
    end else if (source > CTU_SIZE - 1) begin
      source = CTU_SIZE - 1;
    end
    return source;
  endfunction

  logic [5:0] dir_row;
  logic dir_tail_q;
  logic [2:0] dir_segment_q;
  ctu_tag_t dir_tag_q;
  row_samples_t dir_above_q;
  row_samples_t dir_centre_q;
  row_samples_t dir_below;
  logic dir_out_busy;
  logic dir_row_start;
  logic dir_beat_issue;
  logic dir_beat_last;
  logic [5:0] dir_beat_row;
  logic [Segments-1:0][2:0][WindowColumns-1:0][SAMPLE_W-1:0] dir_window_choice;

  logic dir_beat_valid_r0;
  logic [2:0][WindowColumns-1:0][SAMPLE_W-1:0] dir_window_r0;
  logic [SideWidth-1:0] dir_side_r0;
  logic sobel_dir_valid_r4;
  logic [Lanes-1:0][Bins-1:0] sobel_dir_bins_r4;
  logic [Lanes-1:0][MagnitudeWidth-1:0] sobel_dir_magnitude_r4;
  logic [SideWidth-1:0] sobel_dir_side_r4;

  logic [Bins-1:0][LaneSumWidth-1:0] dir_bin_sum_d5;
  logic dir_bin_valid_r5;
  logic [Bins-1:0][LaneSumWidth-1:0] dir_bin_sum_r5;
  logic [5:0] dir_bin_row_r5;
  logic [2:0] dir_bin_segment_r5;
  block_histogram_t dir_block_old;
  block_histogram_t dir_block_new;
  logic dir_block_emit;
  logic dir_upper_start;

  logic [3:0] dir_upper_step_q;
  logic [2:0] dir_upper_row_q;
  logic dir_node_load;
  node_size_e dir_node_size_d;
  logic [2:0] dir_node_x_d;
  logic [2:0] dir_node_y_d;
  histogram_t dir_node_hist_d;
  logic dir_node_valid_n0;
  node_size_e dir_node_size_n0;
  logic [2:0] dir_node_x_n0;
  logic [2:0] dir_node_y_n0;
  histogram_t dir_node_hist_n0;
  logic [6:0] dir_node_number_n0;
  ctu_tag_t dir_build_tag_q;

  histogram_t dir_quad16_q[4];
  histogram_t dir_quad32_q[2];
  histogram_t dir_quad64_q;
  histogram_t dir_parent_old;
  histogram_t dir_parent_new;
  logic dir_parent_first;

  logic list_dir_valid_l7;
  logic [6:0] list_dir_node_l7;
  logic [INTRA_LIST-1:0][MODE_W-1:0] list_dir_modes_l7;
  logic [NODE_COUNT-1:0][INTRA_LIST-1:0][MODE_W-1:0] dir_build_intra_q;
  logic dir_build_done_q;
  logic dir_out_valid_q;
  direction_result_t dir_out_result_q;

  // row window
  // Row 0 fills the window without a beat. The gradients of row r run while row r + 1 is
  // at the input, and those of row 63 run after it with the last row standing in below.
  // The beats of row 63 wait for a free result register, so the node pipeline never stalls.
  assign dir_out_busy = dir_out_valid_q || dir_build_done_q;
  assign dir_row = ana_dir_row.row;
  assign dir_row_start = !dir_tail_q && dir_row == '0 && ana_dir_row_valid;
  assign dir_beat_issue = dir_tail_q ? !dir_out_busy : (dir_row != '0 && ana_dir_row_valid);
  assign dir_beat_last = dir_beat_issue && dir_segment_q == 3'(Segments - 1);
  assign ana_dir_row_ready = dir_row_start || (dir_beat_last && !dir_tail_q);
  assign dir_beat_row = dir_tail_q ? 6'd63 : dir_row - 6'd1;
  assign dir_below = dir_tail_q ? dir_centre_q : ana_dir_row.samples;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_tail_q    <= 1'b0;
      dir_segment_q <= '0;
    end else begin
      if (dir_beat_last) begin
        dir_tail_q <= !dir_tail_q && dir_row == 6'd63;
      end
      if (dir_beat_issue) begin
        dir_segment_q <= dir_segment_q + 3'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dir_row_start) begin
      dir_tag_q    <= ana_dir_row.tag;
      dir_above_q  <= ana_dir_row.samples;
      dir_centre_q <= ana_dir_row.samples;
    end else if (dir_beat_last && !dir_tail_q) begin
      dir_above_q  <= dir_centre_q;
      dir_centre_q <= ana_dir_row.samples;
    end
  end

  // window select, columns clamped to the CTU
  always_comb begin
    for (int segment = 0; segment < Segments; segment++) begin
      for (int column = 0; column < WindowColumns; column++) begin
        dir_window_choice[segment][0][column] = dir_above_q[window_source(segment, column)];
        dir_window_choice[segment][1][column] = dir_centre_q[window_source(segment, column)];
        dir_window_choice[segment][2][column] = dir_below[window_source(segment, column)];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_beat_valid_r0 <= 1'b0;
    end else begin
      dir_beat_valid_r0 <= dir_beat_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (dir_beat_issue) begin
      dir_window_r0 <= dir_window_choice[dir_segment_q];
      dir_side_r0   <= {dir_beat_row, dir_segment_q};
    end
  end

  // gradients and modes
  fme_sobel_bin #(
      .LANES (Lanes),
      .SIDE_W(SideWidth)
  ) u_sobel_bin (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .dir_sobel_valid_r0    (dir_beat_valid_r0),
      .dir_sobel_window_r0   (dir_window_r0),
      .dir_sobel_side_r0     (dir_side_r0),
      .sobel_dir_valid_r4    (sobel_dir_valid_r4),
      .sobel_dir_bins_r4     (sobel_dir_bins_r4),
      .sobel_dir_magnitude_r4(sobel_dir_magnitude_r4),
      .sobel_dir_side_r4     (sobel_dir_side_r4)
  );

  // bin sums of one beat
  always_comb begin
    for (int bin = 0; bin < Bins; bin++) begin
      dir_bin_sum_d5[bin] = '0;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (sobel_dir_bins_r4[lane][bin]) begin
          dir_bin_sum_d5[bin] = dir_bin_sum_d5[bin] + LaneSumWidth'(sobel_dir_magnitude_r4[lane]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_bin_valid_r5 <= 1'b0;
    end else begin
      dir_bin_valid_r5 <= sobel_dir_valid_r4;
    end
  end

  always_ff @(posedge clk) begin
    if (sobel_dir_valid_r4) begin
      dir_bin_sum_r5     <= dir_bin_sum_d5;
      dir_bin_row_r5     <= sobel_dir_side_r4[SideWidth-1:3];
      dir_bin_segment_r5 <= sobel_dir_side_r4[2:0];
    end
  end

  // block histograms of the current block row
  // A beat reads its block in the cycle before its sums land. The previous beat always
  // has the neighbouring segment, so a read never meets a write of the same entry.
  fme_ram_1r1w #(
      .DEPTH(Segments),
      .WIDTH(Bins * BlockBinWidth)
  ) u_block_ram (
      .clk          (clk),
      .ram_rd_en_i  (sobel_dir_valid_r4),
      .ram_rd_addr_i(sobel_dir_side_r4[2:0]),
      .ram_rd_data_o(dir_block_old),
      .ram_wr_en_i  (dir_bin_valid_r5),
      .ram_wr_addr_i(dir_bin_segment_r5),
      .ram_wr_data_i(dir_block_new)
  );

  always_comb begin
    for (int bin = 0; bin < Bins; bin++) begin
      dir_block_new[bin] = ((dir_bin_row_r5[2:0] == 3'd0) ? '0 : dir_block_old[bin])
          + BlockBinWidth'(dir_bin_sum_r5[bin]);
    end
  end

  assign dir_block_emit  = dir_bin_valid_r5 && (dir_bin_row_r5[2:0] == 3'd7);
  assign dir_upper_start = dir_block_emit && dir_bin_segment_r5 == 3'd7 && dir_bin_row_r5[3];

  // Upper nodes of a finished block row follow its last block with two idle steps, so each
  // parent sum has taken its last child before it is read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_upper_step_q <= '0;
      dir_upper_row_q  <= '0;
    end else if (dir_upper_start) begin
      dir_upper_step_q <= 4'd1;
      dir_upper_row_q  <= dir_bin_row_r5[5:3];
    end else if (dir_upper_step_q == 4'd9) begin
      dir_upper_step_q <= '0;
    end else if (dir_upper_step_q != '0) begin
      dir_upper_step_q <= dir_upper_step_q + 4'd1;
    end
  end

  // node feed
  always_comb begin
    dir_node_load   = 1'b0;
    dir_node_size_d = NODE_SIZE_8;
    dir_node_x_d    = dir_bin_segment_r5;
    dir_node_y_d    = dir_bin_row_r5[5:3];
    for (int bin = 0; bin < Bins; bin++) begin
      dir_node_hist_d[bin] = NodeBinWidth'(dir_block_new[bin]);
    end
    if (dir_block_emit) begin
      dir_node_load = 1'b1;
    end else begin
      unique case (dir_upper_step_q)
        4'd1, 4'd2, 4'd3, 4'd4: begin
          dir_node_load   = 1'b1;
          dir_node_size_d = NODE_SIZE_16;
          dir_node_x_d    = 3'(dir_upper_step_q - 4'd1);
          dir_node_y_d    = {1'b0, dir_upper_row_q[2:1]};
          dir_node_hist_d = dir_quad16_q[2'(dir_upper_step_q-4'd1)];
        end
        4'd6, 4'd7: begin
          dir_node_load   = dir_upper_row_q[1:0] == 2'd3;
          dir_node_size_d = NODE_SIZE_32;
          dir_node_x_d    = 3'(dir_upper_step_q - 4'd6);
          dir_node_y_d    = {2'b00, dir_upper_row_q[2]};
          dir_node_hist_d = dir_quad32_q[1'(dir_upper_step_q-4'd6)];
        end
        4'd9: begin
          dir_node_load   = dir_upper_row_q == 3'd7;
          dir_node_size_d = NODE_SIZE_64;
          dir_node_x_d    = '0;
          dir_node_y_d    = '0;
          dir_node_hist_d = dir_quad64_q;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_node_valid_n0 <= 1'b0;
    end else begin
      dir_node_valid_n0 <= dir_node_load;
    end
  end

  always_ff @(posedge clk) begin
    if (dir_node_load) begin
      dir_node_size_n0 <= dir_node_size_d;
      dir_node_x_n0    <= dir_node_x_d;
      dir_node_y_n0    <= dir_node_y_d;
      dir_node_hist_n0 <= dir_node_hist_d;
    end
    if (dir_block_emit && dir_bin_row_r5[5:3] == '0 && dir_bin_segment_r5 == '0) begin
      dir_build_tag_q <= dir_tag_q;
    end
  end

  assign dir_node_number_n0 = node_number(dir_node_size_n0, dir_node_x_n0, dir_node_y_n0);

  // parent histograms
  always_comb begin
    unique case (dir_node_size_n0)
      NODE_SIZE_8:  dir_parent_old = dir_quad16_q[dir_node_x_n0[2:1]];
      NODE_SIZE_16: dir_parent_old = dir_quad32_q[dir_node_x_n0[1]];
      default:      dir_parent_old = dir_quad64_q;
    endcase
    dir_parent_first = !dir_node_x_n0[0] && !dir_node_y_n0[0];
    for (int bin = 0; bin < Bins; bin++) begin
      dir_parent_new[bin] = (dir_parent_first ? '0 : dir_parent_old[bin]) + dir_node_hist_n0[bin];
    end
  end

  always_ff @(posedge clk) begin
    if (dir_node_valid_n0) begin
      unique case (dir_node_size_n0)
        NODE_SIZE_8: dir_quad16_q[dir_node_x_n0[2:1]] <= dir_parent_new;
        NODE_SIZE_16: dir_quad32_q[dir_node_x_n0[1]] <= dir_parent_new;
        NODE_SIZE_32: dir_quad64_q <= dir_parent_new;
        default: ;
      endcase
    end
  end

  // shortlist
  fme_intra_shortlist #(
      .HIST_W(NodeBinWidth)
  ) u_intra_shortlist (
      .clk              (clk),
      .rst_n            (rst_n),
      .dir_list_valid_n0(dir_node_valid_n0),
      .dir_list_node_n0 (dir_node_number_n0),
      .dir_list_hist_n0 (dir_node_hist_n0),
      .list_dir_valid_l7(list_dir_valid_l7),
      .list_dir_node_l7 (list_dir_node_l7),
      .list_dir_modes_l7(list_dir_modes_l7)
  );

  // result
  always_ff @(posedge clk) begin
    if (list_dir_valid_l7) begin
      dir_build_intra_q[list_dir_node_l7] <= list_dir_modes_l7;
    end
    if (dir_build_done_q) begin
      dir_out_result_q.tag   <= dir_build_tag_q;
      dir_out_result_q.intra <= dir_build_intra_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_build_done_q <= 1'b0;
      dir_out_valid_q  <= 1'b0;
    end else begin
      dir_build_done_q <= list_dir_valid_l7 && list_dir_node_l7 == 7'(NODE_BASE_64);
      if (dir_build_done_q) begin
        dir_out_valid_q <= 1'b1;
      end else if (dir_ana_result_ready) begin
        dir_out_valid_q <= 1'b0;
      end
    end
  end

  assign dir_ana_result_valid = dir_out_valid_q;
  assign dir_ana_result = dir_out_result_q;

endmodule
