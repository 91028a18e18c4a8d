module fme_skid_props #(
    parameter int WIDTH = 4
) (
    input logic             clk,
    input logic             skid_in_valid_i,
    input logic [WIDTH-1:0] skid_in_data_i,
    input logic             skid_out_ready_i,
    input logic             track_i
);

  logic             rst_n;
  logic             skid_in_ready_o;
  logic             skid_out_valid_o;
  logic [WIDTH-1:0] skid_out_data_o;
  logic             push;
  logic             pop;
  logic             started_q;
  logic [      1:0] shadow_count_q;
  logic             track_armed_q;
  logic             track_done_q;
  logic [WIDTH-1:0] track_data_q;
  logic [      1:0] track_ahead_q;
  logic             track_start;
  logic             track_pop;

  // reset in the first cycle only
  logic             reset_done_q = 1'b0;

  always @(posedge clk) begin
    reset_done_q <= 1'b1;
  end

  assign rst_n = reset_done_q;

  fme_skid #(
      .WIDTH(WIDTH)
  ) u_skid (
      .clk(clk),
      .rst_n(rst_n),
      .skid_in_valid_i(skid_in_valid_i),
      .skid_in_ready_o(skid_in_ready_o),
      .skid_in_data_i(skid_in_data_i),
      .skid_out_valid_o(skid_out_valid_o),
      .skid_out_ready_i(skid_out_ready_i),
      .skid_out_data_o(skid_out_data_o)
  );

  assign push = skid_in_valid_i && skid_in_ready_o;
  assign pop  = skid_out_valid_o && skid_out_ready_i;

  // shadow occupancy
  always @(posedge clk) begin
    if (!rst_n) begin
      started_q      <= 1'b0;
      shadow_count_q <= '0;
    end else begin
      started_q      <= 1'b1;
      shadow_count_q <= shadow_count_q + 2'(push) - 2'(pop);
    end
  end

  // one freely chosen word followed to the output
  assign track_start = track_i && push && !track_armed_q && !track_done_q;
  assign track_pop   = track_armed_q && pop && (track_ahead_q == '0);

  always @(posedge clk) begin
    if (!rst_n) begin
      track_armed_q <= 1'b0;
      track_done_q  <= 1'b0;
      track_ahead_q <= '0;
    end else if (track_start) begin
      track_armed_q <= 1'b1;
      track_data_q  <= skid_in_data_i;
      track_ahead_q <= shadow_count_q - 2'(pop);
    end else if (track_pop) begin
      track_armed_q <= 1'b0;
      track_done_q  <= 1'b1;
    end else if (track_armed_q && pop) begin
      track_ahead_q <= track_ahead_q - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      assert (!skid_in_ready_o);
      assert (!skid_out_valid_o);
    end else begin
      // occupancy
      assert (shadow_count_q <= 2'd2);
      assert (skid_out_valid_o == (shadow_count_q != '0));

      // Ready is a register, so it may depend only on the count held since the last edge.
      if (started_q) begin
        assert (skid_in_ready_o == (shadow_count_q != 2'd2));
      end else begin
        assert (!skid_in_ready_o);
      end

      // order, loss and duplication
      if (track_armed_q) begin
        assert (track_ahead_q < shadow_count_q);
      end
      if (track_pop) begin
        assert (skid_out_data_o == track_data_q);
      end
    end
  end

endmodule
