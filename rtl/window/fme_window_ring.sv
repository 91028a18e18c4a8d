module fme_window_ring
  import fme_pkg::*;
  import fme_window_pkg::*;
#(
    parameter int MAX_WIDTH = 3840
) (
    input  logic                                                                   clk,
    input  logic                                                                   rst_n,
    input  full_bank_cmd_t [     FULL_BANKS-1:0]                                   ring_full_cmd,
    input  word_t                                                                  ring_full_wdata,
    input  logic                                                                   ring_full_read,
    input  logic           [    FULL_BANK_W-1:0]                                   ring_full_rotate,
    input  dec_bank_cmd_t  [      DEC_BANKS-1:0]                                   ring_dec_cmd,
    input  word_t          [     DEC_GROUPS-1:0]                                   ring_dec_wdata,
    input  logic                                                                   ring_dec_read,
    input  logic           [     DEC_BANK_W-1:0]                                   ring_dec_first,
    input  logic           [                1:0]                                   ring_dec_col,
    output word_t          [FULL_READ_WORDS-1:0]                                   ring_full_words,
    output logic           [DEC_READ_GROUPS-1:0][DEC_GROUP_ROWS-1:0][SAMPLE_W-1:0] ring_dec_span
);

  localparam int FULL_BANK_DEPTH = FULL_RING_ROWS * (MAX_WIDTH / WORD_SAMPLES / FULL_BANKS);
  localparam int FULL_BANK_ADDR_W = $clog2(FULL_BANK_DEPTH);
  localparam int DEC_BANK_DEPTH = MAX_WIDTH / WORD_SAMPLES;
  localparam int DEC_BANK_ADDR_W = $clog2(DEC_BANK_DEPTH);

  // bank registers, one set beside each bank
  logic [FULL_BANKS-1:0] full_en_q;
  logic [FULL_BANKS-1:0] full_we_q;
  logic [FULL_BANKS-1:0][FULL_ADDR_W-1:0] full_addr_q;
  word_t [FULL_BANKS-1:0] full_wdata_q;
  logic [DEC_BANKS-1:0] dec_en_q;
  logic [DEC_BANKS-1:0] dec_we_q;
  logic [DEC_BANKS-1:0][DEC_ADDR_W-1:0] dec_addr_q;
  word_t [DEC_BANKS-1:0] dec_wdata_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_en_q <= '0;
      full_we_q <= '0;
      dec_en_q  <= '0;
      dec_we_q  <= '0;
    end else begin
      for (int bank = 0; bank < FULL_BANKS; bank++) begin
        full_en_q[bank] <= ring_full_cmd[bank].en;
        full_we_q[bank] <= ring_full_cmd[bank].we;
      end
      for (int bank = 0; bank < DEC_BANKS; bank++) begin
        dec_en_q[bank] <= ring_dec_cmd[bank].en;
        dec_we_q[bank] <= ring_dec_cmd[bank].we;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < FULL_BANKS; bank++) begin
      if (ring_full_cmd[bank].en) begin
        full_addr_q[bank] <= ring_full_cmd[bank].addr;
      end
      if (ring_full_cmd[bank].we) begin
        full_wdata_q[bank] <= ring_full_wdata;
      end
    end
    for (int bank = 0; bank < DEC_BANKS; bank++) begin
      if (ring_dec_cmd[bank].en) begin
        dec_addr_q[bank] <= ring_dec_cmd[bank].addr;
      end
      if (ring_dec_cmd[bank].we) begin
        dec_wdata_q[bank] <= ring_dec_wdata[bank%DEC_GROUPS];
      end
    end
  end

  // banks
  word_t [FULL_BANKS-1:0] full_data;
  word_t [ DEC_BANKS-1:0] dec_data;

  for (genvar bank = 0; bank < FULL_BANKS; bank++) begin : g_full
    fme_ram_sp #(
        .DEPTH     (FULL_BANK_DEPTH),
        .WIDTH     (WORD_W),
        .OUTPUT_REG(1'b1)
    ) u_ram (
        .clk(clk),
        .ram_en_i(full_en_q[bank]),
        .ram_we_i(full_we_q[bank]),
        .ram_addr_i(FULL_BANK_ADDR_W'(full_addr_q[bank])),
        .ram_wdata_i(full_wdata_q[bank]),
        .ram_rdata_o(full_data[bank])
    );
  end

  for (genvar bank = 0; bank < DEC_BANKS; bank++) begin : g_dec
    fme_ram_sp #(
        .DEPTH     (DEC_BANK_DEPTH),
        .WIDTH     (WORD_W),
        .OUTPUT_REG(1'b1)
    ) u_ram (
        .clk(clk),
        .ram_en_i(dec_en_q[bank]),
        .ram_we_i(dec_we_q[bank]),
        .ram_addr_i(DEC_BANK_ADDR_W'(dec_addr_q[bank])),
        .ram_wdata_i(dec_wdata_q[bank]),
        .ram_rdata_o(dec_data[bank])
    );
  end

  // read fields follow the banks, from the bank registers to the output registers
  localparam int READ_STAGES = 3;

  logic [READ_STAGES-1:0] full_read_q;
  logic [READ_STAGES-1:0][FULL_BANK_W-1:0] full_rotate_q;
  logic [READ_STAGES-1:0] dec_read_q;
  logic [READ_STAGES-1:0][DEC_BANK_W-1:0] dec_first_q;
  logic [READ_STAGES-1:0][1:0] dec_col_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_read_q <= '0;
      dec_read_q  <= '0;
    end else begin
      full_read_q <= {full_read_q[READ_STAGES-2:0], ring_full_read};
      dec_read_q  <= {dec_read_q[READ_STAGES-2:0], ring_dec_read};
    end
  end

  always_ff @(posedge clk) begin
    if (ring_full_read) begin
      full_rotate_q[0] <= ring_full_rotate;
    end
    if (ring_dec_read) begin
      dec_first_q[0] <= ring_dec_first;
      dec_col_q[0]   <= ring_dec_col;
    end
    for (int stage = 1; stage < READ_STAGES; stage++) begin
      if (full_read_q[stage-1]) begin
        full_rotate_q[stage] <= full_rotate_q[stage-1];
      end
      if (dec_read_q[stage-1]) begin
        dec_first_q[stage] <= dec_first_q[stage-1];
        dec_col_q[stage]   <= dec_col_q[stage-1];
      end
    end
  end

  // words of a row in order
  word_t [FULL_READ_WORDS-1:0] full_words;
  word_t [FULL_READ_WORDS-1:0] full_words_q;

  for (genvar slot = 0; slot < FULL_READ_WORDS; slot++) begin : g_slot
    assign full_words[slot] = full_data[FULL_BANK_W'(slot)+full_rotate_q[READ_STAGES-1]];
  end

  always_ff @(posedge clk) begin
    if (full_read_q[READ_STAGES-1]) begin
      full_words_q <= full_words;
    end
  end

  assign ring_full_words = full_words_q;

  // one column of each group, groups in ring order from the first
  logic [DEC_BANKS-1:0][DEC_GROUP_ROWS-1:0][SAMPLE_W-1:0] dec_bank_column;
  logic [DEC_READ_GROUPS-1:0][DEC_GROUP_ROWS-1:0][SAMPLE_W-1:0] dec_span;
  logic [DEC_READ_GROUPS-1:0][DEC_GROUP_ROWS-1:0][SAMPLE_W-1:0] dec_span_q;

  always_comb begin
    for (int bank = 0; bank < DEC_BANKS; bank++) begin
      for (int row = 0; row < DEC_GROUP_ROWS; row++) begin
        dec_bank_column[bank][row] =
            dec_data[bank][(row*DEC_GROUP_ROWS+32'(dec_col_q[READ_STAGES-1]))*SAMPLE_W+:SAMPLE_W];
      end
    end
    for (int slot = 0; slot < DEC_READ_GROUPS; slot++) begin
      logic [DEC_BANK_W:0] bank;
      bank = (DEC_BANK_W + 1)'(dec_first_q[READ_STAGES-1]) + (DEC_BANK_W + 1)'(slot);
      if (bank >= (DEC_BANK_W + 1)'(DEC_BANKS)) begin
        bank = bank - (DEC_BANK_W + 1)'(DEC_BANKS);
      end
      dec_span[slot] = dec_bank_column[0];
      for (int index = 1; index < DEC_BANKS; index++) begin
        if (bank == (DEC_BANK_W + 1)'(index)) begin
          dec_span[slot] = dec_bank_column[index];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dec_read_q[READ_STAGES-1]) begin
      dec_span_q <= dec_span;
    end
  end

  assign ring_dec_span = dec_span_q;

  // bank addresses are as wide as any picture needs, and the build's banks take the low bits
  logic unused_ring;
  assign unused_ring = ^{full_addr_q, dec_addr_q};

endmodule
