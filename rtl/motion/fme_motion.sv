module fme_motion
  import fme_pkg::*;
#(
    parameter int ENGINES    = 4,
    parameter int MAX_WIDTH  = 3840,
    // verilator lint_off UNUSEDPARAM
    // Kept for the common parameter set, because no storage here scales with the height.
    parameter int MAX_HEIGHT = 2160
    // verilator lint_on UNUSEDPARAM
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  slot_t           [ SLOT_COUNT-1:0]                  job_slot_cfg,
    // verilator lint_off UNUSEDSIGNAL
    // The slot progress is not needed, because the source fetch already stops at the limit.
    input  slot_state_t     [ SLOT_COUNT-1:0]                  job_slot_state,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                               sf_me_token_valid,
    output logic                                               sf_me_token_ready,
    input  me_token_t                                          sf_me_token,
    output logic                                               me_sf_rd_en,
    output logic            [SRC_ENTRY_W-1:0]                  me_sf_rd_entry,
    output logic            [            5:0]                  me_sf_rd_row,
    input  logic            [   CTU_SIZE-1:0][   SAMPLE_W-1:0] sf_me_rd_samples,
    output logic                                               me_sf_release,
    input  logic            [  REF_COUNT-1:0]                  win_me_coarse_ready,
    input  logic            [  REF_COUNT-1:0]                  win_me_fine_ready,
    input  logic                                               win_me_colmv_ready,
    input  mv_t             [  REF_COUNT-1:0][BLOCK_COUNT-1:0] win_me_colmv,
    output logic                                               me_win_ctu_done,
    output logic                                               me_win_full_req_valid,
    input  logic                                               win_me_full_req_ready,
    output win_full_req_t                                      me_win_full_req,
    input  win_full_row_t                                      win_me_full_row,
    output logic                                               me_win_dec_req_valid,
    input  logic                                               win_me_dec_req_ready,
    output win_dec_req_t                                       me_win_dec_req,
    input  win_dec_column_t                                    win_me_dec_column,
    output logic                                               me_tc_open_valid,
    input  logic                                               tc_me_open_ready,
    output motion_open_t                                       me_tc_open,
    output logic                                               me_tc_write_valid,
    output result_write_t                                      me_tc_write
);

  // The refinement splits a band into one stripe an engine, so only these counts are built.
  if (ENGINES != 1 && ENGINES != 4) begin : g_engines_check
    $error("fme_motion: ENGINES must be 1 or 4");
  end

  typedef enum logic [3:0] {
    CTU_IDLE,
    CTU_SNAPSHOT,
    CTU_COLMV,
    CTU_COARSE_WAIT,
    CTU_COARSE_RUN,
    CTU_REFINE_WAIT,
    CTU_REFINE_RUN,
    CTU_REFINE_STORE,
    CTU_FINISH
  } ctu_state_e;

  typedef enum logic [1:0] {
    HANDOFF_IDLE,
    HANDOFF_TILE,
    HANDOFF_PART
  } handoff_state_e;

  // Store words of one reference in handoff order. The words whose partitions the first
  // band of the next refinement overwrites come first, because the trackers keep this
  // reference's results only until then.
  localparam int HANDOFF_WORDS[RESULT_PART_WORDS] = '{
      5, 6, 9, 10, 21, 22, 23, 24, 1, 2,
      0, 7, 8, 11, 12, 25, 26, 27, 28,
      3, 4, 13, 14, 17, 18, 29, 30, 31, 32,
      15, 16, 19, 20, 33, 34, 35, 36
  };
  localparam int TILE_WORD_BASE = RESULT_PART_WORDS;
  localparam int TILE_WORDS = RESULT_WORDS - RESULT_PART_WORDS;
  localparam int TILE_ROW_W = DEC_TILE * SAMPLE_W;

  typedef struct packed {
    mv_t [7:0] bottom_row;
    mv_t [7:0] right_column;
    mv_t       whole;
  } line_vectors_t;

  typedef struct packed {
    ctu_tag_t               tag;
    logic [SRC_ENTRY_W-1:0] entry;
    logic [REF_COUNT-1:0]   searched;
    logic                   colmv_used;
    logic [5:0]             range_x;
    logic [4:0]             range_y;
    logic [RANGE_X_W-1:0]   limit_x;
    logic [RANGE_Y_W-1:0]   limit_y;
    logic [PIC_DIM_W-3:0]   dec_width;
    logic [PIC_DIM_W-3:0]   dec_height;
  } ctu_context_t;

  ctu_state_e state_q;
  logic token_valid_q;
  me_token_t token_q;
  ctu_context_t ctu_q;
  dec_tile_t tile_q;
  logic ref_q;
  mv_t [REF_COUNT-1:0] anchor_q;
  mv_t [BLOCK_COUNT-1:0] colmv0_q;
  mv_t [REF_COUNT-1:0] centre_q;
  mv_component_t [REF_COUNT-1:0] coarse_x_q;
  mv_component_t [REF_COUNT-1:0] coarse_y_q;
  logic [REF_COUNT-1:0] alternate_valid_q;
  mv_component_t [REF_COUNT-1:0] alternate_x_q;
  mv_component_t [REF_COUNT-1:0] alternate_y_q;
  mv_component_t [REF_COUNT-1:0][1:0] listed_x_q;
  mv_component_t [REF_COUNT-1:0][1:0] listed_y_q;
  logic [REF_COUNT-1:0] listed_differ_q;
  logic opened_q;
  logic open_fire;
  handoff_state_e handoff_q;
  logic [5:0] handoff_step_q;
  logic handoff_ref_q;
  logic handoff_last_q;
  logic refine_first_ok;
  logic refine_clear;
  logic [PART_COUNT-1:0] refine_clear_part;
  logic handoff_free;
  logic handoff_part_start;
  logic handoff_valid;
  handoff_state_e handoff_kind;
  logic [5:0] handoff_step;
  logic handoff_ref;
  logic handoff_end;
  logic finish_go;
  result_write_t handoff_write;
  part_result_t [1:0] upper_half_q;
  line_vectors_t [REF_COUNT-1:0] line_q;
  // verilator lint_off UNUSEDSIGNAL
  // Only the search fields of the slot are read here.
  slot_t token_slot;
  // verilator lint_on UNUSEDSIGNAL
  logic token_take;
  logic ref_last;

  logic first_ref;
  logic coarse_ref;
  logic coarse_start;
  logic coarse_early_q;
  logic anchor_again_q;
  logic coarse_scan_idle;
  logic coarse_launch_idle;
  logic coarse_done;
  logic coarse_done_ref;
  mv_component_t coarse_best_x;
  mv_component_t coarse_best_y;
  logic coarse_alternate_valid;
  mv_component_t coarse_alternate_x;
  mv_component_t coarse_alternate_y;
  logic refine_load;
  logic refine_load_idle;
  logic refine_load_ref;
  logic refine_load_order;
  logic refine_next;
  logic refine_start;
  logic refine_done;
  logic refine_begun_q;
  logic [REF_COUNT-1:0] refine_loaded_q;
  logic [REF_COUNT-1:0] coarse_finished_q;
  part_result_t [PART_COUNT-1:0] refine_part;
  logic coarse_engine_valid;
  dec_tile_t coarse_engine_source;
  logic [ENGINES-1:0][DEC_TILE-1:0][DEC_TILE-1:0][SAMPLE_W-1:0] coarse_engine_reference;
  logic [ENGINES-1:0][DEC_TILE-1:0] coarse_engine_row_mask;
  logic [DEC_TILE-1:0] coarse_engine_column_mask;
  logic refine_engine_valid;
  logic [ENGINES-1:0][DEC_TILE-1:0][DEC_TILE-1:0][SAMPLE_W-1:0] refine_engine_source;
  logic [ENGINES-1:0][DEC_TILE-1:0][DEC_TILE-1:0][SAMPLE_W-1:0] refine_engine_reference;
  logic [ENGINES-1:0][DEC_TILE-1:0][DEC_TILE-1:0][SAMPLE_W-1:0] engine_in_source;
  logic [ENGINES-1:0][DEC_TILE-1:0][DEC_TILE-1:0][SAMPLE_W-1:0] engine_in_reference;
  logic [ENGINES-1:0][DEC_TILE-1:0] engine_in_row_mask;
  logic [DEC_TILE-1:0] engine_in_column_mask;
  logic [ENGINES-1:0][3:0][BLOCK_SAD_W-1:0] engine_out_sad;
  logic snapshot_start;
  logic snapshot_done;
  logic line_writeback;
  nbr_snapshot_t snapshot;
  mv_t [REF_COUNT-1:0] left_whole;
  mv_t [REF_COUNT-1:0][7:0] bottom_row;
  mv_t [REF_COUNT-1:0][7:0] right_column;
  mv_t [REF_COUNT-1:0] whole;

  logic [2:0] centre_index_x;
  logic [2:0] centre_index_y;
  logic [7:0] block_columns;
  logic [7:0] block_rows;
  mv_component_t [REF_COUNT-1:0][1:0] listed_x;
  mv_component_t [REF_COUNT-1:0][1:0] listed_y;
  mv_component_t limit_x;
  mv_component_t limit_y;
  mv_component_t coarse_candidate_x;
  mv_component_t coarse_candidate_y;
  mv_component_t alternate_candidate_x;
  mv_component_t alternate_candidate_y;
  logic [REF_COUNT-1:0] fill_alternate_valid;
  mv_component_t [REF_COUNT-1:0] fill_alternate_x;
  mv_component_t [REF_COUNT-1:0] fill_alternate_y;
  mv_component_t [2:0] predictor_x;
  mv_component_t [2:0] predictor_y;
  logic [1:0] predictor_count;
  mv_component_t [2:0] candidate_x;
  mv_component_t [2:0] candidate_y;

  // token register, so the next CTU waits here while the current one runs
  assign sf_me_token_ready = !token_valid_q;
  assign token_take = (state_q == CTU_IDLE) && token_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_valid_q <= 1'b0;
    end else if (sf_me_token_valid && sf_me_token_ready) begin
      token_valid_q <= 1'b1;
    end else if (token_take) begin
      token_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (sf_me_token_valid && sf_me_token_ready) begin
      token_q <= sf_me_token;
    end
  end

  // CTU context
  assign token_slot = job_slot_cfg[token_q.tag.slot];

  always_ff @(posedge clk) begin
    if (token_take) begin
      ctu_q.tag        <= token_q.tag;
      ctu_q.entry      <= token_q.entry;
      ctu_q.searched   <= token_slot.ref_use;
      ctu_q.colmv_used <= token_slot.colmv_use;
      ctu_q.range_x    <= token_slot.cfg.range_x[7:2];
      ctu_q.range_y    <= token_slot.cfg.range_y[6:2];
      ctu_q.limit_x    <= token_slot.cfg.range_x;
      ctu_q.limit_y    <= token_slot.cfg.range_y;
      ctu_q.dec_width  <= token_slot.cfg.width[PIC_DIM_W-1:2];
      ctu_q.dec_height <= token_slot.cfg.height[PIC_DIM_W-1:2];
      tile_q           <= token_q.dec_tile;
    end
  end

  // sequence of one CTU
  assign ref_last = ref_q || !ctu_q.searched[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CTU_IDLE;
      ref_q   <= 1'b0;
    end else begin
      unique case (state_q)
        CTU_IDLE: begin
          if (token_take) begin
            state_q <= CTU_SNAPSHOT;
          end
        end
        CTU_SNAPSHOT: begin
          if (snapshot_done) begin
            state_q <= CTU_COLMV;
          end
        end
        CTU_COLMV: begin
          if (win_me_colmv_ready) begin
            ref_q <= first_ref;
            if (ctu_q.searched == '0) begin
              state_q <= CTU_FINISH;
            end else begin
              state_q <= (coarse_start || coarse_early_q) ? CTU_COARSE_RUN : CTU_COARSE_WAIT;
            end
          end
        end
        CTU_COARSE_WAIT: begin
          if (win_me_coarse_ready[ref_q]) begin
            state_q <= CTU_COARSE_RUN;
          end
        end
        // the next search starts as soon as the engines are free, while this one drains
        CTU_COARSE_RUN: begin
          if (ref_last) begin
            if (coarse_launch_idle) begin
              ref_q   <= first_ref;
              state_q <= refine_start ? CTU_REFINE_RUN : CTU_REFINE_WAIT;
            end
          end else if (coarse_scan_idle) begin
            ref_q   <= 1'b1;
            state_q <= coarse_start ? CTU_COARSE_RUN : CTU_COARSE_WAIT;
          end
        end
        CTU_REFINE_WAIT: begin
          if (refine_start) begin
            state_q <= CTU_REFINE_RUN;
          end
        end
        CTU_REFINE_RUN: begin
          if (refine_done) begin
            if (!handoff_free) begin
              state_q <= CTU_REFINE_STORE;
            end else if (ref_last) begin
              state_q <= CTU_FINISH;
            end else begin
              ref_q   <= 1'b1;
              state_q <= refine_loaded_q[1] ? CTU_REFINE_RUN : CTU_REFINE_WAIT;
            end
          end
        end
        CTU_REFINE_STORE: begin
          if (handoff_free) begin
            if (ref_last) begin
              state_q <= CTU_FINISH;
            end else begin
              ref_q   <= 1'b1;
              state_q <= refine_loaded_q[1] ? CTU_REFINE_RUN : CTU_REFINE_WAIT;
            end
          end
        end
        CTU_FINISH: begin
          if (finish_go) begin
            state_q <= CTU_IDLE;
          end
        end
        default: state_q <= CTU_IDLE;
      endcase
    end
  end

  assign snapshot_start = (state_q == CTU_IDLE) && token_take;

  // The first coarse search starts beside the snapshot, so that its columns are on their
  // way through the window's read pipeline meanwhile. Its anchor comes from the snapshot
  // and is given again once the anchors are known, long before the first column is scored.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coarse_early_q  <= 1'b0;
      anchor_again_q  <= 1'b0;
    end else begin
      if (token_take) begin
        coarse_early_q <= 1'b0;
      end else if ((state_q == CTU_SNAPSHOT) && coarse_start) begin
        coarse_early_q <= 1'b1;
      end
      anchor_again_q <= (state_q == CTU_COLMV) && win_me_colmv_ready && coarse_early_q;
    end
  end
  // A search starts in the cycle its turn comes, so the anchor reaches the coarse search one
  // cycle later, from the register written in that cycle.
  assign first_ref = !ctu_q.searched[0];
  assign coarse_ref = (state_q inside {CTU_SNAPSHOT, CTU_COLMV}) ? first_ref :
      (state_q == CTU_COARSE_RUN) ? 1'b1 : ref_q;
  assign coarse_start = win_me_coarse_ready[coarse_ref] && (
      ((state_q == CTU_SNAPSHOT) && !coarse_early_q && win_me_colmv_ready &&
       (ctu_q.searched != '0)) ||
      ((state_q == CTU_COLMV) && !coarse_early_q && win_me_colmv_ready &&
       (ctu_q.searched != '0)) ||
      (state_q == CTU_COARSE_WAIT) ||
      ((state_q == CTU_COARSE_RUN) && !ref_last && coarse_scan_idle));
  // the refinement of the second reference starts with the first one's handoff
  assign refine_next = !ref_last && refine_loaded_q[1] && handoff_part_start;
  // a CTU's first refinement waits for the last CTU's handoff, which still reads the trackers
  assign refine_first_ok = handoff_q != HANDOFF_PART;

  // A start clears every tracker only while no handoff reads them. Otherwise the handoff
  // clears each tracker in the cycle it reads it, which the table order keeps ahead of the
  // new job's first candidate for that partition.
  assign refine_clear = refine_start && (handoff_q != HANDOFF_PART) && !handoff_part_start;
  assign refine_start = ((state_q == CTU_REFINE_WAIT) && refine_loaded_q[ref_q] &&
                         (refine_begun_q || refine_first_ok)) || refine_next ||
      ((state_q == CTU_COARSE_RUN) && ref_last && coarse_launch_idle &&
       refine_loaded_q[first_ref] && refine_first_ok);
  assign line_writeback = (state_q == CTU_FINISH) && finish_go;

  // co-located vectors and anchors
  assign centre_index_x = ctu_q.tag.width_in[IN_CTU_W-1:4];
  assign centre_index_y = ctu_q.tag.height_in[IN_CTU_W-1:4];

  always_ff @(posedge clk) begin
    if (state_q == CTU_COLMV && win_me_colmv_ready) begin
      for (int b = 0; b < BLOCK_COUNT; b++) begin
        colmv0_q[b] <= ctu_q.colmv_used ? win_me_colmv[0][b] : '0;
      end
      for (int r = 0; r < REF_COUNT; r++) begin
        centre_q[r] <= ctu_q.colmv_used ? win_me_colmv[r][{centre_index_y, centre_index_x}] : '0;
        if (!ctu_q.searched[r]) begin
          anchor_q[r] <= '0;
        end else if ((ctu_q.tag.cx != '0) || (ctu_q.tag.cy != '0)) begin
          anchor_q[r] <= '{valid: 1'b1, mvx: left_whole[r].mvx, mvy: left_whole[r].mvy};
        end else if (ctu_q.colmv_used) begin
          anchor_q[r] <= '{
              valid: 1'b1,
              mvx: win_me_colmv[r][{centre_index_y, centre_index_x}].mvx,
              mvy: win_me_colmv[r][{centre_index_y, centre_index_x}].mvy
          };
        end else begin
          anchor_q[r] <= '{valid: 1'b1, mvx: '0, mvy: '0};
        end
      end
    end
  end

  // vector limits of the slot
  function automatic mv_component_t clamp_vector(mv_component_t vector, mv_component_t limit);
    if (vector > limit) begin
      return limit;
    end else if (vector < -limit) begin
      return -limit;
    end
    return vector;
  endfunction

  // coarse results, kept as clamped quarter-sample predictors
  assign limit_x = mv_component_t'({1'b0, ctu_q.limit_x});
  assign limit_y = mv_component_t'({1'b0, ctu_q.limit_y});
  assign coarse_candidate_x = clamp_vector(coarse_best_x <<< 2, limit_x);
  assign coarse_candidate_y = clamp_vector(coarse_best_y <<< 2, limit_y);
  assign alternate_candidate_x = clamp_vector(coarse_alternate_x <<< 2, limit_x);
  assign alternate_candidate_y = clamp_vector(coarse_alternate_y <<< 2, limit_y);

  always_ff @(posedge clk) begin
    if (coarse_done) begin
      coarse_x_q[coarse_done_ref]    <= coarse_candidate_x;
      coarse_y_q[coarse_done_ref]    <= coarse_candidate_y;
      alternate_x_q[coarse_done_ref] <= alternate_candidate_x;
      alternate_y_q[coarse_done_ref] <= alternate_candidate_y;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alternate_valid_q <= '0;
    end else if (coarse_done) begin
      alternate_valid_q[coarse_done_ref] <= coarse_alternate_valid;
    end
  end

  // A load can follow the done pulse by one cycle and reads the fill list registered in
  // the cycle before, so the alternate of the done pulse is passed to the fill list directly.
  always_comb begin
    for (int r = 0; r < REF_COUNT; r++) begin
      if (coarse_done && (coarse_done_ref == 1'(r))) begin
        fill_alternate_valid[r] = coarse_alternate_valid;
        fill_alternate_x[r]     = alternate_candidate_x;
        fill_alternate_y[r]     = alternate_candidate_y;
      end else begin
        fill_alternate_valid[r] = alternate_valid_q[r];
        fill_alternate_x[r]     = alternate_x_q[r];
        fill_alternate_y[r]     = alternate_y_q[r];
      end
    end
  end

  // refinement loads, each issued as soon as its predictors are known, so the first patch
  // of a reference lands during the previous coarse search or refinement
  assign refine_load_ref = !(ctu_q.searched[0] && !refine_loaded_q[0]);
  assign refine_load_order = !refine_load_ref || !ctu_q.searched[0] || refine_begun_q;
  assign refine_load = (state_q inside {CTU_COARSE_WAIT, CTU_COARSE_RUN, CTU_REFINE_WAIT,
                                        CTU_REFINE_RUN, CTU_REFINE_STORE}) &&
      ctu_q.searched[refine_load_ref] && !refine_loaded_q[refine_load_ref] &&
      coarse_finished_q[refine_load_ref] && win_me_fine_ready[refine_load_ref] &&
      refine_load_idle && refine_load_order;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coarse_finished_q <= '0;
      refine_loaded_q   <= '0;
      refine_begun_q    <= 1'b0;
    end else if (token_take) begin
      coarse_finished_q <= '0;
      refine_loaded_q   <= '0;
      refine_begun_q    <= 1'b0;
    end else begin
      if (coarse_done) begin
        coarse_finished_q[coarse_done_ref] <= 1'b1;
      end
      if (refine_load) begin
        refine_loaded_q[refine_load_ref] <= 1'b1;
      end
      if (refine_start) begin
        refine_begun_q <= 1'b1;
      end
    end
  end

  fme_motion_coarse #(
      .ENGINES(ENGINES)
  ) u_coarse (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ctl_coarse_start          (coarse_start),
      .ctl_coarse_ref            (coarse_ref),
      .ctl_coarse_tile           (tile_q),
      .ctl_coarse_rows           (5'(ctu_q.tag.height_in[IN_CTU_W-1:2])),
      .ctl_coarse_columns        (5'(ctu_q.tag.width_in[IN_CTU_W-1:2])),
      .ctl_coarse_cx             (ctu_q.tag.cx),
      .ctl_coarse_cy             (ctu_q.tag.cy),
      .ctl_coarse_range_x        (ctu_q.range_x),
      .ctl_coarse_range_y        (ctu_q.range_y),
      .ctl_coarse_dec_width      (ctu_q.dec_width),
      .ctl_coarse_dec_height     (ctu_q.dec_height),
      .ctl_coarse_anchor_x       (anchor_q[ref_q].mvx >>> 2),
      .ctl_coarse_anchor_y       (anchor_q[ref_q].mvy >>> 2),
      .ctl_coarse_anchor_again   (anchor_again_q),
      .coarse_ctl_scan_idle      (coarse_scan_idle),
      .coarse_ctl_launch_idle    (coarse_launch_idle),
      .coarse_ctl_done           (coarse_done),
      .coarse_ctl_done_ref       (coarse_done_ref),
      .coarse_ctl_best_x         (coarse_best_x),
      .coarse_ctl_best_y         (coarse_best_y),
      .coarse_ctl_alternate_valid(coarse_alternate_valid),
      .coarse_ctl_alternate_x    (coarse_alternate_x),
      .coarse_ctl_alternate_y    (coarse_alternate_y),
      .coarse_engine_valid       (coarse_engine_valid),
      .coarse_engine_source      (coarse_engine_source),
      .coarse_engine_reference   (coarse_engine_reference),
      .coarse_engine_row_mask    (coarse_engine_row_mask),
      .coarse_engine_column_mask (coarse_engine_column_mask),
      .engine_coarse_sad         (engine_out_sad),
      .me_win_dec_req_valid      (me_win_dec_req_valid),
      .win_me_dec_req_ready      (win_me_dec_req_ready),
      .me_win_dec_req            (me_win_dec_req),
      .win_me_dec_column         (win_me_dec_column)
  );

  // predictors
  always_comb begin
    for (int b = 0; b < 8; b++) begin
      block_columns[b] = (IN_CTU_W + 1)'(8 * b) < (IN_CTU_W + 1)'(ctu_q.tag.width_in);
      block_rows[b] = (IN_CTU_W + 1)'(8 * b) < (IN_CTU_W + 1)'(ctu_q.tag.height_in);
    end
  end

  // Fill list of each reference, registered a cycle ahead of any load. The snapshot, the
  // CTU context and the co-located centre hold still from the co-located step to the end of
  // the CTU, and the alternate from its done pulse, which comes before the load.
  always_comb begin
    logic [2:0] left_index;
    logic [2:0] above_index;
    mv_t [3:0] spatial;
    mv_component_t first_x;
    mv_component_t first_y;
    mv_component_t second_x;
    mv_component_t second_y;
    left_index = 3'((ctu_q.tag.height_in - IN_CTU_W'(1)) >> 3);
    above_index = 3'((ctu_q.tag.width_in - IN_CTU_W'(1)) >> 3);

    for (int r = 0; r < REF_COUNT; r++) begin
      // A1, B0, B1, B2
      spatial[0] = snapshot.left[r][left_index];
      spatial[1] = snapshot.above_right[r];
      spatial[1].valid = snapshot.above_right[r].valid &&
          (ctu_q.tag.width_in == IN_CTU_W'(CTU_SIZE));
      spatial[2] = snapshot.above[r][above_index];
      spatial[3] = snapshot.above_left[r];

      // first and second of the fill list, walked from the back
      first_x  = fill_alternate_valid[r] ? fill_alternate_x[r] : '0;
      first_y  = fill_alternate_valid[r] ? fill_alternate_y[r] : '0;
      second_x = '0;
      second_y = '0;
      for (int c = 3; c >= 0; c--) begin
        if (spatial[c].valid) begin
          second_x = first_x;
          second_y = first_y;
          first_x  = spatial[c].mvx;
          first_y  = spatial[c].mvy;
        end
      end

      listed_x[r][0] = first_x;
      listed_y[r][0] = first_y;
      if (ctu_q.colmv_used) begin
        listed_x[r][1] = centre_q[r].mvx;
        listed_y[r][1] = centre_q[r].mvy;
      end else begin
        listed_x[r][1] = second_x;
        listed_y[r][1] = second_y;
      end

      for (int p = 0; p < 2; p++) begin
        listed_x[r][p] = clamp_vector(listed_x[r][p], limit_x);
        listed_y[r][p] = clamp_vector(listed_y[r][p], limit_y);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < REF_COUNT; r++) begin
      listed_x_q[r] <= listed_x[r];
      listed_y_q[r] <= listed_y[r];
      listed_differ_q[r] <= (listed_x[r][1] != listed_x[r][0]) ||
          (listed_y[r][1] != listed_y[r][0]);
    end
  end

  // predictor list of the loading reference, duplicates dropped
  always_comb begin
    candidate_x[0] = coarse_x_q[refine_load_ref];
    candidate_y[0] = coarse_y_q[refine_load_ref];
    candidate_x[1] = listed_x_q[refine_load_ref][0];
    candidate_y[1] = listed_y_q[refine_load_ref][0];
    candidate_x[2] = listed_x_q[refine_load_ref][1];
    candidate_y[2] = listed_y_q[refine_load_ref][1];
    predictor_x = candidate_x;
    predictor_y = candidate_y;
    predictor_count = 2'd1;
    if ((candidate_x[1] != candidate_x[0]) || (candidate_y[1] != candidate_y[0])) begin
      predictor_count = 2'd2;
    end else begin
      predictor_x[1] = candidate_x[2];
      predictor_y[1] = candidate_y[2];
    end
    if (((candidate_x[2] != candidate_x[0]) || (candidate_y[2] != candidate_y[0])) &&
        listed_differ_q[refine_load_ref]) begin
      predictor_count = predictor_count + 2'd1;
    end
  end

  fme_motion_refine #(
      .ENGINES(ENGINES)
  ) u_refine (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctl_refine_load         (refine_load),
      .ctl_refine_start        (refine_start),
      .ctl_refine_clear        (refine_clear),
      .ctl_refine_clear_part   (refine_clear_part),
      .ctl_refine_ref          (refine_load_ref),
      .ctl_refine_entry        (ctu_q.entry),
      .ctl_refine_cx           (ctu_q.tag.cx),
      .ctl_refine_cy           (ctu_q.tag.cy),
      .ctl_refine_block_columns(block_columns),
      .ctl_refine_block_rows   (block_rows),
      .ctl_refine_anchor_x     (anchor_q[refine_load_ref].mvx),
      .ctl_refine_anchor_y     (anchor_q[refine_load_ref].mvy),
      .ctl_refine_predictors   (predictor_count),
      .ctl_refine_predictor_x  (predictor_x),
      .ctl_refine_predictor_y  (predictor_y),
      .refine_ctl_load_idle    (refine_load_idle),
      .refine_ctl_done         (refine_done),
      .refine_ctl_part         (refine_part),
      .refine_engine_valid     (refine_engine_valid),
      .refine_engine_source    (refine_engine_source),
      .refine_engine_reference (refine_engine_reference),
      .engine_refine_sad       (engine_out_sad),
      .me_win_full_req_valid   (me_win_full_req_valid),
      .win_me_full_req_ready   (win_me_full_req_ready),
      .me_win_full_req         (me_win_full_req),
      .win_me_full_row         (win_me_full_row),
      .me_sf_rd_en             (me_sf_rd_en),
      .me_sf_rd_entry          (me_sf_rd_entry),
      .me_sf_rd_row            (me_sf_rd_row),
      .sf_me_rd_samples        (sf_me_rd_samples)
  );

  // SAD engines, shared by the coarse search and the refinement, which never overlap
  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      if (coarse_engine_valid) begin
        engine_in_source[e]    = coarse_engine_source;
        engine_in_reference[e] = coarse_engine_reference[e];
        engine_in_row_mask[e]  = coarse_engine_row_mask[e];
        engine_in_column_mask  = coarse_engine_column_mask;
      end else begin
        engine_in_source[e]    = refine_engine_source[e];
        engine_in_reference[e] = refine_engine_reference[e];
        engine_in_row_mask[e]  = '1;
        engine_in_column_mask  = '1;
      end
    end
  end

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    fme_motion_sad_engine u_engine (
        .clk                  (clk),
        .rst_n                (rst_n),
        .engine_in_valid      (coarse_engine_valid || refine_engine_valid),
        .engine_in_source     (engine_in_source[e]),
        .engine_in_reference  (engine_in_reference[e]),
        .engine_in_row_mask   (engine_in_row_mask[e]),
        .engine_in_column_mask(engine_in_column_mask),
        .engine_out_sad       (engine_out_sad[e])
    );
  end

  // vector line buffer
  function automatic int block_part(int bx, int by);
    return PART_BASE_8 + (bx % 2) + 2 * (by % 2) + 4 * ((bx / 2) % 2) + 8 * ((by / 2) % 2) +
        16 * (bx / 4) + 32 * (by / 4);
  endfunction

  always_comb begin
    for (int r = 0; r < REF_COUNT; r++) begin
      bottom_row[r]   = ctu_q.searched[r] ? line_q[r].bottom_row : '0;
      right_column[r] = ctu_q.searched[r] ? line_q[r].right_column : '0;
      whole[r]        = ctu_q.searched[r] ? line_q[r].whole : '0;
    end
  end

  fme_motion_mv_line #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_line (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctl_line_snapshot     (snapshot_start),
      .ctl_line_writeback    (line_writeback),
      .ctl_line_cx           (snapshot_start ? token_q.tag.cx : ctu_q.tag.cx),
      .ctl_line_cy           (snapshot_start ? token_q.tag.cy : ctu_q.tag.cy),
      .ctl_line_columns      (token_slot.ctu_cols),
      .ctl_line_width        (token_q.tag.width_in),
      .ctl_line_height       (token_q.tag.height_in),
      .ctl_line_searched     (token_slot.ref_use),
      .ctl_line_bottom_row   (bottom_row),
      .ctl_line_right_column (right_column),
      .ctl_line_whole        (whole),
      .line_ctl_snapshot_done(snapshot_done),
      .line_ctl_snapshot     (snapshot),
      .line_ctl_left_whole   (left_whole)
  );

  // CTU opened at the classifier once its context is complete
  assign me_tc_open_valid = !opened_q && (handoff_q == HANDOFF_IDLE) &&
      (state_q inside {CTU_COARSE_WAIT, CTU_COARSE_RUN, CTU_REFINE_WAIT, CTU_REFINE_RUN,
                       CTU_REFINE_STORE, CTU_FINISH});
  assign open_fire = me_tc_open_valid && tc_me_open_ready;
  assign me_tc_open = '{
      head: '{tag: ctu_q.tag, searched: ctu_q.searched, anchor: anchor_q},
      nbr: snapshot,
      colmv0: colmv0_q
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opened_q <= 1'b0;
    end else if (token_take) begin
      opened_q <= 1'b0;
    end else if (open_fire) begin
      opened_q <= 1'b1;
    end
  end

  assign handoff_free = opened_q && (handoff_q == HANDOFF_IDLE);
  assign handoff_part_start = handoff_free &&
      (((state_q == CTU_REFINE_RUN) && refine_done) || (state_q == CTU_REFINE_STORE));

  // The tile words read tile_q, so the CTU holds in finish until they are out.
  assign finish_go = opened_q && (handoff_q != HANDOFF_TILE);

  // result handoff, one store word a cycle from the start cycle on
  assign handoff_kind = open_fire ? HANDOFF_TILE : handoff_part_start ? HANDOFF_PART : handoff_q;
  assign handoff_step = (open_fire || handoff_part_start) ? '0 : handoff_step_q;
  assign handoff_ref = handoff_part_start ? ref_q : handoff_ref_q;
  assign handoff_valid = handoff_kind != HANDOFF_IDLE;
  assign handoff_end = (handoff_kind == HANDOFF_TILE) ? (handoff_step == 6'(TILE_WORDS - 1)) :
      (handoff_step == 6'(RESULT_PART_WORDS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handoff_q      <= HANDOFF_IDLE;
      handoff_step_q <= '0;
    end else if (handoff_valid) begin
      handoff_q      <= handoff_end ? HANDOFF_IDLE : handoff_kind;
      handoff_step_q <= handoff_end ? '0 : handoff_step + 6'd1;
    end
  end

  // handoff job and the line vectors for the write-back
  // The next refinement's first band reaches the two upper 32x32 half partitions eight
  // cycles after its start, before their words are out, so they are kept here.
  always_ff @(posedge clk) begin
    if (handoff_part_start) begin
      handoff_ref_q   <= ref_q;
      handoff_last_q  <= ref_last;
      upper_half_q[0] <= refine_part[PART_BASE_32+1];
      upper_half_q[1] <= refine_part[PART_BASE_32+5+1];
      for (int b = 0; b < 8; b++) begin
        line_q[ref_q].bottom_row[b] <= '{
            valid: 1'b0,
            mvx: refine_part[block_part(b, 7)].mvx,
            mvy: refine_part[block_part(b, 7)].mvy
        };
        line_q[ref_q].right_column[b] <= '{
            valid: 1'b0,
            mvx: refine_part[block_part(7, b)].mvx,
            mvy: refine_part[block_part(7, b)].mvy
        };
      end
      line_q[ref_q].whole <= '{
          valid: 1'b0,
          mvx: refine_part[PART_BASE_64].mvx,
          mvy: refine_part[PART_BASE_64].mvy
      };
    end
  end

  // a compare per entry, so no step reads past the table
  function automatic result_addr_t handoff_word(logic [5:0] step);
    result_addr_t word;
    word = '0;
    for (int index = 0; index < RESULT_PART_WORDS; index++) begin
      if (step == 6'(index)) begin
        word = result_addr_t'(HANDOFF_WORDS[index]);
      end
    end
    return word;
  endfunction

  // store word of the current step
  always_comb begin
    result_addr_t word;
    logic [4:0] node;
    logic [3:0] quad;
    logic [5:0] block;
    int pair;
    word = handoff_word(handoff_step);
    node = word[4:0];
    quad = 4'(word - result_addr_t'(NODE_BASE_8));
    pair = int'(handoff_step[2:0]);
    block = '0;
    handoff_write = '0;
    refine_clear_part = '0;
    if (handoff_kind == HANDOFF_TILE) begin
      handoff_write.word = result_addr_t'(TILE_WORD_BASE + pair);
      handoff_write.half = '1;
      handoff_write.data[0] = $bits(result_half_t)'(TILE_ROW_W'(tile_q[2*pair]));
      handoff_write.data[1] = $bits(result_half_t)'(TILE_ROW_W'(tile_q[2*pair+1]));
    end else if (handoff_kind == HANDOFF_PART) begin
      handoff_write.word = word;
      handoff_write.half[handoff_ref] = 1'b1;
      if (word < result_addr_t'(NODE_BASE_8)) begin
        for (int unit = 0; unit < RESULT_HALF_SLOTS; unit++) begin
          handoff_write.data[handoff_ref][unit] =
              refine_part[RESULT_HALF_SLOTS*int'(node)+unit];
          refine_clear_part[RESULT_HALF_SLOTS*int'(node)+unit] = 1'b1;
        end
        if (word == result_addr_t'(NODE_BASE_32)) begin
          handoff_write.data[handoff_ref][1] = upper_half_q[0];
          refine_clear_part[PART_BASE_32+1] = 1'b0;
        end
        if (word == result_addr_t'(NODE_BASE_32 + 1)) begin
          handoff_write.data[handoff_ref][1] = upper_half_q[1];
          refine_clear_part[PART_BASE_32+5+1] = 1'b0;
        end
      end else begin
        for (int position = 0; position < 4; position++) begin
          block = {quad[3], quad[0], quad[2], position[1], quad[1], position[0]};
          handoff_write.data[handoff_ref][position] = refine_part[PART_BASE_8+int'(block)];
          refine_clear_part[PART_BASE_8+int'(block)] = 1'b1;
        end
      end
    end
    if (handoff_part_start) begin
      refine_clear_part[PART_BASE_32+1]   = 1'b1;
      refine_clear_part[PART_BASE_32+5+1] = 1'b1;
    end
    handoff_write.last = handoff_end &&
        ((handoff_kind == HANDOFF_TILE) ? (ctu_q.searched == '0) : handoff_last_q);
    handoff_write.view = handoff_end && ((handoff_kind == HANDOFF_TILE) ?
        !ctu_q.searched[0] : !handoff_ref);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      me_tc_write_valid <= 1'b0;
    end else begin
      me_tc_write_valid <= handoff_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (handoff_valid) begin
      me_tc_write <= handoff_write;
    end
  end

  // window and source release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      me_win_ctu_done <= 1'b0;
      me_sf_release   <= 1'b0;
    end else begin
      me_win_ctu_done <= line_writeback;
      me_sf_release   <= line_writeback;
    end
  end

endmodule
