module fme_sobel_bin
  import fme_pkg::*;
#(
    parameter int LANES = 8,
    parameter int SIDE_W = 1,
    localparam int MagnitudeWidth = SAMPLE_W + 3
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                dir_sobel_valid_r0,
    input  logic [       2:0][         LANES+1:0][SAMPLE_W-1:0] dir_sobel_window_r0,
    input  logic [SIDE_W-1:0]                                   dir_sobel_side_r0,
    output logic                                                sobel_dir_valid_r4,
    output logic [ LANES-1:0][  ANGULAR_BINS-1:0]               sobel_dir_bins_r4,
    output logic [ LANES-1:0][MagnitudeWidth-1:0]               sobel_dir_magnitude_r4,
    output logic [SIDE_W-1:0]                                   sobel_dir_side_r4
);

  localparam int GradientWidth = SAMPLE_W + 3;
  localparam int AbsoluteWidth = SAMPLE_W + 2;
  localparam int ProductWidth = AbsoluteWidth + 6;
  localparam int ScaledWidth = GradientWidth + 7;
  localparam int Boundaries = 8;
  localparam int CountWidth = 5;
  localparam int ModeCentre = 18;
  localparam int ModeFirst = 2;

  logic                                                                  sobel_valid_r1;
  logic                                                                  sobel_valid_r2;
  logic                                                                  sobel_valid_r3;
  logic        [       SIDE_W-1:0]                                       sobel_side_r1;
  logic        [       SIDE_W-1:0]                                       sobel_side_r2;
  logic        [       SIDE_W-1:0]                                       sobel_side_r3;

  logic signed [GradientWidth-1:0]                                       sobel_gx_d1        [LANES];
  logic signed [GradientWidth-1:0]                                       sobel_gy_d1        [LANES];
  logic signed [GradientWidth-1:0]                                       sobel_gx_r1        [LANES];
  logic signed [GradientWidth-1:0]                                       sobel_gy_r1        [LANES];

  logic        [        LANES-1:0][ AbsoluteWidth-1:0]                   sobel_abs_x;
  logic        [        LANES-1:0][ AbsoluteWidth-1:0]                   sobel_abs_y;
  logic signed [GradientWidth-1:0]                                       sobel_offset_d2    [LANES];
  logic        [        LANES-1:0][ AbsoluteWidth-1:0]                   sobel_span_d2;
  logic        [        LANES-1:0]                                       sobel_vertical_d2;
  logic signed [GradientWidth-1:0]                                       sobel_offset_r2    [LANES];
  logic        [        LANES-1:0][ AbsoluteWidth-1:0]                   sobel_span_r2;
  logic        [        LANES-1:0]                                       sobel_vertical_r2;
  logic        [        LANES-1:0][MagnitudeWidth-1:0]                   sobel_magnitude_r2;

  logic        [        LANES-1:0][    Boundaries-1:0][ProductWidth-1:0] sobel_bound;
  logic        [        LANES-1:0][  2*Boundaries-1:0]                   sobel_above_d3;
  logic        [        LANES-1:0][  2*Boundaries-1:0]                   sobel_above_r3;
  logic        [        LANES-1:0]                                       sobel_vertical_r3;
  logic        [        LANES-1:0][MagnitudeWidth-1:0]                   sobel_magnitude_r3;
  logic        [        LANES-1:0][    CountWidth-1:0]                   sobel_count_d4;
  logic        [        LANES-1:0][        MODE_W-1:0]                   sobel_mode_d4;
  logic        [        LANES-1:0][  ANGULAR_BINS-1:0]                   sobel_bins_d4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sobel_valid_r1     <= 1'b0;
      sobel_valid_r2     <= 1'b0;
      sobel_valid_r3     <= 1'b0;
      sobel_dir_valid_r4 <= 1'b0;
    end else begin
      sobel_valid_r1     <= dir_sobel_valid_r0;
      sobel_valid_r2     <= sobel_valid_r1;
      sobel_valid_r3     <= sobel_valid_r2;
      sobel_dir_valid_r4 <= sobel_valid_r3;
    end
  end

  // gradients
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      sobel_gx_d1[lane] = GradientWidth'(dir_sobel_window_r0[0][lane+2])
          + (GradientWidth'(dir_sobel_window_r0[1][lane+2]) << 1)
          + GradientWidth'(dir_sobel_window_r0[2][lane+2])
          - GradientWidth'(dir_sobel_window_r0[0][lane])
          - (GradientWidth'(dir_sobel_window_r0[1][lane]) << 1)
          - GradientWidth'(dir_sobel_window_r0[2][lane]);
      sobel_gy_d1[lane] = GradientWidth'(dir_sobel_window_r0[2][lane])
          + (GradientWidth'(dir_sobel_window_r0[2][lane+1]) << 1)
          + GradientWidth'(dir_sobel_window_r0[2][lane+2])
          - GradientWidth'(dir_sobel_window_r0[0][lane])
          - (GradientWidth'(dir_sobel_window_r0[0][lane+1]) << 1)
          - GradientWidth'(dir_sobel_window_r0[0][lane+2]);
    end
  end

  always_ff @(posedge clk) begin
    if (dir_sobel_valid_r0) begin
      sobel_gx_r1   <= sobel_gx_d1;
      sobel_gy_r1   <= sobel_gy_d1;
      sobel_side_r1 <= dir_sobel_side_r0;
    end
  end

  // octant fold
  // The sign of the dominant gradient flips the minor one, so both halves of a line
  // through the sample fall in the same mode.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      sobel_abs_x[lane] = AbsoluteWidth'(sobel_gx_r1[lane][GradientWidth-1] ?
                                         -sobel_gx_r1[lane] : sobel_gx_r1[lane]);
      sobel_abs_y[lane] = AbsoluteWidth'(sobel_gy_r1[lane][GradientWidth-1] ?
                                         -sobel_gy_r1[lane] : sobel_gy_r1[lane]);
      sobel_vertical_d2[lane] = sobel_abs_y[lane] >= sobel_abs_x[lane];
      if (sobel_vertical_d2[lane]) begin
        sobel_offset_d2[lane] = (sobel_gy_r1[lane] > 0) ? sobel_gx_r1[lane] : -sobel_gx_r1[lane];
        sobel_span_d2[lane]   = sobel_abs_y[lane];
      end else begin
        sobel_offset_d2[lane] = (sobel_gx_r1[lane] > 0) ? sobel_gy_r1[lane] : -sobel_gy_r1[lane];
        sobel_span_d2[lane]   = sobel_abs_x[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sobel_valid_r1) begin
      for (int lane = 0; lane < LANES; lane++) begin
        sobel_magnitude_r2[lane] <= MagnitudeWidth'(sobel_abs_x[lane])
            + MagnitudeWidth'(sobel_abs_y[lane]);
      end
      sobel_offset_r2   <= sobel_offset_d2;
      sobel_span_r2     <= sobel_span_d2;
      sobel_vertical_r2 <= sobel_vertical_d2;
      sobel_side_r2     <= sobel_side_r1;
    end
  end

  // boundary tests
  // Boundaries 2, 7, 14, 22, 30, 38, 47 and 58 times the span, as shift-adds. The
  // negative half of the list uses the same products against the negated offset.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      sobel_bound[lane][0] = ProductWidth'(sobel_span_r2[lane]) << 1;
      sobel_bound[lane][1] = (ProductWidth'(sobel_span_r2[lane]) << 3)
          - ProductWidth'(sobel_span_r2[lane]);
      sobel_bound[lane][2] = (ProductWidth'(sobel_span_r2[lane]) << 4)
          - (ProductWidth'(sobel_span_r2[lane]) << 1);
      sobel_bound[lane][3] = (ProductWidth'(sobel_span_r2[lane]) << 4)
          + (ProductWidth'(sobel_span_r2[lane]) << 2) + (ProductWidth'(sobel_span_r2[lane]) << 1);
      sobel_bound[lane][4] = (ProductWidth'(sobel_span_r2[lane]) << 5)
          - (ProductWidth'(sobel_span_r2[lane]) << 1);
      sobel_bound[lane][5] = (ProductWidth'(sobel_span_r2[lane]) << 5)
          + (ProductWidth'(sobel_span_r2[lane]) << 2) + (ProductWidth'(sobel_span_r2[lane]) << 1);
      sobel_bound[lane][6] = (ProductWidth'(sobel_span_r2[lane]) << 5)
          + (ProductWidth'(sobel_span_r2[lane]) << 4) - ProductWidth'(sobel_span_r2[lane]);
      sobel_bound[lane][7] = (ProductWidth'(sobel_span_r2[lane]) << 6)
          - (ProductWidth'(sobel_span_r2[lane]) << 2) - (ProductWidth'(sobel_span_r2[lane]) << 1);
      for (int bound = 0; bound < Boundaries; bound++) begin
        sobel_above_d3[lane][Boundaries+bound] =
            (ScaledWidth'(sobel_offset_r2[lane]) <<< 6)
            > $signed(ScaledWidth'(sobel_bound[lane][bound]));
        sobel_above_d3[lane][Boundaries-1-bound] =
            (ScaledWidth'(sobel_offset_r2[lane]) <<< 6)
            > -$signed(ScaledWidth'(sobel_bound[lane][bound]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sobel_valid_r2) begin
      sobel_above_r3     <= sobel_above_d3;
      sobel_vertical_r3  <= sobel_vertical_r2;
      sobel_magnitude_r3 <= sobel_magnitude_r2;
      sobel_side_r3      <= sobel_side_r2;
    end
  end

  // mode, one-hot by bin
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      sobel_count_d4[lane] = '0;
      for (int bound = 0; bound < 2 * Boundaries; bound++) begin
        sobel_count_d4[lane] = sobel_count_d4[lane] + CountWidth'(sobel_above_r3[lane][bound]);
      end
      sobel_mode_d4[lane] = sobel_vertical_r3[lane] ?
          MODE_W'(ModeCentre) - MODE_W'(sobel_count_d4[lane]) :
          MODE_W'(ModeCentre) + MODE_W'(sobel_count_d4[lane]);
      for (int bin = 0; bin < ANGULAR_BINS; bin++) begin
        sobel_bins_d4[lane][bin] = sobel_mode_d4[lane] == MODE_W'(bin + ModeFirst);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sobel_valid_r3) begin
      sobel_dir_bins_r4      <= sobel_bins_d4;
      sobel_dir_magnitude_r4 <= sobel_magnitude_r3;
      sobel_dir_side_r4      <= sobel_side_r3;
    end
  end

endmodule
