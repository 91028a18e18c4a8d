module fme_window_full_land
  import fme_pkg::*;
  import fme_window_pkg::*;
#(
    parameter int MAX_WIDTH = 3840
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        land_burst_valid,
    input  fill_burst_t                 land_burst,
    input  logic                        land_beat_valid,
    input  rd_beat_t                    land_beat,
    output logic        [REF_COUNT-1:0] land_push_valid,
    output full_write_t                 land_push,
    output logic        [REF_COUNT-1:0] land_discard,
    output logic                        land_burst_done,
    output logic                        land_err_valid,
    output logic        [   SLOT_W-1:0] land_err_slot
);

  localparam int BANK_WORDS = MAX_WIDTH / WORD_SAMPLES / FULL_BANKS;
  localparam int DescDepth = 8;
  localparam int DescCountWidth = $clog2(DescDepth + 1);

  logic desc_in_ready;
  logic desc_out_valid;
  // the co-located fields of a burst never reach this client
  /* verilator lint_off UNUSEDSIGNAL */
  fill_burst_t desc_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DescCountWidth-1:0] desc_count;
  logic desc_pop;

  logic beat_valid_q;
  rd_beat_t beat_q;
  logic [3:0] beat_index_q;
  logic burst_err_q;

  logic [1:0] beat_word;
  logic [FULL_ROW_W-1:0] beat_row;
  logic [8:0] beat_col_word;
  logic beat_keep;
  logic beat_item_end;
  logic beat_last;
  logic [FULL_ADDR_W-1:0] beat_addr;

  // bursts in request order
  fme_fifo #(
      .WIDTH($bits(fill_burst_t)),
      .DEPTH(DescDepth)
  ) u_desc_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid_i(land_burst_valid),
      .fifo_in_ready_o(desc_in_ready),
      .fifo_in_data_i(land_burst),
      .fifo_out_valid_o(desc_out_valid),
      .fifo_out_ready_i(desc_pop),
      .fifo_out_data_o(desc_head),
      .fifo_count_o(desc_count)
  );

  // beat register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= land_beat_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (land_beat_valid) begin
      beat_q <= land_beat;
    end
  end

  // placement of the beat
  assign beat_word = beat_index_q[1:0];
  assign beat_row = FULL_ROW_W'({desc_head.pos, 2'b00}) + FULL_ROW_W'(beat_index_q[3:2]);
  assign beat_col_word = 9'({desc_head.col, 2'b00}) + 9'(beat_word);
  assign beat_keep = (3'(beat_word) < desc_head.words);
  assign beat_item_end = desc_head.item_end && beat_index_q[3:2] == 2'd3 &&
      (3'(beat_word) + 3'd1 == desc_head.words);
  assign beat_last = (beat_index_q == 4'hf);
  assign beat_addr = FULL_ADDR_W'(beat_row * BANK_WORDS) + FULL_ADDR_W'(beat_col_word >> 3);
  assign desc_pop = beat_valid_q && beat_last;
  assign land_burst_done = desc_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index_q <= '0;
      burst_err_q  <= 1'b0;
    end else if (beat_valid_q) begin
      beat_index_q <= beat_index_q + 1'b1;
      burst_err_q  <= !beat_last && (burst_err_q || beat_q.err);
    end
  end

  always_comb begin
    land_push_valid = '0;
    land_discard = '0;
    if (beat_valid_q) begin
      land_push_valid[desc_head.ref_sel] = beat_keep;
      land_discard[desc_head.ref_sel] = !beat_keep;
    end
  end

  assign land_push.data = beat_samples(beat_q.data);
  // The bank turns by two a ring row, so reads running down one column free every bank
  // for the waiting fills within four rows.
  assign land_push.bank = FULL_BANK_W'(beat_col_word) + FULL_BANK_W'({beat_row[1:0], 1'b0});
  assign land_push.addr = beat_addr;
  assign land_push.item_end = beat_item_end;

  // one error pulse a burst
  assign land_err_valid = beat_valid_q && beat_last && (burst_err_q || beat_q.err);
  assign land_err_slot = desc_head.slot;

  logic unused_land;
  assign unused_land = ^{desc_in_ready, desc_out_valid, desc_count, beat_q.last};

endmodule
