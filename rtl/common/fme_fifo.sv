module fme_fifo #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    localparam int CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  fifo_in_valid_i,
    output logic                  fifo_in_ready_o,
    input  logic [     WIDTH-1:0] fifo_in_data_i,
    output logic                  fifo_out_valid_o,
    input  logic                  fifo_out_ready_i,
    output logic [     WIDTH-1:0] fifo_out_data_o,
    output logic [CountWidth-1:0] fifo_count_o
);

  localparam int PointerWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PointerWidth-1:0] LastEntry = PointerWidth'(DEPTH - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(DEPTH);

  logic [WIDTH-1:0] fifo_entry_q[DEPTH];
  logic [PointerWidth-1:0] fifo_write_ptr_q;
  logic [PointerWidth-1:0] fifo_read_ptr_q;
  logic [CountWidth-1:0] fifo_count_q;
  logic fifo_push;
  logic fifo_pop;

  // handshakes
  assign fifo_in_ready_o = (fifo_count_q != FullCount);
  assign fifo_out_valid_o = (fifo_count_q != '0);
  assign fifo_push = fifo_in_valid_i && fifo_in_ready_o;
  assign fifo_pop = fifo_out_valid_o && fifo_out_ready_i;

  // pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_write_ptr_q <= '0;
      fifo_read_ptr_q  <= '0;
      fifo_count_q     <= '0;
    end else begin
      if (fifo_push) begin
        fifo_write_ptr_q <= (fifo_write_ptr_q == LastEntry) ? '0 : fifo_write_ptr_q + 1'b1;
      end
      if (fifo_pop) begin
        fifo_read_ptr_q <= (fifo_read_ptr_q == LastEntry) ? '0 : fifo_read_ptr_q + 1'b1;
      end
      if (fifo_push != fifo_pop) begin
        fifo_count_q <= fifo_push ? fifo_count_q + 1'b1 : fifo_count_q - 1'b1;
      end
    end
  end

  // storage
  always_ff @(posedge clk) begin
    if (fifo_push) begin
      fifo_entry_q[fifo_write_ptr_q] <= fifo_in_data_i;
    end
  end

  // The pointers wrap at the last entry. A depth that is no power of two leaves pointer
  // codes past it, and the read clamps them to a defined entry.
  if (DEPTH == 2 ** PointerWidth) begin : g_read
    assign fifo_out_data_o = fifo_entry_q[fifo_read_ptr_q];
  end else begin : g_read_clamped
    function automatic logic [PointerWidth-1:0] clamp_entry(input logic [PointerWidth-1:0] entry);
      return (entry > LastEntry) ? LastEntry : entry;
    endfunction

    assign fifo_out_data_o = fifo_entry_q[clamp_entry(fifo_read_ptr_q)];
  end

  assign fifo_count_o = fifo_count_q;

endmodule
