module fme_motion_refine
  import fme_pkg::*;
#(
    parameter int ENGINES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_refine_load,
    input logic ctl_refine_start,
    input logic ctl_refine_clear,
    input logic [PART_COUNT-1:0] ctl_refine_clear_part,
    input logic ctl_refine_ref,
    input logic [SRC_ENTRY_W-1:0] ctl_refine_entry,
    input logic [CTU_COORD_W-1:0] ctl_refine_cx,
    input logic [CTU_COORD_W-1:0] ctl_refine_cy,
    input logic [7:0] ctl_refine_block_columns,
    input logic [7:0] ctl_refine_block_rows,
    input mv_component_t ctl_refine_anchor_x,
    input mv_component_t ctl_refine_anchor_y,
    input logic [1:0] ctl_refine_predictors,
    input mv_component_t [2:0] ctl_refine_predictor_x,
    input mv_component_t [2:0] ctl_refine_predictor_y,
    output logic refine_ctl_load_idle,
    output logic refine_ctl_done,
    output part_result_t [PART_COUNT-1:0] refine_ctl_part,
    output logic refine_engine_valid,
    output logic [ENGINES-1:0][DEC_TILE-1:0][DEC_TILE-1:0][SAMPLE_W-1:0] refine_engine_source,
    output logic [ENGINES-1:0][DEC_TILE-1:0][DEC_TILE-1:0][SAMPLE_W-1:0] refine_engine_reference,
    input logic [ENGINES-1:0][3:0][BLOCK_SAD_W-1:0] engine_refine_sad,
    output logic me_win_full_req_valid,
    input logic win_me_full_req_ready,
    output win_full_req_t me_win_full_req,
    input win_full_row_t win_me_full_row,
    output logic me_sf_rd_en,
    output logic [SRC_ENTRY_W-1:0] me_sf_rd_entry,
    output logic [5:0] me_sf_rd_row,
    input logic [CTU_SIZE-1:0][SAMPLE_W-1:0] sf_me_rd_samples
);

  localparam int PATCH_ROWS = DEC_TILE + 2 * REFINE_RADIUS;
  localparam int PATCH_COLUMNS = (ENGINES > 1) ? FULL_ROW_SAMPLES : PATCH_ROWS;
  localparam int SOURCE_COLUMNS = (ENGINES > 1) ? CTU_SIZE : DEC_TILE;
  localparam int STRIPES = CTU_SIZE / DEC_TILE;
  localparam int GROUPS = STRIPES / ENGINES;
  localparam int ENGINE_LATENCY = 4;
  localparam int FULL_COORD_W = PIC_DIM_W + 1;
  localparam int PATCH_INDEX_W = $clog2(PATCH_COLUMNS);

  typedef logic signed [FULL_COORD_W-1:0] full_coord_t;
  typedef logic [PATCH_ROWS-1:0][PATCH_COLUMNS-1:0][SAMPLE_W-1:0] patch_t;
  typedef logic [DEC_TILE-1:0][SOURCE_COLUMNS-1:0][SAMPLE_W-1:0] source_band_t;

  typedef struct packed {
    logic [1:0] predictor;
    logic [1:0] band;
    logic [1:0] group;
  } step_t;

  typedef struct packed {
    logic       bank;
    logic [4:0] row;
    logic [1:0] group;
    logic       last;
  } load_meta_t;

  typedef struct packed {
    logic       bank;
    logic [3:0] row;
    logic [1:0] group;
  } source_meta_t;

  typedef struct packed {
    logic [1:0] band;
    logic [1:0] group;
    logic [5:0] offset;
  } launch_meta_t;

  typedef struct packed {
    mv_component_t x;
    mv_component_t y;
  } launch_vector_t;

  // job parameters, taken by the loads first and by the compute when it starts
  logic job_ref_q;
  logic [SRC_ENTRY_W-1:0] job_entry_q;
  full_coord_t job_origin_x_q;
  full_coord_t job_origin_y_q;
  logic [1:0] job_predictors_q;
  mv_component_t [2:0] job_predictor_x_q;
  mv_component_t [2:0] job_predictor_y_q;
  logic [7:0] job_block_columns_q;
  logic [7:0] job_block_rows_q;
  mv_component_t job_anchor_x_q;
  mv_component_t job_anchor_y_q;
  logic [1:0] compute_predictors_q;
  mv_component_t [2:0] compute_predictor_x_q;
  mv_component_t [2:0] compute_predictor_y_q;
  logic [7:0] compute_block_columns_q;
  logic [7:0] compute_block_rows_q;
  mv_component_t compute_anchor_x_q;
  mv_component_t compute_anchor_y_q;

  // load sequencer
  logic load_active_q;
  logic load_take;
  step_t load_step_q;
  logic load_bank_q;
  logic load_finished_q;
  logic [4:0] load_row_q;
  logic load_begin;
  logic load_row_last;
  step_t load_step_next;
  logic load_step_last;
  mv_component_t load_vector_x;
  mv_component_t load_vector_y;

  logic [WIN_FULL_LATENCY-1:0] row_valid_q;
  load_meta_t row_meta_q[WIN_FULL_LATENCY];
  logic [SRC_READ_LATENCY-1:0] source_valid_q;
  source_meta_t source_meta_q[SRC_READ_LATENCY];
  load_meta_t row_arrive_meta;
  source_meta_t source_arrive_meta;

  patch_t [1:0] patch_q;
  source_band_t [1:0] source_q;
  logic [1:0] bank_full_q;

  // compute sequencer
  logic compute_active_q;
  step_t compute_step_q;
  logic compute_bank_q;
  logic compute_finished_q;
  logic [2:0] compute_offset_x_q;
  logic [2:0] compute_offset_y_q;
  logic [5:0] compute_offset_q;
  logic compute_step_end;
  logic compute_step_last;
  step_t compute_step_next;
  launch_meta_t launch_meta;
  launch_vector_t launch_vector;

  // engine metadata
  logic [ENGINE_LATENCY-1:0] engine_meta_valid_q;
  launch_meta_t engine_meta_q[ENGINE_LATENCY];
  launch_vector_t engine_vector_q[ENGINE_LATENCY];
  logic [STRIPES-1:0] partition_stripe_valid;
  logic [STRIPES-1:0][3:0][BLOCK_SAD_W-1:0] partition_sad;
  logic partition_busy;
  logic done_q;
  logic refine_busy;

  // step order: group, then band, then predictor
  function automatic step_t step_advance(step_t step);
    step_t next;
    next = step;
    if (int'(step.group) == GROUPS - 1) begin
      next.group = '0;
      next.band  = step.band + 2'd1;
      if (step.band == 2'd3) begin
        next.predictor = step.predictor + 2'd1;
      end
    end else begin
      next.group = step.group + 2'd1;
    end
    return next;
  endfunction

  // Index 3 reads the last predictor. The compute step moves to it after a job's last
  // step, and the read must stay inside the three entries.
  function automatic mv_component_t pick_predictor(mv_component_t [2:0] vectors,
                                                   logic [1:0] index);
    return index[1] ? vectors[2] : vectors[index[0]];
  endfunction

  // The offsets stop at 6. Code 7 never occurs, and the clamp keeps its reads in the patch.
  function automatic logic [PATCH_INDEX_W-1:0] patch_index(
      logic [PATCH_INDEX_W-1:0] start, logic [2:0] offset, logic [PATCH_INDEX_W-1:0] last);
    logic [PATCH_INDEX_W-1:0] index;
    index = start + PATCH_INDEX_W'(offset);
    return (index > last) ? last : index;
  endfunction

  always_ff @(posedge clk) begin
    if (ctl_refine_load) begin
      job_ref_q           <= ctl_refine_ref;
      job_entry_q         <= ctl_refine_entry;
      job_origin_x_q      <= full_coord_t'({ctl_refine_cx, 6'b0});
      job_origin_y_q      <= full_coord_t'({ctl_refine_cy, 6'b0});
      job_predictors_q    <= ctl_refine_predictors;
      job_predictor_x_q   <= ctl_refine_predictor_x;
      job_predictor_y_q   <= ctl_refine_predictor_y;
      job_block_columns_q <= ctl_refine_block_columns;
      job_block_rows_q    <= ctl_refine_block_rows;
      job_anchor_x_q      <= ctl_refine_anchor_x;
      job_anchor_y_q      <= ctl_refine_anchor_y;
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_refine_start) begin
      compute_predictors_q    <= job_predictors_q;
      compute_predictor_x_q   <= job_predictor_x_q;
      compute_predictor_y_q   <= job_predictor_y_q;
      compute_block_columns_q <= job_block_columns_q;
      compute_block_rows_q    <= job_block_rows_q;
      compute_anchor_x_q      <= job_anchor_x_q;
      compute_anchor_y_q      <= job_anchor_y_q;
    end
  end

  // load sequencer, 22 reference rows and 16 source rows per step
  assign load_step_next = step_advance(load_step_q);
  assign load_step_last = (int'(load_step_q.group) == GROUPS - 1) && (load_step_q.band == 2'd3) &&
      (load_step_q.predictor + 2'd1 == job_predictors_q);
  assign load_row_last = load_row_q == 5'(PATCH_ROWS - 1);
  assign load_begin = !load_active_q && !load_finished_q && !bank_full_q[load_bank_q];
  assign load_take = load_active_q && win_me_full_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_active_q   <= 1'b0;
      load_finished_q <= 1'b1;
      load_step_q     <= '0;
      load_bank_q     <= 1'b0;
      load_row_q      <= '0;
    end else if (ctl_refine_load) begin
      load_finished_q <= 1'b0;
      load_step_q     <= '0;
    end else if (load_begin) begin
      load_active_q <= 1'b1;
      load_row_q    <= '0;
    end else if (load_take) begin
      if (load_row_last) begin
        load_active_q <= 1'b0;
        load_row_q    <= '0;
        load_bank_q   <= !load_bank_q;
        // stay on the last step, so the request never indexes a predictor past the job's
        if (load_step_last) begin
          load_finished_q <= 1'b1;
        end else begin
          load_step_q <= load_step_next;
        end
      end else begin
        load_row_q <= load_row_q + 5'd1;
      end
    end
  end

  assign load_vector_x = pick_predictor(job_predictor_x_q, load_step_q.predictor);
  assign load_vector_y = pick_predictor(job_predictor_y_q, load_step_q.predictor);

  assign me_win_full_req_valid = load_active_q;
  assign me_win_full_req.ref_sel = job_ref_q;
  assign me_win_full_req.x = job_origin_x_q + full_coord_t'(load_vector_x) -
      full_coord_t'(REFINE_RADIUS);
  assign me_win_full_req.y = job_origin_y_q + full_coord_t'({load_step_q.band, 4'b0}) +
      full_coord_t'(load_vector_y) - full_coord_t'(REFINE_RADIUS) + full_coord_t'(load_row_q);

  // A held row reads its source row again, which keeps the window's ready off the path
  // to the source fetch and rewrites the same samples.
  assign me_sf_rd_en = load_active_q && (load_row_q < 5'(DEC_TILE));
  assign me_sf_rd_entry = job_entry_q;
  assign me_sf_rd_row = {load_step_q.band, load_row_q[3:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_q    <= '0;
      source_valid_q <= '0;
    end else begin
      row_valid_q    <= {row_valid_q[WIN_FULL_LATENCY-2:0], load_take};
      source_valid_q <= {source_valid_q[SRC_READ_LATENCY-2:0], me_sf_rd_en};
    end
  end

  always_ff @(posedge clk) begin
    row_meta_q[0] <= '{
        bank: load_bank_q,
        row: load_row_q,
        group: load_step_q.group,
        last: load_row_last
    };
    for (int s = 1; s < WIN_FULL_LATENCY; s++) begin
      row_meta_q[s] <= row_meta_q[s-1];
    end
    source_meta_q[0] <= '{bank: load_bank_q, row: load_row_q[3:0], group: load_step_q.group};
    for (int s = 1; s < SRC_READ_LATENCY; s++) begin
      source_meta_q[s] <= source_meta_q[s-1];
    end
  end

  assign row_arrive_meta = row_meta_q[WIN_FULL_LATENCY-1];
  assign source_arrive_meta = source_meta_q[SRC_READ_LATENCY-1];

  // patch and source banks
  always_ff @(posedge clk) begin
    if (row_valid_q[WIN_FULL_LATENCY-1]) begin
      for (int j = 0; j < PATCH_COLUMNS; j++) begin
        patch_q[row_arrive_meta.bank][row_arrive_meta.row][j] <=
            win_me_full_row[(ENGINES > 1) ? j : int'(row_arrive_meta.group) * DEC_TILE + j];
      end
    end
    if (source_valid_q[SRC_READ_LATENCY-1]) begin
      for (int j = 0; j < SOURCE_COLUMNS; j++) begin
        source_q[source_arrive_meta.bank][source_arrive_meta.row][j] <=
            sf_me_rd_samples[(ENGINES > 1) ? j : int'(source_arrive_meta.group) * DEC_TILE + j];
      end
    end
  end

  // compute sequencer, 49 offsets per step
  assign compute_step_end = compute_active_q && (compute_offset_q == 6'(REFINE_OFFSETS - 1));
  assign compute_step_next = step_advance(compute_step_q);
  assign compute_step_last = (int'(compute_step_q.group) == GROUPS - 1) &&
      (compute_step_q.band == 2'd3) && (compute_step_q.predictor + 2'd1 == compute_predictors_q);

  // the banks keep alternating from one job to the next, so the next job loads during
  // the last step of this one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_full_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (row_valid_q[WIN_FULL_LATENCY-1] && row_arrive_meta.last &&
            (int'(row_arrive_meta.bank) == b)) begin
          bank_full_q[b] <= 1'b1;
        end else if (compute_step_end && (int'(compute_bank_q) == b)) begin
          bank_full_q[b] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compute_active_q   <= 1'b0;
      compute_finished_q <= 1'b1;
      compute_step_q     <= '0;
      compute_bank_q     <= 1'b0;
      compute_offset_q   <= '0;
      compute_offset_x_q <= '0;
      compute_offset_y_q <= '0;
    end else if (ctl_refine_start) begin
      compute_active_q   <= bank_full_q[compute_bank_q];
      compute_finished_q <= 1'b0;
      compute_step_q     <= '0;
      compute_offset_q   <= '0;
      compute_offset_x_q <= '0;
      compute_offset_y_q <= '0;
    end else if (compute_step_end) begin
      compute_offset_q   <= '0;
      compute_offset_x_q <= '0;
      compute_offset_y_q <= '0;
      compute_bank_q     <= !compute_bank_q;
      compute_step_q     <= compute_step_next;
      compute_active_q   <= !compute_step_last && bank_full_q[!compute_bank_q];
      compute_finished_q <= compute_step_last;
    end else if (compute_active_q) begin
      compute_offset_q <= compute_offset_q + 6'd1;
      if (compute_offset_x_q == 3'(2 * REFINE_RADIUS)) begin
        compute_offset_x_q <= '0;
        compute_offset_y_q <= compute_offset_y_q + 3'd1;
      end else begin
        compute_offset_x_q <= compute_offset_x_q + 3'd1;
      end
    end else if (!compute_finished_q && bank_full_q[compute_bank_q]) begin
      compute_active_q <= 1'b1;
    end
  end

  assign launch_meta.band = compute_step_q.band;
  assign launch_meta.group = compute_step_q.group;
  assign launch_meta.offset = compute_offset_q;
  assign launch_vector.x = pick_predictor(compute_predictor_x_q, compute_step_q.predictor) +
      mv_component_t'(compute_offset_x_q) - mv_component_t'(REFINE_RADIUS);
  assign launch_vector.y = pick_predictor(compute_predictor_y_q, compute_step_q.predictor) +
      mv_component_t'(compute_offset_y_q) - mv_component_t'(REFINE_RADIUS);

  // shared engines, one 16-column stripe each
  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      for (int i = 0; i < DEC_TILE; i++) begin
        for (int j = 0; j < DEC_TILE; j++) begin
          refine_engine_reference[e][i][j] =
              patch_q[compute_bank_q]
                     [patch_index(PATCH_INDEX_W'(i), compute_offset_y_q,
                                  PATCH_INDEX_W'(PATCH_ROWS - 1))]
                     [patch_index(PATCH_INDEX_W'(((ENGINES > 1) ? e * DEC_TILE : 0) + j),
                                  compute_offset_x_q, PATCH_INDEX_W'(PATCH_COLUMNS - 1))];
          refine_engine_source[e][i][j] =
              source_q[compute_bank_q][i][((ENGINES > 1) ? e * DEC_TILE : 0) + j];
        end
      end
    end
  end

  assign refine_engine_valid = compute_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_meta_valid_q <= '0;
    end else begin
      engine_meta_valid_q <= {engine_meta_valid_q[ENGINE_LATENCY-2:0], compute_active_q};
    end
  end

  // The vectors are piped apart from the step fields. They descend from the line buffer's
  // RAM, whose read data is unknown between reads, and an unknown field would make the
  // whole entry unknown to the band and group decodes.
  always_ff @(posedge clk) begin
    engine_meta_q[0]   <= launch_meta;
    engine_vector_q[0] <= launch_vector;
    for (int s = 1; s < ENGINE_LATENCY; s++) begin
      engine_meta_q[s]   <= engine_meta_q[s-1];
      engine_vector_q[s] <= engine_vector_q[s-1];
    end
  end

  // stripe placement
  always_comb begin
    for (int s = 0; s < STRIPES; s++) begin
      if (ENGINES > 1) begin
        partition_stripe_valid[s] = engine_meta_valid_q[ENGINE_LATENCY-1];
        partition_sad[s] = engine_refine_sad[s%ENGINES];
      end else begin
        partition_stripe_valid[s] = engine_meta_valid_q[ENGINE_LATENCY-1] &&
            (int'(engine_meta_q[ENGINE_LATENCY-1].group) == s);
        partition_sad[s] = engine_refine_sad[0];
      end
    end
  end

  fme_motion_partition u_partition (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .refine_partition_clear   (ctl_refine_clear),
      .refine_partition_clear_part(ctl_refine_clear_part),
      .refine_partition_valid   (|partition_stripe_valid),
      .refine_partition_stripes (partition_stripe_valid),
      .refine_partition_sad     (partition_sad),
      .refine_partition_band    (engine_meta_q[ENGINE_LATENCY-1].band),
      .refine_partition_offset  (engine_meta_q[ENGINE_LATENCY-1].offset),
      .refine_partition_vector_x(engine_vector_q[ENGINE_LATENCY-1].x),
      .refine_partition_vector_y(engine_vector_q[ENGINE_LATENCY-1].y),
      .refine_partition_anchor_x(compute_anchor_x_q),
      .refine_partition_anchor_y(compute_anchor_y_q),
      .refine_partition_columns (compute_block_columns_q),
      .refine_partition_rows    (compute_block_rows_q),
      .partition_refine_busy    (partition_busy),
      .partition_refine_part    (refine_ctl_part)
  );

  assign refine_ctl_load_idle = load_finished_q && !load_active_q;
  assign refine_busy = compute_active_q || !compute_finished_q || (|engine_meta_valid_q) ||
      partition_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= ctl_refine_start || (done_q && refine_busy);
    end
  end

  // The next start can come in the cycle of this done, because the compute sequencer only
  // turns busy at the start edge.
  assign refine_ctl_done = done_q && !refine_busy;

endmodule
