module fme_window_dec_read
  import fme_pkg::*;
  import fme_window_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic            [ PIC_DIM_W-1:0]                pic_width,
    input  logic            [ PIC_DIM_W-1:0]                pic_height,
    input  logic            [ REF_COUNT-1:0][DEC_BASE_W-1:0] pic_base,
    input  logic                                            me_win_dec_req_valid,
    input  win_dec_req_t                                    me_win_dec_req,
    output logic            [ REF_COUNT-1:0][DEC_BANKS-1:0] read_en,
    output logic            [DEC_ADDR_W-1:0]                read_addr,
    output logic            [ REF_COUNT-1:0]                ring_read,
    output logic            [ REF_COUNT-1:0][DEC_BANK_W-1:0] ring_first,
    output logic            [ REF_COUNT-1:0][1:0]           ring_col,
    input  logic            [ REF_COUNT-1:0][DEC_READ_GROUPS-1:0][DEC_GROUP_ROWS-1:0][SAMPLE_W-1:0] ring_span,
    output win_dec_column_t                                 win_me_dec_column
);

  localparam int D_W = PIC_DIM_W - 1;
  localparam int SPAN_ROWS = DEC_READ_GROUPS * DEC_GROUP_ROWS;

  // tile rows of a picture, and of a ring base added to one
  localparam int TILE_ROW_W = D_W - 5;
  localparam int TABLE_ROWS = 2 ** TILE_ROW_W + DEC_TILE_SLOTS;

  typedef logic [TABLE_ROWS-1:0][DEC_BASE_W-1:0] slot_table_t;

  // tile row modulo the ring slots
  function automatic slot_table_t build_slot_table();
    slot_table_t table_value;
    for (int i = 0; i < TABLE_ROWS; i++) begin
      table_value[i] = DEC_BASE_W'(i % DEC_TILE_SLOTS);
    end
    return table_value;
  endfunction

  localparam slot_table_t SLOT_TABLE = build_slot_table();

  // picture edges, a cycle behind the head, which is loaded well before its first read
  logic signed [D_W-1:0] last_col_q;
  logic signed [D_W-1:0] last_row_q;
  logic [REF_COUNT-1:0][DEC_BASE_W-1:0] base_q;
  logic [REF_COUNT-1:0][5:0] last_ring_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_col_q <= '0;
      last_row_q <= '0;
      base_q <= '0;
      last_ring_row_q <= '0;
    end else begin
      last_col_q <= D_W'(pic_width >> 2) - 1'b1;
      last_row_q <= D_W'(pic_height >> 2) - 1'b1;
      base_q <= pic_base;
      for (int ref_index = 0; ref_index < REF_COUNT; ref_index++) begin
        last_ring_row_q[ref_index] <= {
          SLOT_TABLE[(TILE_ROW_W + 1)'((D_W - 1)'((pic_height >> 2) - 1'b1) >> 4) +
                     (TILE_ROW_W + 1)'(pic_base[ref_index])],
          4'((pic_height >> 2) - 1'b1)
        };
      end
    end
  end

  // stage 1: clamped request
  logic s1_valid;
  logic s1_ref;
  logic [D_W-2:0] s1_col;
  logic [DEC_BANK_W-1:0] s1_group;
  logic [1:0] s1_sub;
  logic [4:0] s1_top;
  logic [4:0] s1_bottom;

  logic signed [D_W-1:0] req_x;
  logic signed [D_W-1:0] req_y;
  logic [D_W-2:0] req_y_clamped;
  logic [D_W-1:0] req_below;
  logic [5:0] req_ring_row;

  assign req_x = me_win_dec_req.x;
  assign req_y = me_win_dec_req.y;

  // The ring row of y is looked up while y is compared with the picture. The ring base is
  // added to the tile row before the table, on registers alone.
  always_comb begin
    s1_valid = me_win_dec_req_valid;
    s1_ref = me_win_dec_req.ref_sel;
    s1_col = req_x[D_W-2:0];
    if (req_x < 0) begin
      s1_col = '0;
    end else if (req_x > last_col_q) begin
      s1_col = last_col_q[D_W-2:0];
    end
    req_y_clamped = req_y[D_W-2:0];
    req_ring_row = {
      SLOT_TABLE[(TILE_ROW_W + 1)'(req_y[D_W-2:4]) + (TILE_ROW_W + 1)'(base_q[s1_ref])],
      req_y[3:0]
    };
    if (req_y < 0) begin
      req_y_clamped = '0;
      req_ring_row  = {base_q[s1_ref], 4'd0};
    end else if (req_y > last_row_q) begin
      req_y_clamped = last_row_q[D_W-2:0];
      req_ring_row  = last_ring_row_q[s1_ref];
    end
    req_below = D_W'(last_row_q) - D_W'(req_y_clamped);
    s1_group = req_ring_row[5:2];
    s1_sub = req_ring_row[1:0];
    s1_top = (req_y >= 0) ? '0 :
        (req_y < -D_W'(DEC_COLUMN_SAMPLES)) ? 5'(DEC_COLUMN_SAMPLES) : 5'(-req_y);
    s1_bottom = (req_below > D_W'(31)) ? 5'd31 : 5'(req_below);
  end

  // stage 1: every group from the first one, all at one column address
  for (genvar bank = 0; bank < DEC_BANKS; bank++) begin : g_bank
    logic [DEC_BANK_W:0] distance;
    assign distance = (5'(bank) >= 5'(s1_group)) ? 5'(bank) - 5'(s1_group) :
        5'(bank) + 5'(DEC_BANKS) - 5'(s1_group);
    for (genvar ref_index = 0; ref_index < REF_COUNT; ref_index++) begin : g_ref
      assign read_en[ref_index][bank] = s1_valid && (s1_ref == ref_index[0]) &&
          (distance < 5'(DEC_READ_GROUPS));
    end
  end

  assign read_addr = DEC_ADDR_W'(s1_col >> 2);

  // ring fields, one copy for each ring unit
  logic [REF_COUNT-1:0] ring_read_q;
  logic [REF_COUNT-1:0][DEC_BANK_W-1:0] ring_first_q;
  logic [REF_COUNT-1:0][1:0] ring_col_q;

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
        ring_first_q[ref_index] <= s1_group;
        ring_col_q[ref_index]   <= s1_col[1:0];
      end
    end
  end

  assign ring_read  = ring_read_q;
  assign ring_first = ring_first_q;
  assign ring_col   = ring_col_q;

  // fields a read carries past stage 1
  typedef struct packed {
    logic       ref_sel;
    logic [1:0] sub;
    logic [4:0] top;
    logic [4:0] bottom;
  } dec_meta_t;

  // Entry k holds the read's fields in cycle k + 2 after its request. The span arrives from
  // the ring units in cycle 6, where the reference is picked. The row pick and the edge
  // repeat share cycle 7, because the coarse search waits for its last column once per CTU.
  localparam int SELECT_STAGE = 4;
  localparam int REPEAT_STAGE = SELECT_STAGE + 1;
  localparam int META_STAGES = REPEAT_STAGE + 1;

  if (REPEAT_STAGE + 3 != WIN_DEC_LATENCY) begin : g_latency_check
    $error("decimated read pipeline of %0d cycles, WIN_DEC_LATENCY %0d", REPEAT_STAGE + 3,
           WIN_DEC_LATENCY);
  end

  logic [META_STAGES-1:0] meta_valid_q;
  dec_meta_t meta_q[META_STAGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_valid_q <= '0;
    end else begin
      meta_valid_q <= {meta_valid_q[META_STAGES-2:0], s1_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      meta_q[0] <= '{ref_sel: s1_ref, sub: s1_sub, top: s1_top, bottom: s1_bottom};
    end
    for (int stage = 1; stage < META_STAGES; stage++) begin
      if (meta_valid_q[stage-1]) begin
        meta_q[stage] <= meta_q[stage-1];
      end
    end
  end

  // reference select
  logic [SPAN_ROWS-1:0][SAMPLE_W-1:0] select_q;

  always_ff @(posedge clk) begin
    if (meta_valid_q[SELECT_STAGE]) begin
      select_q <= ring_span[meta_q[SELECT_STAGE].ref_sel];
    end
  end

  // first row of the column and the edge rows repeated
  win_dec_column_t repeat_column;
  win_dec_column_t dec_column_q;

  always_comb begin
    for (int i = 0; i < DEC_COLUMN_SAMPLES; i++) begin
      logic [4:0] offset;
      logic [4:0] row_index;
      offset = (5'(i) > meta_q[REPEAT_STAGE].top) ? 5'(i) - meta_q[REPEAT_STAGE].top : '0;
      if (offset > meta_q[REPEAT_STAGE].bottom) begin
        offset = meta_q[REPEAT_STAGE].bottom;
      end
      row_index = offset + 5'(meta_q[REPEAT_STAGE].sub);
      repeat_column[i] = select_q[0];
      for (int row = 1; row < SPAN_ROWS; row++) begin
        if (row_index == 5'(row)) begin
          repeat_column[i] = select_q[row];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (meta_valid_q[REPEAT_STAGE]) begin
      dec_column_q <= repeat_column;
    end
  end

  assign win_me_dec_column = dec_column_q;

endmodule
