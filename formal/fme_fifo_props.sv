module fme_fifo_props #(
    parameter int WIDTH = 4,
    parameter int DEPTH = 4,
    localparam int CountWidth = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             fifo_in_valid_i,
    input logic [WIDTH-1:0] fifo_in_data_i,
    input logic             fifo_out_ready_i,
    input logic             track_i
);

  localparam logic [CountWidth-1:0] FullCount = CountWidth'(DEPTH);

  logic                  rst_n;
  logic                  fifo_in_ready_o;
  logic                  fifo_out_valid_o;
  logic [     WIDTH-1:0] fifo_out_data_o;
  logic [CountWidth-1:0] fifo_count_o;
  logic                  push;
  logic                  pop;
  logic [CountWidth-1:0] shadow_count_q;
  logic                  track_armed_q;
  logic                  track_done_q;
  logic [     WIDTH-1:0] track_data_q;
  logic [CountWidth-1:0] track_ahead_q;
  logic                  track_start;
  logic                  track_pop;

  // reset in the first cycle only
  logic                  reset_done_q = 1'b0;

  always @(posedge clk) begin
    reset_done_q <= 1'b1;
  end

  assign rst_n = reset_done_q;

  fme_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid_i(fifo_in_valid_i),
      .fifo_in_ready_o(fifo_in_ready_o),
      .fifo_in_data_i(fifo_in_data_i),
      .fifo_out_valid_o(fifo_out_valid_o),
      .fifo_out_ready_i(fifo_out_ready_i),
      .fifo_out_data_o(fifo_out_data_o),
      .fifo_count_o(fifo_count_o)
  );

  assign push = fifo_in_valid_i && fifo_in_ready_o;
  assign pop  = fifo_out_valid_o && fifo_out_ready_i;

  // shadow occupancy
  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_count_q <= '0;
    end else begin
      shadow_count_q <= shadow_count_q + CountWidth'(push) - CountWidth'(pop);
    end
  end

  // One pushed word, chosen freely by track_i, is followed to the output. Its place in
  // the queue drops by one on every pop ahead of it, and it must leave at place zero.
  assign track_start = track_i && push && !track_armed_q && !track_done_q;
  assign track_pop   = track_armed_q && pop && (track_ahead_q == '0);

  always @(posedge clk) begin
    if (!rst_n) begin
      track_armed_q <= 1'b0;
      track_done_q  <= 1'b0;
      track_ahead_q <= '0;
    end else if (track_start) begin
      track_armed_q <= 1'b1;
      track_data_q  <= fifo_in_data_i;
      track_ahead_q <= shadow_count_q - CountWidth'(pop);
    end else if (track_pop) begin
      track_armed_q <= 1'b0;
      track_done_q  <= 1'b1;
    end else if (track_armed_q && pop) begin
      track_ahead_q <= track_ahead_q - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // occupancy
      assert (fifo_count_o == shadow_count_q);
      assert (fifo_count_o <= FullCount);
      assert (fifo_in_ready_o == (fifo_count_o != FullCount));
      assert (fifo_out_valid_o == (fifo_count_o != '0));

      // order, loss and duplication
      if (track_armed_q) begin
        assert (track_ahead_q < shadow_count_q);
      end
      if (track_pop) begin
        assert (fifo_out_data_o == track_data_q);
      end
    end
  end

endmodule
