module fme_motion_tie_key
  import fme_pkg::*;
#(
    parameter int KEY_W = 43
) (
    input  mv_component_t             key_vector_x,
    input  mv_component_t             key_vector_y,
    input  mv_component_t             key_anchor_x,
    input  mv_component_t             key_anchor_y,
    output logic          [KEY_W-1:0] key_rank
);

  // The rank orders equal-SAD candidates: anchor distance, length, then vy, then vx.
  localparam int DIST_W = MV_W + 2;
  localparam int NORM_W = MV_W + 1;

  logic signed [    MV_W:0] delta_x;
  logic signed [    MV_W:0] delta_y;
  logic        [    MV_W:0] magnitude_dx;
  logic        [    MV_W:0] magnitude_dy;
  logic        [  MV_W-1:0] magnitude_x;
  logic        [  MV_W-1:0] magnitude_y;
  logic        [DIST_W-1:0] anchor_distance;
  logic        [NORM_W-1:0] length;
  logic        [  MV_W-1:0] biased_x;
  logic        [  MV_W-1:0] biased_y;

  assign delta_x = (MV_W + 1)'(key_vector_x) - (MV_W + 1)'(key_anchor_x);
  assign delta_y = (MV_W + 1)'(key_vector_y) - (MV_W + 1)'(key_anchor_y);
  assign magnitude_dx = delta_x[MV_W] ? -delta_x : delta_x;
  assign magnitude_dy = delta_y[MV_W] ? -delta_y : delta_y;
  assign magnitude_x = key_vector_x[MV_W-1] ? -key_vector_x : key_vector_x;
  assign magnitude_y = key_vector_y[MV_W-1] ? -key_vector_y : key_vector_y;
  assign anchor_distance = DIST_W'(magnitude_dx) + DIST_W'(magnitude_dy);
  assign length = NORM_W'(magnitude_x) + NORM_W'(magnitude_y);
  assign biased_x = {~key_vector_x[MV_W-1], key_vector_x[MV_W-2:0]};
  assign biased_y = {~key_vector_y[MV_W-1], key_vector_y[MV_W-2:0]};
  assign key_rank = {anchor_distance, length, biased_y, biased_x};

endmodule
