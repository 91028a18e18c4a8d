`ifndef SYNTHESIS
module fme_window_fill_checker
  import fme_pkg::*;
  import fme_window_pkg::*;
#(
    parameter int MAX_WIDTH = 3840
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic         [REF_COUNT-1:0]                       win_me_coarse_ready,
    input logic         [REF_COUNT-1:0]                       win_me_fine_ready,
    input logic                                               me_win_ctu_done,
    input logic                                               head_loaded,
    input logic                                               head_at_limit,
    input coord_t                                             head_cx,
    input coord_t                                             head_cy,
    input logic         [PIC_DIM_W-1:0]                       head_width,
    input logic         [PIC_DIM_W-1:0]                       head_height,
    input logic         [REF_COUNT-1:0]                       head_ref_use,
    input logic         [REF_COUNT-1:0][FULL_BASE_W-1:0]      head_full_base,
    input logic         [REF_COUNT-1:0][DEC_BASE_W-1:0]       head_dec_base,
    input logic         [REF_COUNT-1:0][FULL_BANKS-1:0]       full_en,
    input logic         [REF_COUNT-1:0][FULL_BANKS-1:0]       full_we,
    input logic         [REF_COUNT-1:0][FULL_BANKS-1:0][FULL_ADDR_W-1:0] full_addr,
    input logic         [REF_COUNT-1:0][DEC_BANKS-1:0]        dec_en,
    input logic         [REF_COUNT-1:0][DEC_BANKS-1:0]        dec_we,
    input logic         [REF_COUNT-1:0][DEC_BANKS-1:0][DEC_ADDR_W-1:0] dec_addr
);

  localparam int BANK_WORDS = MAX_WIDTH / WORD_SAMPLES / FULL_BANKS;

  // samples a CTU can read either side of its own, at the largest ranges
  localparam int FULL_REACH_X = RANGE_X_MAX + REFINE_RADIUS;
  localparam int FULL_REACH_Y = RANGE_Y_MAX + REFINE_RADIUS;
  localparam int DEC_REACH_X = RANGE_X_MAX / DEC_FACTOR;
  localparam int DEC_REACH_Y = RANGE_Y_MAX / DEC_FACTOR;
  localparam int DEC_CTU = CTU_SIZE / DEC_FACTOR;
  localparam int DEC_WORD_COLS = 4;

  // A read taken at the port is in its macro three cycles later, so a CTU keeps its
  // region for three cycles after its done.
  localparam int READ_CYCLES = WRITE_STAGES + 1;

  // ring rows and word columns a CTU can read, with its ring rows as a run from row_start
  // A read enables six words or seven groups whatever it uses, and a later picture may
  // write the words past this picture's edge, so the region holds only the samples that a
  // read can use, clipped to the picture.
  typedef struct packed {
    logic        valid;
    logic [15:0] row_start;
    logic [15:0] rows;
    logic [15:0] word_lo;
    logic [15:0] word_hi;
  } region_t;

  function automatic region_t full_region(logic use_ref, coord_t cx, coord_t cy,
                                          logic [PIC_DIM_W-1:0] width,
                                          logic [PIC_DIM_W-1:0] height, logic [FULL_BASE_W-1:0] base);
    region_t region;
    int x_lo;
    int x_hi;
    int y_lo;
    int y_hi;
    x_lo = int'(cx) * CTU_SIZE - FULL_REACH_X;
    x_hi = int'(cx) * CTU_SIZE + CTU_SIZE - 1 + FULL_REACH_X;
    y_lo = int'(cy) * CTU_SIZE - FULL_REACH_Y;
    y_hi = int'(cy) * CTU_SIZE + CTU_SIZE - 1 + FULL_REACH_Y;
    if (x_lo < 0) x_lo = 0;
    if (y_lo < 0) y_lo = 0;
    if (x_hi > int'(width) - 1) x_hi = int'(width) - 1;
    if (y_hi > int'(height) - 1) y_hi = int'(height) - 1;
    region.valid = use_ref;
    region.row_start = 16'((y_lo + 8 * int'(base)) % FULL_RING_ROWS);
    region.rows = 16'(y_hi - y_lo + 1);
    region.word_lo = 16'(x_lo / WORD_SAMPLES);
    region.word_hi = 16'(x_hi / WORD_SAMPLES);
    return region;
  endfunction

  function automatic region_t dec_region(logic use_ref, coord_t cx, coord_t cy,
                                         logic [PIC_DIM_W-1:0] width,
                                         logic [PIC_DIM_W-1:0] height, logic [DEC_BASE_W-1:0] base);
    region_t region;
    int u_lo;
    int u_hi;
    int v_lo;
    int v_hi;
    u_lo = int'(cx) * DEC_CTU - DEC_REACH_X;
    u_hi = int'(cx) * DEC_CTU + DEC_CTU - 1 + DEC_REACH_X;
    v_lo = int'(cy) * DEC_CTU - DEC_REACH_Y;
    v_hi = int'(cy) * DEC_CTU + DEC_CTU - 1 + DEC_REACH_Y;
    if (u_lo < 0) u_lo = 0;
    if (v_lo < 0) v_lo = 0;
    if (u_hi > int'(width) / DEC_FACTOR - 1) u_hi = int'(width) / DEC_FACTOR - 1;
    if (v_hi > int'(height) / DEC_FACTOR - 1) v_hi = int'(height) / DEC_FACTOR - 1;
    region.valid = use_ref;
    region.row_start = 16'((v_lo + DEC_TILE * int'(base)) % DEC_RING_ROWS);
    region.rows = 16'(v_hi - v_lo + 1);
    region.word_lo = 16'(u_lo / DEC_WORD_COLS);
    region.word_hi = 16'(u_hi / DEC_WORD_COLS);
    return region;
  endfunction

  function automatic logic in_region(region_t region, int ring_rows, int row, int word);
    return region.valid && ((row - int'(region.row_start) + ring_rows) % ring_rows <
        int'(region.rows)) && (word >= int'(region.word_lo)) && (word <= int'(region.word_hi));
  endfunction

  // ring row and word column of a full-resolution write, the word turning by two banks a row
  function automatic int full_row(logic [FULL_ADDR_W-1:0] addr);
    return int'(addr) / BANK_WORDS;
  endfunction

  function automatic int full_word(int bank, logic [FULL_ADDR_W-1:0] addr);
    return (int'(addr) % BANK_WORDS) * FULL_BANKS +
        (bank - 2 * full_row(addr) % FULL_BANKS + FULL_BANKS) % FULL_BANKS;
  endfunction

  // a decimated write covers the four ring rows of its bank
  function automatic logic dec_hit(region_t region, int bank, logic [DEC_ADDR_W-1:0] addr);
    logic hit;
    hit = 1'b0;
    for (int row = 0; row < DEC_GROUP_ROWS; row++) begin
      hit |= in_region(region, DEC_RING_ROWS, bank * DEC_GROUP_ROWS + row, int'(addr));
    end
    return hit;
  endfunction

  // regions of the head CTU and of the CTUs passed in the last three cycles
  logic ctu_done;
  region_t [REF_COUNT-1:0] full_head;
  region_t [REF_COUNT-1:0] dec_head;
  region_t [READ_CYCLES-1:0][REF_COUNT-1:0] full_passed_q;
  region_t [READ_CYCLES-1:0][REF_COUNT-1:0] dec_passed_q;

  assign ctu_done = me_win_ctu_done && head_loaded && !head_at_limit;

  always_comb begin
    for (int ref_index = 0; ref_index < REF_COUNT; ref_index++) begin
      full_head[ref_index] = full_region(head_ref_use[ref_index], head_cx, head_cy, head_width,
                                         head_height, head_full_base[ref_index]);
      dec_head[ref_index] = dec_region(head_ref_use[ref_index], head_cx, head_cy, head_width,
                                       head_height, head_dec_base[ref_index]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_passed_q <= '0;
      dec_passed_q  <= '0;
    end else begin
      for (int ref_index = 0; ref_index < REF_COUNT; ref_index++) begin
        region_t full_entry;
        region_t dec_entry;
        full_entry = full_head[ref_index];
        full_entry.valid = ctu_done && full_entry.valid && win_me_fine_ready[ref_index];
        dec_entry = dec_head[ref_index];
        dec_entry.valid = ctu_done && dec_entry.valid && win_me_coarse_ready[ref_index];
        full_passed_q[0][ref_index] <= full_entry;
        dec_passed_q[0][ref_index]  <= dec_entry;
      end
      for (int stage = 1; stage < READ_CYCLES; stage++) begin
        full_passed_q[stage] <= full_passed_q[stage-1];
        dec_passed_q[stage]  <= dec_passed_q[stage-1];
      end
    end
  end

  // writes entering the macros this cycle
  logic [REF_COUNT-1:0][FULL_BANKS-1:0] full_write;
  logic [REF_COUNT-1:0][FULL_BANKS-1:0][15:0] full_write_row;
  logic [REF_COUNT-1:0][FULL_BANKS-1:0][15:0] full_write_word;
  logic [REF_COUNT-1:0][FULL_BANKS-1:0] full_head_hit;
  logic [REF_COUNT-1:0][FULL_BANKS-1:0] full_passed_hit;
  logic [REF_COUNT-1:0][DEC_BANKS-1:0] dec_write;
  logic [REF_COUNT-1:0][DEC_BANKS-1:0] dec_head_hit;
  logic [REF_COUNT-1:0][DEC_BANKS-1:0] dec_passed_hit;

  for (genvar ref_index = 0; ref_index < REF_COUNT; ref_index++) begin : g_write
    for (genvar bank = 0; bank < FULL_BANKS; bank++) begin : g_full
      logic [READ_CYCLES-1:0] passed;

      assign full_write[ref_index][bank] = full_en[ref_index][bank] && full_we[ref_index][bank];
      assign full_write_row[ref_index][bank] = 16'(full_row(full_addr[ref_index][bank]));
      assign full_write_word[ref_index][bank] = 16'(full_word(bank, full_addr[ref_index][bank]));
      assign full_head_hit[ref_index][bank] = full_write[ref_index][bank] && in_region(
          full_head[ref_index], FULL_RING_ROWS, int'(full_write_row[ref_index][bank]),
          int'(full_write_word[ref_index][bank]));

      for (genvar stage = 0; stage < READ_CYCLES; stage++) begin : g_stage
        assign passed[stage] = in_region(
            full_passed_q[stage][ref_index], FULL_RING_ROWS,
            int'(full_write_row[ref_index][bank]), int'(full_write_word[ref_index][bank]));
      end

      assign full_passed_hit[ref_index][bank] = full_write[ref_index][bank] && (|passed);
    end

    for (genvar bank = 0; bank < DEC_BANKS; bank++) begin : g_dec
      logic [READ_CYCLES-1:0] passed;

      assign dec_write[ref_index][bank] = dec_en[ref_index][bank] && dec_we[ref_index][bank];
      assign dec_head_hit[ref_index][bank] = dec_write[ref_index][bank] &&
          dec_hit(dec_head[ref_index], bank, dec_addr[ref_index][bank]);

      for (genvar stage = 0; stage < READ_CYCLES; stage++) begin : g_stage
        assign passed[stage] = dec_hit(dec_passed_q[stage][ref_index], bank,
                                       dec_addr[ref_index][bank]);
      end

      assign dec_passed_hit[ref_index][bank] = dec_write[ref_index][bank] && (|passed);
    end
  end

  // lowest bank set, for the messages
  function automatic int first_bank(logic [DEC_BANKS-1:0] banks);
    for (int bank = 0; bank < DEC_BANKS; bank++) begin
      if (banks[bank]) return bank;
    end
    return 0;
  endfunction

  // The messages name the write found at this edge, so the checks are immediate ones on
  // the clock rather than properties, whose action blocks see the values after the edge.
  for (genvar ref_index = 0; ref_index < REF_COUNT; ref_index++) begin : g_ref
    int full_head_bank;
    int full_passed_bank;
    int dec_head_bank;
    int dec_passed_bank;

    assign full_head_bank = first_bank(DEC_BANKS'(full_head_hit[ref_index]));
    assign full_passed_bank = first_bank(DEC_BANKS'(full_passed_hit[ref_index]));
    assign dec_head_bank = first_bank(dec_head_hit[ref_index]);
    assign dec_passed_bank = first_bank(dec_passed_hit[ref_index]);

    always_ff @(posedge clk) begin
      if (rst_n) begin
        fill_full_head_clear_a :
        assert (!win_me_fine_ready[ref_index] || full_head_hit[ref_index] == '0)
        else
          $error(
              "window fill: full-resolution write of reference %0d, bank %0d, ring row %0d, word %0d, in the reach of head CTU (%0d, %0d)",
              ref_index,
              full_head_bank,
              full_write_row[ref_index][full_head_bank],
              full_write_word[ref_index][full_head_bank],
              head_cx,
              head_cy
          );

        fill_dec_head_clear_a :
        assert (!win_me_coarse_ready[ref_index] || dec_head_hit[ref_index] == '0)
        else
          $error(
              "window fill: decimated write of reference %0d, group %0d, word %0d, in the reach of head CTU (%0d, %0d)",
              ref_index,
              dec_head_bank,
              dec_addr[ref_index][dec_head_bank],
              head_cx,
              head_cy
          );

        fill_full_passed_clear_a :
        assert (full_passed_hit[ref_index] == '0)
        else
          $error(
              "window fill: full-resolution write of reference %0d, bank %0d, ring row %0d, word %0d, within %0d cycles of the done of a CTU that reads it",
              ref_index,
              full_passed_bank,
              full_write_row[ref_index][full_passed_bank],
              full_write_word[ref_index][full_passed_bank],
              READ_CYCLES
          );

        fill_dec_passed_clear_a :
        assert (dec_passed_hit[ref_index] == '0)
        else
          $error(
              "window fill: decimated write of reference %0d, group %0d, word %0d, within %0d cycles of the done of a CTU that reads it",
              ref_index,
              dec_passed_bank,
              dec_addr[ref_index][dec_passed_bank],
              READ_CYCLES
          );
      end
    end

    fill_full_write_ready_c :
    cover property (@(posedge clk) disable iff (!rst_n)
                    win_me_fine_ready[ref_index] && head_ref_use[ref_index] &&
                    (|full_write[ref_index]));

    fill_dec_write_ready_c :
    cover property (@(posedge clk) disable iff (!rst_n)
                    win_me_coarse_ready[ref_index] && head_ref_use[ref_index] &&
                    (|dec_write[ref_index]));
  end

endmodule

bind fme_window fme_window_fill_checker #(
    .MAX_WIDTH(MAX_WIDTH)
) u_fme_window_fill_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .win_me_coarse_ready(win_me_coarse_ready),
    .win_me_fine_ready  (win_me_fine_ready),
    .me_win_ctu_done    (me_win_ctu_done),
    .head_loaded        (u_control.head_loaded_q),
    .head_at_limit      (u_control.head_at_limit),
    .head_cx            (u_control.head_cx_q),
    .head_cy            (u_control.head_cy_q),
    .head_width         (u_control.head_width_q),
    .head_height        (u_control.head_height_q),
    .head_ref_use       (u_control.head_ref_use_q),
    .head_full_base     (u_control.head_full_base),
    .head_dec_base      (u_control.head_dec_base),
    .full_en            ({g_ring[1].u_ring.full_en_q, g_ring[0].u_ring.full_en_q}),
    .full_we            ({g_ring[1].u_ring.full_we_q, g_ring[0].u_ring.full_we_q}),
    .full_addr          ({g_ring[1].u_ring.full_addr_q, g_ring[0].u_ring.full_addr_q}),
    .dec_en             ({g_ring[1].u_ring.dec_en_q, g_ring[0].u_ring.dec_en_q}),
    .dec_we             ({g_ring[1].u_ring.dec_we_q, g_ring[0].u_ring.dec_we_q}),
    .dec_addr           ({g_ring[1].u_ring.dec_addr_q, g_ring[0].u_ring.dec_addr_q})
);
`endif
