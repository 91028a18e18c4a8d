module fme_window_full_read
  import fme_pkg::*;
  import fme_window_pkg::*;
#(
    parameter int MAX_WIDTH = 3840
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic          [ PIC_DIM_W-1:0]                  pic_width,
    input  logic          [ PIC_DIM_W-1:0]                  pic_height,
    input  logic                                            me_win_full_req_valid,
    input  win_full_req_t                                   me_win_full_req,
    output logic          [ REF_COUNT-1:0][ FULL_BANKS-1:0] read_en,
    output logic          [FULL_BANKS-1:0][FULL_ADDR_W-1:0] read_addr,
    input  word_t         [ REF_COUNT-1:0][ FULL_BANKS-1:0] read_data,
    output win_full_row_t                                   win_me_full_row
);

  localparam int FULL_WORDS = MAX_WIDTH / WORD_SAMPLES;
  localparam int BANK_WORDS = FULL_WORDS / FULL_BANKS;
  localparam int X_W = PIC_DIM_W + 1;
  localparam int SPAN_SAMPLES = FULL_READ_WORDS * WORD_SAMPLES;

  typedef logic [511:0][FULL_ADDR_W-1:0] row_table_t;

  // bank address of the first word of ring row 8 i, for rows below 4096
  function automatic row_table_t build_row_table();
    row_table_t table_value;
    for (int i = 0; i < 512; i++) begin
      table_value[i] = FULL_ADDR_W'((i % (FULL_RING_ROWS / 8)) * 8 * BANK_WORDS);
    end
    return table_value;
  endfunction

  localparam row_table_t ROW_TABLE = build_row_table();

  // stage 1: clamped request
  logic s1_valid_q;
  logic s1_ref_q;
  logic signed [X_W-1:0] s1_x_q;
  logic [1:0] s1_row_low_q;
  logic [FULL_ADDR_W-1:0] s1_row_base_q;
  logic [PIC_DIM_W-1:0] s1_last_col_q;

  // stage 2: alignment
  logic s2_valid_q;
  logic s2_ref_q;
  logic [FULL_BANK_W-1:0] s2_rotate_q;
  logic [3:0] s2_offset_q;
  logic [6:0] s2_left_count_q;
  logic [6:0] s2_right_limit_q;
  logic [2:0] s2_left_slot_q;
  logic [2:0] s2_right_slot_q;
  logic [3:0] s2_right_sample_q;

  logic signed [X_W-1:0] req_x;
  logic signed [X_W-1:0] req_y;
  logic signed [X_W-1:0] req_last_col;
  logic signed [X_W-1:0] req_last_row;
  logic signed [X_W-1:0] req_x_clamped;
  logic [PIC_DIM_W-1:0] req_y_clamped;

  // clamp x to the span that gives the same row, and y to the picture
  assign req_x = me_win_full_req.x;
  assign req_y = me_win_full_req.y;
  assign req_last_col = X_W'(pic_width) - 1'b1;
  assign req_last_row = X_W'(pic_height) - 1'b1;

  always_comb begin
    req_x_clamped = req_x;
    if (req_x < -X_W'(FULL_LEFT_REACH)) begin
      req_x_clamped = -X_W'(FULL_LEFT_REACH);
    end else if (req_x > req_last_col) begin
      req_x_clamped = req_last_col;
    end
    req_y_clamped = req_y[PIC_DIM_W-1:0];
    if (req_y < 0) begin
      req_y_clamped = '0;
    end else if (req_y > req_last_row) begin
      req_y_clamped = req_last_row[PIC_DIM_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_ref_q <= 1'b0;
      s1_x_q <= '0;
      s1_row_low_q <= '0;
      s1_row_base_q <= '0;
      s1_last_col_q <= '0;
    end else begin
      s1_valid_q <= me_win_full_req_valid;
      if (me_win_full_req_valid) begin
        s1_ref_q <= me_win_full_req.ref_sel;
        s1_x_q <= req_x_clamped;
        s1_row_low_q <= req_y_clamped[1:0];
        s1_row_base_q <= ROW_TABLE[req_y_clamped[PIC_DIM_W-1:3]] +
            FULL_ADDR_W'(req_y_clamped[2:0]) * FULL_ADDR_W'(BANK_WORDS);
        s1_last_col_q <= req_last_col[PIC_DIM_W-1:0];
      end
    end
  end

  // stage 1: bank addresses
  logic signed [X_W-5:0] s1_word;
  logic [FULL_ADDR_W-1:0] s1_addr_base;
  logic [FULL_ADDR_W-1:0] s1_addr_next;
  logic [FULL_BANK_W-1:0] s1_rotate;
  logic signed [X_W-1:0] s1_right_limit;
  logic signed [X_W-5:0] s1_right_slot;

  assign s1_word = s1_x_q[X_W-1:4];
  assign s1_addr_base = s1_row_base_q + FULL_ADDR_W'(signed'(s1_word[X_W-5:3]));
  assign s1_addr_next = s1_addr_base + 1'b1;
  assign s1_rotate = s1_word[2:0] + {s1_row_low_q[1:0], 1'b0};
  assign s1_right_limit = X_W'(s1_last_col_q) - s1_x_q;
  assign s1_right_slot = (X_W - 4)'(s1_last_col_q >> 4) - s1_word;

  for (genvar bank = 0; bank < FULL_BANKS; bank++) begin : g_bank
    logic [FULL_BANK_W-1:0] slot;
    logic signed [X_W-5:0] word;
    logic in_row;

    assign slot = FULL_BANK_W'(bank) - s1_rotate;
    assign word = s1_word + (X_W - 4)'(slot);
    assign in_row = (word >= 0) && (word < (X_W - 4)'(FULL_WORDS));
    assign read_addr[bank] = ({1'b0, s1_word[2:0]} + {1'b0, slot} >= 4'd8) ? s1_addr_next :
        s1_addr_base;

    for (genvar ref_index = 0; ref_index < REF_COUNT; ref_index++) begin : g_ref
      assign read_en[ref_index][bank] = s1_valid_q && (s1_ref_q == ref_index[0]) &&
          (slot < FULL_BANK_W'(FULL_READ_WORDS)) && in_row;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_ref_q <= 1'b0;
      s2_rotate_q <= '0;
      s2_offset_q <= '0;
      s2_left_count_q <= '0;
      s2_right_limit_q <= '0;
      s2_left_slot_q <= '0;
      s2_right_slot_q <= '0;
      s2_right_sample_q <= '0;
    end else if (s1_valid_q) begin
      s2_ref_q <= s1_ref_q;
      s2_rotate_q <= s1_rotate;
      s2_offset_q <= s1_x_q[3:0];
      s2_left_count_q <= (s1_x_q < 0) ? 7'(-s1_x_q) : '0;
      s2_right_limit_q <= (s1_right_limit > X_W'(127)) ? 7'd127 : 7'(s1_right_limit);
      s2_left_slot_q <= 3'(-s1_word);
      s2_right_slot_q <= (s1_right_slot > (X_W - 4)'(7)) ? 3'd7 : 3'(s1_right_slot);
      s2_right_sample_q <= s1_last_col_q[3:0];
    end
  end

  // stage 2: words in order, shift and edge fill
  word_t [FULL_BANKS-1:0] s2_data;
  word_t [FULL_BANKS-1:0] s2_slot_word;
  logic [SPAN_SAMPLES-1:0][SAMPLE_W-1:0] s2_span;
  sample_t s2_left;
  sample_t s2_right;
  win_full_row_t s2_row;
  win_full_row_t full_row_q;

  assign s2_data = read_data[s2_ref_q];

  for (genvar slot = 0; slot < FULL_BANKS; slot++) begin : g_slot
    assign s2_slot_word[slot] = s2_data[FULL_BANK_W'(slot)+s2_rotate_q];
  end

  assign s2_span  = s2_slot_word[FULL_READ_WORDS-1:0];
  assign s2_left  = s2_slot_word[s2_left_slot_q][0+:SAMPLE_W];
  assign s2_right = s2_slot_word[s2_right_slot_q][s2_right_sample_q*SAMPLE_W+:SAMPLE_W];

  always_comb begin
    for (int i = 0; i < FULL_ROW_SAMPLES; i++) begin
      if (7'(i) < s2_left_count_q) begin
        s2_row[i] = s2_left;
      end else if (7'(i) > s2_right_limit_q) begin
        s2_row[i] = s2_right;
      end else begin
        s2_row[i] = s2_span[7'(i)+7'(s2_offset_q)];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      full_row_q <= s2_row;
    end
  end

  assign win_me_full_row = full_row_q;

endmodule
