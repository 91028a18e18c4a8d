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
    input  logic          [ REF_COUNT-1:0][FULL_BASE_W-1:0] pic_base,
    input  logic                                            me_win_full_req_valid,
    input  win_full_req_t                                   me_win_full_req,
    output logic          [ REF_COUNT-1:0][ FULL_BANKS-1:0] read_en,
    output logic          [FULL_BANKS-1:0][FULL_ADDR_W-1:0] read_addr,
    output logic          [ REF_COUNT-1:0]                  ring_read,
    output logic          [ REF_COUNT-1:0][FULL_BANK_W-1:0] ring_rotate,
    input  word_t         [ REF_COUNT-1:0][FULL_READ_WORDS-1:0] ring_words,
    output win_full_row_t                                   win_me_full_row
);

  localparam int FULL_WORDS = MAX_WIDTH / WORD_SAMPLES;
  localparam int BANK_WORDS = FULL_WORDS / FULL_BANKS;
  localparam int X_W = PIC_DIM_W + 1;
  localparam int SPAN_SAMPLES = FULL_READ_WORDS * WORD_SAMPLES;

  // 8-row groups of a picture row, and of a ring base added to it
  localparam int GROUP_W = PIC_DIM_W - 3;
  localparam int RING_GROUPS = FULL_RING_ROWS / 8;
  localparam int TABLE_ROWS = 2 ** (GROUP_W + 1);

  typedef logic [TABLE_ROWS-1:0][FULL_ADDR_W-1:0] row_table_t;

  // bank address of the first word of ring row 8 i, for any group plus a base
  function automatic row_table_t build_row_table();
    row_table_t table_value;
    for (int i = 0; i < TABLE_ROWS; i++) begin
      table_value[i] = FULL_ADDR_W'((i % RING_GROUPS) * 8 * BANK_WORDS);
    end
    return table_value;
  endfunction

  localparam row_table_t ROW_TABLE = build_row_table();

  // slots whose word lies in the row, for the first word of a read
  function automatic logic [FULL_BANKS-1:0] slots_in_row(logic signed [X_W-5:0] word);
    logic [FULL_BANKS-1:0] fits;
    for (int slot = 0; slot < FULL_BANKS; slot++) begin
      fits[slot] = (word >= -(X_W - 4)'(slot)) && (word < (X_W - 4)'(FULL_WORDS - slot));
    end
    return fits;
  endfunction

  localparam logic signed [X_W-1:0] LEFT_X = -X_W'(FULL_LEFT_REACH);
  localparam logic [FULL_BANKS-1:0] LEFT_FITS = slots_in_row(LEFT_X[X_W-1:4]);

  // picture edges, a cycle behind the head, which is loaded well before its first read
  logic signed [X_W-1:0] last_col_q;
  logic signed [X_W-1:0] last_row_q;
  logic [REF_COUNT-1:0][FULL_BASE_W-1:0] base_q;
  logic [REF_COUNT-1:0][FULL_ADDR_W-1:0] first_row_base_q;
  logic [REF_COUNT-1:0][FULL_ADDR_W-1:0] last_row_base_q;
  logic [1:0] last_row_low_q;
  logic [FULL_BANKS-1:0] last_col_fits_q;
  logic signed [X_W-1:0] last_col;

  assign last_col = X_W'(pic_width) - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_col_q <= '0;
      last_row_q <= '0;
      base_q <= '0;
      first_row_base_q <= '0;
      last_row_base_q <= '0;
      last_row_low_q <= '0;
      last_col_fits_q <= '0;
    end else begin
      last_col_q <= last_col;
      last_col_fits_q <= slots_in_row(last_col[X_W-1:4]);
      last_row_q <= X_W'(pic_height) - 1'b1;
      base_q <= pic_base;
      for (int ref_index = 0; ref_index < REF_COUNT; ref_index++) begin
        first_row_base_q[ref_index] <= ROW_TABLE[pic_base[ref_index]];
        last_row_base_q[ref_index] <= ROW_TABLE[(GROUP_W + 1)'(PIC_DIM_W'(pic_height - 1'b1) >> 3) +
            (GROUP_W + 1)'(pic_base[ref_index])] +
            FULL_ADDR_W'(3'(pic_height - 1'b1)) * FULL_ADDR_W'(BANK_WORDS);
      end
      last_row_low_q <= 2'(pic_height - 1'b1);
    end
  end

  // stage 1: clamped request
  logic s1_valid;
  logic s1_ref;
  logic signed [X_W-1:0] s1_x;
  logic [1:0] s1_row_low;
  logic [FULL_ADDR_W-1:0] s1_row_base;
  logic [PIC_DIM_W-1:0] s1_last_col;
  logic [FULL_BANKS-1:0] s1_fits;
  logic x_left;
  logic x_right;

  logic signed [X_W-1:0] req_x;
  logic signed [X_W-1:0] req_y;
  logic [GROUP_W:0] req_group;
  logic [FULL_ADDR_W-1:0] req_row_base;

  // fields a read carries past stage 1
  typedef struct packed {
    logic       ref_sel;
    logic [3:0] offset;
    logic [6:0] left_count;
    logic [6:0] right_limit;
    logic [2:0] left_slot;
    logic [2:0] right_slot;
    logic [3:0] right_sample;
  } full_meta_t;

  // Entry k holds the read's fields in cycle k + 2 after its request. The ring units give
  // the words in cycle 6, and the three stages after them each take one cycle.
  localparam int SELECT_STAGE = 4;
  localparam int SHIFT_STAGE = SELECT_STAGE + 1;
  localparam int FILL_STAGE = SHIFT_STAGE + 1;
  localparam int META_STAGES = FILL_STAGE + 1;

  if (FILL_STAGE + 3 != WIN_FULL_LATENCY) begin : g_latency_check
    $error("full-resolution read pipeline of %0d cycles, WIN_FULL_LATENCY %0d", FILL_STAGE + 3,
           WIN_FULL_LATENCY);
  end

  logic [META_STAGES-1:0] meta_valid_q;
  full_meta_t meta_q[META_STAGES];

  // The row base of y is looked up while y is compared with the picture, and the
  // clamp then picks it, the first or the last row's base, to keep the table off the
  // compare's path. The ring base is added to the group of y before the table, on
  // registers alone.
  assign req_x = me_win_full_req.x;
  assign req_y = me_win_full_req.y;
  assign req_group = (GROUP_W + 1)'(req_y[PIC_DIM_W-1:3]) +
      (GROUP_W + 1)'(base_q[me_win_full_req.ref_sel]);
  assign req_row_base = ROW_TABLE[req_group] +
      FULL_ADDR_W'(req_y[2:0]) * FULL_ADDR_W'(BANK_WORDS);

  // The slots in the row are found for each clamp of x beside the compares, which then
  // pick one set, to keep the word sums off the path to the rings' drains.
  assign x_left  = (req_x < LEFT_X);
  assign x_right = !x_left && (req_x > last_col_q);

  always_comb begin
    s1_valid = me_win_full_req_valid;
    s1_ref = me_win_full_req.ref_sel;
    s1_x = req_x;
    s1_fits = slots_in_row(req_x[X_W-1:4]);
    if (x_left) begin
      s1_x = LEFT_X;
      s1_fits = LEFT_FITS;
    end else if (x_right) begin
      s1_x = last_col_q;
      s1_fits = last_col_fits_q;
    end
    s1_row_low = req_y[1:0];
    s1_row_base = req_row_base;
    if (req_y < 0) begin
      s1_row_low  = '0;
      s1_row_base = first_row_base_q[s1_ref];
    end else if (req_y > last_row_q) begin
      s1_row_low  = last_row_low_q;
      s1_row_base = last_row_base_q[s1_ref];
    end
    s1_last_col = last_col_q[PIC_DIM_W-1:0];
  end

  // stage 1: bank addresses
  logic signed [X_W-5:0] s1_word;
  logic [FULL_ADDR_W-1:0] s1_addr_base;
  logic [FULL_ADDR_W-1:0] s1_addr_next;
  logic [FULL_BANK_W-1:0] s1_rotate;
  logic signed [X_W-1:0] s1_right_limit;
  logic signed [X_W-5:0] s1_right_slot;

  assign s1_word = s1_x[X_W-1:4];
  assign s1_addr_base = s1_row_base + FULL_ADDR_W'(signed'(s1_word[X_W-5:3]));
  assign s1_addr_next = s1_addr_base + 1'b1;
  assign s1_rotate = s1_word[2:0] + {s1_row_low[1:0], 1'b0};
  assign s1_right_limit = X_W'(s1_last_col) - s1_x;
  assign s1_right_slot = (X_W - 4)'(s1_last_col >> 4) - s1_word;

  for (genvar bank = 0; bank < FULL_BANKS; bank++) begin : g_bank
    logic [FULL_BANK_W-1:0] slot;
    logic in_row;

    assign slot = FULL_BANK_W'(bank) - s1_rotate;
    assign in_row = s1_fits[slot];
    assign read_addr[bank] = ({1'b0, s1_word[2:0]} + {1'b0, slot} >= 4'd8) ? s1_addr_next :
        s1_addr_base;

    for (genvar ref_index = 0; ref_index < REF_COUNT; ref_index++) begin : g_ref
      assign read_en[ref_index][bank] = s1_valid && (s1_ref == ref_index[0]) &&
          (slot < FULL_BANK_W'(FULL_READ_WORDS)) && in_row;
    end
  end

  // ring fields, one copy for each ring unit
  logic [REF_COUNT-1:0] ring_read_q;
  logic [REF_COUNT-1:0][FULL_BANK_W-1:0] ring_rotate_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_read_q <= '0;
    end else begin
      for (int ref_index = 0; ref_index < REF_COUNT; ref_index++) begin
        ring_read_q[ref_index] <= s1_valid && (s1_ref == ref_index[0]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int ref_index = 0; ref_index < REF_COUNT; ref_index++) begin
      if (s1_valid && (s1_ref == ref_index[0])) begin
        ring_rotate_q[ref_index] <= s1_rotate;
      end
    end
  end

  assign ring_read   = ring_read_q;
  assign ring_rotate = ring_rotate_q;

  // Fields of a read follow it through the rings' four cycles to the stages that use them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_valid_q <= '0;
    end else begin
      meta_valid_q <= {meta_valid_q[META_STAGES-2:0], s1_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      meta_q[0] <= '{
          ref_sel: s1_ref,
          offset: s1_x[3:0],
          left_count: (s1_x < 0) ? 7'(-s1_x) : '0,
          right_limit: (s1_right_limit > X_W'(127)) ? 7'd127 : 7'(s1_right_limit),
          left_slot: (s1_x < 0) ? 3'(-s1_word) : '0,
          right_slot: (s1_right_slot > (X_W - 4)'(FULL_READ_WORDS - 1)) ?
              3'(FULL_READ_WORDS - 1) : 3'(s1_right_slot),
          right_sample: s1_last_col[3:0]
      };
    end
    for (int stage = 1; stage < META_STAGES; stage++) begin
      if (meta_valid_q[stage-1]) begin
        meta_q[stage] <= meta_q[stage-1];
      end
    end
  end

  // reference select
  word_t [FULL_READ_WORDS-1:0] select_q;

  always_ff @(posedge clk) begin
    if (meta_valid_q[SELECT_STAGE]) begin
      select_q <= ring_words[meta_q[SELECT_STAGE].ref_sel];
    end
  end

  // shift by x mod 16, with the edge samples
  logic [SPAN_SAMPLES-1:0][SAMPLE_W-1:0] select_span;
  sample_t select_left;
  sample_t select_right;
  win_full_row_t shift_q;
  sample_t shift_left_q;
  sample_t shift_right_q;

  assign select_span = select_q;

  always_comb begin
    select_left  = select_q[0][0+:SAMPLE_W];
    select_right = select_q[0][meta_q[SHIFT_STAGE].right_sample*SAMPLE_W+:SAMPLE_W];
    for (int slot = 1; slot < FULL_READ_WORDS; slot++) begin
      if (meta_q[SHIFT_STAGE].left_slot == 3'(slot)) begin
        select_left = select_q[slot][0+:SAMPLE_W];
      end
      if (meta_q[SHIFT_STAGE].right_slot == 3'(slot)) begin
        select_right = select_q[slot][meta_q[SHIFT_STAGE].right_sample*SAMPLE_W+:SAMPLE_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (meta_valid_q[SHIFT_STAGE]) begin
      for (int i = 0; i < FULL_ROW_SAMPLES; i++) begin
        shift_q[i] <= select_span[7'(i)+7'(meta_q[SHIFT_STAGE].offset)];
      end
      shift_left_q  <= select_left;
      shift_right_q <= select_right;
    end
  end

  // fill left and right of the picture
  win_full_row_t fill_row;
  win_full_row_t full_row_q;

  always_comb begin
    for (int i = 0; i < FULL_ROW_SAMPLES; i++) begin
      if (7'(i) < meta_q[FILL_STAGE].left_count) begin
        fill_row[i] = shift_left_q;
      end else if (7'(i) > meta_q[FILL_STAGE].right_limit) begin
        fill_row[i] = shift_right_q;
      end else begin
        fill_row[i] = shift_q[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (meta_valid_q[FILL_STAGE]) begin
      full_row_q <= fill_row;
    end
  end

  assign win_me_full_row = full_row_q;

endmodule
