module fme_analysis
  import fme_pkg::*;
#(
    parameter int ROW_FIFO_DEPTH = 2
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  slot_t     [SLOT_COUNT-1:0] job_slot_cfg,
    input  logic                       sf_ana_row_valid,
    output logic                       sf_ana_row_ready,
    input  src_row_t                   sf_ana_row,
    output logic                       ana_dec_result_valid,
    input  logic                       ana_dec_result_ready,
    output analysis_t                  ana_dec_result
);

  localparam int RowWidth = $bits(src_row_t);
  localparam int CountWidth = $clog2(ROW_FIFO_DEPTH + 1);
  localparam logic [INTRA_LIST-1:0][MODE_W-1:0] SmoothList = {
    MODE_W'(26), MODE_W'(10), MODE_W'(1), MODE_W'(0)
  };

  logic                               ana_spa_push;
  logic                               ana_spa_space;
  logic                               ana_dir_push;
  logic                               ana_dir_space;
  logic                               ana_spa_row_valid;
  logic                               ana_spa_row_ready;
  src_row_t                           ana_spa_row;
  logic                               ana_dir_row_valid;
  logic                               ana_dir_row_ready;
  src_row_t                           ana_dir_row;
  // Occupancy is not needed here, because each side has its own ready.
  /* verilator lint_off UNUSEDSIGNAL */
  logic              [CountWidth-1:0] ana_spa_fifo_count;
  logic              [CountWidth-1:0] ana_dir_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                               spa_ana_result_valid;
  logic                               spa_ana_result_ready;
  spatial_result_t                    spa_ana_result;
  logic                               dir_ana_result_valid;
  logic                               dir_ana_result_ready;
  // The direction tag repeats the spatial one, and only the checker compares the two.
  /* verilator lint_off UNUSEDSIGNAL */
  direction_result_t                  dir_ana_result;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               ana_join_load;
  analysis_t                          ana_join_result;
  logic                               ana_out_valid_q;
  analysis_t                          ana_out_result_q;

  // row broadcast
  // A row enters both queues in the same cycle, so each side may run up to the queue depth
  // ahead of the other.
  assign sf_ana_row_ready = ana_spa_space && ana_dir_space;
  assign ana_spa_push = sf_ana_row_valid && ana_dir_space;
  assign ana_dir_push = sf_ana_row_valid && ana_spa_space;

  fme_fifo #(
      .WIDTH(RowWidth),
      .DEPTH(ROW_FIFO_DEPTH)
  ) u_spatial_rows (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_in_valid_i (ana_spa_push),
      .fifo_in_ready_o (ana_spa_space),
      .fifo_in_data_i  (sf_ana_row),
      .fifo_out_valid_o(ana_spa_row_valid),
      .fifo_out_ready_i(ana_spa_row_ready),
      .fifo_out_data_o (ana_spa_row),
      .fifo_count_o    (ana_spa_fifo_count)
  );

  fme_fifo #(
      .WIDTH(RowWidth),
      .DEPTH(ROW_FIFO_DEPTH)
  ) u_direction_rows (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_in_valid_i (ana_dir_push),
      .fifo_in_ready_o (ana_dir_space),
      .fifo_in_data_i  (sf_ana_row),
      .fifo_out_valid_o(ana_dir_row_valid),
      .fifo_out_ready_i(ana_dir_row_ready),
      .fifo_out_data_o (ana_dir_row),
      .fifo_count_o    (ana_dir_fifo_count)
  );

  // analyzers
  fme_spatial u_spatial (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_slot_cfg        (job_slot_cfg),
      .ana_spa_row_valid   (ana_spa_row_valid),
      .ana_spa_row_ready   (ana_spa_row_ready),
      .ana_spa_row         (ana_spa_row),
      .spa_ana_result_valid(spa_ana_result_valid),
      .spa_ana_result_ready(spa_ana_result_ready),
      .spa_ana_result      (spa_ana_result)
  );

  fme_direction u_direction (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ana_dir_row_valid   (ana_dir_row_valid),
      .ana_dir_row_ready   (ana_dir_row_ready),
      .ana_dir_row         (ana_dir_row),
      .dir_ana_result_valid(dir_ana_result_valid),
      .dir_ana_result_ready(dir_ana_result_ready),
      .dir_ana_result      (dir_ana_result)
  );

  // join
  assign ana_join_load = spa_ana_result_valid && dir_ana_result_valid
      && (!ana_out_valid_q || ana_dec_result_ready);
  assign spa_ana_result_ready = ana_join_load;
  assign dir_ana_result_ready = ana_join_load;

  always_comb begin
    ana_join_result.tag = spa_ana_result.tag;
    for (int node = 0; node < NODE_COUNT; node++) begin
      ana_join_result.spatial[node] = spatial_class_e'(spa_ana_result.spatial[node]);
      ana_join_result.intra[node] = (spa_ana_result.spatial[node] == SPATIAL_TEXTURED) ?
          dir_ana_result.intra[node] : SmoothList;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ana_out_valid_q <= 1'b0;
    end else if (ana_join_load) begin
      ana_out_valid_q <= 1'b1;
    end else if (ana_dec_result_ready) begin
      ana_out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ana_join_load) begin
      ana_out_result_q <= ana_join_result;
    end
  end

  assign ana_dec_result_valid = ana_out_valid_q;
  assign ana_dec_result = ana_out_result_q;

endmodule
