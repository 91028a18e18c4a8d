module fme_motion_mv_line
  import fme_pkg::*;
#(
    parameter int MAX_WIDTH = 3840
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 ctl_line_snapshot,
    input  logic                                 ctl_line_writeback,
    input  logic          [CTU_COORD_W-1:0]      ctl_line_cx,
    input  logic          [CTU_COORD_W-1:0]      ctl_line_cy,
    input  logic          [CTU_COORD_W-1:0]      ctl_line_columns,
    input  logic          [   IN_CTU_W-1:0]      ctl_line_width,
    input  logic          [   IN_CTU_W-1:0]      ctl_line_height,
    input  logic          [  REF_COUNT-1:0]      ctl_line_searched,
    input  mv_t           [  REF_COUNT-1:0][7:0] ctl_line_bottom_row,
    input  mv_t           [  REF_COUNT-1:0][7:0] ctl_line_right_column,
    input  mv_t           [  REF_COUNT-1:0]      ctl_line_whole,
    output logic                                 line_ctl_snapshot_done,
    output nbr_snapshot_t                        line_ctl_snapshot,
    output mv_t           [  REF_COUNT-1:0]      line_ctl_left_whole
);

  localparam int WORDS = (MAX_WIDTH + CTU_SIZE - 1) / CTU_SIZE;
  localparam int ADDR_W = $clog2(WORDS);

  typedef struct packed {
    mv_component_t mvx;
    mv_component_t mvy;
  } vector_t;

  typedef vector_t [REF_COUNT-1:0][7:0] line_word_t;

  typedef enum logic [1:0] {
    LINE_IDLE,
    LINE_ABOVE,
    LINE_ABOVE_RIGHT,
    LINE_BUILD
  } line_state_e;

  line_state_e                          state_q;
  logic                                 ram_enable;
  logic                                 ram_write;
  logic          [     ADDR_W-1:0]      ram_address;
  line_word_t                           ram_write_word;
  line_word_t                           ram_read_word;
  line_word_t                           above_q;
  line_word_t                           above_right_q;
  vector_t       [  REF_COUNT-1:0]      above_left_q;
  vector_t       [  REF_COUNT-1:0][7:0] left_q;
  mv_t           [  REF_COUNT-1:0]      left_whole_q;
  logic          [CTU_COORD_W-1:0]      cx_q;
  logic          [CTU_COORD_W-1:0]      cy_q;
  logic                                 right_exists_q;
  logic          [   IN_CTU_W-1:0]      width_q;
  logic          [   IN_CTU_W-1:0]      height_q;
  logic          [  REF_COUNT-1:0]      searched_q;
  nbr_snapshot_t                        snapshot_q;
  logic                                 snapshot_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= LINE_IDLE;
    end else begin
      unique case (state_q)
        LINE_IDLE:        if (ctl_line_snapshot) state_q <= LINE_ABOVE;
        LINE_ABOVE:       state_q <= LINE_ABOVE_RIGHT;
        LINE_ABOVE_RIGHT: state_q <= LINE_BUILD;
        LINE_BUILD:       state_q <= LINE_IDLE;
        default:          state_q <= LINE_IDLE;
      endcase
    end
  end

  // one word per CTU column holds the bottom-row vectors of both references
  always_comb begin
    ram_enable  = 1'b0;
    ram_write   = 1'b0;
    ram_address = ADDR_W'(ctl_line_cx);
    for (int r = 0; r < REF_COUNT; r++) begin
      for (int b = 0; b < 8; b++) begin
        ram_write_word[r][b].mvx = ctl_line_bottom_row[r][b].mvx;
        ram_write_word[r][b].mvy = ctl_line_bottom_row[r][b].mvy;
      end
    end
    if (ctl_line_writeback) begin
      ram_enable = 1'b1;
      ram_write  = 1'b1;
    end else if (state_q == LINE_IDLE && ctl_line_snapshot) begin
      ram_enable = 1'b1;
    end else if (state_q == LINE_ABOVE && right_exists_q) begin
      ram_enable  = 1'b1;
      ram_address = ADDR_W'(cx_q + CTU_COORD_W'(1));
    end
  end

  fme_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH($bits(line_word_t))
  ) u_line (
      .clk        (clk),
      .ram_en_i   (ram_enable),
      .ram_we_i   (ram_write),
      .ram_addr_i (ram_address),
      .ram_wdata_i(ram_write_word),
      .ram_rdata_o(ram_read_word)
  );

  // The previous CTU's above word still holds this CTU's above-left vector, which the
  // left CTU's writeback has already replaced in the RAM, so copy it before the new read.
  always_ff @(posedge clk) begin
    if (state_q == LINE_IDLE && ctl_line_snapshot) begin
      cx_q           <= ctl_line_cx;
      cy_q           <= ctl_line_cy;
      right_exists_q <= (ctl_line_cx + CTU_COORD_W'(1)) < ctl_line_columns;
      width_q        <= ctl_line_width;
      height_q       <= ctl_line_height;
      searched_q     <= ctl_line_searched;
      for (int r = 0; r < REF_COUNT; r++) begin
        above_left_q[r] <= above_q[r][7];
      end
    end
    if (state_q == LINE_ABOVE) begin
      above_q <= ram_read_word;
    end
    if (state_q == LINE_ABOVE_RIGHT) begin
      above_right_q <= ram_read_word;
    end
  end

  // left neighbours from the CTU just finished
  always_ff @(posedge clk) begin
    if (ctl_line_writeback) begin
      for (int r = 0; r < REF_COUNT; r++) begin
        for (int b = 0; b < 8; b++) begin
          left_q[r][b].mvx <= ctl_line_right_column[r][b].mvx;
          left_q[r][b].mvy <= ctl_line_right_column[r][b].mvy;
        end
      end
      left_whole_q <= ctl_line_whole;
    end
  end

  // snapshot with availability
  always_ff @(posedge clk) begin
    if (state_q == LINE_BUILD) begin
      for (int r = 0; r < REF_COUNT; r++) begin
        logic left_ok;
        logic above_ok;
        left_ok  = searched_q[r] && (cx_q != '0);
        above_ok = searched_q[r] && (cy_q != '0);
        for (int b = 0; b < 8; b++) begin
          logic left_valid;
          logic above_valid;
          left_valid  = left_ok && ((IN_CTU_W + 1)'(8 * b) < (IN_CTU_W + 1)'(height_q));
          above_valid = above_ok && ((IN_CTU_W + 1)'(8 * b) < (IN_CTU_W + 1)'(width_q));
          snapshot_q.left[r][b] <= '{
              valid: left_valid,
              mvx: left_valid ? left_q[r][b].mvx : '0,
              mvy: left_valid ? left_q[r][b].mvy : '0
          };
          snapshot_q.above[r][b] <= '{
              valid: above_valid,
              mvx: above_valid ? above_q[r][b].mvx : '0,
              mvy: above_valid ? above_q[r][b].mvy : '0
          };
        end
        snapshot_q.above_left[r] <= '{
            valid: left_ok && above_ok,
            mvx: (left_ok && above_ok) ? above_left_q[r].mvx : '0,
            mvy: (left_ok && above_ok) ? above_left_q[r].mvy : '0
        };
        snapshot_q.above_right[r] <= '{
            valid: above_ok && right_exists_q,
            mvx: (above_ok && right_exists_q) ? above_right_q[r][0].mvx : '0,
            mvy: (above_ok && right_exists_q) ? above_right_q[r][0].mvy : '0
        };
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_done_q <= 1'b0;
    end else begin
      snapshot_done_q <= state_q == LINE_BUILD;
    end
  end

  assign line_ctl_snapshot_done = snapshot_done_q;
  assign line_ctl_snapshot = snapshot_q;
  assign line_ctl_left_whole = left_whole_q;

endmodule
