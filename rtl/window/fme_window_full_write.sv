module fme_window_full_write
  import fme_pkg::*;
  import fme_window_pkg::*;
#(
    parameter int MAX_WIDTH = 3840
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             ring_push_valid,
    input  full_write_t                                      ring_push,
    input  logic           [FULL_BANKS-1:0]                  ring_rd_en,
    input  logic           [FULL_BANKS-1:0][FULL_ADDR_W-1:0] ring_rd_addr,
    output full_bank_cmd_t [FULL_BANKS-1:0]                  ring_cmd,
    output word_t                                            ring_wdata,
    output logic                                             ring_push_room,
    output logic                                             ring_written,
    output logic                                             ring_drain,
    output logic                                             ring_item_landed,
    output logic                                             ring_read_hold
);

  localparam int CountWidth = $clog2(FULL_BUFFER_BEATS + 1);
  localparam int BufferAddrWidth = $clog2(FULL_BUFFER_BEATS);
  localparam int LostWidth = $clog2(FULL_DRAIN_WAIT);

  logic [BufferAddrWidth-1:0] buffer_write_q;
  logic [BufferAddrWidth-1:0] buffer_read_q;
  logic [CountWidth-1:0] buffer_count_q;
  logic buffer_read;
  logic buffer_out_valid_q;
  full_write_t buffer_out;
  logic head_move;
  logic head_valid_q;
  full_write_t head_q;
  logic head_lost;
  logic head_lost_limit;
  logic [LostWidth-1:0] head_lost_q;
  logic read_hold_q;

  // the buffer pointers wrap on their own
  if ((FULL_BUFFER_BEATS & (FULL_BUFFER_BEATS - 1)) != 0) begin : g_depth_check
    $error("write buffer depth %0d is not a power of two", FULL_BUFFER_BEATS);
  end

  // Beats wait in a register file until their bank is not being read. The beat after the
  // head waits in its output register, so that the macro's output stays off the RAM address
  // path. The credits of the walker keep the buffer from overflowing.
  fme_ram_1r1w #(
      .DEPTH(FULL_BUFFER_BEATS),
      .WIDTH($bits(full_write_t))
  ) u_write_buffer (
      .clk(clk),
      .ram_rd_en_i(buffer_read),
      .ram_rd_addr_i(buffer_read_q),
      .ram_rd_data_o(buffer_out),
      .ram_wr_en_i(ring_push_valid),
      .ram_wr_addr_i(buffer_write_q),
      .ram_wr_data_i(ring_push)
  );

  assign ring_push_room = (buffer_count_q != CountWidth'(FULL_BUFFER_BEATS));
  assign ring_drain = head_valid_q && !ring_rd_en[head_q.bank];
  assign head_move = buffer_out_valid_q && (!head_valid_q || ring_drain);
  assign buffer_read = (buffer_count_q != '0) && (!buffer_out_valid_q || head_move);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_write_q <= '0;
      buffer_read_q <= '0;
      buffer_count_q <= '0;
      buffer_out_valid_q <= 1'b0;
      head_valid_q <= 1'b0;
    end else begin
      if (ring_push_valid) begin
        buffer_write_q <= buffer_write_q + 1'b1;
      end
      if (buffer_read) begin
        buffer_read_q <= buffer_read_q + 1'b1;
      end
      if (ring_push_valid != buffer_read) begin
        buffer_count_q <= ring_push_valid ? buffer_count_q + 1'b1 : buffer_count_q - 1'b1;
      end
      if (buffer_read) begin
        buffer_out_valid_q <= 1'b1;
      end else if (head_move) begin
        buffer_out_valid_q <= 1'b0;
      end
      if (head_move) begin
        head_valid_q <= 1'b1;
      end else if (ring_drain) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_move) begin
      head_q <= buffer_out;
    end
  end

  // Hold the reader for one cycle after the head has lost its bank FULL_DRAIN_WAIT cycles
  // running. A read takes the banks one cycle after its request, so the hold cycle leaves
  // every bank free in the cycle after it.
  assign head_lost = head_valid_q && ring_rd_en[head_q.bank];
  assign head_lost_limit = (head_lost_q == LostWidth'(FULL_DRAIN_WAIT - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_lost_q <= '0;
      read_hold_q <= 1'b0;
    end else begin
      read_hold_q <= head_lost && head_lost_limit;
      if (!head_lost || head_lost_limit) begin
        head_lost_q <= '0;
      end else begin
        head_lost_q <= head_lost_q + 1'b1;
      end
    end
  end

  assign ring_read_hold = read_hold_q;

  // The row address takes the bank words of a ring row as a whole number, and the width
  // field of a picture must reach the build's maximum.
  if (((MAX_WIDTH % (WORD_SAMPLES * FULL_BANKS)) != 0) || (MAX_WIDTH >= 2 ** PIC_DIM_W))
  begin : g_width_check
    $error(
        "maximum width %0d is not a whole number of bank rows below %0d", MAX_WIDTH, 2 ** PIC_DIM_W
    );
  end

  // bank commands
  // Reads and the drain of one cycle leave together, so they meet the macros in the same
  // cycle and a write never lands on a bank that a read takes.
  logic [FULL_BANKS-1:0] cmd_en_q;
  logic [FULL_BANKS-1:0] cmd_we_q;
  logic [FULL_BANKS-1:0][FULL_ADDR_W-1:0] cmd_addr_q;
  word_t wdata_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_en_q <= '0;
      cmd_we_q <= '0;
    end else begin
      for (int bank = 0; bank < FULL_BANKS; bank++) begin
        cmd_en_q[bank] <= ring_rd_en[bank] || (ring_drain && (head_q.bank == FULL_BANK_W'(bank)));
        cmd_we_q[bank] <= ring_drain && (head_q.bank == FULL_BANK_W'(bank));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < FULL_BANKS; bank++) begin
      if (ring_rd_en[bank]) begin
        cmd_addr_q[bank] <= ring_rd_addr[bank];
      end else if (ring_drain && (head_q.bank == FULL_BANK_W'(bank))) begin
        cmd_addr_q[bank] <= head_q.addr;
      end
    end
    if (ring_drain) begin
      wdata_q <= head_q.data;
    end
  end

  always_comb begin
    for (int bank = 0; bank < FULL_BANKS; bank++) begin
      ring_cmd[bank] = '{en: cmd_en_q[bank], we: cmd_we_q[bank], addr: cmd_addr_q[bank]};
    end
  end


  assign ring_wdata = wdata_q;

  // A drained word is in its macro two cycles after the drain, and only then do its credit
  // and its item's landed position move.
  logic [WRITE_STAGES-1:0] written_q;
  logic [WRITE_STAGES-1:0] landed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
      landed_q  <= '0;
    end else begin
      written_q <= {written_q[WRITE_STAGES-2:0], ring_drain};
      landed_q  <= {landed_q[WRITE_STAGES-2:0], ring_drain && head_q.item_end};
    end
  end

  assign ring_written     = written_q[WRITE_STAGES-1];
  assign ring_item_landed = landed_q[WRITE_STAGES-1];

endmodule
