module fme_window_dec_write
  import fme_pkg::*;
  import fme_window_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           ring_beat_valid,
    input  logic          [           3:0] ring_beat_index,
    input  word_t                          ring_beat,
    // placement fields only, the rest belongs to the other clients
    /* verilator lint_off UNUSEDSIGNAL */
    input  fill_burst_t                    ring_burst,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [ DEC_BANKS-1:0] ring_rd_en,
    input  logic          [DEC_ADDR_W-1:0] ring_rd_addr,
    output dec_bank_cmd_t [ DEC_BANKS-1:0] ring_cmd,
    output word_t         [DEC_GROUPS-1:0] ring_wdata,
    output logic                           ring_room,
    output logic                           ring_tile_written,
    output logic                           ring_tile_done,
    output logic                           ring_item_landed,
    output logic                           ring_read_hold
);

  localparam int TILE_BEATS = DEC_TILE;
  localparam int GROUPS = DEC_GROUPS;
  localparam int StallWidth = $clog2(DEC_DRAIN_WAIT);

  typedef struct packed {
    logic [DEC_BASE_W-1:0] pos;
    coord_t                col;
    logic                  item_end;
  } tile_info_t;

  word_t [DEC_BUFFER_TILES-1:0][TILE_BEATS-1:0] tile_q;
  tile_info_t [DEC_BUFFER_TILES-1:0] tile_info_q;
  logic [DEC_BUFFER_TILES-1:0] tile_full_q;
  logic tile_write_q;
  logic tile_read_q;
  logic [GROUPS-1:0][2:0] group_count_q;

  logic tile_ready;
  tile_info_t tile_head;
  logic [GROUPS-1:0] group_write;
  logic [GROUPS-1:0] group_left;
  logic [GROUPS-1:0][DEC_BANK_W-1:0] group_bank;
  word_t [GROUPS-1:0] group_word;
  logic tile_stall;
  logic tile_stall_limit;
  logic [StallWidth-1:0] tile_stall_q;
  logic read_hold_q;

  // beats of one burst fill one tile entry in order
  always_ff @(posedge clk) begin
    if (ring_beat_valid) begin
      tile_q[tile_write_q][ring_beat_index] <= ring_beat;
      if (ring_beat_index == '0) begin
        tile_info_q[tile_write_q] <= '{
            pos: ring_burst.pos[DEC_BASE_W-1:0],
            col: ring_burst.col,
            item_end: ring_burst.item_end
        };
      end
    end
  end

  assign tile_ready = tile_full_q[tile_read_q];
  assign ring_room  = !tile_full_q[tile_write_q];
  assign tile_head  = tile_info_q[tile_read_q];

  // one word of four rows by four columns a group per cycle, each group its own bank
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_bank[group]  = DEC_BANK_W'({tile_head.pos, 2'(group)});
      group_left[group]  = (group_count_q[group] != 3'd4);
      group_write[group] = tile_ready && group_left[group];
      for (int bank = 0; bank < DEC_BANKS; bank++) begin
        if ((group_bank[group] == DEC_BANK_W'(bank)) && ring_rd_en[bank]) begin
          group_write[group] = 1'b0;
        end
      end
      for (int row = 0; row < DEC_GROUP_ROWS; row++) begin
        for (int col = 0; col < 4; col++) begin
          group_word[group][(row*4+col)*SAMPLE_W+:SAMPLE_W] =
              tile_q[tile_read_q][group*DEC_GROUP_ROWS+row]
                  [(int'(group_count_q[group][1:0])*4+col)*SAMPLE_W+:SAMPLE_W];
        end
      end
    end
  end

  always_comb begin
    ring_tile_done = tile_ready;
    for (int group = 0; group < GROUPS; group++) begin
      if (group_left[group] && !(group_write[group] && (group_count_q[group] == 3'd3))) begin
        ring_tile_done = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_full_q   <= '0;
      tile_write_q  <= 1'b0;
      tile_read_q   <= 1'b0;
      group_count_q <= '0;
    end else begin
      if (ring_beat_valid && (ring_beat_index == 4'hf)) begin
        tile_full_q[tile_write_q] <= 1'b1;
        tile_write_q <= !tile_write_q;
      end
      if (ring_tile_done) begin
        tile_full_q[tile_read_q] <= 1'b0;
        tile_read_q <= !tile_read_q;
        group_count_q <= '0;
      end else begin
        for (int group = 0; group < GROUPS; group++) begin
          if (group_write[group]) begin
            group_count_q[group] <= group_count_q[group] + 1'b1;
          end
        end
      end
    end
  end

  // A ready tile that writes no group has lost every bank it still needs to the reader.
  // Hold the reader for one cycle after DEC_DRAIN_WAIT such cycles running. A read takes the
  // banks one cycle after its request, so every group left writes in the cycle after the hold.
  assign tile_stall = tile_ready && (group_write == '0);
  assign tile_stall_limit = (tile_stall_q == StallWidth'(DEC_DRAIN_WAIT - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_stall_q <= '0;
      read_hold_q  <= 1'b0;
    end else begin
      read_hold_q <= tile_stall && tile_stall_limit;
      if (!tile_stall || tile_stall_limit) begin
        tile_stall_q <= '0;
      end else begin
        tile_stall_q <= tile_stall_q + 1'b1;
      end
    end
  end

  assign ring_read_hold = read_hold_q;

  // bank commands
  // Reads and group writes of one cycle leave together, so they meet the macros in the same
  // cycle and a write never lands on a bank that a read takes.
  logic [DEC_BANKS-1:0] cmd_en_q;
  logic [DEC_BANKS-1:0] cmd_we_q;
  logic [DEC_BANKS-1:0][DEC_ADDR_W-1:0] cmd_addr_q;
  word_t [GROUPS-1:0] wdata_q;
  logic [DEC_BANKS-1:0] bank_write;

  always_comb begin
    for (int bank = 0; bank < DEC_BANKS; bank++) begin
      bank_write[bank] = group_write[bank%GROUPS] && (group_bank[bank%GROUPS] == DEC_BANK_W'(bank));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_en_q <= '0;
      cmd_we_q <= '0;
    end else begin
      for (int bank = 0; bank < DEC_BANKS; bank++) begin
        cmd_en_q[bank] <= ring_rd_en[bank] || bank_write[bank];
        cmd_we_q[bank] <= bank_write[bank];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < DEC_BANKS; bank++) begin
      if (ring_rd_en[bank]) begin
        cmd_addr_q[bank] <= ring_rd_addr;
      end else if (bank_write[bank]) begin
        cmd_addr_q[bank] <= DEC_ADDR_W'({tile_head.col, group_count_q[bank%GROUPS][1:0]});
      end
    end
    for (int group = 0; group < GROUPS; group++) begin
      if (group_write[group]) begin
        wdata_q[group] <= group_word[group];
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < DEC_BANKS; bank++) begin
      ring_cmd[bank] = '{en: cmd_en_q[bank], we: cmd_we_q[bank], addr: cmd_addr_q[bank]};
    end
  end


  assign ring_wdata = wdata_q;

  // A tile is in its macros two cycles after its last group is written, and only then do
  // its credit and its item's landed position move.
  logic [WRITE_STAGES-1:0] written_q;
  logic [WRITE_STAGES-1:0] landed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
      landed_q  <= '0;
    end else begin
      written_q <= {written_q[WRITE_STAGES-2:0], ring_tile_done};
      landed_q  <= {landed_q[WRITE_STAGES-2:0], ring_tile_done && tile_head.item_end};
    end
  end

  assign ring_tile_written = written_q[WRITE_STAGES-1];
  assign ring_item_landed  = landed_q[WRITE_STAGES-1];

endmodule
