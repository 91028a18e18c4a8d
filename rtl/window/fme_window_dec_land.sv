module fme_window_dec_land
  import fme_pkg::*;
  import fme_window_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         land_burst_valid,
    input  fill_burst_t                  land_burst,
    input  logic                         land_beat_valid,
    input  rd_beat_t                     land_beat,
    output logic        [ REF_COUNT-1:0] land_tile_valid,
    output logic                         land_colmv_valid,
    output logic        [           3:0] land_index,
    output logic        [AXI_DATA_W-1:0] land_data,
    output fill_burst_t                  land_head,
    output logic                         land_burst_done,
    output logic                         land_err_valid,
    output logic        [    SLOT_W-1:0] land_err_slot
);

  localparam int DescDepth = 8;
  localparam int DescCountWidth = $clog2(DescDepth + 1);

  logic desc_in_ready;
  logic desc_out_valid;
  logic [DescCountWidth-1:0] desc_count;
  logic desc_pop;

  logic beat_valid_q;
  rd_beat_t beat_q;
  logic [3:0] beat_index_q;
  logic burst_err_q;
  logic beat_last;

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
      .fifo_out_data_o(land_head),
      .fifo_count_o(desc_count)
  );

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

  assign beat_last = (beat_index_q == 4'hf);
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

  // route by kind
  always_comb begin
    land_tile_valid = '0;
    land_tile_valid[land_head.ref_sel] = beat_valid_q && !land_head.colmv;
  end

  assign land_colmv_valid = beat_valid_q && land_head.colmv;
  assign land_index = beat_index_q;
  assign land_data = beat_q.data;

  assign land_err_valid = beat_valid_q && beat_last && (burst_err_q || beat_q.err);
  assign land_err_slot = land_head.slot;

  logic unused_land;
  assign unused_land = ^{desc_in_ready, desc_out_valid, desc_count, beat_q.last};

endmodule
